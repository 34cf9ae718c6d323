#!/usr/bin/env bash
# Block synthesis and slow-corner timing
# usage: syn/run.sh BLOCK [VARIANT [FLOW_VARIABLE=value ...]]
set -euo pipefail

block=${1:?usage: syn/run.sh BLOCK [VARIANT [FLOW_VARIABLE=value ...]]}
variant=${2:-0}
shift $(($# < 2 ? $# : 2))
root=$(cd "$(dirname "$0")/.." && pwd)
flow=${FLOW_HOME:-/opt/orfs/flow}
work=$root/build/syn
cores=${NUM_CORES:-4}

# abc hangs with a long TMPDIR
export TMPDIR=/tmp

overrides=("$@")

flow_make() {
  make --no-print-directory -C "$flow" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
    BLOCK="$block" VARIANT="$variant" NUM_CORES="$cores" ${overrides[@]+"${overrides[@]}"} "$@"
}

results=$(flow_make print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')
reports=$(flow_make print-REPORTS_DIR | sed -n 's/^REPORTS_DIR: //p')
logs=$(flow_make print-LOG_DIR | sed -n 's/^LOG_DIR: //p')
libs=$(flow_make print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')

mkdir -p "$work"

# Synthesize from scratch up to the flow's netlist (1_2_yosys.v). The flow's
# next step, 1_synth.odb, needs a LEF for the RAM black box, and timing does
# not use it.
echo "syn: synthesizing $block, variant $variant, $cores cores"
flow_make clean_synth > /dev/null
start=$(date +%s)
if ! flow_make "$results/1_2_yosys.v" > "$work/${block}_v${variant}_flow.log" 2>&1; then
  tail -30 "$work/${block}_v${variant}_flow.log"
  echo "syn: synthesis of $block failed, log in $logs"
  exit 1
fi
echo "syn: synthesis took $(($(date +%s) - start)) s"
grep -E "Chip area|cells$|^ +[0-9]+ +[0-9.E+-]* +cells" "$reports/synth_stat.txt" | head -3 || true

# Time the netlist in OpenSTA with the slow-corner libraries. Nothing is
# placed yet, so wires carry no load and the slack is optimistic.
echo "syn: timing $block at the slow corner"
MDO_BLOCK=$block MDO_NETLIST=$results/1_2_yosys.v MDO_LIBS=$libs MDO_SDC=$root/syn/constraints.sdc \
  sta -no_splash -exit "$root/syn/sta.tcl" | tee "$work/${block}_v${variant}_sta.txt"
