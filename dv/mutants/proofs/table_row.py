# =============================================================================
# table_row.py : one mutant row read for an equivalence proof
# =============================================================================
import csv
import sys


def load(root, table, row):
    """Return the row's path, line, old text, new text and the source lines."""
    rows = [r for r in csv.reader(l for l in open(table) if not l.startswith('#'))][1:]
    path, line, old, new = rows[row][0], int(rows[row][1]), rows[row][2], rows[row][3]
    source = open(f"{root}/{path}").read().splitlines()
    if source[line - 1] != old:
        sys.exit(f"row {row}: line {line} of {path} no longer holds the row's text")
    return path, line, old, new, source
