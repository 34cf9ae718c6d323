# Murdo-COE build, lint and test targets

SHELL := /bin/bash
PYTHON ?= python3
TOP := mdo_coe_top
BUILD := build
# shipped builds, by file list suffix, and their VARIANT values
LETTERS := a h
VARIANT_a := 0
VARIANT_h := 1
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

# Wall-clock time of a target, printed when it ends
START = @mkdir -p $(BUILD) && date +%s > $(BUILD)/.start_$@
ELAPSED = @echo "make $@: $$(( $$(date +%s) - $$(cat $(BUILD)/.start_$@) )) s"

.PHONY: all ci lint test soak coverage elab formal mutants synth pnr gate-test gate-reset model regs clean

all: lint test elab

# Everything CI runs. Lint, elaboration and the proofs run beside the tests,
# which spend their first minutes building the shared top-level models. Coverage only
# merges what the tests wrote, and the mutant runner skips the baselines that
# make test has just passed.
ci:
	$(START)
	@$(MAKE) --no-print-directory -j4 lint test elab formal
	@$(MAKE) --no-print-directory coverage
	@$(MAKE) --no-print-directory mutants MUTANT_FLAGS="--no-baseline --timeout 3600"
	$(ELAPSED)

# The variants and tools run side by side.
lint:
	$(START)
	@$(MAKE) --no-print-directory -j4 $(addprefix lint-verilator-,$(LETTERS)) $(addprefix lint-slang-,$(LETTERS))
	$(ELAPSED)

# Verilator -Wall, waivers in rtl/lint.vlt. Verilator 5.052 runs its
# optimizer even with --lint-only, and the DFG peephole pass takes two thirds
# of that time. It only simplifies logic that has already been linted, so it is
# turned off here.
lint-verilator-%:
	@echo "lint: verilator -Wall, variant $*"
	@verilator --lint-only -Wall -fno-dfg-peephole -Irtl/include --top-module $(TOP) -GVARIANT=$(VARIANT_$*) \
	  rtl/lint.vlt -F rtl/coe_$*.f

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

lint-slang-%:
	@echo "lint: slang -Weverything, variant $*"
	@slang --std 1364-2005 -Weverything $(SLANG_WAIVERS) -Werror -q \
	  -Irtl/include --top $(TOP) -G VARIANT=$(VARIANT_$*) -F rtl/coe_$*.f

# Benches share one build per design and variant (dv/lib/mdo_build.py), and
# idle workers take queued tests from busy ones. A build compiles with JOBS
# jobs. Every build except the four-rank top counts coverage and every run
# leaves its data in build/coverage for make coverage, unless COVERAGE=0,
# which saves the counters' cost in the top-level simulations.
COVERAGE ?= 1
test:
	$(START)
	@rm -rf $(BUILD)/coverage $(BUILD)/times.txt
	$(if $(filter 1,$(COVERAGE)),MDO_COVERAGE_DIR=$(abspath $(BUILD))/coverage) MDO_BUILD_JOBS=$(JOBS) \
	  $(PYTHON) -m pytest -n $(JOBS) --dist worksteal -p no:cacheprovider -v -rA --durations=0 \
	  --junitxml=$(BUILD)/test_report.xml --ignore=dv/tests/gate dv/tests
	@if [ -f $(BUILD)/times.txt ]; then echo "build times:"; sort -k6 -g -r $(BUILD)/times.txt; fi
	$(ELAPSED)

# Further seeds of the random stress bench, per variant, outside CI. The
# seeds of make test stay the fixed list in dv/tests/top/test_top_stress.py.
SOAK_SEEDS ?= 100
soak:
	$(START)
	MDO_STRESS_SOAK=$(SOAK_SEEDS) MDO_BUILD_JOBS=$(JOBS) \
	  $(PYTHON) -m pytest -n $(JOBS) --dist worksteal -p no:cacheprovider -v -rA --durations=0 \
	  --junitxml=$(BUILD)/soak_report.xml dv/tests/top/test_top_stress.py
	$(ELAPSED)

# Line and branch coverage of the shipped RTL per variant, merged from the data
# that make test left. Exclusions are in dv/coverage/exclusions.txt.
coverage:
	$(START)
	$(PYTHON) dv/coverage/report.py --build $(BUILD)
	$(ELAPSED)

elab:
	$(START)
	@$(MAKE) --no-print-directory -j2 $(addprefix elab-,$(LETTERS))
	$(ELAPSED)

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys read_slang, variant $*"
	@MDO_VARIANT=$(VARIANT_$*) MDO_FILELIST=rtl/coe_$*.f MDO_REPORT=$(BUILD)/elab/check_$*.txt \
	  yosys -q -c syn/elab.tcl > $(BUILD)/elab/yosys_$*.txt 2>&1 \
	  || { tail -40 $(BUILD)/elab/yosys_$*.txt; exit 1; }
	@tail -1 $(BUILD)/elab/yosys_$*.txt

# Deliberate one-line test bugs applied to copies of the RTL; the table is
# dv/mutants/mutants.csv. The runner starts the rows whose tests took longest
# in the last make test (build/test_report.xml) first.
MUTANT_UNITS ?= abort,csr,dispatch,hash_index,hostq,loader,matcher,mover,recv,reduce,resolver,send,xport
# When make test runs first in the same call, every unit bench has just passed
# on the unchanged RTL, so the runner skips its baseline runs and uses its
# default wall-clock limit.
MUTANT_FLAGS := $(if $(filter test,$(MAKECMDGOALS)),--no-baseline --timeout 3600)
mutants:
	$(START)
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --units $(MUTANT_UNITS) $(MUTANT_FLAGS)
	$(ELAPSED)

# Synthesis, global placement and setup slack at the slow corner with wires
# estimated from the placement: the whole engine in both variants, or one
# block with make synth BLOCK=mdo_reduce VARIANT=1
BLOCK ?=
VARIANT ?= 0
synth:
	@if [ -n "$(BLOCK)" ]; then \
	  bash syn/run.sh $(BLOCK) $(VARIANT); \
	else \
	  bash syn/run.sh $(TOP) $(VARIANT_a) && bash syn/run.sh $(TOP) $(VARIANT_h); \
	fi

# Gate-level runs on the netlist that make synth wrote (MDO_SYNTH_DIR, default
# build/synth), with the platform's cell and macro models: the top-level
# receive test in Verilator, and a reset from unknown state in Icarus, for both
# variants, or for one block with its unit bench, as in
# make gate-test BLOCK=mdo_abort VARIANT=0
GATE_BLOCK = $(if $(BLOCK),$(BLOCK),$(TOP))
GATE_VARIANTS = $(if $(BLOCK),$(VARIANT),$(VARIANT_a) $(VARIANT_h))
GATE_PYTEST = MDO_GATE_BLOCK=$(GATE_BLOCK) MDO_GATE_VARIANTS="$(GATE_VARIANTS)" MDO_BUILD_JOBS=$(JOBS) \
  $(PYTHON) -m pytest -p no:cacheprovider -v -rA dv/tests/gate/test_gate.py

gate-test:
	$(START)
	$(GATE_PYTEST) -k test_gate_bench
	$(ELAPSED)

gate-reset:
	$(START)
	$(GATE_PYTEST) -k test_gate_reset
	$(ELAPSED)

# Place and route of one block with the OpenROAD flow, through the final
# report, then the check of its reports (syn/pnr_report.py). Without BLOCK,
# every block of PNR_BLOCKS is laid out in turn.
FLOW_HOME ?= /opt/orfs/flow
MDO_PNR_DIR ?= $(BUILD)/pnr
NUM_CORES ?= 4
PNR_BLOCKS := mdo_abort
pnr:
	@set -e; work=$(abspath $(MDO_PNR_DIR)); mkdir -p $$work; \
	for block in $(if $(BLOCK),$(BLOCK),$(PNR_BLOCKS)); do \
	  name=$${block}_v$(VARIANT); \
	  echo "pnr: laying out $$block, variant $(VARIANT), $(NUM_CORES) cores, log in $$work/$${name}_flow.log"; \
	  start=$$(date +%s); \
	  if ! /usr/bin/time -v -o $$work/$${name}_time.txt \
	    $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$$work \
	    BLOCK=$$block VARIANT=$(VARIANT) NUM_CORES=$(NUM_CORES) $$work/logs/asap7/$$name/base/6_report.log \
	    > $$work/$${name}_flow.log 2>&1; then \
	    tail -30 $$work/$${name}_flow.log; \
	    echo "pnr: flow failed for $$block"; \
	    exit 1; \
	  fi; \
	  memory=$$(sed -n 's/.*Maximum resident set size (kbytes): //p' $$work/$${name}_time.txt); \
	  echo "pnr: flow took $$(( $$(date +%s) - start )) s, peak memory $$(( memory / 1024 )) MB"; \
	  $(PYTHON) syn/pnr_report.py $$work $$block $(VARIANT); \
	done

# SymbiYosys proofs at reduced sizes, dv/formal/*.sby
formal:
	$(START)
	$(PYTHON) dv/formal/run.py
	$(ELAPSED)

model:
	bash dv/protocol/run.sh $(BUILD)/protocol

regs:
	$(PYTHON) sw/gen_regs.py

clean:
	rm -rf $(BUILD)
