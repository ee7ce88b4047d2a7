#!/usr/bin/env bash
# Gate-level runs of a unit netlist on Poppy: one cocotb test and a reset from unknown values
set -euo pipefail

top=""
netlist=""
out=""
module=""
pythonpath=""
reset_tb=""
seed=1
filter=""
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
    --) shift; break ;;
    *) echo "gate.sh: unknown option $1" >&2; exit 2 ;;
  esac
done
[[ -n "$top" && -n "$netlist" && -n "$out" && -n "$module" && -n "$reset_tb" ]] \
  || { echo "gate.sh: --top, --netlist, --out, --module and --reset-tb are required" >&2; exit 2; }
[[ -f "$netlist" ]] || { echo "gate: no netlist $netlist, run the layout of the unit first" >&2; exit 1; }
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
cell_models=("$cells"/empty.v "$cells"/asap7sc7p5t_*_RVT_*.v)

rm -rf "$out"
mkdir -p "$out"
status=0

# Unit test on the netlist, judged by its results file
echo "gate: $top test $module${filter:+ ($filter)} on the netlist"
results="$out/results.xml"
test_env=(COCOTB_TEST_MODULES="$module" COCOTB_RESULTS_FILE="$results" COCOTB_RANDOM_SEED="$seed"
  TDM_BUILD_DIR="$out" PYTHONPATH="$pythonpath${PYTHONPATH:+:$PYTHONPATH}")
[[ -n "$filter" ]] && test_env+=(COCOTB_TEST_FILTER="$filter")
env "${test_env[@]}" tools/sim.sh --top "$top" --cocotb --seed "$seed" -- -nospecify "$@" "${cell_models[@]}" "$netlist" \
  >"$out/test.log" 2>&1 || status=1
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

# Reset from unknown register values, in four states
echo "gate: $top reset from unknown values"
reset_top="$(basename "$reset_tb" .sv)"
if poppy sim --top "$reset_top" --timescale 1ns/1ps --seed "$seed" -nospecify \
     "$@" "${cell_models[@]}" "$netlist" "$reset_tb" >"$out/reset.log" 2>&1; then
  grep '^gate reset' "$out/reset.log" || true
else
  grep -E 'gate reset|Error|error' "$out/reset.log" | head -n 20
  echo "gate: $top reset check failed"
  status=1
fi

[[ $status -eq 0 ]] && echo "gate: $top passed" || echo "gate: $top failed"
exit $status
