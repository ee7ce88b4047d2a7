#!/usr/bin/env bash
# Gate-level runs of a netlist on Poppy: one cocotb test, a plain testbench and a reset from unknown values
set -euo pipefail

top=""
netlist=""
out=""
module=""
pythonpath=""
reset_tb=""
tb=""
plusargs=()
rtl=0
memory_limit=12000
report_seconds=60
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
    --tb) tb="$2"; shift 2 ;;
    --plusarg) plusargs+=("$2"); shift 2 ;;
    --rtl) rtl=1; shift ;;
    --memory-limit) memory_limit="$2"; shift 2 ;;
    --report-seconds) report_seconds="$2"; shift 2 ;;
    --seed) seed="$2"; shift 2 ;;
    --filter) filter="$2"; shift 2 ;;
    --threads) threads="$2"; shift 2 ;;
    --) shift; break ;;
    *) echo "gate.sh: unknown option $1" >&2; exit 2 ;;
  esac
done
[[ -n "$top" && -n "$out" && ( -n "$netlist" || $rtl -eq 1 ) ]] \
  || { echo "gate.sh: --top, --out and --netlist or --rtl are required" >&2; exit 2; }
[[ -n "$module" || -n "$reset_tb" || -n "$tb" ]] \
  || { echo "gate.sh: --module, --tb or --reset-tb is required" >&2; exit 2; }
[[ $rtl -eq 0 || ( -z "$module" && -z "$reset_tb" ) ]] \
  || { echo "gate.sh: --rtl runs only a plain testbench" >&2; exit 2; }
if [[ $rtl -eq 1 ]]; then
  design=()
else
  [[ -f "$netlist" ]] || { echo "gate: no netlist $netlist, run its synthesis or layout first" >&2; exit 1; }
  cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
  design=(-nospecify "$cells"/empty.v "$cells"/asap7sc7p5t_*_RVT_*.v "$netlist")
fi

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
  env "${test_env[@]}" tools/sim.sh --top "$top" --cocotb --seed "$seed" --threads "$threads" -- "$@" \
    "${design[@]}" >"$out/test.log" 2>&1 || status=1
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

# Plain testbench, judged by its exit status and its one result line. The simulator runs in a session
# of its own, so that its memory can be summed and the run stopped past the limit.
if [[ -n "$tb" ]]; then
  tb_top="$(basename "$tb" .sv)"
  log="$out/tb.log"
  echo "gate: $top testbench $tb_top on the $([[ $rtl -eq 1 ]] && echo RTL || echo netlist), memory limit $memory_limit MB"
  start=$SECONDS
  setsid poppy sim --top "$tb_top" --timescale 1ns/1ps --seed "$seed" --threads "$threads" \
    --build-threads "$threads" "$@" "${design[@]}" "$tb" "${plusargs[@]}" >"$log" 2>&1 &
  pid=$!
  peak=0
  over=0
  built=""
  last_report=$SECONDS
  while kill -0 "$pid" 2>/dev/null; do
    sleep 2

    # The first line of the testbench marks the end of the build
    if [[ -z "$built" && -s "$log" ]]; then
      built=$((SECONDS - start))
      echo "gate: $top testbench built and started after $built s"
    fi
    # Poppy forks copies of itself that share most pages, so count each page once by its share (Pss)
    rss=0
    for process in $(ps -o pid= --sid "$pid" 2>/dev/null || true); do
      share=$(awk '/^Pss:/ { print int($2 / 1024) }' "/proc/$process/smaps_rollup" 2>/dev/null || true)
      rss=$((rss + ${share:-0}))
    done
    [[ $rss -gt $peak ]] && peak=$rss
    if [[ $rss -gt $memory_limit ]]; then
      echo "gate: $top testbench at $rss MB after $((SECONDS - start)) s, past the limit, stopped"
      kill -- -"$pid" 2>/dev/null || true
      over=1
      break
    fi
    if [[ $((SECONDS - last_report)) -ge $report_seconds ]]; then
      last_report=$SECONDS
      progress=$( (grep -E '^gate top: cycle ' "$log" || true) | tail -n 1)
      echo "gate: $((SECONDS - start)) s, $rss MB now, $peak MB peak${progress:+, $progress}"
    fi
  done
  code=0
  wait "$pid" || code=$?
  seconds=$((SECONDS - start))
  result=$( (grep -E '^gate top: (PASS|FAIL)' "$log" || true) | head -n 1)
  cycles=$(echo "$result" | grep -oE '(after|at cycle) [0-9]+' | grep -oE '[0-9]+' || true)
  [[ -n "$cycles" ]] || cycles=$( (grep -oE '^gate top: cycle [0-9]+' "$log" || true) | tail -n 1 | grep -oE '[0-9]+$' || true)
  speed=""
  if [[ -n "$cycles" && -n "$built" && $seconds -gt $built ]]; then
    speed=$(awk -v c="$cycles" -v s="$((seconds - built))" 'BEGIN { printf "%.1f", c / s }')
  fi
  summary="gate: $top testbench ran for $seconds s (${built:-?} s to build), peak $peak MB, exit status $code"
  echo "$summary${cycles:+, $cycles cycles}${speed:+ at $speed cycles a second}"
  echo "${result:-gate: $top testbench ended without its result line}"
  if [[ $over -eq 1 || $code -ne 0 || "$result" != "gate top: PASS"* ]]; then
    grep -E -A 2 'Error|error' "$log" | head -n 20 || true
    echo "gate: $top testbench failed"
    status=1
  fi
fi

# Reset from unknown register values, in four states
if [[ -n "$reset_tb" ]]; then
  echo "gate: $top reset from unknown values"
  reset_top="$(basename "$reset_tb" .sv)"
  if poppy sim --top "$reset_top" --timescale 1ns/1ps --seed "$seed" --threads "$threads" \
       --build-threads "$threads" "$@" "${design[@]}" "$reset_tb" >"$out/reset.log" 2>&1; then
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
