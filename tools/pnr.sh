#!/usr/bin/env bash
# Lay out one unit and prove the routed netlist equal to its RTL: pnr.sh UNIT OUTDIR [THREADS]
set -uo pipefail

unit=$1
out_dir=$(realpath -m "$2")
threads=${3:-$(nproc)}
root=$PWD

: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"
for tool in gatesyn laypnr eqcheck; do
  command -v "$tool" >/dev/null || { echo "pnr $unit: missing tool $tool"; exit 1; }
done

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
macro_libs=("$lib_dir/fakeram7_2048x39.lib" "$lib_dir/fakeram7_256x32.lib" "$lib_dir/fakeram7_256x256.lib")
cell_libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
             SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  cell_libs+=("$lib_dir/asap7sc7p5t_$group")
done

if grep -qE "/$unit\.v\$" rtl/mch_ofdm_sync.f && ! grep -qE "/$unit\.v\$" rtl/mch_ofdm_rx.f; then
  filelist=rtl/mch_ofdm_sync.f
else
  filelist=rtl/mch_ofdm_rx.f
fi

rm -rf "$out_dir"
mkdir -p "$out_dir"

# synthesis, with the stages that guide the equivalence check
echo "pnr $unit: synthesis"
if ! tools/synth.sh "$unit" "$out_dir/synth" "$threads" high 4096 "$out_dir/synth/stages" >"$out_dir/synth.out" 2>&1; then
  cat "$out_dir/synth.out"
  echo "pnr $unit: synthesis failed"
  exit 1
fi

# stock flow on laypnr from the synthesized netlist, to the routed and reported design
echo "pnr $unit: layout"
mkdir -p "$out_dir/flow"
flow_status=0
(cd "$out_dir/flow" && make -f "$FLOW_HOME/Makefile" \
   DESIGN_CONFIG="$root/pnr/config.mk" \
   PNR_UNIT="$unit" \
   WORK_HOME="$out_dir/flow" \
   SYNTH_NETLIST_FILES="$out_dir/synth/$unit.v" \
   OPENROAD_EXE="$(command -v laypnr)" \
   NUM_CORES="$threads" \
   finish) >"$out_dir/flow.log" 2>&1 || flow_status=$?
if [[ $flow_status -ne 0 ]]; then
  grep -E '^\[ERROR|^Error|Error [0-9]' "$out_dir/flow.log" | head -20
  echo "pnr $unit: layout failed (exit $flow_status), see $out_dir/flow.log"
  exit 1
fi

# Equivalence of the routed netlist. eqcheck refuses symbolic links and inputs in its
# working folder, so the inputs are copied one folder below it.
echo "pnr $unit: equivalence"
eq_dir=$out_dir/eq
mkdir -p "$eq_dir/in"
cp "$out_dir/flow/results/asap7/$unit/base/6_final.v" "$eq_dir/in/net.v"
cp -r "$out_dir/synth/stages" "$eq_dir/in/stages"
lib_options=()
for library in "${macro_libs[@]}"; do
  lib_options+=(--lib "$library")
done
if ! gatesyn ref --top "$unit" "${lib_options[@]}" -o "$eq_dir/in/ref.v" --findings "$eq_dir/in/findings.txt" \
       -D MCH_ASAP7_MACROS -f "$filelist" >"$eq_dir/ref.log" 2>&1; then
  cat "$eq_dir/ref.log"
  echo "pnr $unit: no reference for the equivalence check"
  exit 1
fi

# An x in the RTL (a don't-care default) may take any value in the netlist.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$eq_dir/in/findings.txt"; then
  golden_x=dont_care
fi

quoted_libs=$(printf "'%s', " "${cell_libs[@]}" "${macro_libs[@]}")
cat >"$eq_dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: ${PNR_EQ_BUDGET:-3600}
threads: $threads
JOB
eq_status=0
(cd "$eq_dir" && eqcheck --config job.yaml) >"$eq_dir/eqcheck.out" 2>&1 || eq_status=$?
echo "$eq_status" >"$eq_dir/exit.txt"
if [[ $eq_status -ne 0 ]]; then
  grep -E 'Verdict' "$eq_dir/eqcheck.out" || tail -5 "$eq_dir/eqcheck.out"
  echo "pnr $unit: equivalence not proved (exit $eq_status)"
  exit 1
fi
echo "pnr $unit: done"
