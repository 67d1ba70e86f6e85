#!/usr/bin/env bash
# Verilator line coverage of the cocotb suites, from the repository root, in two steps:
#   coverage_suite.sh build --top T --out B [--jobs J] -- files..
#   coverage_suite.sh run --suite S --top T --build B --seed N --modules 'm..' --dir D --out O [--timeout S]
# These are the builds and runs of verilator_suite.sh with its --coverage option: a build shared by every suite with
# the same top and files, and runs that leave coverage.dat beside their results.
set -euo pipefail
[[ $# -gt 0 ]] || { echo "usage: $0 build|run options.. (see verilator_suite.sh)" >&2; exit 2; }
mode=$1
shift
exec "$(dirname "$0")/verilator_suite.sh" "$mode" --coverage "$@"
