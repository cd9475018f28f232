#!/usr/bin/env bash
# Synthesize one build or unit at the slow corner: synth.sh TOP OUTDIR [THREADS [EFFORT [MEMORY_BITS [STAGES]]]]
set -euo pipefail

top=$1
out_dir=$2
threads=${3:-$(nproc)}
effort=${4:-high}
memory_bits=${5:-4096}
stages_dir=${6:-}
sdc=syn/mch_ofdm.sdc

: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"

# A build has its own file list, and a unit is read from the list that holds it.
if [[ -f rtl/$top.f ]]; then
  filelist=rtl/$top.f
elif grep -qE "/$top\.v\$" rtl/mch_ofdm_sync.f && ! grep -qE "/$top\.v\$" rtl/mch_ofdm_rx.f; then
  filelist=rtl/mch_ofdm_sync.f
else
  filelist=rtl/mch_ofdm_rx.f
fi

rm -rf "$out_dir"
mkdir -p "$out_dir"
log=$out_dir/synth.log

status=0
gatesyn tools/synth.tcl "$top" "$filelist" "$sdc" "$out_dir" "$threads" "$effort" "$memory_bits" "$stages_dir" >"$log" 2>&1 || status=$?
if [[ $status -ne 0 ]]; then
  grep -E '^ERROR' "$log" | head -20 || true
  echo "synth $top: synthesis failed (exit $status), see $log"
  exit 1
fi

# Every constraint must be read, so a dropped SDC line fails the run.
if grep -qE 'SDC-0' "$log"; then
  grep -E 'SDC-0' "$log"
  echo "synth $top: constraints not read cleanly, see $log"
  exit 1
fi

estimate=$(grep -E '\[FLOW-040\]' "$log" || true)
if [[ -z $estimate || ! -s $out_dir/summary.txt ]]; then
  echo "synth $top: no result in $log"
  exit 1
fi

# The estimate's slack counts the buffers and clock tree that layout adds,
# while the netlist's own slack (worst) takes ideal clocks and unrepaired nets.
if [[ $estimate =~ met\ with\ ([0-9.]+)\ ps ]]; then
  estimate_slack=${BASH_REMATCH[1]}
elif [[ $estimate =~ missed\ by\ ([0-9.]+)\ ps ]]; then
  estimate_slack=-${BASH_REMATCH[1]}
else
  echo "synth $top: unparsed result line: $estimate"
  exit 1
fi
printf '%s\testimate %s\n' "$(cat "$out_dir/summary.txt")" "$estimate_slack" | tee "$out_dir/result.txt"
