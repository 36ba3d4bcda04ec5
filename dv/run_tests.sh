#!/usr/bin/env bash
# Build and run the simulation tests of dv/tests.list
set -u
cd "$(dirname "$0")/.."

list=${TEST_LIST:-dv/tests.list}
known=dv/known_failures.list
times=${TEST_TIMES:-dv/test_times.list}
jobs=${JOBS:-$(nproc)}
select=${TESTS:-}
coverage=${COVERAGE:-}
if [ -n "$coverage" ]; then
  out=${SIM_OUT:-build/cov}
  timeout_default=2400
else
  out=${SIM_OUT:-build/sim}
  timeout_default=2400
fi

# A build takes this many cores, as Verilator's -j sets both its own threads and the C++ make.
build_cores=${BUILD_JOBS:-$((jobs < 2 ? 1 : 2))}
if [ "$build_cores" -gt "$jobs" ]; then build_cores=$jobs; fi

# A compile with counters takes several times the memory of a plain one, so a coverage run
# builds at most this many whole-design testbenches at once.
whole_limit=${WHOLE_BUILDS:-}
if [ -z "$whole_limit" ]; then
  if [ -n "$coverage" ]; then whole_limit=1; else whole_limit=$jobs; fi
fi

# check the known-failure list before anything is built
if ! python3 scripts/known_failures.py check; then
  echo "FAIL the known-failure list, no test run"
  exit 1
fi

mkdir -p "$out" build/sim
run=$(mktemp -d "$out/run.XXXXXX")
mkdir -p "$run/done"

vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
  --x-assign unique --x-initial unique -O2 -j "$build_cores" ${VFLAGS:-})

# Add line, branch and cover-property counters. The C++ of a whole-design coverage build is
# compiled in many smaller groups, because the two groups per build core that Verilator makes
# by default need 1.5 to 2 GB each and were the first to be ended by the out-of-memory killer.
if [ -n "$coverage" ]; then
  vflags+=(--coverage-line --coverage-user --output-groups "${COV_GROUPS:-16}")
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

build_dir() {
  echo "$out/$(basename "$1" .f)_$2"
}

# tell whether a file list holds the whole design, following its nested lists
whole_design() {
  local flist=$1 sub
  if grep -q 'rtl/slr\.f' "$flist"; then return 0; fi
  for sub in $(awk '$1 == "-F" {print $2}' "$flist"); do
    if whole_design "$(dirname "$flist")/$sub"; then return 0; fi
  done
  return 1
}

build_one() {
  local flist=$1 top=$2
  local dir
  dir=$(build_dir "$flist" "$top")
  mkdir -p "$dir"
  rm -f "$dir/sim"

  # Read the exclusions ahead of the sources, because they apply only to files read after them.
  # The cover points go into builds of the whole design only, which hold every package they use.
  local waivers=()
  local covers=()
  if [ -n "$coverage" ]; then
    waivers=(dv/coverage_waivers.vlt)
    if whole_design "$flist"; then
      covers=(-F dv/cov/cov.f)
    fi
  fi

  local start=$SECONDS
  local status cpu
  local TIMEFORMAT='%U %S'
  # A compile ended by a signal (the out-of-memory killer, or a kill from outside) is tried
  # again up to twice. Make keeps the objects that were finished.
  local attempt
  local converted=""
  for attempt in 1 2 3; do
    { time verilator "${vflags[@]}" --Mdir "$dir" --top-module "$top" "${waivers[@]}" -F "$flist" "${covers[@]}" -o sim \
        > "$dir/build.log" 2>&1; } 2> "$dir/build.cpu"
    status=$?
    if ! grep -q "sources in 0 modules" "$dir/build.log"; then converted=1; fi
    if [ "$status" -eq 0 ] || ! grep -q "signal terminated program" "$dir/build.log"; then break; fi
    echo "build of $top from $flist ended by a signal after $((SECONDS - start)) s, attempt $attempt"
  done
  cpu=$(awk '{printf "%.0f", $1 + $2}' "$dir/build.cpu")
  if [ "$status" -eq 0 ] && [ -z "$converted" ]; then
    echo "built $top from $flist in $((SECONDS - start)) s, Verilator output reused"
  elif [ "$status" -eq 0 ]; then
    echo "built $top from $flist in $((SECONDS - start)) s, $cpu s of cpu"
  else
    echo "BUILD FAILED $top from $flist after $((SECONDS - start)) s (see $dir/build.log)"
    tail -20 "$dir/build.log"
  fi
  echo "build:$(basename "$dir") $((SECONDS - start))" > "$run/done/build.$(basename "$dir")"
}

run_one() {
  local name=$1 flist=$2 top=$3
  shift 3
  local bin
  bin="$(build_dir "$flist" "$top")/sim"
  local log="$out/$name.log"
  local verdict

  # keep each test's counters apart, so a stale file never counts
  local covfile=()
  if [ -n "$coverage" ]; then
    rm -f "$out/data/$name.dat"
    covfile=(+verilator+coverage+file+"$out/data/$name.dat")
  fi

  local start=$SECONDS
  rm -f "$out/$name.verdict"
  if [ ! -x "$bin" ]; then
    verdict="FAIL $name (no build)"
  else
    timeout "${TEST_TIMEOUT:-$timeout_default}" "$bin" +verilator+rand+reset+2 +verilator+seed+${SEED:-7} \
      "${covfile[@]}" "$@" > "$log" 2>&1
    local status=$?

    # Run the post check after a pass or a miss. It adds its own MISS lines to the log, and
    # any other failure of it is a failure of the test.
    local post=""
    if [ "$status" -eq 0 ] && [ -f "dv/post/$name.sh" ] && grep -q "TEST PASSED\|TEST MISSED" "$log" \
        && ! grep -q "TEST FAILED" "$log"; then
      bash "dv/post/$name.sh" "$log" >> "$log" 2>&1
      post=$?
    fi

    verdict=$(python3 scripts/known_failures.py classify --name "$name" --log "$log" \
      --status "$status" --post "$post")
    if [ -z "$verdict" ]; then verdict="FAIL $name (no verdict from the classifier, see $log)"; fi
  fi
  echo "$verdict" > "$out/$name.verdict"
  echo "$verdict" >> "$run/results.txt"
  echo "$name $((SECONDS - start))" > "$run/done/test.$name"
  echo "$verdict in $((SECONDS - start)) s"
}

# Read the earlier run times. A build or test without one gets a default that starts it early.
declare -A build_of test_line test_est build_est build_prio build_state build_flist build_top build_whole known_times
if [ -f "$times" ]; then
  while read -r key seconds; do
    known_times[$key]=$seconds
  done < <(grep -v '^#' "$times")
fi
# Give every test and build a priority, the longest path of work behind it, so the builds of
# the longest tests start first and every test starts as soon as its build is done.
declare -a builds=() tests=()
while read -r name flist top rest; do
  base=${flist##*/}
  key=${base%.f}_$top
  build_of[$name]=$key
  test_line[$name]="$name $flist $top $rest"
  # builds of the whole design take several minutes, and so do most of their tests
  if [ -z "${build_state[$key]:-}" ]; then
    if whole_design "$flist"; then
      build_whole[$key]=1
      build_est[$key]=${known_times[build:$key]:-400}
    else
      build_whole[$key]=""
      build_est[$key]=${known_times[build:$key]:-60}
    fi
  fi
  if [ -n "${build_whole[$key]}" ]; then
    test_est[$name]=${known_times[$name]:-600}
  else
    test_est[$name]=${known_times[$name]:-300}
  fi
  tests+=("$name")
  if [ -z "${build_state[$key]:-}" ]; then
    build_state[$key]=waiting
    build_prio[$key]=0
    builds+=("$key")
    build_flist[$key]=$flist
    build_top[$key]=$top
  fi
  path=$((build_est[$key] + test_est[$name]))
  if [ "$path" -gt "${build_prio[$key]}" ]; then build_prio[$key]=$path; fi
done < "$run/sel.list"
mapfile -t builds < <(for b in "${builds[@]}"; do echo "${build_prio[$b]} $b"; done | sort -k1,1nr | awk '{print $2}')
mapfile -t tests < <(for t in "${tests[@]}"; do echo "${test_est[$t]} $t"; done | sort -k1,1nr | awk '{print $2}')
echo "running ${#tests[@]} tests of ${#builds[@]} builds on $jobs cores, $build_cores per build," \
  "at most $whole_limit whole-design builds at once"

declare -A started cores_of
free=$jobs
pending_tests=${#tests[@]}
pending_builds=${#builds[@]}
running=0
builds_running=0
whole_running=0
: > "$run/results.txt"

while [ "$pending_tests" -gt 0 ] || [ "$running" -gt 0 ]; do

  # Start the item of highest priority while it fits. Tests fill the cores that a waiting build
  # cannot use only while another build runs, whose cores will then go to the waiting build.
  while :; do
    best_build=""
    for b in "${builds[@]}"; do
      if [ "${build_state[$b]}" != waiting ]; then continue; fi
      if [ -n "${build_whole[$b]}" ] && [ "$whole_running" -ge "$whole_limit" ]; then continue; fi
      best_build=$b
      break
    done
    best_test=""
    for t in "${tests[@]}"; do
      if [ -z "${started[$t]:-}" ] && [ "${build_state[${build_of[$t]}]}" = done ]; then best_test=$t; break; fi
    done
    if [ -n "$best_build" ] && { [ -z "$best_test" ] || [ "${build_prio[$best_build]}" -ge "${test_est[$best_test]}" ]; } \
        && { [ "$free" -ge "$build_cores" ] || [ "$builds_running" -eq 0 ]; }; then
      if [ "$free" -lt "$build_cores" ]; then break; fi
      echo "building ${build_top[$best_build]} from ${build_flist[$best_build]}"
      build_one "${build_flist[$best_build]}" "${build_top[$best_build]}" &
      cores_of[$!]="$build_cores build $best_build"
      build_state[$best_build]=running
      builds_running=$((builds_running + 1))
      if [ -n "${build_whole[$best_build]}" ]; then whole_running=$((whole_running + 1)); fi
      free=$((free - build_cores))
      pending_builds=$((pending_builds - 1))
    elif [ -n "$best_test" ]; then
      if [ "$free" -lt 1 ]; then break; fi
      # shellcheck disable=SC2086
      run_one ${test_line[$best_test]} &
      cores_of[$!]="1 test $best_test"
      started[$best_test]=1
      free=$((free - 1))
      pending_tests=$((pending_tests - 1))
    else
      break
    fi
    running=$((running + 1))
  done

  if [ "$running" -eq 0 ]; then
    echo "nothing can start, $pending_tests tests left"
    break
  fi

  # wait for one job and give back its cores
  finished=""
  wait -n -p finished
  if [ -z "$finished" ]; then
    echo "lost track of $running jobs"
    break
  fi
  if [ -z "${cores_of[$finished]:-}" ]; then continue; fi
  read -r count kind key <<< "${cores_of[$finished]}"
  unset "cores_of[$finished]"
  free=$((free + count))
  running=$((running - 1))
  if [ "$kind" = build ]; then
    build_state[$key]=done
    builds_running=$((builds_running - 1))
    if [ -n "${build_whole[$key]}" ]; then whole_running=$((whole_running - 1)); fi
  fi

  # A mutant is killed by its first failing test, so the rest need not start. A listed test
  # that misses only its listed targets is no failure. A time-out or a missing build is no
  # kill, so the run goes on after one.
  if [ -n "${STOP_ON_FAIL:-}" ] && [ "$kind" = test ] && grep -q "^FAIL $key " "$run/results.txt" \
      && ! grep -q "^FAIL $key (\(wall-clock time-out\|no build\)" "$run/results.txt"; then
    echo "stopping after the failure of $key"
    for t in "${tests[@]}"; do started[$t]=1; done
    for b in "${builds[@]}"; do
      if [ "${build_state[$b]}" = waiting ]; then build_state[$b]=skipped; fi
    done
    pending_tests=0
  fi
done

# keep this run's times, in the format of dv/test_times.list
cat "$run"/done/build.* "$run"/done/test.* 2>/dev/null | sort -k2,2nr > "$out/test_times.list"
echo "run times in $out/test_times.list"

# report, with the listed misses kept apart
passed=0
failed=0
xfail=0
while read -r status name rest; do
  echo "$status $name $rest"
  case $status in
    PASS) passed=$((passed + 1)) ;;
    KNOWN-FAIL) xfail=$((xfail + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done < <(sort -k2 "$run/results.txt")
missing=$((${#tests[@]} - passed - failed - xfail))
if [ "$missing" -ne 0 ]; then
  echo "FAIL $missing tests gave no result"
  failed=$((failed + missing))
fi
echo "known failures, each with only the misses listed in $known: $xfail"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
