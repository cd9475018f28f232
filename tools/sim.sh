#!/usr/bin/env bash
# Run one simulation: sim.sh OUTDIR FILELIST TOP SEED [PLUSARGS...]
set -euo pipefail
out=$1 filelist=$2 top=$3 seed=$4
shift 4
mkdir -p "$out"

# +xstart starts every register unknown instead of from random values
start=(-initreg "random:$seed")
args=()
for arg in "$@"; do
  if [[ $arg == +xstart ]]; then
    start=()
  else
    args+=("$arg")
  fi
done
exec poppy sim -f "$filelist" --top "$top" --seed "$seed" "${start[@]}" \
  --cache "$out/cache" "${args[@]}"
