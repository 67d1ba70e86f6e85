#!/usr/bin/env bash
# Runs cocotb suites in Verilator's compiled form, from the repository root, in two steps:
#   verilator_suite.sh build --top T --out B [--jobs J] [--coverage] -- files..
#   verilator_suite.sh run --suite S --top T --build B --seed N --modules 'm..' --dir D --out O [--timeout S]
#     [--coverage]
# make test runs the suites whose suite.mk sets NAME_SIM := verilator this way, and make coverage the suites it runs,
# with --coverage (through coverage_suite.sh). A build is shared by every suite with the same top and files. It leaves
# build.log, time.txt and status (0, or "build" when Verilator or the C++ compiler failed) under B. A run leaves
# run.txt, sim.log, results.xml, time.txt, build.txt (B), exit_code (the simulation's exit code, or "build") and with
# --coverage coverage.dat under O. Both exit 0 once they have been attempted, so that make goes on to the other
# suites.
set -euo pipefail

usage() {
  echo "usage: $0 build --top T --out B [--jobs J] [--coverage] -- files.." >&2
  echo "       $0 run --suite S --top T --build B --seed N --modules 'm..' --dir D --out O [--timeout S]" \
    "[--coverage]" >&2
  exit 2
}

[[ $# -gt 0 ]] || usage
mode=$1
shift
suite="" top="" build="" seed="" modules="" dir="" out="" jobs=2 wall=1800 coverage=0
while [[ $# -gt 0 ]]; do
  case "$1" in
    --suite) suite=$2; shift 2 ;;
    --top) top=$2; shift 2 ;;
    --build) build=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --modules) modules=$2; shift 2 ;;
    --dir) dir=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) wall=$2; shift 2 ;;
    --coverage) coverage=1; shift ;;
    --) shift; break ;;
    *) usage ;;
  esac
done

root=$(pwd)
TIMEFORMAT='wall %R user %U sys %S'

build_model() {
  [[ -n $top && -n $out ]] || usage
  rm -rf "$out"
  mkdir -p "$out"

  # File list as the simulator gets it, each .f once
  local sources=() item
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

  local lib_dir main_cpp
  lib_dir=$(python -m cocotb_tools.config --lib-dir)
  main_cpp=$(python -m cocotb_tools.config --share)/lib/verilator/verilator.cpp

  # The Verilator runtime and cocotb's main are the same in every build, so a compiler cache shares them
  if command -v ccache > /dev/null; then
    export OBJCACHE=ccache
    export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
  fi

  # Under a parent make the C++ compile joins its job slots, so it takes no -j of its own
  local parallel=(-j "$jobs")
  [[ ${MAKEFLAGS:-} == *jobserver* ]] && parallel=()

  # Assertions on, every variable randomized at start from the run's seed. A coverage build adds line coverage
  # (blocks and branch arms) and SVA cover statements, with every net readable and writable from cocotb. A test
  # build lets cocotb write only the nets of the harness (the top) and read all others: writable nets are
  # evaluated again in every step, which made a closed-loop test run about twice as long. A harness may
  # leave its clock to the test under LH_EXTERNAL_CLOCK, because Verilator shows cocotb the values after the edge
  # of a clock made inside the model.
  local options=()
  if [[ $coverage == 1 ]]; then
    options=(--coverage-line --coverage-user --public-flat-rw)
  else
    printf '%s\n' '`verilator_config' 'public_flat_rd -module "*" -var "*"' \
      "public_flat_rw -module \"$top\" -var \"*\"" > "$out/public.vlt"
    options=("$out/public.vlt")
  fi
  local code=0
  {
    time {
      verilator --cc --exe -Mdir "$out/obj" --top-module "$top" --prefix Vtop -o Vtop \
        --timing --assert "${options[@]}" --x-assign unique --x-initial unique \
        --timescale 1ns/1ps --vpi -Wno-fatal +define+LH_EXTERNAL_CLOCK \
        -LDFLAGS "-Wl,-rpath,$lib_dir -L$lib_dir -lcocotbvpi_verilator" \
        "${sources[@]}" "$main_cpp" &&
      make --no-print-directory "${parallel[@]}" -C "$out/obj" -f Vtop.mk Vtop
    } > "$out/build.log" 2>&1
  } 2> "$out/time.txt" || code=$?
  if [[ $code -ne 0 || ! -x $out/obj/Vtop ]]; then
    echo "build" > "$out/status"
  else
    echo 0 > "$out/status"
  fi
}

run_model() {
  [[ -n $suite && -n $top && -n $build && -n $seed && -n $modules && -n $dir && -n $out ]] || usage
  rm -rf "$out"
  mkdir -p "$out"
  echo "$suite seed $seed" > "$out/run.txt"
  echo "$build" > "$out/build.txt"
  if [[ $(cat "$build/status" 2> /dev/null) != 0 ]]; then
    echo "build" > "$out/exit_code"
    return
  fi

  export COCOTB_TEST_MODULES=${modules// /,}
  export COCOTB_TOPLEVEL=$top
  export COCOTB_RESULTS_FILE=$root/$out/results.xml
  export COCOTB_RANDOM_SEED=$seed
  export PYGPI_PYTHON_BIN=$(command -v python)
  export GPI_USERS="$(python -m cocotb_tools.config --libpython);$(python -m cocotb_tools.config --pygpi-entry-point)"
  export PYTHONPATH=$root/$dir:$root/dv/model:$root/dv${PYTHONPATH:+:$PYTHONPATH}
  export PYTHONDONTWRITEBYTECODE=1

  local counts=()
  [[ $coverage == 1 ]] && counts=("+verilator+coverage+file+$out/coverage.dat")
  local code=0
  {
    time timeout --kill-after=30 "$wall" \
      "$build/obj/Vtop" "+verilator+seed+$seed" +verilator+rand+reset+2 "${counts[@]}" > "$out/sim.log" 2>&1
  } 2> "$out/time.txt" || code=$?
  echo "$code" > "$out/exit_code"
}

case $mode in
  build) build_model "$@" ;;
  run) run_model ;;
  *) usage ;;
esac
exit 0
