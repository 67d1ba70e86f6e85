#!/usr/bin/env bash
# Proves mutant rows equivalent to the unchanged design with eqy, one .eqy file a row in this folder.
#   dv/mutants/equiv/run.sh --table FILE [--ids 'M05 M21'] [--out DIR] [--jobs N] [--timeout S]
# Each .eqy reads the unchanged RTL under gold/ and the mutated copy under gate/, both made in --out.
# Without --ids every row that has a .eqy file here runs. A proof that runs past --timeout seconds is stopped
# and counts as not proved. The script fails unless every proof passes.
set -euo pipefail

table="" ids="" out=build/equiv jobs=4 wall=1800
while [[ $# -gt 0 ]]; do
  case "$1" in
    --table) table=$2; shift 2 ;;
    --ids) ids=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) wall=$2; shift 2 ;;
    *) echo "usage: $0 --table FILE [--ids 'M..'] [--out DIR] [--jobs N] [--timeout S]" >&2; exit 2 ;;
  esac
done
[[ -f $table ]] || { echo "mutant table $table is missing" >&2; exit 1; }
command -v eqy > /dev/null || { echo "eqy is not on PATH" >&2; exit 1; }

root=$(pwd)
here=$root/dv/mutants/equiv
mkdir -p "$out"
out=$(cd "$out" && pwd)

if [[ -z $ids ]]; then
  ids=$(cd "$here" && ls -- *.eqy | sed 's/\.eqy$//' | tr '\n' ' ')
fi

passed=0 failed=0
for id in $ids; do
  config=$here/$id.eqy
  [[ -f $config ]] || { echo "$id: no $id.eqy"; failed=$((failed + 1)); continue; }
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [[ -n $row ]] || { echo "$id: not in $table"; failed=$((failed + 1)); continue; }
  IFS=$'\t' read -r _ file line old new _ <<< "$row"

  # Unchanged and mutated copies of the RTL
  work=$out/$id
  rm -rf "$work"
  mkdir -p "$work/gold" "$work/gate"
  cp -r "$root/rtl" "$work/gold/"
  cp -r "$root/rtl" "$work/gate/"
  cp "$here"/*.sv "$work/"
  if [[ $(sed -n "${line}p" "$work/gate/$file") != "$old" ]]; then
    echo "$id: line $line of $file no longer matches"
    failed=$((failed + 1))
    continue
  fi
  NEW_TEXT=$new python3 "$root/dv/mutants/mutate.py" apply "$work/gate/$file" "$line"

  (cd "$work" && timeout --kill-after=30 "$wall" eqy -f -j "$jobs" -d proof "$config" > eqy.log 2>&1) || true
  verdict=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$work/eqy.log" | tail -1)
  if [[ $verdict == PASS ]]; then
    echo "$id: proved equivalent ($(grep -c 'Successfully proved' "$work/eqy.log") partitions)"
    passed=$((passed + 1))
  else
    echo "$id: not proved (${verdict:-no result}, see $work/eqy.log)"
    failed=$((failed + 1))
  fi
done
echo "$passed proved, $failed not proved"
[[ $failed -eq 0 ]]
