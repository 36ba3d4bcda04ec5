#!/usr/bin/env bash
# Check reference model frames against the integer cross-check
set -u
cd "$(dirname "$0")/../.."

log=${1:?usage: model_int_check.sh LOG}

# each "float_case SCENE FRAME" line of the log names one frame
cases=0
failed=0
while read -r _ scene frame; do
  cases=$((cases + 1))
  echo "checking $frame against the integer rendering of $scene"
  if ! python3 dv/unit/model/int_check.py "$scene" "$frame"; then
    failed=$((failed + 1))
  fi
done < <(grep '^float_case ' "$log")

if [ "$cases" -eq 0 ]; then
  echo "FAIL: no float_case line in $log"
  exit 1
fi
echo "$cases frames checked, $failed differ"
[ "$failed" -eq 0 ]
