#!/usr/bin/env bash
# Check a target 1 run against its bounds
set -u

log=${1:?usage: top_target1.sh LOG}
failed=0

# underrun beats of each eye over the window, bound 0
for eye in 0 1; do
  line=$(grep -m1 "^target 1 eye $eye: [0-9]* underrun beats over" "$log")
  if [ -z "$line" ]; then
    echo "FAIL: no underrun figure of eye $eye in $log"
    failed=1
    continue
  fi
  beats=$(echo "$line" | awk '{print $5}')
  echo "eye $eye: $beats underrun beats in the window (bound 0)"

  # Report underrun beats as a missed target, so that only a listed entry can excuse them.
  if [ "$beats" -ne 0 ]; then
    echo "MISS underrun: eye $eye: $beats underrun beats in the window (bound 0)"
  fi
  if ! grep -q "^target 1 eye $eye: smallest lead -\?[0-9.]* lines" "$log"; then
    echo "FAIL: no lead figure of eye $eye"
    failed=1
  fi
done

# bandwidth and bytes per pixel are printed
for figure in "read bandwidth [0-9.]* GB/s" "read bytes per output pixel [0-9.]*" \
    "texel bytes before overfetch [0-9.]* per output pixel" "bytes read [0-9.]* per output pixel"; do
  if ! grep -q "^target 1: $figure" "$log"; then
    echo "FAIL: no line with \"$figure\""
    failed=1
  fi
done

# underruns per frame and slice, limiters, fills and latency are printed
for figure in "eye [01]: underrun beats per frame" "eye [01]: underrun beats per slice" \
    "quad rows: lookup stalled on" "quad rows: fills in flight mean [0-9.]*" \
    "quad rows: MSHR occupancy display mean [0-9.]*" \
    "quad rows: effective fill latency.* display mean [0-9.]*, 99th percentile [0-9]*"; do
  if ! grep -q "^target 1 $figure" "$log"; then
    echo "FAIL: no line with \"$figure\""
    failed=1
  fi
done

[ "$failed" -eq 0 ]
