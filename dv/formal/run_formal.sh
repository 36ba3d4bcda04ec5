#!/usr/bin/env bash
# SymbiYosys proofs of dv/formal
set -u
cd "$(dirname "$0")/../.."

jobs_list=${FORMAL_JOBS:-"ctxq sched axi_rd mshr"}
out=build/formal
mkdir -p "$out"

# check the tools before any proof
for tool in sby yosys yosys-smtbmc bitwuzla; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: $tool not found"
    exit 1
  fi
done

# run one proof and record its status and time
run_one() {
  local name=$1
  local start=$SECONDS
  sby -f -d "$out/$name" "dv/formal/$name.sby" > "$out/$name.log" 2>&1
  local rc=$?
  local status
  status=$(cat "$out/$name/status" 2>/dev/null || echo "NONE")
  status=${status%% *}
  if [ "$rc" -eq 0 ] && [ "$status" = "PASS" ]; then
    echo "formal: $name PASS in $((SECONDS - start)) s"
  else
    echo "formal: $name FAILED ($status, rc $rc) in $((SECONDS - start)) s, see $out/$name.log"
    grep -E 'failed assertion|counterexample|ERROR' "$out/$name.log" | head -5
  fi
}

# start every proof, then collect the results
for name in $jobs_list; do
  echo "formal: $name started"
  run_one "$name" > "$out/$name.result" &
done
wait

failed=0
for name in $jobs_list; do
  cat "$out/$name.result"
  if ! grep -q "PASS in" "$out/$name.result"; then
    failed=1
  fi
done
if [ "$failed" -ne 0 ]; then
  echo "formal: FAILED"
  exit 1
fi
echo "formal: all proofs passed"
