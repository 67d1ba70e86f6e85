#!/usr/bin/env bash
# One unit through synthesis, the layout flow and equivalence of the routed netlist:
# tools/pnr_unit.sh --top MODULE --out DIR --cores N [--params 'NAME VALUE ..'] [--files LIST]
set -euo pipefail

top=""
out=""
cores=1
params=""
files="rtl/lh_tsu.f"
while [[ $# -gt 0 ]]; do
  case "$1" in
    --top) top="$2"; shift 2 ;;
    --out) out="$2"; shift 2 ;;
    --cores) cores="$2"; shift 2 ;;
    --params) params="$2"; shift 2 ;;
    --files) files="$2"; shift 2 ;;
    *) echo "pnr_unit: unknown option $1" >&2; exit 2 ;;
  esac
done
[[ -n "$top" && -n "$out" ]] || { echo "pnr_unit: --top and --out are needed" >&2; exit 2; }

root=$(pwd -P)
: "${FLOW_HOME:?FLOW_HOME is not set}"
mkdir -p "$out"
out=$(cd "$out" && pwd -P)
results="$out/results/asap7/$top/base"
equiv="$out/equiv"

# The flow's makefile leaves some files as side effects with no rule of their own, so it must not inherit the
# calling make's -j or jobserver: it runs serially, and NUM_CORES sets the threads of each step.
flow=(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -j1 -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk"
  LH_ROOT="$root" LH_FILES="$files" LH_TOP="$top" LH_PARAMS="$params" WORK_HOME="$out"
  NUM_CORES="$cores")

# Fresh start
rm -rf "$out/results" "$out/logs" "$out/reports" "$out/objects" "$equiv"
mkdir -p "$equiv/in"

# Synthesis with the flow's variables
echo "pnr $top: synthesis"
"${flow[@]}" YOSYS_EXE=gatesyn RUN_YOSYS_ARGS="--orfs" SYNTH_GATESYN_STAGES="$equiv/in/stages" \
  SYNTH_GATESYN_TCL="$root/tools/pnr_synth.tcl" run-yosys > "$out/synth.log" 2>&1
cp "$results/1_synth.sdc" "$results/1_2_yosys.sdc"

# Reference for the equivalence check, at the same parameters
"${flow[@]}" YOSYS_EXE=gatesyn RUN_YOSYS_ARGS="--orfs -ref $equiv/in/ref.v" \
  SYNTH_GATESYN_TCL="$root/tools/pnr_synth.tcl" run-yosys > "$out/reference.log" 2>&1

# Layout from the netlist; -o keeps the flow from synthesizing again
echo "pnr $top: layout"
status=0
"${flow[@]}" OPENROAD_EXE="$(command -v laypnr)" -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  finish > "$out/flow.log" 2>&1 || status=$?
if [[ $status -ne 0 ]]; then
  echo "pnr $top: layout failed ($status), see $out/flow.log" >&2
  exit 1
fi

# Equivalence of the routed netlist
echo "pnr $top: equivalence"
cp "$results/6_final.v" "$equiv/in/net.v"
"${flow[@]}" print-WC_LIB_FILES > "$out/libs.txt"
libs=$(sed -n 's/^WC_LIB_FILES: //p' "$out/libs.txt")
# An x in the reference (a read past the end of an array, say) lets any value pass, since the netlist
# may hold anything there. Otherwise the netlist must agree with every value the reference can take.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$equiv/in/ref.v.found"; then
  golden_x=dont_care
  grep -E '^(x|undriven|full_case|parallel_case|warning) ' "$equiv/in/ref.v.found" > "$out/equiv_dont_care.txt"
fi
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo -n "liberty_files: ["
  first=1
  for lib in $libs; do
    [[ $first -eq 1 ]] || echo -n ", "
    echo -n "'$lib'"
    first=0
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['i_clk']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: 900"
  echo "threads: $cores"
  echo "report_json: report.json"
} > "$equiv/job.yaml"
status=0
(cd "$equiv" && eqcheck --config job.yaml) > "$out/equiv.log" 2>&1 || status=$?
echo "$status" > "$out/equiv_exit"
if [[ $status -ne 0 ]]; then
  echo "pnr $top: equivalence check ended with $status, see $out/equiv.log" >&2
  exit 1
fi
echo "pnr $top: done"
