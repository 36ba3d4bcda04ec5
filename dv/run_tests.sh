#!/usr/bin/env bash
# Build and run the simulation tests of dv/tests.list
set -u
cd "$(dirname "$0")/.."

list=${TEST_LIST:-dv/tests.list}
known=dv/known_failures.list
jobs=${JOBS:-$(nproc)}
select=${TESTS:-}
coverage=${COVERAGE:-}
if [ -n "$coverage" ]; then
  out=${SIM_OUT:-build/cov}
else
  out=${SIM_OUT:-build/sim}
fi
mkdir -p "$out"
run=$(mktemp -d "$out/run.XXXXXX")

vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
  --x-assign unique --x-initial unique -O2 -j 2 ${VFLAGS:-})

# add line, branch and cover-property counters
if [ -n "$coverage" ]; then
  vflags+=(--coverage-line --coverage-user)
  mkdir -p "$out/data"
fi

# collect the selected tests
grep -v '^\s*#' "$list" | grep -v '^\s*$' > "$run/all.list"
if [ -n "$select" ]; then
  : > "$run/sel.list"
  for t in $select; do
    awk -v t="$t" '$1 == t' "$run/all.list" >> "$run/sel.list"
  done
else
  cp "$run/all.list" "$run/sel.list"
fi
if [ ! -s "$run/sel.list" ]; then
  echo "no test selected"
  exit 1
fi

# build each file list and top once
build_one() {
  local flist=$1 top=$2
  local dir="$out/$(basename "$flist" .f)_$top"
  mkdir -p "$dir"
  rm -f "$dir/sim"

  # Read the exclusions ahead of the sources, because they apply only to files read after them.
  # The cover points go into builds of the whole design only, which hold every package they use.
  local waivers=()
  local covers=()
  if [ -n "$coverage" ]; then
    waivers=(dv/coverage_waivers.vlt)
    if grep -q 'rtl/slr\.f' "$flist"; then
      covers=(-F dv/cov/cov.f)
    fi
  fi

  echo "building $top from $flist"
  if verilator "${vflags[@]}" --Mdir "$dir" --top-module "$top" "${waivers[@]}" -F "$flist" "${covers[@]}" -o sim \
      > "$dir/build.log" 2>&1; then
    echo "built $top"
  else
    echo "BUILD FAILED $top (see $dir/build.log)"
    tail -20 "$dir/build.log"
  fi
}
export -f build_one
export out coverage
awk '{print $2, $3}' "$run/sel.list" | sort -u > "$run/builds.list"
while read -r flist top; do
  build_one "$flist" "$top" &
  while [ "$(jobs -r | wc -l)" -ge "$(( (jobs + 1) / 2 ))" ]; do sleep 1; done
done < "$run/builds.list"
wait

# run every test against its build
run_one() {
  local name=$1 flist=$2 top=$3
  shift 3
  local bin="$out/$(basename "$flist" .f)_$top/sim"
  local log="$out/$name.log"

  # keep each test's counters apart, so a stale file never counts
  local covfile=()
  if [ -n "$coverage" ]; then
    rm -f "$out/data/$name.dat"
    covfile=(+verilator+coverage+file+"$out/data/$name.dat")
  fi

  if [ ! -x "$bin" ]; then
    echo "FAIL $name (no build)"
    return
  fi
  timeout "${TEST_TIMEOUT:-1200}" "$bin" +verilator+rand+reset+2 +verilator+seed+${SEED:-7} "${covfile[@]}" "$@" \
    > "$log" 2>&1
  local status=$?
  if [ "$status" -eq 124 ]; then
    echo "FAIL $name (wall-clock time-out, see $log)"
  elif [ "$status" -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log" \
      && { [ ! -f "dv/post/$name.sh" ] || bash "dv/post/$name.sh" "$log" >> "$log" 2>&1; }; then
    echo "PASS $name"
  else
    echo "FAIL $name (see $log)"
  fi
}
export -f run_one
while read -r line; do
  echo "$line"
done < "$run/sel.list" | xargs -P "$jobs" -I{} bash -c 'run_one {}' > "$run/results.txt"

# report, with listed known failures kept apart
passed=0
failed=0
xfail=0
while read -r status name rest; do
  if grep -q "^$name\b" "$known" 2>/dev/null; then
    if [ "$status" = PASS ]; then
      echo "PASS $name (listed as a known failure, now passes)"
      passed=$((passed + 1))
    else
      echo "KNOWN-FAIL $name $rest"
      xfail=$((xfail + 1))
    fi
  else
    echo "$status $name $rest"
    if [ "$status" = PASS ]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
  fi
done < <(sort -k2 "$run/results.txt")
echo "known failures (listed in $known): $xfail"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
