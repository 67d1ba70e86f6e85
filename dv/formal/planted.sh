#!/usr/bin/env bash
# Runs each deliberate test bug of planted.tsv on its own copy of the RTL and proofs, and fails unless
# the named proof task finds a counterexample for every one. A depth in the table replaces the task's
# depth in the copy, where the base case needs more steps than the induction to reach the fault.
#   dv/formal/planted.sh --out DIR [--ids 'F1 F2']
set -euo pipefail

out="" ids=""
while [[ $# -gt 0 ]]; do
  case "$1" in
    --out) out=$2; shift 2 ;;
    --ids) ids=$2; shift 2 ;;
    *) echo "usage: $0 --out DIR [--ids 'F1 F2']" >&2; exit 2 ;;
  esac
done
[[ -n $out ]] || { echo "usage: $0 --out DIR [--ids 'F1 F2']" >&2; exit 2; }

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
mkdir -p "$root/$out"
out=$(cd "$root/$out" && pwd)
# Macro models for the prover, copied into each copy below
models=$root/build/formal/models
"$here/prover_models.sh" "$models"

caught=0
missed=0
while IFS=$'\t' read -r id proof task depth file old new; do
  [[ -z $id || $id == \#* || $id == id ]] && continue
  [[ -z $ids || " $ids " == *" $id "* ]] || continue

  # Copy of the product files, with the one line changed
  copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy/dv" "$copy/build/formal"
  cp -r "$root/rtl" "$copy/rtl"
  cp -r "$here" "$copy/dv/formal"
  cp -r "$models" "$copy/build/formal/models"
  if ! OLD=$old NEW=$new python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
hits = [index for index, line in enumerate(lines) if line == os.environ["OLD"]]
if len(hits) != 1:
    sys.exit(1)
lines[hits[0]] = os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY
  then
    echo "$id: the line to change is not found exactly once in $file" >&2
    missed=$((missed + 1))
    continue
  fi

  if [[ $depth != - ]]; then
    sed -i "s/^$task: depth .*/$task: depth $depth/" "$copy/dv/formal/$proof.sby"
  fi
  (cd "$copy/dv/formal" && sby -f --prefix "$copy/run" "$proof.sby" "$task" > "$copy/sby.log" 2>&1) || true
  result=MISSING
  [[ -f $copy/run_$task/status ]] && result=$(awk '{print $1; exit}' "$copy/run_$task/status")
  if [[ $result == FAIL ]]; then
    caught=$((caught + 1))
    failed=$(sed -n 's/.*failed assertion [^ ]*\.\([a-z_0-9]*\) at.*/\1/p' "$copy/run_$task/logfile.txt" | head -n 1)
    echo "$id $proof $task: caught (${failed:-see log})"
  else
    missed=$((missed + 1))
    echo "$id $proof $task: not caught ($result)"
  fi
done < "$here/planted.tsv"

echo "planted: $caught caught, $missed not caught"
[[ $missed -eq 0 ]]
