#!/usr/bin/env bash
# Runs one cocotb suite at one seed on the simulator, from the repository root.
# Writes results.xml, sim.log, exit_code and time.txt under --out. Always exits 0 once the run has been
# attempted, so that make goes on to the other suites; the summary reads exit_code and results.xml.
set -euo pipefail

usage() {
  echo "usage: $0 --suite S --top T --dut 'M..' --seed N --modules 'm..' --dir D --out O [--timeout S] [--netlist]" \
    "-- files.." >&2
  exit 2
}

suite="" top="" dut="" seed="" modules="" dir="" out="" wall=900 netlist=0
while [[ $# -gt 0 ]]; do
  case "$1" in
    --suite) suite=$2; shift 2 ;;
    --top) top=$2; shift 2 ;;
    --dut) dut=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --modules) modules=$2; shift 2 ;;
    --dir) dir=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --timeout) wall=$2; shift 2 ;;
    --netlist) netlist=1; shift ;;
    --) shift; break ;;
    *) usage ;;
  esac
done
[[ -n $suite && -n $top && -n $seed && -n $modules && -n $dir && -n $out ]] || usage

root=$(pwd)
rm -rf "$out"
mkdir -p "$out"

# File list: .f entries go with -f, everything else as a source
sources=()
for item in "$@"; do
  if [[ $item == *.f ]]; then
    sources+=(-f "$item")
  else
    sources+=("$item")
  fi
done
sources+=(-f dv/models/models.f)

# A synthesized netlist runs on the ASAP7 cell models with their timing off. Its flops start from X, so
# --dut is ignored and no random start is drawn. The simulator takes every core by default, so the run is held
# to SIM_THREADS (2 unless set).
netlist_options=()
if [[ $netlist == 1 ]]; then
  cells=${FLOW_HOME:?FLOW_HOME must name the flow scripts with the ASAP7 platform}/platforms/asap7/verilog/stdcell
  for model in "$cells"/*RVT*.v "$cells"/empty.v; do
    [[ -f $model ]] || { echo "missing cell model $model" >&2; exit 2; }
    netlist_options+=(-v "$model")
  done
  netlist_options+=(-nospecify --threads "${SIM_THREADS:-2}" --build-threads "${SIM_THREADS:-2}")
  dut=""
fi

# Random start state for the modules under test and everything below them, in the simulator's fast two-state
# form. It gave the same logs as the plain form in 4% to 9% less CPU on the top-level suites (README).
random_start=()
if [[ -n $dut ]]; then
  random_start=(--two-state="random:$seed" --two-state-fast)
  for module in $dut; do
    random_start+=(--two-state-module "$module")
  done
fi

export COCOTB_TEST_MODULES=${modules// /,}
export COCOTB_TOPLEVEL=$top
export COCOTB_RESULTS_FILE=$root/$out/results.xml
export COCOTB_RANDOM_SEED=$seed
export PYGPI_PYTHON_BIN=$(command -v python)
export GPI_USERS="$(python -m cocotb_tools.config --libpython);$(python -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH=$root/$dir:$root/dv/model:$root/dv${PYTHONPATH:+:$PYTHONPATH}
export PYTHONDONTWRITEBYTECODE=1
vpi=$(cocotb-config --lib-name-path vpi icarus)

echo "$suite seed $seed" > "$out/run.txt"
# Wall and CPU seconds of the run, children included, as 'wall W user U sys S'
set +e
TIMEFORMAT='wall %R user %U sys %S'
{
  time timeout --kill-after=30 "$wall" \
    poppy sim "${sources[@]}" --top "$top" --timescale 1ns/1ps -vpi "$vpi" --seed "$seed" \
    "${random_start[@]}" "${netlist_options[@]}" > "$out/sim.log" 2>&1
} 2> "$out/time.txt"
code=$?
set -e
echo "$code" > "$out/exit_code"
exit 0
