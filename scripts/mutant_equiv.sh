#!/usr/bin/env bash
# Equivalence proof of one surviving mutant
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
id=${1:?usage: mutant_equiv.sh ROW_ID}
work=$root/build/mut_eq/$id

# find the row and its proof
row=$(awk -F'\t' -v id="$id" '!/^#/ && $1 == id' "$root/dv/mutants.tsv")
if [[ -z $row ]]; then
  echo "mutant $id: no such row in dv/mutants.tsv"
  exit 2
fi
file=$(cut -f3 <<<"$row")
line=$(cut -f4 <<<"$row")
old=$(cut -f6 <<<"$row")
new=$(cut -f7 <<<"$row")
proof=""
for candidate in "$root/syn/eqy/mutant_$id.eqy" "$root/syn/eqy/mutant_$id.sby"; do
  if [[ -f $candidate ]]; then
    proof=$candidate
  fi
done
if [[ -z $proof ]]; then
  echo "mutant $id: no proof under syn/eqy"
  exit 2
fi

# copy the RTL twice and mutate the second copy
echo "mutant $id: $file:$line"
rm -rf "$work"
mkdir -p "$work"
cp -r "$root/rtl" "$work/gold"
cp -r "$root/rtl" "$work/gate"
python3 - "$work/gate/${file#rtl/}" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    text = handle.readlines()
index = number - 1
if index >= len(text) or text[index].strip() != old:
    sys.exit(f"line {number} no longer reads '{old}'")
indent = text[index][:len(text[index]) - len(text[index].lstrip())]
text[index] = indent + new + "\n"
with open(path, "w") as handle:
    handle.writelines(text)
PY
cp "$root"/syn/eqy/*.sv "$work"/

# rename the mutated module so a miter can hold both copies
unit=$(basename "$file" .sv)
sed "s/^module $unit\b/module ${unit}_gate/" "$work/gate/${file#rtl/}" >"$work/gate_unit.sv"

# run the proof
start=$(date +%s)
cd "$work"
status=1
if [[ $proof == *.eqy ]]; then
  echo "mutant $id: eqy $(basename "$proof")"
  if eqy -f "$proof" -d eqy -j "$(nproc)" >eqy.log 2>&1 && grep -q "Successfully proved designs equivalent" eqy.log; then
    status=0
  fi
  tail -n 5 eqy.log
else
  echo "mutant $id: sby $(basename "$proof")"
  cp "$proof" proof.sby
  export GOLD_RTL=$work/gold
  if sby -f proof.sby >sby.log 2>&1 && grep -q "DONE (PASS" sby.log; then
    status=0
  fi
  tail -n 5 sby.log
fi
echo "mutant $id: $([[ $status == 0 ]] && echo PROVED || echo NOT PROVED) in $(($(date +%s) - start)) s"
exit $status
