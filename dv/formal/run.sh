#!/usr/bin/env bash
# Runs the named SymbiYosys proofs side by side and lists each task's result and time
set -euo pipefail

usage() {
  echo "usage: $0 --out DIR [--jobs N] [--timeout S] [--skip 'proof:task ..'] proof.." >&2
  exit 2
}

out="" jobs=2 wall=1800 skip=""
while [[ $# -gt 0 ]]; do
  case "$1" in
    --out) out=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) wall=$2; shift 2 ;;
    --skip) skip=" $2 "; shift 2 ;;
    -*) usage ;;
    *) break ;;
  esac
done
[[ -n $out && $# -gt 0 ]] || usage

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
mkdir -p "$root/$out"
out=$(cd "$root/$out" && pwd)

for tool in sby yosys yosys-smtbmc yices-smt2 bitwuzla; do
  command -v "$tool" > /dev/null || { echo "formal: $tool not found" >&2; exit 1; }
done

# Macro models for the prover, where the .sby files name them
"$here/prover_models.sh" "$root/build/formal/models"

# Tasks of a proof less those named in --skip
run_tasks() {
  local task
  for task in $(cd "$here" && sby --dumptasks "$1.sby"); do
    [[ $skip == *" $1:$task "* ]] || echo "$task"
  done
}

# One sby run per proof, all tasks of a proof in it, proofs side by side
pids=()
for proof in "$@"; do
  rm -rf "$out/$proof"_*
  tasks=$(run_tasks "$proof")
  [[ -n $tasks ]] || continue
  (
    cd "$here"
    # shellcheck disable=SC2086
    timeout --kill-after=30 "$wall" sby -f -j "$jobs" --prefix "$out/$proof" "$proof.sby" $tasks \
      > "$out/$proof.log" 2>&1 || true
  ) &
  pids+=($!)
done
for pid in "${pids[@]}"; do
  wait "$pid"
done

# One line per task
passed=0
failed=0
skipped=0
summary="$out/summary.txt"
printf '%-20s %-12s %-8s %s\n' proof task result seconds > "$summary"
for proof in "$@"; do
  for task in $(cd "$here" && sby --dumptasks "$proof.sby"); do
    dir="$out/${proof}_$task"
    result=MISSING
    seconds=-
    if [[ $skip == *" $proof:$task "* ]]; then
      skipped=$((skipped + 1))
      printf '%-20s %-12s %-8s %s\n' "$proof" "$task" SKIPPED - >> "$summary"
      continue
    fi
    if [[ -f $dir/status ]]; then
      result=$(awk '{print $1; exit}' "$dir/status")
    fi
    if [[ -f $dir/logfile.txt ]]; then
      seconds=$(sed -n 's/.*summary: Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$dir/logfile.txt" | tail -n 1)
    fi
    if [[ $result == PASS ]]; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
    printf '%-20s %-12s %-8s %s\n' "$proof" "$task" "$result" "${seconds:--}" >> "$summary"
  done
done
cat "$summary"
echo "formal: $passed passed, $failed failed, $skipped skipped"
[[ $failed -eq 0 ]]
