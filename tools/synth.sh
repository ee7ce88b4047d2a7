#!/usr/bin/env bash
# Synthesis of one top with the ASAP7 slow-corner libraries
set -euo pipefail

top=""
out=""
sdc=""
models=""
threads=4
paths=2000
stages=""
defines=()
params=()
groups=()
while [[ $# -gt 0 ]]; do
  case "$1" in
    --top) top="$2"; shift 2 ;;
    --out) out="$2"; shift 2 ;;
    --sdc) sdc="$2"; shift 2 ;;
    --define) defines+=("$2"); shift 2 ;;
    --param) params+=("$2"); shift 2 ;;
    --models) models="$2"; shift 2 ;;
    --group) groups+=("$2"); shift 2 ;;
    --threads) threads="$2"; shift 2 ;;
    --paths) paths="$2"; shift 2 ;;
    --stages) stages="$2"; shift 2 ;;
    --) shift; break ;;
    *) echo "synth.sh: unknown option $1" >&2; exit 2 ;;
  esac
done
[[ -n "$top" && -n "$out" && -n "$sdc" ]] || { echo "synth.sh: --top, --out and --sdc are required" >&2; exit 2; }
[[ ${#groups[@]} -gt 0 ]] || { echo "synth.sh: at least one --group is required" >&2; exit 2; }

# Find the platform through the environment
platform="${PLATFORM_DIR:-${FLOW_HOME:+$FLOW_HOME/platforms/asap7}}"
if [[ -z "$platform" || ! -d "$platform/lib/NLDM" ]]; then
  echo "synthesis: no ASAP7 platform, set FLOW_HOME or PLATFORM_DIR" >&2
  exit 1
fi

rm -rf "$out"
mkdir -p "$out"

# Refuse latches, loops and undriven or multiply driven nets in the build that is synthesized
lint_options=(--top "$top")
for define in "${defines[@]}"; do
  lint_options+=(--define "$define")
done
for param in "${params[@]}"; do
  lint_options+=(--param "$param")
done
[[ -n "$models" ]] && lint_options+=(--models "$models")
echo "synthesis: $top chip rules"
if ! tools/elab.sh "${lint_options[@]}" -- "$@" >"$out/lint.log" 2>&1; then
  cat "$out/lint.log"
  exit 1
fi

export SYNTH_TOP="$top" SYNTH_OUT="$out" SYNTH_SDC="$sdc" SYNTH_PLATFORM="$platform"
export SYNTH_THREADS="$threads" SYNTH_PATHS="$paths" SYNTH_STAGES="$stages"
export SYNTH_DEFINES="${defines[*]}" SYNTH_PARAMS="${params[*]}" SYNTH_GROUPS="${groups[*]}" SYNTH_SOURCES="$*"

echo "synthesis: $top started"
start=$SECONDS
status=0
gatesyn tools/synth.tcl >"$out/synth.log" 2>&1 || status=$?
if [[ $status -ne 0 ]]; then
  tail -n 30 "$out/synth.log"
  echo "synthesis: $top failed (exit $status)"
  exit 1
fi
grep -E '^(Warning|Note: \[FLOW-04[06]\])' "$out/synth.log" || true
echo "synthesis: $top done in $((SECONDS - start)) s"
