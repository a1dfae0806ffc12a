#!/usr/bin/env python3
# =============================================================================
# apply.py : apply one table row to a copied source tree
# =============================================================================
"""Usage: apply.py FILE LINE OLD NEW. Exit 1 when the line is gone."""

import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")

if number > len(lines) or lines[number - 1].strip() != old:
    # A moved line is found by its text, nearest to its recorded number
    matches = [n for n, text in enumerate(lines, 1) if text.strip() == old]
    if not matches:
        sys.exit(1)
    number = min(matches, key=lambda n: abs(n - number))

text = lines[number - 1]
lines[number - 1] = text[:len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
