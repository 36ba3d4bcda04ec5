#!/usr/bin/env bash
# ASAP7 layout of single units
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

# The whole block is far beyond what one machine routes, so only units that
# fit are laid out. The reorder queue carries four register-file tiles.
units=(${PNR_UNITS:-slr_tcache_queue})
work=$(realpath -m "${PNR_WORK:-$root/build/pnr}")
flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/pnr/config.mk" WORK_HOME="$work"
  SLR_ROOT="$root")
mkdir -p "$work"

# lay out each unit in turn
failed=0
for unit in "${units[@]}"; do
  start=$(date +%s)
  echo "pnr: $unit started (log in $work/$unit.log)"
  if ! /usr/bin/time -f %M -o "$work/$unit.kb" "${flow[@]}" SLR_UNIT="$unit" finish > "$work/$unit.log" 2>&1; then
    tail -n 20 "$work/$unit.log"
    echo "pnr: $unit FAILED in the flow after $(($(date +%s) - start)) s"
    failed=$((failed + 1))
    continue
  fi
  echo "pnr: $unit done in $(($(date +%s) - start)) s, peak $(($(cat "$work/$unit.kb") / 1024)) MB"

  # read the figures back from the flow's reports
  if ! python3 syn/pnr/pnr_report.py --unit "$unit" --logs "$work/logs/asap7/$unit/base" \
      --reports "$work/reports/asap7/$unit/base" --corners "$("${flow[@]}" SLR_UNIT="$unit" print-CORNERS \
      | sed -n 's/^CORNERS: //p')"; then
    failed=$((failed + 1))
  fi
done

echo "pnr: ${#units[@]} units, $failed failed"
[[ $failed -eq 0 ]]
