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
config=$root/syn/asap7/config.mk
flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$work" SLR_ROOT="$root")
results=$work/results/asap7/slr_top/base
reports=$work/reports/asap7/slr_top/base

# start from a clean work area
rm -rf "$work"
mkdir -p "$work"

echo "synth: yosys through the flow's synth step (log in $work/synth.log)"
if ! "${flow[@]}" synth > "$work/synth.log" 2>&1; then
  tail -n 40 "$work/synth.log"
  echo "synth: FAILED in synthesis" >&2
  exit 1
fi

# pick up the slow-corner Liberty the flow used
libs=$("${flow[@]}" print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
if [[ -z "$libs" ]]; then
  echo "synth: FAILED, no Liberty files from the flow" >&2
  exit 1
fi

echo "synth: OpenSTA at the slow corner (log in $work/sta.log)"
if ! SLR_LIBS="$libs" SLR_NETLIST="$results/1_2_yosys.v" SLR_SDC="$root/syn/asap7/constraint.sdc" \
    SLR_PATHS="$work/paths.rpt" sta -no_init -exit syn/sta.tcl > "$work/sta.log" 2>&1; then
  tail -n 40 "$work/sta.log"
  echo "synth: FAILED in timing" >&2
  exit 1
fi

echo "synth: summary"
python3 syn/report.py --stat "$reports/synth_stat.txt" --sta "$work/sta.log" --paths "$work/paths.rpt" \
  --macros "fakeregfile_ fakeram"
