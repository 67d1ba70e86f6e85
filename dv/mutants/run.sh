#!/usr/bin/env bash
# Runs deliberate one-line test bugs from the mutant table, each on its own copy of the tree under --out,
# against the test suite its row names, and reports killed or survived.
#   dv/mutants/run.sh --table FILE [--joined FILE] [--ids 'M01 M02'] [--out DIR] [--jobs N]
# Rows whose status is 'waived' are reported and not run, and rows whose status is 'equivalent' are proved
# again with dv/mutants/equiv/run.sh instead of simulated. The script fails if a row that runs is not killed or
# proved, if its line no longer matches, or if the unchanged tree fails that suite.
set -euo pipefail

table="" joined="" ids="" out=build/mutants jobs=${MUTANT_JOBS:-4}
while [[ $# -gt 0 ]]; do
  case "$1" in
    --table) table=$2; shift 2 ;;
    --joined) joined=$2; shift 2 ;;
    --ids) ids=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    *) echo "usage: $0 --table FILE [--joined FILE] [--ids 'M..'] [--out DIR] [--jobs N]" >&2; exit 2 ;;
  esac
done
[[ -f $table ]] || { echo "mutant table $table is missing" >&2; exit 1; }
[[ -z $joined || -f $joined ]] || { echo "joined list $joined is missing" >&2; exit 1; }

root=$(pwd)
here=$root/dv/mutants
mkdir -p "$out"
out=$(cd "$out" && pwd)
venv=${VIRTUAL_ENV:-}

# Copy of the product files, never the tree itself
copy_tree() {
  local dest=$1
  rm -rf "$dest"
  mkdir -p "$dest"
  (cd "$root" && tar --exclude=./build --exclude=.git --exclude=__pycache__ -cf - .) | tar -xf - -C "$dest"
}

run_suite() {
  local tree=$1 suite=$2
  make -C "$tree" --no-print-directory -j4 "test-$suite" ${venv:+VENV=$venv} > "$tree/make.log" 2>&1 || true
}

# Rows to run
selected=$out/selected.tsv
: > "$selected"
while IFS=$'\t' read -r id file line old new unit suite status; do
  [[ $id == id || $id == \#* || -z $id ]] && continue
  if [[ -n $joined ]] && ! grep -qx "$unit" <(grep -v '^#' "$joined" | awk '{print $1}'); then
    continue
  fi
  if [[ -n $ids ]] && [[ " $ids " != *" $id "* ]]; then
    continue
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$unit" "$suite" "$status" >> "$selected"
done < "$table"

if [[ ! -s $selected ]]; then
  echo "no mutant rows selected from $table${joined:+ for the units in $joined}"
  echo "0 killed, 0 survived"
  exit 0
fi

# The unchanged tree must pass each suite first, or a kill means nothing. The baselines run side by side.
baseline_one() {
  local suite=$1
  local tree=$out/baseline-$suite
  copy_tree "$tree"
  run_suite "$tree" "$suite"
}
export -f baseline_one copy_tree run_suite
export out root venv
cut -f7 "$selected" | sort -u | xargs -n 1 -P "$jobs" bash -c 'baseline_one "$1"' _
baseline_failed=""
for suite in $(cut -f7 "$selected" | sort -u); do
  tree=$out/baseline-$suite
  verdict=$(python3 "$here/classify.py" "$tree"/build/test/"$suite"/seed*)
  if [[ ${verdict%%$'\t'*} != survived ]]; then
    echo "baseline $suite: ${verdict//$'\t'/: } (see $tree/make.log)"
    baseline_failed+=" $suite"
  fi
done

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 suite=$6 status=$7
  local tree=$out/$id
  # A row proved equivalent is proved again on the current tree instead of simulated
  if [[ $status == equivalent ]]; then
    if (cd "$root" && dv/mutants/equiv/run.sh --table "$table" --ids "$id" --out "$out/equiv-$id" --jobs 2) \
      > "$out/$id.equiv.log" 2>&1; then
      printf '%s\tequivalent\tproved again with eqy\n' "$id" > "$out/$id.result"
    else
      printf '%s\tnot-proved\tsee %s\n' "$id" "$out/$id.equiv.log" > "$out/$id.result"
    fi
    return
  fi
  copy_tree "$tree"
  local current
  current=$(sed -n "${line}p" "$tree/$file")
  if [[ $current != "$old" ]]; then
    printf '%s\tgone\tline %s of %s no longer matches\n' "$id" "$line" "$file" > "$out/$id.result"
    return
  fi
  NEW_TEXT=$new python3 "$here/mutate.py" apply "$tree/$file" "$line"
  run_suite "$tree" "$suite"
  printf '%s\t%s\n' "$id" "$(python3 "$here/classify.py" "$tree"/build/test/"$suite"/seed*)" > "$out/$id.result"
}
export -f run_one copy_tree run_suite
export out root here venv table

rm -f "$out"/*.result
while IFS=$'\t' read -r id file line old new unit suite status; do
  if [[ $status == waived ]]; then
    printf '%s\twaived\tsee the table\n' "$id" > "$out/$id.result"
  elif [[ " $baseline_failed " == *" $suite "* ]]; then
    printf '%s\tnot-run\tbaseline of %s fails\n' "$id" "$suite" > "$out/$id.result"
  else
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$suite" "$status"
  fi
done < "$selected" | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _

# Report
killed=0 survived=0 equivalent=0 waived=0 other=0
{
  printf 'id\tunit\tsuite\toutcome\tdetail\n'
  while IFS=$'\t' read -r id file line old new unit suite status; do
    IFS=$'\t' read -r _ outcome detail < "$out/$id.result"
    printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$suite" "$outcome" "$detail"
  done < "$selected"
} > "$out/results.tsv"
while IFS=$'\t' read -r id unit suite outcome detail; do
  [[ $id == id ]] && continue
  echo "$id $unit $suite: $outcome ($detail)"
  case $outcome in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    equivalent) equivalent=$((equivalent + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done < "$out/results.tsv"
echo "$killed killed, $equivalent proved equivalent, $waived waived, $survived survived, $other not run or not built"
[[ $survived -eq 0 && $other -eq 0 && -z $baseline_failed ]]
