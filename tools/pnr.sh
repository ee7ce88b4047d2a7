#!/usr/bin/env bash
# Layout of one unit: synthesis, the stock flow on laypnr, eqcheck of the routed netlist
set -euo pipefail

unit=""
top=""
out=""
config=""
sdc=""
cores=4
threads=""
utilization=40
density=0.6
aspect=1
hold_buffers=""
models=""
defines=()
groups=()
while [[ $# -gt 0 ]]; do
  case "$1" in
    --unit) unit="$2"; shift 2 ;;
    --top) top="$2"; shift 2 ;;
    --out) out="$2"; shift 2 ;;
    --config) config="$2"; shift 2 ;;
    --sdc) sdc="$2"; shift 2 ;;
    --cores) cores="$2"; shift 2 ;;
    --threads) threads="$2"; shift 2 ;;
    --utilization) utilization="$2"; shift 2 ;;
    --density) density="$2"; shift 2 ;;
    --aspect) aspect="$2"; shift 2 ;;
    --hold-buffers) hold_buffers="$2"; shift 2 ;;
    --models) models="$2"; shift 2 ;;
    --define) defines+=("$2"); shift 2 ;;
    --group) groups+=("$2"); shift 2 ;;
    --) shift; break ;;
    *) echo "pnr.sh: unknown option $1" >&2; exit 2 ;;
  esac
done
[[ -n "$unit" && -n "$top" && -n "$out" && -n "$config" && -n "$sdc" ]] \
  || { echo "pnr.sh: --unit, --top, --out, --config and --sdc are required" >&2; exit 2; }
[[ -n "${FLOW_HOME:-}" && -d "$FLOW_HOME/platforms/asap7" ]] \
  || { echo "layout: no flow scripts, set FLOW_HOME" >&2; exit 1; }
platform="$FLOW_HOME/platforms/asap7"
threads="${threads:-$cores}"
library_dir="$platform/lib/NLDM"

start=$SECONDS
rm -rf "$out"
mkdir -p "$out/eq/in"
out="$(cd "$out" && pwd)"
config="$(cd "$(dirname "$config")" && pwd)/$(basename "$config")"
sdc="$(cd "$(dirname "$sdc")" && pwd)/$(basename "$sdc")"

# Synthesize with the stages that guide the equivalence check
synth_options=(--top "$top" --out "$out/syn" --sdc "$sdc" --threads "$threads" --stages "$out/eq/in/stages")
for define in "${defines[@]}"; do
  synth_options+=(--define "$define")
done
for group in "${groups[@]}"; do
  synth_options+=(--group "$group")
done
[[ -n "$models" ]] && synth_options+=(--models "$models")
echo "layout: $unit synthesis"
tools/synth.sh "${synth_options[@]}" -- "$@"
netlist="$out/syn/$top.v"

# Write the reference of the equivalence check, with the macros as boxes
reference_options=(--top "$top" -o "$out/eq/in/ref.v" --findings "$out/eq/ref_findings.txt")
for define in "${defines[@]}"; do
  reference_options+=(-D "$define")
done
for library in "$library_dir"/fake*.lib; do
  reference_options+=(--lib "$library")
done
echo "layout: $unit reference"
gatesyn ref "${reference_options[@]}" "$@" >"$out/eq/ref.log" 2>&1 \
  || { tail -n 20 "$out/eq/ref.log"; echo "layout: $unit reference failed"; exit 1; }

# Macros that the netlist instantiates
macros="$(grep -oE '\b(fakeram[0-9]*|fakeregfile)_[0-9]+x[0-9]+\b' "$netlist" | sort -u | tr '\n' ' ' || true)"
echo "layout: $unit macros: ${macros:-none}"

# Raise the cap on hold buffers where asked
# The flow has no setting for the cap of repair_timing, so the platform hook, which every stage sources
# before it reads the design, is wrapped by one that adds -max_buffer_percent to each timing repair.
flow_overrides=()
if [[ -n "$hold_buffers" ]]; then
  [[ "$hold_buffers" =~ ^[0-9]+$ && "$hold_buffers" -le 100 ]] \
    || { echo "pnr.sh: --hold-buffers takes a percentage from 0 to 100" >&2; exit 2; }
  platform_hook="$(env -u MAKEFLAGS -u MFLAGS make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" \
    WORK_HOME="$out/flow" print-PLATFORM_TCL 2>"$out/platform_hook.log")" \
    || { cat "$out/platform_hook.log"; echo "layout: $unit cannot read the platform hook" >&2; exit 1; }
  platform_hook="$(sed -n 's/^PLATFORM_TCL: *//p' <<<"$platform_hook")"
  hold_hook="$out/hold_buffers.tcl"
  {
    echo "# Hold repair with a cap of $hold_buffers % buffers"
    [[ -n "$platform_hook" ]] && echo "source {$platform_hook}"
    echo "if {[info procs ::repair_timing_helper] ne \"\" && [info procs ::repair_timing_helper_stock] eq \"\"} {"
    echo "  rename ::repair_timing_helper ::repair_timing_helper_stock"
    echo "  proc ::repair_timing_helper { args } {"
    echo "    ::repair_timing_helper_stock {*}\$args -max_buffer_percent $hold_buffers"
    echo "  }"
    echo "}"
  } >"$hold_hook"
  flow_overrides+=(PLATFORM_TCL="$hold_hook")
  echo "layout: $unit hold buffers up to $hold_buffers % of the cells"
fi

# Place and route through the stock flow
# Run the flow without the make flags of the caller. Under a parallel make the flow copies the
# constraints of a step before the step has written them, and fails.
echo "layout: $unit place and route on $cores cores"
flow_status=0
env -u MAKEFLAGS -u MFLAGS make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$out/flow" \
  OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$cores" \
  PNR_HOME="$(dirname "$config")" PNR_UNIT="$unit" PNR_TOP="$top" PNR_NETLIST="$netlist" \
  PNR_SDC="$sdc" PNR_MACROS="$macros" PNR_UTILIZATION="$utilization" PNR_DENSITY="$density" PNR_ASPECT="$aspect" \
  "${flow_overrides[@]}" finish >"$out/flow.log" 2>&1 || flow_status=$?
if [[ $flow_status -ne 0 ]]; then
  tail -n 30 "$out/flow.log"
  echo "layout: $unit place and route failed (exit $flow_status)"
  echo "runtime $((SECONDS - start))" >"$out/runtime.txt"
  exit 1
fi
results="$out/flow/results/asap7/$unit/base"

# Prove the routed netlist equal to the RTL, with every library that the netlist may use
cp "$results/6_final.v" "$out/eq/in/final.v"
libraries=""
for library in "$library_dir"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm_2*.lib* "$library_dir"/fake*.lib; do
  case "$library" in
    *.gz) gunzip -c "$library" >"$out/eq/in/$(basename "$library" .gz)"; library="$out/eq/in/$(basename "$library" .gz)" ;;
  esac
  libraries+="${libraries:+, }'in/$(basename "$library")'"
  [[ -f "$out/eq/in/$(basename "$library")" ]] || cp "$library" "$out/eq/in/"
done
cat >"$out/eq/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/final.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $cores
budget_wall_s: 3600
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF
echo "layout: $unit equivalence of the routed netlist"
eq_status=0
(cd "$out/eq" && eqcheck --config job.yaml >run.log 2>&1) || eq_status=$?
if [[ $eq_status -eq 0 ]]; then
  echo "equivalence pass" >"$out/eq/result.txt"
else
  echo "equivalence fail $eq_status" >"$out/eq/result.txt"
fi
tail -n 5 "$out/eq/run.log"
echo "runtime $((SECONDS - start))" >"$out/runtime.txt"
echo "layout: $unit done in $((SECONDS - start)) s, equivalence exit $eq_status"
[[ $eq_status -eq 0 ]]
