# Murdo-COE block synthesis, ASAP7

# block and variant, from the command line
BLOCK ?= mdo_coe_top
VARIANT ?= 0

PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
RTL_DIR := $(PROJECT_DIR)/rtl
SYN_DIR := $(PROJECT_DIR)/syn

export PLATFORM = asap7
export DESIGN_NAME = $(BLOCK)
export DESIGN_NICKNAME = $(BLOCK)_v$(VARIANT)

# sources
# The shipped file list is read so that new units come in with it. The RAM
# wrappers are swapped for their synthesis views, which tile the macros.
RAM_WRAPPERS = mdo_ram_sp.v mdo_ram_1r1w.v
RTL_FILES := $(filter %.v,$(shell cat $(RTL_DIR)/coe_a.f))
export VERILOG_FILES = $(addprefix $(RTL_DIR)/,$(filter-out $(RAM_WRAPPERS),$(RTL_FILES))) \
  $(addprefix $(SYN_DIR)/,$(RAM_WRAPPERS))
export VERILOG_INCLUDE_DIRS = $(RTL_DIR)/include
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(SYN_DIR)/constraints.sdc

# top parameters of each block and variant
# The adder is built as the COE-A lane uses it (FP32 with BF16 rounding) or as
# the COE-H lane uses it (FP64).
PARAMS_mdo_fp_add_0 = EXP_W 8 FRAC_W 23 NARROW_FRAC_W 7
PARAMS_mdo_fp_add_1 = EXP_W 11 FRAC_W 52 NARROW_FRAC_W 0
VARIANT_BLOCKS = mdo_coe_top mdo_csr mdo_loader mdo_loader_vertex mdo_reduce
PARAMS ?= $(if $(PARAMS_$(BLOCK)_$(VARIANT)),$(PARAMS_$(BLOCK)_$(VARIANT)),\
  $(if $(filter $(BLOCK),$(VARIANT_BLOCKS)),VARIANT $(VARIANT)))
export VERILOG_TOP_PARAMS = $(PARAMS)

# RAM macros, every shape that the synthesis views can pick
RAM_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# corners
# Synthesis maps against the slow corner, where the clock must be met.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# synthesis options
# Adders are left to the flow's Kogge-Stone map and abc. The platform's
# full-adder cells form ripple-carry chains that abc cannot restructure, and
# SYNTH_ARGS = -noabc, which suits other platforms, only slows the result here.
export ADDER_MAP_FILE :=
export SYNTH_MEMORY_MAX_BITS = 4096

# The whole engine is mapped module by module. Flattened, it reaches abc as
# about 1.2 million generic gates in one piece and was still being mapped
# after three hours. Modules above 1,000 NAND2 equivalents keep their
# boundaries, so abc sees one unit, one RAM view or one reduce adder at a
# time, and smaller modules are merged into the one above them. The generic
# abc pass of the synth script is skipped (-noabc), because the library
# mapping that follows does the same work again, and the area script is used,
# because the speed script repeats its mapping five times over and spent
# several minutes on the dispatcher alone. A run still takes about 80
# minutes and 7 GB, about half of it in abc. Single blocks keep the flat flow
# and the speed script.
ifeq ($(BLOCK),mdo_coe_top)
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000
export SYNTH_ARGS = -noabc
export ABC_AREA = 1
endif

# floorplan and placement, used by make synth and make pnr
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Place the whole engine for timing only. Global placement skips its
# timing-driven and routability-driven passes, which rerun the resizer and the
# global router inside the placer, and the steps skip their metric reports,
# because syn/sta.tcl makes its own. Before placement the reset net reaches
# every flop unbuffered, so every reset pin fails its recovery check, and the
# floorplan's repair_timing would visit each of them in turn without a move
# it could make. It is held to the worst end point. Only the slow corner is
# read, because the fast corner would double the timing memory of each step
# and the whole engine is not laid out. The RAM macros are nearly 90% of the
# engine's area, so the core is sized for 60% rather than 40%, which left
# most of the die empty and doubled the placer's run time on the resolver.
ifeq ($(BLOCK),mdo_coe_top)
export CORNERS = WC
export CORE_UTILIZATION = 60
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0
export SKIP_REPORT_METRICS = 1
export TNS_END_PERCENT = 0
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/floorplan_pre.tcl
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_grid.tcl
export PRE_PDN_TCL = $(SYN_DIR)/pdn_pre.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(SYN_DIR)/place_skip_io_pre.tcl
endif

# Write the slack of each corner and the unrouted net count after the final
# report, where the flow itself reports only the worst over both corners.
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_corners.tcl
