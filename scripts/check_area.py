#!/usr/bin/env python3
# =============================================================================
# check_area.py : cell count of one synthesized build against its target
# =============================================================================
# Usage: scripts/check_area.py STAT TOP [CONFIG]
import re
import sys
from pathlib import Path

# A build passes with fewer standard cells than its figure and exactly MACROS
# SRAM macros. The split-lock configuration has no target and is only reported.
TARGETS = {
    "ksl_dual_top": 30000,
    "ksl_triple_top": 38000,
    "ksl_dual_split": None,
}
MACROS = 1
MACRO = re.compile(r"RM_IHPSG13_1P_\w+$")
STANDARD = re.compile(r"sg13g2_\w+$")

# Line forms of the Yosys stat report
TITLE = re.compile(r"^\d+\. Printing statistics\.$")
MODULE = re.compile(r"^=== (\S+) ===$")
RULER = re.compile(r"^\s*[|+]")
COUNT = re.compile(r"^\s*(\d+)\s+(\S+)\s+(\S.*)$")
CHIP_AREA = re.compile(r"^\s*(Chip area for module |of which used for sequential elements: )")


def verdict(name, state, figure):
    print(f"{state:<5} {'area ' + name:<28} {figure}")


def fail(name, reason):
    verdict(name, "FAIL", reason)
    sys.exit(1)


# -----------------------------------------------------------------------------
# Build and report
# -----------------------------------------------------------------------------
if len(sys.argv) not in (3, 4):
    sys.exit("usage: check_area.py STAT TOP [CONFIG]")
path, top = Path(sys.argv[1]), sys.argv[2]
config = sys.argv[3] if len(sys.argv) == 4 else ""
name = {"": top, "split": "ksl_dual_split"}.get(config, f"{top} CONFIG={config}")
if name not in TARGETS:
    fail(name, "no target for this build")

try:
    text = path.read_text()
except OSError as error:
    fail(name, f"report unreadable: {error}")

# -----------------------------------------------------------------------------
# Cell lines of the flat top
# -----------------------------------------------------------------------------
# Every line must take one of the known forms, and the cell types must add up
# to the total, so that a change of format fails rather than miscounts.
modules, totals, types = [], [], {}
in_cells = False
for number, line in enumerate(text.splitlines(), 1):
    if not line.strip():
        in_cells = False
        continue
    module, count = MODULE.match(line), COUNT.match(line)
    if module:
        modules.append(module[1])
    elif count and count[3] == "cells":
        totals.append(int(count[1]))
        in_cells = True
    elif count and in_cells:
        if count[3] in types:
            fail(name, f"cell type {count[3]} twice, line {number}")
        types[count[3]] = int(count[1])
    elif not (count or TITLE.match(line) or RULER.match(line) or CHIP_AREA.match(line)):
        fail(name, f"unparsed line {number} of {path.name}: {line.strip()}")

if modules != [top]:
    fail(name, f"expected the one flat module {top}, found {', '.join(modules) or 'none'}")
if len(totals) != 1 or not types:
    fail(name, f"{len(totals)} cells lines and {len(types)} cell types in {path.name}")
if sum(types.values()) != totals[0]:
    fail(name, f"cell types add up to {sum(types.values())}, cells line says {totals[0]}")

# -----------------------------------------------------------------------------
# Figure against the target
# -----------------------------------------------------------------------------
# A cell of neither kind means the netlist was not mapped to the library.
unmapped = [kind for kind in types if not (MACRO.match(kind) or STANDARD.match(kind))]
if unmapped:
    fail(name, f"cells not mapped to the library: {', '.join(sorted(unmapped))}")
macros = sum(count for kind, count in types.items() if MACRO.match(kind))
cells = totals[0] - macros
target = TARGETS[name]
figure = f"{cells} standard cells, {macros} SRAM macro{'' if macros == 1 else 's'}"
if target is None:
    verdict(name, "INFO", f"{figure}, no target")
    sys.exit(0)
passed = cells < target and macros == MACROS
verdict(name, "PASS" if passed else "FAIL",
        f"{figure}, target under {target} cells and {MACROS} macro")
sys.exit(0 if passed else 1)
