#!/usr/bin/env bash
# Simulator run for one test
set -euo pipefail

top=""
cocotb=0
seed=1
threads=1
random_init=""
options=()
while [[ $# -gt 0 ]]; do
  case "$1" in
    --top) top="$2"; shift 2 ;;
    --cocotb) cocotb=1; shift ;;
    --param) options+=(-G "$2"); shift 2 ;;
    --define) options+=(-D "$2"); shift 2 ;;
    --seed) seed="$2"; shift 2 ;;
    --threads) threads="$2"; shift 2 ;;
    --random-init) random_init="$2"; shift 2 ;;
    --) shift; break ;;
    *) echo "sim.sh: unknown option $1" >&2; exit 2 ;;
  esac
done
[[ -n "$top" ]] || { echo "sim.sh: --top is required" >&2; exit 2; }

options+=(--top "$top" --timescale 1ns/1ps --seed "$seed" --threads "$threads" --build-threads "$threads")

# Start the top from a random two-state value in every register and memory word
if [[ -n "$random_init" ]]; then
  options+=(--two-state="random:$random_init" --two-state-module "$top")
fi

# The caller sets the cocotb variables of the test (modules, paths, results file, seed)
if [[ $cocotb -eq 1 ]]; then
  COCOTB_TOPLEVEL="$top"
  PYGPI_PYTHON_BIN="$(command -v python3)"
  GPI_USERS="$(cocotb-config --libpython);$(cocotb-config --pygpi-entry-point)"
  export COCOTB_TOPLEVEL PYGPI_PYTHON_BIN GPI_USERS
  options+=(-vpi "$(cocotb-config --lib-name-path vpi icarus)")
fi

exec poppy sim "${options[@]}" "$@"
