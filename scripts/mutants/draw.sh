#!/usr/bin/env bash
# Mutant draw
#
# Draws RTL lines with shuf and gives each one fault from the operator list. Rows are appended to the
# mutant table, so a later draw only adds rows. The draw is seeded, so running it again with the same
# tree and count gives the same rows.
set -euo pipefail

cd "$(dirname "$0")/../.."
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
count=${1:-30}
seed=${MUTANT_SEED:-teesdale}
units="ctl ingest qr lll state_buf search llr out"

# Data path lines compute on values, control lines steer handshakes, states, counters and flags
data_pattern='\*|>>>|<<<|\b(re|im)\b|metric|sum|prod|acc|norm|mant|llr|gain|y0|yred|y_red|centre|ped|diff|coef|sample|rdata|wdata|word|value|mu_|rot|sq'

# Pick statement lines that carry at least one operator of the list
candidates() {
  for unit in $units; do
    for file in rtl/"$unit"/*.sv; do
      [[ -e "$file" ]] || continue
      grep -nE '(<=|=)' "$file" \
        | grep -vE '^[0-9]+:\s*(//|\*|logic|localparam|parameter|input|output|typedef|module|import|genvar|`)' \
        | grep -E '==|!=|&&|\|\||[^<>=!]=[^=]| \+ | - |1'"'"'b[01]|>=| > |~|!' \
        | sed "s|^|$unit\t$file\t|" || true
    done
  done
}

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null
}

# Draw half the rows from control lines and half from data path lines
workdir=$(mktemp -d)
trap 'rm -rf "$workdir"' EXIT
candidates > "$workdir/all"
grep -vE "	[0-9]+:.*($data_pattern)" "$workdir/all" > "$workdir/control" || true
grep -E "	[0-9]+:.*($data_pattern)" "$workdir/all" > "$workdir/data" || true
shuf --random-source=<(random_source) "$workdir/control" | sed 's/^/control\t/' > "$workdir/control.drawn"
shuf --random-source=<(random_source) "$workdir/data" | sed 's/^/data\t/' > "$workdir/data.drawn"
echo "draw: $(wc -l < "$workdir/all") candidate lines, $(wc -l < "$workdir/control") control"

# Give the first lines of each shuffled list their fault and append the rows. MUTANT_CONTROL sets the
# control share of a later draw that replaces retired rows of one class.
control_count=${MUTANT_CONTROL:-$((count / 2))}
python3 scripts/mutants/operators.py "$table" "$workdir/control.drawn" "$control_count" "$workdir/data.drawn" "$((count - control_count))"
echo "draw: table has $(grep -cvE '^(#|id\b)' "$table") rows"
