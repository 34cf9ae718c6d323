#!/usr/bin/env bash
# Synthesis and slow-corner timing
# usage: syn/run.sh BLOCK [VARIANT [FLOW_VARIABLE=value ...]]
set -euo pipefail

block=${1:?usage: syn/run.sh BLOCK [VARIANT [FLOW_VARIABLE=value ...]]}
variant=${2:-0}
shift $(($# < 2 ? $# : 2))
root=$(cd "$(dirname "$0")/.." && pwd)
flow=${FLOW_HOME:-/opt/orfs/flow}
work=${MDO_SYNTH_DIR:-$root/build/synth}
cores=${NUM_CORES:-4}
name=${block}_v${variant}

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
lefs="$(flow_make print-TECH_LEF | sed -n 's/^TECH_LEF: //p') $(flow_make print-SC_LEF | sed -n 's/^SC_LEF: //p')"
lefs="$lefs $(flow_make print-ADDITIONAL_LEFS | sed -n 's/^ADDITIONAL_LEFS: //p')"

mkdir -p "$work"

# synthesize from scratch to the flow's netlist, unless MDO_RETIME=1 asks
# only to time the netlist of the last run again
if [ "${MDO_RETIME:-0}" = 1 ]; then
  echo "syn: timing the existing netlist of $block, variant $variant"
  [ -f "$results/1_2_yosys.v" ] || { echo "syn: no netlist in $results"; exit 1; }
else
  echo "syn: synthesizing $block, variant $variant, $cores cores"
  flow_make clean_synth > /dev/null
  start=$(date +%s)
  if ! /usr/bin/time -v -o "$work/${name}_time.txt" \
    make --no-print-directory -C "$flow" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
    BLOCK="$block" VARIANT="$variant" NUM_CORES="$cores" ${overrides[@]+"${overrides[@]}"} \
    "$results/1_2_yosys.v" > "$work/${name}_flow.log" 2>&1; then
    tail -30 "$work/${name}_flow.log"
    echo "syn: synthesis of $block failed, logs in $logs"
    exit 1
  fi
  memory=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$work/${name}_time.txt")
  echo "syn: synthesis took $(($(date +%s) - start)) s, peak memory $((memory / 1024)) MB"
fi

# report cells, area and macros
netlist=$results/1_2_yosys.v
cells=$(sed -n 's/^ *\([0-9][0-9]*\) *[0-9.E+-]* *cells$/\1/p' "$reports/synth_stat.txt" | tail -1)
area=$(sed -n 's/^ *Chip area for .*: *\([0-9.]*\)$/\1/p' "$reports/synth_stat.txt" | tail -1)
macros=$(grep -cE '^ *(fakeram7|fakeregfile)_[0-9x]+ ' "$netlist" || true)
echo "syn: $block variant $variant: $cells cells, $area um2, $macros RAM macros"
grep -oE '^ *(fakeram7|fakeregfile)_[0-9x]+ ' "$netlist" | sort | uniq -c | sed 's/^/syn:   /' || true

# Buffer and time the netlist in OpenROAD with the slow-corner libraries.
# Nothing is placed yet, so wires take the wire load model and the slack is
# optimistic.
echo "syn: timing $block at the slow corner"
MDO_BLOCK=$block MDO_NETLIST=$netlist MDO_LIBS=$libs MDO_LEFS=$lefs MDO_SDC=$root/syn/constraints.sdc \
  MDO_MAX_FANOUT=${MDO_MAX_FANOUT:-16} \
  openroad -no_splash -exit "$root/syn/sta.tcl" | tee "$work/${name}_sta.txt"

# The whole engine passes only with a report that says so.
if [ "$block" = mdo_coe_top ] && ! grep -qs '^sta: in2out check passed' "$work/${name}_sta.txt"; then
  echo "syn: no passing in-to-out check in $work/${name}_sta.txt"
  exit 1
fi
