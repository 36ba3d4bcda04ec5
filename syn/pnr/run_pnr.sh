#!/usr/bin/env bash
# ASAP7 layout of every unit
set -u
cd "$(dirname "$0")/../.."
root=$(pwd)

if [[ -z "${FLOW_HOME:-}" || ! -f "$FLOW_HOME/Makefile" ]]; then
  echo "pnr: FAILED, FLOW_HOME does not point at the OpenROAD flow scripts"
  exit 1
fi
for tool in yosys openroad python3; do
  command -v "$tool" > /dev/null || { echo "pnr: FAILED, $tool not found"; exit 1; }
done

list=$root/syn/pnr/layouts.txt
work=$(realpath -m "${PNR_WORK:-$root/build/pnr}")
jobs=${PNR_JOBS:-2}
max_cells=40000
flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/pnr/config.mk" WORK_HOME="$work"
  SLR_ROOT="$root")
mkdir -p "$work"

# read the layout list
declare -A module mode utilization params defines parts
order=()
while read -r name unit kind util rest; do
  [[ -z $name || $name == \#* ]] && continue
  if [[ -z $kind || -z $util ]]; then
    echo "pnr: FAILED, $list has an unparsed line: $name $unit"
    exit 1
  fi
  case $kind in whole | part | glue | reduced) ;; *)
    echo "pnr: FAILED, $list gives $name the unknown kind $kind"
    exit 1
    ;;
  esac
  module[$name]=$unit
  mode[$name]=$kind
  utilization[$name]=$util
  params[$name]=""
  defines[$name]=""
  parts[$name]=""
  for word in $rest; do
    case $word in
      +*) defines[$name]+=" -D ${word#+}" ;;
      -*) parts[$name]+=" ${word#-}" ;;
      *=*) params[$name]+=" ${word%%=*} ${word#*=}" ;;
      *)
        echo "pnr: FAILED, $list has an unparsed word for $name: $word"
        exit 1
        ;;
    esac
  done
  order+=("$name")
done < "$list"

# select layouts by name
selected=(${PNR_UNITS:-${order[@]}})
for name in "${selected[@]}"; do
  if [[ -z ${module[$name]:-} ]]; then
    echo "pnr: FAILED, $name is not in $list"
    exit 1
  fi
done

# Cells of the synthesized netlist, from the first module of the flow's report.
cells_of() {
  sed -n 's/^ *\([0-9][0-9]*\)  *[^ ][^ ]*  *cells$/\1/p' "$work/reports/asap7/$1/base/synth_stat.txt" 2> /dev/null \
    | head -n 1
}

# Synthesize one layout, check its size, lay it out and check its figures.
run_one() {
  local name=$1 start cells corners
  # The parameters go in the environment, with each dollar sign doubled for
  # make, because the flow passes its command-line variables on to its own
  # make runs through the shell, which would expand a width like $bits(...).
  local run=(env PNR_PARAMS="${params[$name]//\$/\$\$}" "${flow[@]}" SLR_UNIT="${module[$name]}"
    PNR_LAYOUT="$name" PNR_UTILIZATION="${utilization[$name]}" PNR_DEFINES="${defines[$name]# }"
    PNR_PARTS="${parts[$name]# }")
  start=$(date +%s)
  echo "pnr: $name started (${mode[$name]}, ${module[$name]}${parts[$name]:+ without${parts[$name]}}${params[$name]:+ with${params[$name]}}${defines[$name]:+,${defines[$name]}}, log in $work/$name.log)"

  # A define that no RTL file reads would leave the unit at full size.
  local define
  for define in ${defines[$name]//-D/}; do
    if ! grep -rqE "\`(ifdef|ifndef|elsif) +$define\b" rtl; then
      echo "pnr: $name FAILED, no RTL file reads the define $define"
      return 1
    fi
  done

  # start from a clean work folder, because the flow does not track its settings
  rm -rf "$work"/{results,logs,reports,objects}/asap7/"$name"

  if ! "${run[@]}" synth > "$work/$name.log" 2>&1; then
    tail -n 20 "$work/$name.log"
    echo "pnr: $name FAILED in synthesis after $(($(date +%s) - start)) s"
    return 1
  fi

  # A part or a reduced size must fit the limit that lets it stand for its unit.
  cells=$(cells_of "$name")
  if [[ -z $cells ]]; then
    echo "pnr: $name FAILED, no cell count in $work/reports/asap7/$name/base/synth_stat.txt"
    return 1
  fi
  echo "pnr: $name synthesized to $cells cells in $(($(date +%s) - start)) s"
  if [[ ${mode[$name]} != whole && $cells -gt $max_cells ]]; then
    echo "pnr: $name FAILED, $cells cells is more than $max_cells for a ${mode[$name]} layout"
    return 1
  fi

  if ! /usr/bin/time -f %M -o "$work/$name.kb" "${run[@]}" finish >> "$work/$name.log" 2>&1; then
    tail -n 20 "$work/$name.log"
    echo "pnr: $name FAILED in the flow after $(($(date +%s) - start)) s"
    return 1
  fi
  echo "pnr: $name done in $(($(date +%s) - start)) s, peak $(($(cat "$work/$name.kb") / 1024)) MB"

  # read the figures back from the flow's reports
  corners=$("${run[@]}" print-CORNERS | sed -n 's/^CORNERS: //p')
  python3 syn/pnr/pnr_report.py --unit "$name" --logs "$work/logs/asap7/$name/base" \
    --reports "$work/reports/asap7/$name/base" --corners "$corners"
}

# run the layouts a few at a time
echo "pnr: ${#selected[@]} layouts, $jobs at a time, work area $work"
failed=0
running=0
for name in "${selected[@]}"; do
  if ((running >= jobs)); then
    wait -n || failed=$((failed + 1))
    running=$((running - 1))
  fi
  run_one "$name" &
  running=$((running + 1))
done
while ((running > 0)); do
  wait -n || failed=$((failed + 1))
  running=$((running - 1))
done

echo "pnr: ${#selected[@]} layouts, $failed failed"
[[ $failed -eq 0 ]]
