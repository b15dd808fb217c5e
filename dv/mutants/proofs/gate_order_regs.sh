#!/usr/bin/env bash
# =============================================================================
# gate_order_regs.sh : mutant row equal to the gate's request order, by SAT
# =============================================================================
# Usage: dv/mutants/proofs/gate_order_regs.sh ROW
# The commit gate keeps the order of its waiting load and store in three
# registers and reads them only through write_first and load_first. The
# script checks that, cuts the registers and the two assigns from
# rtl/ksl_commit_gate.v into a gold and a mutated copy whose other inputs
# are free, and proves by temporal induction that both give the same order
# in every cycle after a reset. Equal orders keep every input equal, so the
# whole gate is then unchanged.
set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
TABLE=$ROOT/dv/mutants/table.csv
row=${1:?row number}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

python3 - "$ROOT" "$TABLE" "$row" "$work" <<'PYEOF'
import re, sys
root, table, row, work = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4]
sys.path.insert(0, f"{root}/dv/mutants/proofs")
import table_row
path, line, old, new, source = table_row.load(root, table, row)
if path != 'rtl/ksl_commit_gate.v':
    sys.exit(f"row {row} is not in the commit gate")

registers = ('ar_wait_reg', 'write_wait_reg', 'write_older_reg')
outputs = ('write_first', 'load_first')
word = lambda name: re.compile(r'(?<![\w$])' + name + r'(?![\w$])')

# the two assigns and the always block that writes the registers
assigns = [i for i, text in enumerate(source)
           if re.match(r'\s*assign\s+(write_first|load_first)\s*=', text)]
if len(assigns) != 2:
    sys.exit("the assigns of write_first and load_first were not found")
writer = [i for i, text in enumerate(source) if re.match(r'\s*write_older_reg\s*<=', text)]
start = max(i for i in range(writer[0]) if source[i].strip().startswith('always @(posedge clk)'))
depth, end = 0, None
for i in range(start, len(source)):
    depth += len(re.findall(r'\bbegin\b', source[i])) - len(re.findall(r'\bend\b', source[i]))
    if depth == 0 and i > start:
        end = i
        break
cut = set(assigns) | set(range(start, end + 1))
if line - 1 not in cut:
    sys.exit(f"row {row} is not in the gate's request-order logic")
block = source[start:end + 1]
for text in block:
    target = re.match(r'\s*(\w+)\s*<=', text)
    if target and target.group(1) not in registers:
        sys.exit(f"the order block also writes {target.group(1)}")

# the registers are read nowhere else in the gate
for i, text in enumerate(source):
    code = text.split('//')[0]
    if i in cut or re.match(r'\s*reg\b', code):
        continue
    for name in registers:
        if word(name).search(code):
            sys.exit(f"{name} is read outside the cut at line {i + 1}")

# every other name the cut reads is a free input
body = '\n'.join(source[i].split('//')[0] for i in sorted(cut))
names = set(re.findall(r'(?<![\w$`\'])[A-Za-z_]\w*', body))
keywords = {'assign', 'always', 'posedge', 'begin', 'end', 'if', 'else'}
inputs = sorted(names - keywords - set(registers) - set(outputs) - {'clk'})
for name in inputs:
    if re.search(r'\[', ''.join(t for t in source if re.search(r'\b(wire|input|reg)\b.*\b' + name + r'\b', t))):
        sys.exit(f"input {name} of the cut is a vector")
for name in ('gold', 'gate'):
    lines = list(source)
    if name == 'gate':
        lines[line - 1] = new
    open(f"{work}/{name}.v", 'w').write('\n'.join(
        [f'module {name} (', '    input wire clk,'] +
        [f'    input wire {i},' for i in inputs] +
        ['    output wire write_first,', '    output wire load_first', ');'] +
        [f'  reg {r};' for r in registers] +
        [lines[i] for i in sorted(cut)] + ['endmodule', '']))
open(f"{work}/reset", 'w').write('rst_n' if 'rst_n' in inputs else '')
PYEOF

[ "$(cat "$work/reset")" = rst_n ] || { echo "the order registers have no rst_n" >&2; exit 1; }
cat > "$work/miter.ys" <<YSEOF
read_verilog $work/gold.v $work/gate.v
proc
opt_clean
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
sat -verify -tempinduct -prove-asserts -seq 1 -set-at 1 in_rst_n 0 -maxsteps 8 miter
YSEOF
yosys -q "$work/miter.ys"
echo "row $row: the mutated request order equals the original in every cycle after a reset"
