#!/usr/bin/env bash
# Compare dumped frames with the floating-point model
set -u
cd "$(dirname "$0")/../.."

log=${1:?usage: model_vs_float.sh LOG}
if ! python3 -c "import numpy, scipy" 2>/dev/null; then
  echo "FAIL: numpy and scipy are needed for the floating-point model"
  exit 1
fi

# each "float_case SCENE FRAME" line of the log names one frame
cases=0
failed=0
while read -r _ scene frame; do
  cases=$((cases + 1))
  echo "comparing $frame with the floating-point model of $scene"
  if ! python3 dv/model/slr_float_model.py "$scene" "$frame"; then
    failed=$((failed + 1))
  fi
done < <(grep '^float_case ' "$log")

if [ "$cases" -eq 0 ]; then
  echo "FAIL: no float_case line in $log"
  exit 1
fi
echo "$cases frames compared, $failed missed a target"
[ "$failed" -eq 0 ]
