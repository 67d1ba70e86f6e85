#!/usr/bin/env bash
# Draws one-line RTL faults for the mutant table, half on control lines and half on datapath lines.
#   dv/mutants/draw.sh [--count N] [--seed S] [--table FILE] [--root DIR] [--under FOLDER]..
# Lines are drawn with shuf from a fixed random stream, so the same tree and seed give the same draw.
# Rows already in the table are kept and later draws only add rows.
set -euo pipefail

count=30
seed=1982
table=dv/mutants/mutants.tsv
root=.
under=()
while [[ $# -gt 0 ]]; do
  case "$1" in
    --count) count=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --table) table=$2; shift 2 ;;
    --root) root=$2; shift 2 ;;
    --under) under+=("$2"); shift 2 ;;
    *) echo "usage: $0 [--count N] [--seed S] [--table FILE] [--root DIR] [--under FOLDER]" >&2; exit 2 ;;
  esac
done

here=$(cd "$(dirname "$0")" && pwd)
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

stream() {
  python3 -c "import random, sys; sys.stdout.buffer.write(random.Random($seed).randbytes(1 << 20))"
}

cd "$root"
python3 "$here/mutate.py" candidates . "${under[@]}" > "$work/candidates.tsv"
half=$((count / 2))
grep -P '^control\t' "$work/candidates.tsv" | shuf --random-source=<(stream) -n "$((count - half))" > "$work/drawn.tsv" || true
grep -P '^data\t' "$work/candidates.tsv" | shuf --random-source=<(stream) -n "$half" >> "$work/drawn.tsv" || true
if [[ $(wc -l < "$work/drawn.tsv") -lt $count ]]; then
  echo "only $(wc -l < "$work/drawn.tsv") candidate lines for $count faults" >&2
  exit 1
fi
python3 "$here/mutate.py" table "$work/drawn.tsv" "$table" "$seed"
echo "$(grep -c '^M' "$table") rows in $table"
