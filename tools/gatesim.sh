#!/usr/bin/env bash
# Simulate the synthesized netlist of one build from unknown state:
# gatesim.sh BUILD OUTDIR THREADS MEMORY_BITS TEST [NETLIST]
set -uo pipefail

build=$1
out_dir=$(realpath -m "$2")
threads=$3
memory_bits=$4
test_name=$5
netlist=${6:-}
short=${build#mch_ofdm_}

: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"
command -v poppy >/dev/null || { echo "gatesim $build: missing tool poppy"; exit 1; }

mkdir -p "$out_dir"

# synthesis of the whole build, unless a netlist is given
if [[ -z $netlist ]]; then
  echo "gatesim $build: synthesis"
  if ! tools/synth.sh "$build" "$out_dir/synth" "$threads" high "$memory_bits" >"$out_dir/synth.out" 2>&1; then
    cat "$out_dir/synth.out"
    echo "gatesim $build: synthesis failed"
    exit 1
  fi
  netlist=$out_dir/synth/$build.v
fi
[[ -s $netlist ]] || { echo "gatesim $build: no netlist $netlist"; exit 1; }

# kit cell models without timing, and the macro models
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
cells=("$cell_dir"/asap7sc7p5t_*_RVT_TT_*.v "$cell_dir/empty.v")
[[ ${#cells[@]} -eq 6 ]] || { echo "gatesim $build: expected five RVT cell models and empty.v"; exit 1; }
gate_files=("$netlist" "${cells[@]}" dv/models/*.v)

status=0

# reset from unknown state with idle inputs
reset_dir=$out_dir/reset
mkdir -p "$reset_dir"
echo "gatesim $build: reset from unknown state"
reset_defines=()
[[ $short == sync ]] && reset_defines=(-D MCH_GATE_SYNC)
poppy sim "${reset_defines[@]}" "${gate_files[@]}" dv/gate/mch_gate_reset.sv --top mch_gate_reset --seed 1 \
  -nospecify --threads "$threads" --cache "$reset_dir/cache" >"$reset_dir/run.log" 2>&1
reset_status=$?
if [[ $reset_status -eq 0 ]] && grep -q "TEST PASSED" "$reset_dir/run.log" && ! grep -q "TEST FAILED" "$reset_dir/run.log"; then
  echo "gatesim $build: reset PASSED, $(grep -o 'TEST PASSED.*' "$reset_dir/run.log")"
else
  tail -15 "$reset_dir/run.log"
  echo "gatesim $build: reset FAILED (exit $reset_status), see $reset_dir/run.log"
  status=1
fi

# one top-level test on the netlist, without the bound checkers of the RTL
line=$(grep -E "^$test_name[[:space:]]*\|" dv/tb/top.tests || true)
if [[ -z $line ]]; then
  echo "gatesim $build: no test $test_name in dv/tb/top.tests"
  exit 1
fi
IFS='|' read -r _ filelist top seed gen plusargs <<<"$line"
filelist=$(echo $filelist) top=$(echo $top) seed=$(echo $seed)
test_dir=$out_dir/$test_name
rm -rf "$test_dir"
mkdir -p "$test_dir"
echo "gatesim $build: $test_name"
gen=${gen//\{out\}/$test_dir}
if [[ $(echo $gen) != - ]] && ! bash -c "$gen" >"$test_dir/gen.log" 2>&1; then
  tail -5 "$test_dir/gen.log"
  echo "gatesim $build: vector generation failed"
  exit 1
fi
grep -vE '^-f rtl/' "$filelist" >"$test_dir/bench.f"
echo "+incdir+rtl/include" >>"$test_dir/bench.f"
plusargs=${plusargs//\{out\}/$test_dir}
plusargs=${plusargs//-f $test_dir\/checkers.f/}
# shellcheck disable=SC2086
poppy sim -f "$test_dir/bench.f" "${gate_files[@]}" --top "$top" --seed "$seed" -nospecify \
  --threads "$threads" --cache "$test_dir/cache" $plusargs >"$test_dir/run.log" 2>&1
test_status=$?
if [[ $test_status -eq 0 ]] && grep -q "TEST PASSED" "$test_dir/run.log" && ! grep -qE "TEST FAILED|Assertion failed|assertion failed" "$test_dir/run.log"; then
  echo "gatesim $build: $test_name PASSED"
else
  tail -15 "$test_dir/run.log"
  echo "gatesim $build: $test_name FAILED (exit $test_status), see $test_dir/run.log"
  status=1
fi
exit $status
