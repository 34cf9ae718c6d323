#!/usr/bin/env bash
# Synthesis, placement and slow-corner timing
# usage: syn/run.sh BLOCK [VARIANT [FLOW_VARIABLE=value ...]]
set -euo pipefail

block=${1:?usage: syn/run.sh BLOCK [VARIANT [FLOW_VARIABLE=value ...]]}
variant=${2:-0}
shift $(($# < 2 ? $# : 2))
root=$(cd "$(dirname "$0")/.." && pwd)
flow=${FLOW_HOME:-/opt/orfs/flow}
work=${MDO_SYNTH_DIR:-$root/build/synth}
mkdir -p "$work"
work=$(cd "$work" && pwd)
cores=${NUM_CORES:-4}
place=${MDO_PLACE:-1}
name=${block}_v${variant}
report=$work/${name}_sta$([ "$place" != 0 ] || echo _unplaced).txt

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
platform=$(flow_make print-PLATFORM_DIR | sed -n 's/^PLATFORM_DIR: //p')

# synthesize from scratch to the flow's netlist, unless MDO_RETIME=1 asks
# only to place and time the netlist of the last run again
if [ "${MDO_RETIME:-0}" = 1 ]; then
  echo "syn: reusing the existing netlist of $block, variant $variant"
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

# Place the netlist with the flow's own steps, from its database through
# floorplan, macro and pin placement, global placement and the resizer's
# repair_design. Each step is rerun by its do- target, so that an existing
# netlist is placed again without make deciding to synthesize it anew.
steps="1_synth 2_1_floorplan 2_2_floorplan_macro 2_3_floorplan_tapcell 2_4_floorplan_pdn
  2_floorplan 2_floorplan.sdc 3_1_place_gp_skip_io 3_2_place_iop 3_3_place_gp 3_4_place_resized"
database=""
if [ "$place" = 1 ]; then
  [ -f "$results/1_2_yosys.sdc" ] || { echo "syn: no constraints $results/1_2_yosys.sdc"; exit 1; }
  rm -f "$results/1_synth.odb" "$results/1_synth.sdc"
  flow_make clean_floorplan clean_place > /dev/null
  echo "syn: placing $block, log in $work/${name}_place.log"
  : > "$work/${name}_place.log"
  start=$(date +%s)
  for step in $steps; do
    if ! flow_make "do-$step" >> "$work/${name}_place.log" 2>&1; then
      tail -30 "$work/${name}_place.log"
      echo "syn: step $step of $block failed, logs in $logs"
      exit 1
    fi
    [ -f "$logs/$step.log" ] || continue
    usage=$(sed -n 's/.*Elapsed time: \([0-9:.]*\)\[h:\]min:sec.*Peak memory: \([0-9]*\)KB.*/\1 \2/p' \
      "$logs/$step.log" | tail -1)
    [ -n "$usage" ] || { echo "syn: no time or memory in $logs/$step.log"; exit 1; }
    echo "$usage" | awk -v step="$step" '{
      n = split($1, part, ":"); seconds = 0
      for (i = 1; i <= n; i++) seconds = seconds * 60 + part[i]
      printf "syn: step %s took %.0f s, peak memory %d MB\n", step, seconds, $2 / 1024 }'
  done
  echo "syn: placement took $(($(date +%s) - start)) s"
  database=$results/3_4_place_resized.odb
  [ -f "$database" ] || { echo "syn: no placed database $database"; exit 1; }
elif [ "$place" = reuse ]; then
  # time the placed database of the last run again
  database=$results/3_4_place_resized.odb
  [ -f "$database" ] || { echo "syn: no placed database $database"; exit 1; }
  echo "syn: reusing the placed database $database"
fi

# time the placed database, or the bare netlist with MDO_PLACE=0
echo "syn: timing $block at the slow corner"
MDO_BLOCK=$block MDO_NETLIST=$netlist MDO_DATABASE=$database MDO_RC=$platform/setRC.tcl \
  MDO_LIBS=$libs MDO_LEFS=$lefs MDO_SDC=$root/syn/constraints.sdc MDO_MAX_FANOUT=${MDO_MAX_FANOUT:-16} \
  /usr/bin/time -v -o "$work/${name}_sta_time.txt" \
  openroad -no_splash -threads "$cores" -exit "$root/syn/sta.tcl" | tee "$report"
memory=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$work/${name}_sta_time.txt")
elapsed=$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$work/${name}_sta_time.txt")
echo "syn: timing took $elapsed, peak memory $((memory / 1024)) MB"

# fail on a report that stopped short
for section in "sta: group reg2reg" "sta: worst slack over all groups" "sta: unit  "; do
  grep -qs "^$section" "$report" || { echo "syn: no '$section' line in $report"; exit 1; }
done

# The whole engine passes only with a report that says so.
if [ "$block" = mdo_coe_top ] && ! grep -qs '^sta: in2out check passed' "$report"; then
  echo "syn: no passing in-to-out check in $report"
  exit 1
fi
