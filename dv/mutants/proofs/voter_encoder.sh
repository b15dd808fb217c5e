#!/usr/bin/env bash
# =============================================================================
# voter_encoder.sh : mutant row equal to the voter's encoder, by SAT
# =============================================================================
# Usage: dv/mutants/proofs/voter_encoder.sh ROW
# The voter reads its lowest-field encoder only through the function's
# result, so the mutant is equivalent when the mutated function equals the
# original for every input. Both copies are cut from rtl/ksl_voter.v, the
# row's fault is applied to one, and Yosys proves the miter of the two.
set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
TABLE=$ROOT/dv/mutants/table.csv
row=${1:?row number}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

python3 - "$ROOT" "$TABLE" "$row" "$work" <<'PYEOF'
import sys
root, table, row, work = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4]
sys.path.insert(0, f"{root}/dv/mutants/proofs")
import table_row
path, line, old, new, source = table_row.load(root, table, row)
start = next(i for i, text in enumerate(source) if text.startswith('  function [ENC_W:0] encode_lowest;'))
end = next(i for i in range(start, len(source)) if source[i].strip() == 'endfunction')
if not start < line - 1 < end:
    sys.exit(f"row {row} is not inside the encoder function")
params = [text for text in source if text.strip().startswith('localparam integer') and '=' in text][:6]
for name in ('gold', 'gate'):
    body = list(source[start:end + 1])
    if name == 'gate':
        body[line - 1 - start] = new
    open(f"{work}/{name}.v", 'w').write('\n'.join(
        ['`include "ksl_defs.vh"',
         f'module {name} (',
         '    input  wire [`KSL_FIELD_N-1:0]     flag,',
         '    input  wire [2*`KSL_FIELD_N-1:0]   copy,',
         '    output wire [`KSL_FIELD_IDX_W+2:0] code',
         ');'] + params + body +
        ['  assign code = encode_lowest(flag, copy);', 'endmodule', '']))
PYEOF

cat > "$work/miter.ys" <<YSEOF
read_slang -I $ROOT/rtl/include $work/gold.v $work/gate.v --top gold --top gate
proc
opt_clean
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
sat -verify -prove-asserts miter
YSEOF
yosys -q "$work/miter.ys"
echo "row $row: the mutated encoder equals the original for every input"
