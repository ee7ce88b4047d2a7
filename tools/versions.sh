#!/usr/bin/env bash
# Print the version of every tool, failing on a missing one
set -uo pipefail

status=0

# Print one version line
show() {
  local name="$1"
  shift
  if ! command -v "$1" >/dev/null 2>&1; then
    echo "$name: missing"
    status=1
    return
  fi
  echo "$name: $("$@" 2>&1 | head -n 1)"
}

show "lint" verilator --version
show "lint" slang --version
show "simulator" poppy --version
show "synthesis" gatesyn --version
show "router" laypnr -version
show "equivalence" eqcheck --version
show "cocotb" cocotb-config --version
show "python" python3 --version
exit $status
