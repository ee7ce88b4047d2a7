#!/usr/bin/env bash
# Synthesis lint of one top with the chip rules
set -euo pipefail

top=""
options=()
while [[ $# -gt 0 ]]; do
  case "$1" in
    --top) top="$2"; shift 2 ;;
    --define) options+=(-D "$2"); shift 2 ;;
    --param) options+=(-G "$2"); shift 2 ;;
    # Macro models are read first and not judged
    --models) options+=(--ours "$2"); shift 2 ;;
    --) shift; break ;;
    *) echo "elab.sh: unknown option $1" >&2; exit 2 ;;
  esac
done
[[ -n "$top" ]] || { echo "elab.sh: --top is required" >&2; exit 2; }

# The chip rules refuse latches, loops and undriven or multiply driven nets. Warnings fail the run too.
log="$(mktemp)"
trap 'rm -f "$log"' EXIT
status=0
gatesyn lint --top "$top" --rules chip --no-latches "${options[@]}" "$@" >"$log" 2>&1 || status=$?
grep -v '^generated-by:' "$log" || true

if [[ $status -ne 0 ]]; then
  echo "elab: $top failed (exit $status)"
  exit 1
fi
if grep -q '^Warning:' "$log"; then
  echo "elab: $top has warnings"
  exit 1
fi
echo "elab: $top clean"
