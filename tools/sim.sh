#!/usr/bin/env bash
# Run one simulation: sim.sh OUTDIR FILELIST TOP SEED [PLUSARGS...]
set -euo pipefail
out=$1 filelist=$2 top=$3 seed=$4
shift 4
mkdir -p "$out"
exec poppy sim -f "$filelist" --top "$top" --seed "$seed" -initreg "random:$seed" \
  --cache "$out/cache" "$@"
