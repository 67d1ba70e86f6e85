#!/usr/bin/env bash
# Builds one cocotb suite in Verilator with line coverage and runs it at one seed, from the repository root.
# Writes build.log, sim.log, results.xml, coverage.dat, times.txt and exit_code under --out. Exits 0 once the
# build or the run has been attempted so that make goes on to the other suites. exit_code holds the
# simulation's exit code, or "build" when Verilator or the C++ compiler failed.
set -euo pipefail

usage() {
  echo "usage: $0 --suite S --top T --seed N --modules 'm..' --dir D --out O" \
    "[--jobs J] [--timeout S] -- files.." >&2
  exit 2
}

suite="" top="" seed="" modules="" dir="" out="" jobs=4 wall=1800
while [[ $# -gt 0 ]]; do
  case "$1" in
    --suite) suite=$2; shift 2 ;;
    --top) top=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --modules) modules=$2; shift 2 ;;
    --dir) dir=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) wall=$2; shift 2 ;;
    --) shift; break ;;
    *) usage ;;
  esac
done
[[ -n $suite && -n $top && -n $seed && -n $modules && -n $dir && -n $out ]] || usage

root=$(pwd)
rm -rf "$out"
mkdir -p "$out"
echo "$suite seed $seed" > "$out/run.txt"

# File list as the simulator gets it, each .f once
sources=()
declare -A listed=()
for item in "$@" dv/models/models.f; do
  [[ -n ${listed[$item]:-} ]] && continue
  listed[$item]=1
  if [[ $item == *.f ]]; then
    sources+=(-f "$item")
  else
    sources+=("$item")
  fi
done

lib_dir=$(python -m cocotb_tools.config --lib-dir)
main_cpp=$(python -m cocotb_tools.config --share)/lib/verilator/verilator.cpp

# Build: line coverage (blocks and branch arms) and SVA cover statements, assertions on, every variable
# randomized at start from the run's seed. A harness may leave its clock to the test under LH_EXTERNAL_CLOCK,
# because Verilator shows cocotb the values after the edge of a clock made inside the model.
started=$SECONDS
set +e
{
  verilator --cc --exe --build -j "$jobs" -Mdir "$out/obj" --top-module "$top" --prefix Vtop -o Vtop \
    --timing --assert --coverage-line --coverage-user --x-assign unique --x-initial unique \
    --timescale 1ns/1ps --vpi --public-flat-rw -Wno-fatal +define+LH_EXTERNAL_CLOCK \
    -LDFLAGS "-Wl,-rpath,$lib_dir -L$lib_dir -lcocotbvpi_verilator" \
    "${sources[@]}" "$main_cpp"
} > "$out/build.log" 2>&1
build_code=$?
set -e
build_seconds=$((SECONDS - started))
if [[ $build_code -ne 0 || ! -x $out/obj/Vtop ]]; then
  echo "build" > "$out/exit_code"
  echo "build $build_seconds run 0" > "$out/times.txt"
  exit 0
fi

export COCOTB_TEST_MODULES=${modules// /,}
export COCOTB_TOPLEVEL=$top
export COCOTB_RESULTS_FILE=$root/$out/results.xml
export COCOTB_RANDOM_SEED=$seed
export PYGPI_PYTHON_BIN=$(command -v python)
export GPI_USERS="$(python -m cocotb_tools.config --libpython);$(python -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH=$root/$dir:$root/dv/model:$root/dv${PYTHONPATH:+:$PYTHONPATH}
export PYTHONDONTWRITEBYTECODE=1

# Run
started=$SECONDS
set +e
timeout --kill-after=30 "$wall" \
  "$out/obj/Vtop" "+verilator+seed+$seed" +verilator+rand+reset+2 \
  "+verilator+coverage+file+$out/coverage.dat" > "$out/sim.log" 2>&1
code=$?
set -e
echo "build $build_seconds run $((SECONDS - started))" > "$out/times.txt"
echo "$code" > "$out/exit_code"
exit 0
