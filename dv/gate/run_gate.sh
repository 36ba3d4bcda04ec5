#!/usr/bin/env bash
# Gate-level checks of the ASAP7 netlists
set -u
cd "$(dirname "$0")/../.."
root=$(pwd)

out=$root/build/gate
list=dv/gate/gate.list
select=${GATE_CHECKS:-}
limit=${GATE_TIMEOUT:-7200}
mkdir -p "$out/netlists"

# Netlists are taken from the first work area that holds them. GATE_SYNTH_WORK
# can name other work areas of syn/run_synth.sh ahead of build/syn.
areas=(${GATE_SYNTH_WORK:-} "$root/build/syn")

if [[ -z "${FLOW_HOME:-}" || ! -d "$FLOW_HOME/platforms/asap7/verilog/stdcell" ]]; then
  echo "gate: FAILED, FLOW_HOME does not hold the ASAP7 cell models"
  exit 1
fi
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=("$cells"/*RVT*.v "$cells/empty.v" "$root/dv/gate/slr_gate_macros.v")
for tool in verilator iverilog vvp python3; do
  command -v "$tool" > /dev/null || { echo "gate: FAILED, $tool not found"; exit 1; }
done

vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
  --x-assign unique --x-initial unique -O2 -j 2)

results=$(mktemp "$out/results.XXXXXX")
: > "$results"
report() { echo "$*" | tee -a "$results"; }

# copy one module's buffered netlist into the build folder
fetch_netlist() {
  local module=$1 area
  for area in "${areas[@]}"; do
    local source=$area/results/asap7/$module/base/1_3_repaired.v
    if [[ -s $source ]]; then
      cp "$source" "$out/netlists/$module.v"
      echo "$source" > "$out/netlists/$module.from"
      return 0
    fi
  done
  rm -f "$out/netlists/$module.v" "$out/netlists/$module.from"
  return 1
}

# build the unit testbench with the recorder bound to the module, then run it
record() {
  local test=$1 module=$2 flist=$3 top=$4
  shift 4
  local dir=$out/$test.$module

  # GATE_REPLAY_ONLY reuses the traces of an earlier passing run
  if [[ -n ${GATE_REPLAY_ONLY:-} ]]; then
    if grep -q "TEST PASSED" "$dir/rtl.log" 2> /dev/null && ls "$dir"/trace.*.txt > /dev/null 2>&1; then
      echo "gate: $test reusing the traces in $dir"
      return 0
    fi
    echo "gate: $test has no traces of an earlier run"
    return 1
  fi

  rm -rf "$dir"
  mkdir -p "$dir"
  python3 dv/gate/gate_harness.py record --netlist "$out/netlists/$module.v" --module "$module" \
    --out "$dir/recorder.sv" || return 1
  echo "gate: $test building $top with the $module recorder"
  if ! verilator "${vflags[@]}" --Mdir "$dir/obj" --top-module "$top" -F "$flist" "$dir/recorder.sv" -o sim \
      > "$dir/build.log" 2>&1; then
    tail -n 20 "$dir/build.log"
    echo "gate: $test build failed (log in $dir/build.log)"
    return 1
  fi
  echo "gate: $test running the RTL testbench"
  timeout "$limit" "$dir/obj/sim" +verilator+rand+reset+2 +verilator+seed+7 +gate_trace="$dir/trace" "$@" \
    > "$dir/rtl.log" 2>&1
  if ! grep -q "TEST PASSED" "$dir/rtl.log" || grep -q "TEST FAILED" "$dir/rtl.log"; then
    tail -n 20 "$dir/rtl.log"
    echo "gate: $test RTL testbench did not pass (log in $dir/rtl.log)"
    return 1
  fi
}

# replay traces on the netlist in Icarus
replay() {
  local test=$1 module=$2 count=$3 loose=$4
  local dir=$out/$test.$module
  python3 dv/gate/gate_harness.py replay --netlist "$out/netlists/$module.v" --module "$module" \
    --loose "$loose" --out "$dir/replay.v" || return 1
  if ! iverilog -g2012 -s slr_gate_replay -o "$dir/replay.vvp" "$dir/replay.v" "${models[@]}" \
      "$out/netlists/$module.v" > "$dir/iverilog.log" 2>&1; then
    grep -v "sorry: ifnone" "$dir/iverilog.log" | tail -n 20
    echo "gate: $test Icarus build failed (log in $dir/iverilog.log)"
    return 1
  fi

  # pick the first instance, or the first and the last
  local traces=() trace
  mapfile -t traces < <(ls "$dir"/trace.*.txt 2> /dev/null | sort -V)
  if [[ ${#traces[@]} -eq 0 ]]; then
    echo "gate: $test wrote no trace of $module"
    return 1
  fi
  local picked=("${traces[0]}")
  if [[ $count -ge 2 && ${#traces[@]} -ge 2 ]]; then
    picked+=("${traces[-1]}")
  fi

  # GATE_MAX_CYCLES cuts each trace to its first cycles
  if [[ -n ${GATE_MAX_CYCLES:-} ]]; then
    local cut=()
    for trace in "${picked[@]}"; do
      head -n "$GATE_MAX_CYCLES" "$trace" > "${trace%.txt}.cut"
      cut+=("${trace%.txt}.cut")
    done
    picked=("${cut[@]}")
  fi

  # The bench must catch one flipped output bit, or its passes mean nothing.
  local probe=$dir/probe.txt field
  python3 dv/gate/gate_harness.py probe --netlist "$out/netlists/$module.v" --module "$module" \
    --loose "$loose" --out "$dir/probe.field" || return 1
  field=$(cat "$dir/probe.field")
  head -n 600 "${picked[0]}" | awk -v n="$field" 'NR == 500 { split($0, f, " "); d = substr(f[n], length(f[n]), 1);
      v = index("0123456789abcdef", d) - 1; f[n] = substr(f[n], 1, length(f[n]) - 1) substr("1032547698badcfe", v + 1, 1);
      line = f[1]; for (i = 2; i <= NF; i++) line = line " " f[i]; $0 = line } { print }' > "$probe"
  vvp -n "$dir/replay.vvp" +trace="$probe" > "$dir/probe.log" 2>&1
  if ! grep -q "GATE FAILED" "$dir/probe.log"; then
    echo "gate: $test bench missed a flipped output bit (log in $dir/probe.log)"
    return 1
  fi

  # A module with a reset must also fail the reset check when its reset is held off.
  if grep -q "task check_reset" "$dir/replay.v"; then
    head -n 600 "${picked[0]}" > "$dir/probe_reset.txt"
    vvp -n "$dir/replay.vvp" +trace="$dir/probe_reset.txt" +skip_reset > "$dir/probe_reset.log" 2>&1
    if ! grep -q "RESET X" "$dir/probe_reset.log"; then
      echo "gate: $test reset check passed a netlist that was never reset (log in $dir/probe_reset.log)"
      return 1
    fi
    echo "gate: $test reset check fails without a reset, as it must"
  fi

  local status=0 index=0
  for trace in "${picked[@]}"; do
    local log=$dir/replay.$index.log
    local instance
    instance=$(basename "${trace%.*}")
    echo "gate: $test replaying ${instance#trace.} ($(wc -l < "$trace") cycles)"
    local start
    start=$(date +%s)
    timeout "$limit" vvp -n "$dir/replay.vvp" +trace="$trace" > "$log" 2>&1
    if [[ $? -eq 124 ]]; then
      echo "gate: $test time-out after $limit s, $(grep "cycles, .* mismatches" "$log" | tail -n 1 | sed 's/^gate: //')" \
        "replayed before it (log in $log)"
      status=1
    elif ! grep -q "GATE PASSED" "$log"; then
      grep "^gate:" "$log" | tail -n 25
      status=1
    fi
    grep "^gate: $module\|bit-cycles\|known from\|leaving reset" "$log" | sed "s/^gate:/gate: $test/"
    echo "gate: $test replay took $(($(date +%s) - start)) s"
    index=$((index + 1))
  done
  return $status
}

# GATE_TOP runs one top-level test with the netlists of GATE_TOP_UNITS in
# place of their RTL, in Verilator, and skips the unit checks. Verilator has
# no unknown values and reads no UDPs, so each netlist is first rebuilt from
# the cell functions of the Liberty files and flattened in Yosys.
if [[ -n ${GATE_TOP:-} ]]; then
  test=$GATE_TOP
  dir=$out/top.$test
  libs=$FLOW_HOME/platforms/asap7/lib/NLDM
  rm -rf "$dir"
  mkdir -p "$dir"
  read -r _ flist top plusargs <<< "$(awk -v t="$test" '$1 == t' dv/tests.list)"
  if [[ -z ${top:-} ]]; then
    echo "gate: FAILED, $test is not in dv/tests.list"
    exit 1
  fi

  # rebuild each netlist from cell functions
  flat=()
  for module in ${GATE_TOP_UNITS:-slr_fault slr_ctxq slr_tcache_mshr slr_sharp slr_out}; do
    if ! fetch_netlist "$module"; then
      echo "gate: FAILED, no netlist of $module"
      exit 1
    fi
    {
      for lib in "$libs"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_TT_nldm_2*.lib*; do
        echo "read_liberty -ignore_miss_func $lib"
      done
      echo "read_verilog $out/netlists/$module.v"
      echo "hierarchy -top $module"
      echo "flatten"
      echo "opt_clean"
      echo "write_verilog -noattr $dir/$module.v"
    } > "$dir/$module.ys"
    if ! yosys -q -l "$dir/$module.yosys.log" "$dir/$module.ys" > /dev/null 2>&1; then
      tail -n 20 "$dir/$module.yosys.log"
      echo "gate: FAILED, Yosys could not rebuild $module"
      exit 1
    fi
    if grep -q "_ASAP7_75t_R " "$dir/$module.v"; then
      echo "gate: FAILED, $module keeps cells without a function"
      exit 1
    fi
    echo "gate: $module from $(cat "$out/netlists/$module.from"), $(grep -c "_ASAP7_75t_R " "$out/netlists/$module.v") cells"
    flat+=("$dir/$module.v")
  done

  # build the top testbench with the netlists in place of their RTL
  python3 dv/gate/gate_harness.py filelist --module "$flist" --netlist "$(IFS=,; echo "${flat[*]}")" \
    --out "$dir/top.f" || exit 1
  echo "$root/dv/gate/slr_gate_macros.v" >> "$dir/top.f"
  echo "gate: $test building $top"
  start=$(date +%s)
  if ! verilator "${vflags[@]}" +define+SLR_GATE_TOP --Mdir "$dir/obj" --top-module "$top" -F "$dir/top.f" -o sim \
      > "$dir/build.log" 2>&1; then
    tail -n 20 "$dir/build.log"
    echo "gate: FAILED, $test build (log in $dir/build.log)"
    exit 1
  fi
  echo "gate: $test built in $(($(date +%s) - start)) s"

  # run it as make test does
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout "$limit" "$dir/obj/sim" +verilator+rand+reset+2 +verilator+seed+7 $plusargs > "$dir/sim.log" 2>&1
  code=$?
  echo "gate: $test ran for $(($(date +%s) - start)) s"
  if [[ $code -eq 124 ]]; then
    echo "gate: FAILED, $test time-out after $limit s (log in $dir/sim.log)"
    exit 1
  fi
  if [[ $code -ne 0 ]] || ! grep -q "TEST PASSED" "$dir/sim.log" || grep -q "TEST FAILED" "$dir/sim.log"; then
    tail -n 20 "$dir/sim.log"
    echo "gate: FAILED, $test (log in $dir/sim.log)"
    exit 1
  fi
  echo "gate: PASS $test with ${GATE_TOP_UNITS:-slr_fault slr_ctxq slr_tcache_mshr slr_sharp slr_out} as netlists"
  exit 0
fi

# check the tile models against their own reference first
failed=0
echo "gate: tile models against their reference"
# Each run takes its own folder, because runs of separate checks can overlap.
tiles=$(mktemp -d "$out/tiles.XXXXXX")
if python3 dv/gate/tile_check.py --out "$tiles" --models "${models[@]}"; then
  report "PASS tile models"
else
  report "FAIL tile models (see $tiles)"
  failed=$((failed + 1))
fi

# run every selected check
while read -r test module count loose; do
  if [[ -n $select && " $select " != *" $test "* && " $select " != *" $module "* ]]; then
    continue
  fi
  spec=$(awk -v t="$test" '$1 == t' dv/tests.list)
  if [[ -z $spec ]]; then
    report "FAIL $test $module (not in dv/tests.list)"
    failed=$((failed + 1))
    continue
  fi
  read -r _ flist top plusargs <<< "$spec"
  if ! fetch_netlist "$module"; then
    report "FAIL $test $module (no netlist, synthesis has not produced 1_3_repaired.v)"
    failed=$((failed + 1))
    continue
  fi
  cells_used=$(grep -c "_ASAP7_75t_R " "$out/netlists/$module.v")
  echo "gate: $test on $module, $cells_used cell instances from $(cat "$out/netlists/$module.from")"
  # shellcheck disable=SC2086
  if record "$test" "$module" "$flist" "$top" $plusargs && replay "$test" "$module" "$count" "$loose"; then
    report "PASS $test $module"
  else
    report "FAIL $test $module (see $out/$test.$module)"
    failed=$((failed + 1))
  fi
done < <(grep -v '^\s*#' "$list" | grep -v '^\s*$')

# summary
echo "gate: netlists checked"
sort -k2 "$results"
passed=$(grep -v '^PASS tile models' "$results" | grep -c '^PASS')
echo "gate: $passed passed, $failed failed"
[[ $passed -eq 0 && $failed -eq 0 ]] && echo "gate: FAILED, no netlist check was selected"
[[ $failed -eq 0 && $passed -gt 0 ]]
