"""apply.py FILE LINE OLD NEW: replace the drawn line, found by number or, if edits above it have
moved it, by its text. Exits 1 when the line is gone."""
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]) - 1, sys.argv[3], sys.argv[4]
with open(path, encoding="utf-8") as handle:
    lines = handle.read().split("\n")
if number >= len(lines) or lines[number].strip() != old:
    found = [index for index, text in enumerate(lines) if text.strip() == old]
    if len(found) != 1:
        sys.exit(1)
    number = found[0]
indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
lines[number] = indent + new
with open(path, "w", encoding="utf-8") as handle:
    handle.write("\n".join(lines))
