#!/usr/bin/env bash
# Writes the macro models for the prover into DIR
#   dv/formal/prover_models.sh DIR
set -euo pipefail

[[ $# -eq 1 ]] || { echo "usage: $0 DIR" >&2; exit 2; }
root=$(cd "$(dirname "$0")/../.." && pwd)
models=$1
mkdir -p "$models"

# The prover is two-valued, so the unknown-value checks are taken as false. Each model is written through a
# temporary file, because proofs run side by side.
for model in "$root"/dv/models/fakeregfile_*.sv; do
  temporary=$(mktemp "$models/.model.XXXXXX")
  sed 's/\$isunknown([A-Za-z_]*)/1'"'"'b0/g' "$model" > "$temporary"
  mv "$temporary" "$models/$(basename "$model")"
done
if grep -q '\$isunknown' "$models"/*.sv; then
  echo "formal: a macro model kept an unknown-value check the prover cannot read" >&2
  exit 1
fi
