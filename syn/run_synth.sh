#!/usr/bin/env bash
# ASAP7 synthesis and timing
set -euo pipefail
cd "$(dirname "$0")/.."
root=$(pwd)

if [[ -z "${FLOW_HOME:-}" || ! -f "$FLOW_HOME/Makefile" ]]; then
  echo "synth: FLOW_HOME does not point at the OpenROAD flow scripts" >&2
  exit 1
fi
for tool in yosys openroad sta python3; do
  command -v "$tool" > /dev/null || { echo "synth: $tool not found" >&2; exit 1; }
done

work=${SYNTH_WORK:-$root/build/syn}
jobs=${SYNTH_JOBS:-3}
config=$root/syn/asap7/config.mk
flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$work" SLR_ROOT="$root")

# units are the rtl folders other than packages, primitives and the top
units=()
for list in $(sed -n 's|^-F \([a-z_]*\)/.*|\1|p' rtl/slr.f); do
  case $list in pkg | prim | top) ;; *) units+=("slr_$list") ;; esac
done

netlist() { echo "$work/results/asap7/$1/base/1_2_yosys.v"; }
stat() { echo "$work/reports/asap7/$1/base/synth_stat.txt"; }

# One unit through the flow's synthesis step. The top-level glue is
# synthesized with every unit as a black box.
synth_unit() {
  local unit=$1 blackboxes="" start
  [[ $unit == slr_top ]] && blackboxes="${units[*]}"
  start=$(date +%s)

  # A second caller of --unit on the same work area waits for the first.
  if ! mkdir "$work/$unit.lock" 2> /dev/null; then
    echo "synth: $unit taken by another run, waiting"
    while [[ ! -e $work/$unit.seconds && ! -e $work/$unit.failed ]]; do
      sleep 10
    done
    [[ -e $work/$unit.seconds ]]
    return
  fi

  echo "synth: $unit started"
  if ! "${flow[@]}" SLR_UNIT="$unit" SLR_BLACKBOXES="$blackboxes" "$(netlist "$unit")" \
      > "$work/$unit.log" 2>&1; then
    tail -n 20 "$work/$unit.log"
    echo "synth: $unit FAILED after $(($(date +%s) - start)) s (log in $work/$unit.log)"
    touch "$work/$unit.failed"
    return 1
  fi
  echo "$(($(date +%s) - start))" > "$work/$unit.seconds"
  echo "synth: $unit done in $(cat "$work/$unit.seconds") s"
}

# one unit, when called back by the parallel loop below
if [[ ${1:-} == --unit ]]; then
  synth_unit "$2"
  exit
fi

start=$(date +%s)
if [[ ${1:-} != --sta-only ]]; then
  rm -rf "$work"
  mkdir -p "$work"

  # start the largest units first
  order=(slr_pdiv slr_filt slr_xform slr_tcache)
  for unit in "${units[@]}" slr_top; do
    [[ " ${order[*]} " == *" $unit "* ]] || order+=("$unit")
  done

  echo "synth: ${#order[@]} runs, $jobs at a time (logs in $work)"
  if ! printf '%s\n' "${order[@]}" | SYNTH_WORK=$work xargs -P "$jobs" -I{} bash syn/run_synth.sh --unit {}; then
    echo "synth: FAILED in synthesis" >&2
    exit 1
  fi
fi

# link the unit netlists under the glue
linked=$work/slr_top_linked.v
for unit in slr_top "${units[@]}"; do
  [[ -s $(netlist "$unit") ]] || { echo "synth: FAILED, no netlist for $unit" >&2; exit 1; }
  cat "$(netlist "$unit")"
done > "$linked"

# pick up the slow-corner Liberty the flow used
libs=$("${flow[@]}" SLR_UNIT=slr_top print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
if [[ -z "$libs" ]]; then
  echo "synth: FAILED, no Liberty files from the flow" >&2
  exit 1
fi

echo "synth: OpenSTA on the linked netlist at the slow corner (log in $work/sta.log)"
sta_start=$(date +%s)
if ! SLR_LIBS="$libs" SLR_NETLIST="$linked" SLR_SDC="$root/syn/asap7/constraint.sdc" \
    SLR_UNITS="${units[*]}" SLR_PATHS="$work/paths.rpt" \
    sta -no_init -exit syn/sta.tcl > "$work/sta.log" 2>&1; then
  tail -n 40 "$work/sta.log"
  echo "synth: FAILED in timing" >&2
  exit 1
fi
echo "synth: timing done in $(($(date +%s) - sta_start)) s"

stats=()
for unit in slr_top "${units[@]}"; do
  stats+=("$unit=$(stat "$unit")=$(netlist "$unit")=$(cat "$work/$unit.seconds" 2> /dev/null || echo -)")
done
python3 syn/report.py --units "${stats[@]}" --sta "$work/sta.log" --paths "$work/paths.rpt" \
  --top rtl/top/slr_top.sv --macros "fakeregfile_ fakeram"
echo "synth: run time $(($(date +%s) - start)) s"
