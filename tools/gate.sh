#!/usr/bin/env bash
# Gate-level runs of a netlist on Poppy: one cocotb test and a reset from unknown values
set -euo pipefail

top=""
netlist=""
out=""
module=""
pythonpath=""
reset_tb=""
seed=1
filter=""
threads=1
while [[ $# -gt 0 ]]; do
  case "$1" in
    --top) top="$2"; shift 2 ;;
    --netlist) netlist="$2"; shift 2 ;;
    --out) out="$2"; shift 2 ;;
    --module) module="$2"; shift 2 ;;
    --pythonpath) pythonpath="$2"; shift 2 ;;
    --reset-tb) reset_tb="$2"; shift 2 ;;
    --seed) seed="$2"; shift 2 ;;
    --filter) filter="$2"; shift 2 ;;
    --threads) threads="$2"; shift 2 ;;
    --) shift; break ;;
    *) echo "gate.sh: unknown option $1" >&2; exit 2 ;;
  esac
done
[[ -n "$top" && -n "$netlist" && -n "$out" ]] \
  || { echo "gate.sh: --top, --netlist and --out are required" >&2; exit 2; }
[[ -n "$module" || -n "$reset_tb" ]] || { echo "gate.sh: --module or --reset-tb is required" >&2; exit 2; }
[[ -f "$netlist" ]] || { echo "gate: no netlist $netlist, run its synthesis or layout first" >&2; exit 1; }
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
cell_models=("$cells"/empty.v "$cells"/asap7sc7p5t_*_RVT_*.v)

rm -rf "$out"
mkdir -p "$out"
status=0

# Unit test on the netlist, judged by its results file
if [[ -n "$module" ]]; then
  echo "gate: $top test $module${filter:+ ($filter)} on the netlist"
  results="$out/results.xml"
  test_env=(COCOTB_TEST_MODULES="$module" COCOTB_RESULTS_FILE="$results" COCOTB_RANDOM_SEED="$seed"
    TDM_BUILD_DIR="$out" PYTHONPATH="$pythonpath${PYTHONPATH:+:$PYTHONPATH}")
  [[ -n "$filter" ]] && test_env+=(COCOTB_TEST_FILTER="$filter")
  start=$SECONDS
  env "${test_env[@]}" tools/sim.sh --top "$top" --cocotb --seed "$seed" --threads "$threads" -- -nospecify "$@" \
    "${cell_models[@]}" "$netlist" >"$out/test.log" 2>&1 || status=1
  echo "gate: $top test ran for $((SECONDS - start)) s"
  if [[ ! -f "$results" ]]; then
    tail -n 20 "$out/test.log"
    echo "gate: $top test wrote no results"
    status=1
  else
    cases=$( (grep -o '<testcase' "$results" || true) | wc -l)
    failures=$( (grep -oE '<(failure|error)' "$results" || true) | wc -l)
    echo "gate: $top test $module, $cases cases, $failures failed"
    [[ $cases -gt 0 && $failures -eq 0 ]] || status=1
  fi
fi

# Reset from unknown register values, in four states
if [[ -n "$reset_tb" ]]; then
  echo "gate: $top reset from unknown values"
  reset_top="$(basename "$reset_tb" .sv)"
  if poppy sim --top "$reset_top" --timescale 1ns/1ps --seed "$seed" --threads "$threads" \
       --build-threads "$threads" -nospecify "$@" "${cell_models[@]}" "$netlist" "$reset_tb" >"$out/reset.log" 2>&1; then
    grep '^gate reset' "$out/reset.log" || true
    if ! grep -q '^gate reset: .* checked for' "$out/reset.log"; then
      echo "gate: $top reset check ended without its summary"
      status=1
    fi
  else
    grep -E 'gate reset|Error|error' "$out/reset.log" | head -n 20
    echo "gate: $top reset check failed"
    status=1
  fi
fi

[[ $status -eq 0 ]] && echo "gate: $top passed" || echo "gate: $top failed"
exit $status
