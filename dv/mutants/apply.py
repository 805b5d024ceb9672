#!/usr/bin/env python3
"""Apply one row of mutants.tsv to a file of a copy of the tree."""
import sys

# The line number is where the text was drawn. A line that has moved since is found by its
# text, the occurrence nearest the drawn number. Prints the line changed, or 0 when the text
# is gone, in which case the file is left as it was.
path, old, new, drawn = sys.argv[1], sys.argv[2], sys.argv[3], int(sys.argv[4])
with open(path) as source:
    lines = source.read().split("\n")
hits = [index + 1 for index, text in enumerate(lines) if text.strip() == old]
if not hits:
    print(0)
    sys.exit(0)
found = min(hits, key=lambda number: abs(number - drawn))
lines[found - 1] = lines[found - 1].replace(old, new, 1)
with open(path, "w") as source:
    source.write("\n".join(lines))
print(found)
