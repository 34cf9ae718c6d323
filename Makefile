# Murdo-COE build, lint and test targets

SHELL := /bin/bash
PYTHON ?= python3
TOP := mdo_coe_top
BUILD := build
# file list suffix and VARIANT value of each shipped build
VARIANTS := a:0 h:1
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

# Wall-clock time of a target, printed when it ends
START = @mkdir -p $(BUILD) && date +%s > $(BUILD)/.start_$@
ELAPSED = @echo "make $@: $$(( $$(date +%s) - $$(cat $(BUILD)/.start_$@) )) s"

.PHONY: all lint lint-verilator lint-slang test elab mutants synth model regs clean

all: lint test elab

lint:
	$(START)
	@$(MAKE) --no-print-directory lint-verilator lint-slang
	$(ELAPSED)

# Verilator -Wall, waivers in rtl/lint.vlt
lint-verilator:
	@for pair in $(VARIANTS); do v=$${pair%:*}; n=$${pair#*:}; \
	  echo "lint: verilator -Wall, variant $$v"; \
	  verilator --lint-only -Wall -Irtl/include --top-module $(TOP) -GVARIANT=$$n \
	    rtl/lint.vlt -F rtl/coe_$$v.f || exit 1; \
	done

# slang, every warning enabled, with these waivers:
#  unused-parameter: every unit includes the shared localparam files.
#  unused-net, unused-but-set-net, unused-port: Verilator's UNUSEDSIGNAL already reports unused
#    logic and accepts the unused_* sinks that document deliberately unused bits.
#  arith-op-mismatch, sign-compare: these fire on any sized vector combined with
#    an unsized literal or localparam (32-bit signed in Verilog-2005); widths
#    are checked by Verilator's WIDTH rules instead.
#  unused-def: shared blocks are listed in the file lists before a unit uses them.
SLANG_WAIVERS := -Wno-unused-parameter -Wno-unused-net -Wno-unused-but-set-net -Wno-unused-port \
  -Wno-arith-op-mismatch -Wno-sign-compare -Wno-unused-def

lint-slang:
	@for pair in $(VARIANTS); do v=$${pair%:*}; n=$${pair#*:}; \
	  echo "lint: slang -Weverything, variant $$v"; \
	  slang --std 1364-2005 -Weverything $(SLANG_WAIVERS) -Werror -q \
	    -Irtl/include --top $(TOP) -G VARIANT=$$n -F rtl/coe_$$v.f || exit 1; \
	done

# Benches share one build per design and variant (dv/lib/mdo_build.py), and
# idle workers take queued tests from busy ones.
test:
	$(START)
	$(PYTHON) -m pytest -n $(JOBS) --dist worksteal -p no:cacheprovider -v -rA --durations=15 dv/tests
	$(ELAPSED)

elab:
	$(START)
	@mkdir -p $(BUILD)/elab
	@for pair in $(VARIANTS); do v=$${pair%:*}; n=$${pair#*:}; \
	  echo "elab: yosys read_slang, variant $$v"; \
	  MDO_VARIANT=$$n MDO_FILELIST=rtl/coe_$$v.f MDO_REPORT=$(BUILD)/elab/check_$$v.txt \
	    yosys -q -c syn/elab.tcl > $(BUILD)/elab/yosys_$$v.txt 2>&1 \
	    || { tail -40 $(BUILD)/elab/yosys_$$v.txt; exit 1; }; \
	  tail -1 $(BUILD)/elab/yosys_$$v.txt; \
	done
	$(ELAPSED)

# Deliberate one-line test bugs applied to copies of the RTL; the table is
# dv/mutants/mutants.csv.
MUTANT_UNITS ?= abort,csr,dispatch,hash_index,hostq,loader,matcher,mover,reduce,resolver,xport
# When make test runs first in the same call, every unit bench has just passed
# on the unchanged RTL, so the runner skips its baseline runs.
MUTANT_FLAGS := $(if $(filter test,$(MAKECMDGOALS)),--no-baseline --timeout 1800)
mutants:
	$(START)
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --units $(MUTANT_UNITS) $(MUTANT_FLAGS)
	$(ELAPSED)

# Synthesis to a netlist and its setup slack at the slow corner, before
# placement: the whole engine in both variants, or one block with
# make synth BLOCK=mdo_reduce VARIANT=1
BLOCK ?=
VARIANT ?= 0
synth:
	@if [ -n "$(BLOCK)" ]; then \
	  bash syn/run.sh $(BLOCK) $(VARIANT); \
	else \
	  for pair in $(VARIANTS); do bash syn/run.sh $(TOP) $${pair#*:} || exit 1; done; \
	fi

model:
	bash dv/protocol/run.sh $(BUILD)/protocol

regs:
	$(PYTHON) sw/gen_regs.py

clean:
	rm -rf $(BUILD)
