#!/usr/bin/env bash
# Model-check the texel cache protocol with rumur
set -u

if ! command -v rumur > /dev/null; then
  echo "rumur not found (install the rumur package)"
  exit 1
fi
if ! command -v cc > /dev/null; then
  echo "cc not found"
  exit 1
fi

cd "$(dirname "$0")/.."
out=build/model
limit=300
mkdir -p "$out"

# generate, compile and run one model
check_model() {
  local name=$1
  local src=model/$name.m
  echo "model $name: generating checker"
  if ! rumur --colour off --deadlock-detection "$2" --output "$out/$name.c" "$src" > "$out/$name.gen.log" 2>&1; then
    echo "model $name: FAILED to generate (see $out/$name.gen.log)"
    return 1
  fi
  echo "model $name: compiling"
  if ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc.log" 2>&1; then
    echo "model $name: FAILED to compile (see $out/$name.cc.log)"
    return 1
  fi
  echo "model $name: checking, limit ${limit}s"
  timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1
  local rc=$?
  if [ "$rc" -eq 124 ]; then
    echo "model $name: FAILED, ran past ${limit}s"
    return 1
  fi
  grep -E "states, .* rules fired" "$out/$name.log" | sed "s/^\s*/model $name: /"
  if [ "$rc" -ne 0 ] || ! grep -q "No error found" "$out/$name.log"; then
    echo "model $name: FAILED (see $out/$name.log)"
    grep -A2 "error trace for" "$out/$name.log"
    return 1
  fi
  echo "model $name: passed"
}

status=0
check_model tcache_msg stuck || status=1
check_model tcache_pipe stuttering || status=1
if [ "$status" -eq 0 ]; then
  echo "all models passed"
else
  echo "MODEL CHECK FAILED"
fi
exit "$status"
