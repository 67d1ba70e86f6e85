#!/usr/bin/env bash
# Runs deliberate one-line test bugs from the mutant table, each on its own copy of the tree under --out,
# and reports killed or survived.
#   dv/mutants/run.sh --table FILE [--joined FILE] [--ids 'M01 M02'] [--out DIR] [--jobs N] [--find] [--no-reprove]
# A row runs the one test its test column names (module.test) at seed MUTANT_SEED (1), or its whole suite at
# every seed when the column holds '-'. With --find every row runs its whole suite at MUTANT_SEED, so that
# dv/mutants/pick_tests.py can then name the shortest test that kills it. Rows whose status is 'waived' are reported and not run,
# and rows whose status is 'equivalent' are proved again with dv/mutants/equiv/run.sh instead of simulated.
# With --no-reprove they are reported as equivalent by an earlier proof and not proved again (CI does this to fit
# its time, and make mutants proves them).
# The script fails if a row that runs is not killed or proved, if its line no longer matches, or if the
# unchanged tree fails what a row runs.
set -euo pipefail

table="" joined="" ids="" out=build/mutants jobs=${MUTANT_JOBS:-1} find=0 one="" reprove=1
while [[ $# -gt 0 ]]; do
  case "$1" in
    --table) table=$2; shift 2 ;;
    --joined) joined=$2; shift 2 ;;
    --ids) ids=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --find) find=1; shift ;;
    --no-reprove) reprove=0; shift ;;
    --one) one=$2; shift 2 ;;
    *) echo "usage: $0 --table FILE [--joined FILE] [--ids 'M..'] [--out DIR] [--jobs N] [--find]" >&2; exit 2 ;;
  esac
done
[[ -f $table ]] || { echo "mutant table $table is missing" >&2; exit 1; }
[[ -z $joined || -f $joined ]] || { echo "joined list $joined is missing" >&2; exit 1; }

root=$(pwd)
here=$root/dv/mutants
mkdir -p "$out"
out=$(cd "$out" && pwd)
venv=${VIRTUAL_ENV:-}
seed=${MUTANT_SEED:-1}
selected=$out/selected.tsv

# Copy of the product files, never the tree itself
copy_tree() {
  local dest=$1
  rm -rf "$dest"
  mkdir -p "$dest"
  (cd "$root" && tar --exclude=./build --exclude=.git --exclude=__pycache__ -cf - .) | tar -xf - -C "$dest"
}

# What a row runs: one test at one seed, or the whole suite at its seeds. The make call takes no -j, so it
# joins the job slots of the make that runs this script.
run_name() {
  local suite=$1 test=$2
  if [[ $find -eq 1 ]]; then
    echo "$suite.seed$seed"
  elif [[ $test == - ]]; then
    echo "$suite"
  else
    echo "$suite.$test"
  fi
}

run_tests() {
  local tree=$1 suite=$2 test=$3 build=$4
  local args=("test-$suite" "BUILD=$build")
  if [[ $find -eq 1 ]]; then
    args+=("SEEDS=$seed")
  elif [[ $test != - ]]; then
    args+=("TEST=$test" "SEEDS=$seed")
  fi
  mkdir -p "$tree/$(dirname "$build")"
  make -C "$tree" --no-print-directory "${args[@]}" ${venv:+VENV=$venv} > "$tree/$build.log" 2>&1 || true
}

# One job of the row makefile: a baseline or a row
if [[ -n $one ]]; then
  if [[ $one == base:* ]]; then
    name=${one#base:}
    suite=${name%%.*}
    test=-
    [[ $find -eq 0 && $name == *.* ]] && test=${name#*.}
    run_tests "$out/baseline" "$suite" "$test" "build/$name"
    exit 0
  fi
  IFS=$'\t' read -r id file line old new unit suite status test < <(awk -F'\t' -v id="$one" '$1 == id' "$selected")

  # A row proved equivalent is proved again on the current tree instead of simulated
  if [[ $status == equivalent ]]; then
    if (cd "$root" && dv/mutants/equiv/run.sh --table "$table" --ids "$id" --out "$out/equiv-$id" --jobs 1) \
      > "$out/$id.equiv.log" 2>&1; then
      printf '%s\tequivalent\tproved again with eqy\n' "$id" > "$out/$id.result"
    else
      printf '%s\tnot-proved\tsee %s\n' "$id" "$out/$id.equiv.log" > "$out/$id.result"
    fi
    exit 0
  fi

  name=$(run_name "$suite" "$test")
  verdict=$(python3 "$here/classify.py" "$out/baseline/build/$name"/test/"$suite"/seed*)
  if [[ ${verdict%%$'\t'*} != survived ]]; then
    printf '%s\tnot-run\tbaseline of %s fails\n' "$id" "$name" > "$out/$id.result"
    exit 0
  fi
  tree=$out/$id
  copy_tree "$tree"
  if [[ $(sed -n "${line}p" "$tree/$file") != "$old" ]]; then
    printf '%s\tgone\tline %s of %s no longer matches\n' "$id" "$line" "$file" > "$out/$id.result"
    exit 0
  fi
  NEW_TEXT=$new python3 "$here/mutate.py" apply "$tree/$file" "$line"
  run_tests "$tree" "$suite" "$test" build
  printf '%s\t%s\n' "$id" "$(python3 "$here/classify.py" "$tree"/build/test/"$suite"/seed*)" > "$out/$id.result"
  exit 0
fi

# Rows to run
: > "$selected"
while IFS=$'\t' read -r id file line old new unit suite status test; do
  [[ $id == id || $id == \#* || -z $id ]] && continue
  if [[ -n $joined ]] && ! grep -qx "$unit" <(grep -v '^#' "$joined" | awk '{print $1}'); then
    continue
  fi
  if [[ -n $ids ]] && [[ " $ids " != *" $id "* ]]; then
    continue
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$unit" "$suite" "$status" \
    "${test:--}" >> "$selected"
done < "$table"

if [[ ! -s $selected ]]; then
  echo "no mutant rows selected from $table${joined:+ for the units in $joined}"
  echo "0 killed, 0 survived"
  exit 0
fi

rm -f "$out"/*.result
while IFS=$'\t' read -r id file line old new unit suite status test; do
  if [[ $status == waived ]]; then
    printf '%s\twaived\tsee the table\n' "$id" > "$out/$id.result"
  elif [[ $status == equivalent && $find -eq 1 ]]; then
    printf '%s\tequivalent\tnot proved again by a search run\n' "$id" > "$out/$id.result"
  elif [[ $status == equivalent && $reprove -eq 0 ]]; then
    printf '%s\tequivalent-earlier\tproved by make mutants, not proved again in this run\n' "$id" > "$out/$id.result"
  fi
done < "$selected"

# The unchanged tree must pass what each row runs, or a kill means nothing. The baselines and rows are jobs of
# one makefile, so that they take their slots from the make that called this script (or from --jobs).
copy_tree "$out/baseline"
rows=$out/rows.mk
{
  echo "runner := bash $here/run.sh --table $table --out $out$( [[ $find -eq 1 ]] && echo ' --find')"
  echo ".PHONY: all"
  echo "all:"
  while IFS=$'\t' read -r id file line old new unit suite status test; do
    [[ $status == waived || ($status == equivalent && ($find -eq 1 || $reprove -eq 0)) ]] && continue
    if [[ $status == equivalent ]]; then
      printf 'all: %s\n%s:\n\t+@echo "mutant %s: eqy"; $(runner) --one %s\n' "$id" "$id" "$id" "$id"
      continue
    fi
    name=$(run_name "$suite" "$test")
    printf 'all: %s\n%s: base-%s\n' "$id" "$id" "$name"
    printf '\t+@echo "mutant %s: %s"; $(runner) --one %s\n' "$id" "$name" "$id"
  done < "$selected"
  while IFS=$'\t' read -r id file line old new unit suite status test; do
    [[ $status == waived || $status == equivalent ]] && continue
    run_name "$suite" "$test"
  done < "$selected" | sort -u | while read -r name; do
    printf 'base-%s:\n\t+@echo "baseline %s"; $(runner) --one base:%s\n' "$name" "$name" "$name"
  done
} > "$rows"
if [[ ${MAKEFLAGS:-} == *jobserver* ]]; then
  make --no-print-directory -f "$rows" all
else
  make --no-print-directory -j"$jobs" -f "$rows" all
fi

# Report
killed=0 survived=0 equivalent=0 earlier=0 waived=0 other=0
{
  printf 'id\tunit\tsuite\ttest\toutcome\tdetail\n'
  while IFS=$'\t' read -r id file line old new unit suite status test; do
    if [[ -f $out/$id.result ]]; then
      IFS=$'\t' read -r _ outcome detail < "$out/$id.result"
    else
      outcome=not-run detail="no result"
    fi
    printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$suite" "$test" "$outcome" "$detail"
  done < "$selected"
} > "$out/results.tsv"
while IFS=$'\t' read -r id unit suite test outcome detail; do
  [[ $id == id ]] && continue
  echo "$id $unit $suite $test: $outcome ($detail)"
  case $outcome in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    equivalent) equivalent=$((equivalent + 1)) ;;
    equivalent-earlier) earlier=$((earlier + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done < "$out/results.tsv"
echo "$killed killed, $equivalent proved equivalent, $earlier equivalent by an earlier proof and not proved again," \
  "$waived waived, $survived survived, $other not run or not built"
[[ $survived -eq 0 && $other -eq 0 ]]
