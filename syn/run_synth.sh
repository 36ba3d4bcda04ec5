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

# The flow runs from its own folder, so the work area must be absolute.
work=$(realpath -m "${SYNTH_WORK:-$root/build/syn}")
jobs=${SYNTH_JOBS:-3}
synth_mem_mb=${SYNTH_MEM_MB:-6144}
synth_seconds=${SYNTH_SECONDS:-2700}
config=$root/syn/asap7/config.mk
flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$config" WORK_HOME="$work" SLR_ROOT="$root")

# units are the rtl folders other than packages, primitives and the top
units=()
for list in $(sed -n 's|^-F \([a-z_]*\)/.*|\1|p' rtl/slr.f); do
  case $list in pkg | prim | top) ;; *) units+=("slr_$list") ;; esac
done

# A unit built of identical lanes synthesizes one lane in a run of its
# own and leaves the lanes as black boxes, because flat runs of the 12
# divide or homography lanes and the 48 filters took over an hour each.
# The filter unit also leaves its 36 colour matrix channels and 48 blends
# as black boxes, because with them it ran past 2,700 s.
# The texel cache is split the same way into its sub-blocks, because a
# flat run of it had not finished after 90 minutes.
declare -A lanes=([slr_pdiv]=slr_pdiv_lane [slr_xform]=slr_xform_lane
  [slr_filt]="slr_filt_bilinear slr_filt_matrix slr_filt_blend"
  [slr_tcache]="slr_tcache_tags slr_tcache_tag_bank slr_tcache_mshr slr_tcache_out
    slr_tcache_foot slr_tcache_pass slr_tcache_group slr_tcache_texel")

# The tag stage of the cache is split once more, into its 16 banks, because
# a flat run of it was still in technology mapping after 3 hours. The output
# stage leaves its 48 texel selects, most of its cells, to a run of their own.
declare -A parts=([slr_tcache_tags]=slr_tcache_tag_bank [slr_tcache_out]=slr_tcache_texel)

netlist() { echo "$work/results/asap7/$1/base/1_2_yosys.v"; }
repaired() { echo "$work/results/asap7/$1/base/1_3_repaired.v"; }
stat() { echo "$work/reports/asap7/$1/base/synth_stat.txt"; }
flow_var() { "${flow[@]}" SLR_UNIT=slr_top "print-$1" | sed -n "s/^$1: //p"; }

# OpenSTA reads no parameter values on an instance, so drop those that a
# netlist passes to its black boxes. The netlist is read line by line,
# because one multi-line match over the whole slr_tcache netlist (54 MB, 5
# parameter lists near its end) ran for over half an hour without ending.
drop_parameters() {
  perl -ne '
    if (@held) {
      if (/^\s*\.\w+\([^()]*\),?$/) { push @held, $_; next }
      if (@held > 1 && s/^\s*\) /$cell /) { @held = (); print; next }
      print @held;
      @held = ();
    }
    if (/^(\s*\w+) #\($/) { $cell = $1; @held = ($_); next }
    print;
    END { print @held }' "$1"
}

# Buffer and size one unit netlist in OpenROAD, then time it alone. The
# glue is left as it is, because its units are black boxes there.
repair_unit() {
  local unit=$1 start slack
  start=$(date +%s)

  # the glue only loses its black-box parameters
  if [[ $unit == slr_top ]]; then
    drop_parameters "$(netlist "$unit")" > "$(repaired "$unit")"
    return
  fi

  # Read the lane netlists with their unit, so the unit is buffered flat.
  # A lane can hold black boxes of its own (the banks of slr_tcache_tags).
  local input
  input=$(netlist "$unit")
  if [[ -n ${lanes[$unit]:-}${parts[$unit]:-} ]]; then
    input=$work/$unit.with_lanes.v
    for lane in ${lanes[$unit]:-} ${parts[$unit]:-} "$unit"; do
      drop_parameters "$(netlist "$lane")"
    done > "$input"
  fi

  echo "synth: $unit buffering"
  if ! SLR_LEFS="$(flow_var TECH_LEF) $(flow_var SC_LEF) $(flow_var ADDITIONAL_LEFS)" \
      SLR_LIBS="$(flow_var LIB_FILES)" SLR_DONT_USE="$(flow_var DONT_USE_CELLS)" \
      SLR_UNIT="$unit" SLR_NETLIST="$input" SLR_REPAIRED="$(repaired "$unit")" \
      SLR_SDC="$root/syn/asap7/constraint.sdc" SLR_PATHS="$work/$unit.paths.rpt" \
      /usr/bin/time -f %M -o "$work/$unit.repair.kb" \
      timeout "$synth_seconds" openroad -no_init -exit syn/repair.tcl > "$work/$unit.repair.log" 2>&1 \
      || ! grep -q '^repair: done' "$work/$unit.repair.log"; then
    tail -n 20 "$work/$unit.repair.log"
    echo "synth: $unit FAILED in buffering (log in $work/$unit.repair.log)"
    rm -f "$(repaired "$unit")"
    return 1
  fi
  slack=$(sed -n '/after buffering/,$ s/^worst slack max //p' "$work/$unit.repair.log" | head -n 1)
  echo "synth: $unit buffered in $(($(date +%s) - start)) s, peak $(($(cat "$work/$unit.repair.kb") / 1024)) MB, worst slack alone $slack ps"
}

# One unit through the flow's synthesis step. The top-level glue is
# synthesized with every unit as a black box.
synth_unit() {
  local unit=$1 blackboxes="" start
  [[ $unit == slr_top ]] && blackboxes="${units[*]}"
  blackboxes+=" ${lanes[$unit]:-} ${parts[$unit]:-}"
  start=$(date +%s)
  mkdir -p "$work"

  # A second caller of --unit on the same work area waits for the first.
  if ! mkdir "$work/$unit.lock" 2> /dev/null; then
    echo "synth: $unit taken by another run, waiting"
    while [[ ! -e $work/$unit.seconds && ! -e $work/$unit.failed ]]; do
      sleep 10
    done
    [[ -e $work/$unit.seconds ]]
    return
  fi

  # Each run is held to 6 GB of address space and 45 minutes, so that
  # three runs at once fit the machine; a run past either limit fails
  # and its module is to be split into identical instances.
  echo "synth: $unit started"
  if ! ( ulimit -v $((synth_mem_mb * 1024)); /usr/bin/time -f %M -o "$work/$unit.kb" \
      timeout "$synth_seconds" \
      "${flow[@]}" SLR_UNIT="$unit" SLR_BLACKBOXES="$blackboxes" "$(netlist "$unit")" ) \
      > "$work/$unit.log" 2>&1; then
    tail -n 20 "$work/$unit.log"
    echo "synth: $unit FAILED after $(($(date +%s) - start)) s (log in $work/$unit.log)"
    touch "$work/$unit.failed"
    return 1
  fi
  echo "synth: $unit done in $(($(date +%s) - start)) s, peak $(($(cat "$work/$unit.kb") / 1024)) MB"

  # A unit with lanes or parts is buffered after the runs, once they are
  # done, and a lane with parts only with --repair.
  if [[ -z ${lanes[$unit]:-}${parts[$unit]:-} ]]; then
    repair_unit "$unit" || { touch "$work/$unit.failed"; return 1; }
  fi
  echo "$(($(date +%s) - start))" > "$work/$unit.seconds"
}

# one unit, when called back by the parallel loop below
if [[ ${1:-} == --unit ]]; then
  synth_unit "$2"
  exit
fi

# buffering again on a netlist already synthesized
if [[ ${1:-} == --repair ]]; then
  repair_unit "$2"
  exit
fi

start=$(date +%s)
if [[ ${1:-} != --sta-only ]]; then
  rm -rf "$work"
  mkdir -p "$work"

  # start the largest units first
  order=(slr_filt slr_tcache_pass slr_tcache_out slr_tcache_tag_bank slr_tcache_texel slr_tcache_mshr
    slr_pdiv_lane slr_xform_lane slr_filt_bilinear slr_tcache_tags)
  for unit in "${units[@]}" ${lanes[@]} slr_top; do
    [[ " ${order[*]} " == *" $unit "* ]] || order+=("$unit")
  done

  echo "synth: ${#order[@]} runs, $jobs at a time (logs in $work)"
  if ! printf '%s\n' "${order[@]}" | SYNTH_WORK=$work xargs -P "$jobs" -I{} bash syn/run_synth.sh --unit {}; then
    echo "synth: FAILED in synthesis" >&2
    exit 1
  fi
fi

# buffer any netlist that a run without buffering left behind
for unit in slr_top "${units[@]}"; do
  [[ -s $(netlist "$unit") ]] || { echo "synth: FAILED, no netlist for $unit" >&2; exit 1; }
  [[ -s $(repaired "$unit") ]] || echo "$unit"
done | SYNTH_WORK=$work xargs -r -P "$jobs" -I{} bash syn/run_synth.sh --repair {} \
  || { echo "synth: FAILED in buffering" >&2; exit 1; }

# link the buffered unit netlists under the glue
linked=$work/slr_top_linked.v
for unit in slr_top "${units[@]}"; do
  [[ -s $(repaired "$unit") ]] || { echo "synth: FAILED, no buffered netlist for $unit" >&2; exit 1; }
  cat "$(repaired "$unit")"
done > "$linked"

# pick up the slow-corner Liberty the flow used
libs=$(flow_var LIB_FILES)
if [[ -z "$libs" ]]; then
  echo "synth: FAILED, no Liberty files from the flow" >&2
  exit 1
fi

echo "synth: OpenSTA on the linked netlist at the slow corner (log in $work/sta.log)"
sta_start=$(date +%s)
if ! SLR_LIBS="$libs" SLR_NETLIST="$linked" SLR_SDC="$root/syn/asap7/constraint.sdc" \
    SLR_UNITS="${units[*]}" SLR_PATHS="$work/paths.rpt" \
    /usr/bin/time -f %M -o "$work/sta.kb" sta -no_init -exit syn/sta.tcl > "$work/sta.log" 2>&1; then
  tail -n 40 "$work/sta.log"
  echo "synth: FAILED in timing" >&2
  exit 1
fi
echo "synth: timing done in $(($(date +%s) - sta_start)) s, peak $(($(cat "$work/sta.kb") / 1024)) MB"

stats=()
for unit in slr_top "${units[@]}" ${lanes[@]}; do
  stats+=("$unit=$(stat "$unit")=$(netlist "$unit")=$(cat "$work/$unit.seconds" 2> /dev/null || echo -)=$work/$unit.repair.log")
done
# the report fails the run on any check_setup line, after the figures
status=0
python3 syn/report.py --units "${stats[@]}" --sta "$work/sta.log" --paths "$work/paths.rpt" \
  --macros "fakeregfile_ fakeram" || status=$?
echo "synth: run time $(($(date +%s) - start)) s"
exit $status
