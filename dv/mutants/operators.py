"""Fault operators for the one-line RTL mutants.

list FILE: print "file<TAB>line<TAB>class" for every line one of the operators applies to.
row FILE LINE CLASS TEST TABLE: append the table row for that line, using the first operator of
the fixed list that applies.
"""
import re
import sys

# fixed list, tried in this order
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("+ 1'b1", "- 1'b1"),
    ("+ 1", "- 1"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("~", ""),
    ("!", ""),
]

CONTROL = re.compile(r"valid|ready|state|count|credit|full|empty|grant|pop|push|issue|busy|"
                     r"pending|done|stall|drop|open|free|hold|fire|take")
SKIP = re.compile(r"^\s*(//|assert|assume|cover|property|\$|`|import|localparam|parameter|"
                  r"typedef|input|output|logic|module|end)")


def body(text):
    """The statement after a non-blocking assignment, so that '<=' itself is never mutated."""
    match = re.match(r"^(\s*[\w\[\]\.:\s]+?<=\s)(.*)$", text)
    if match:
        return match.group(1), match.group(2)
    return "", text


def mutate(text):
    head, tail = body(text)
    for old, new in OPERATORS:
        if old in tail:
            if old in ("!", "~") and not re.search(re.escape(old) + r"[\w(]", tail):
                continue
            if old == "!" and "!=" in tail and not re.search(r"![\w(]", tail):
                continue
            if old == "!":
                mutated = re.sub(r"!(?=[\w(])", "", tail, count=1)
            elif old == "~":
                mutated = re.sub(r"~(?=[\w(])", "", tail, count=1)
            else:
                mutated = tail.replace(old, new, 1)
            if mutated != tail:
                return head + mutated
    return None


def in_assertions(lines):
    flags = []
    inside = False
    for line in lines:
        if re.match(r"^\s*`ifndef\s+SYNTHESIS", line):
            inside = True
        flags.append(inside)
        if inside and re.match(r"^\s*`endif", line):
            inside = False
    return flags


def main():
    mode = sys.argv[1]
    path = sys.argv[2]
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    if mode == "list":
        skipped = in_assertions(lines)
        stripped = [text.strip() for text in lines]
        for number, text in enumerate(lines, start=1):
            if skipped[number - 1] or SKIP.match(text) or not text.strip():
                continue
            # a line must be found again by its text after edits above it
            if stripped.count(text.strip()) != 1:
                continue
            if mutate(text) is None:
                continue
            kind = "control" if CONTROL.search(text) else "data"
            print(f"{path}\t{number}\t{kind}")
        return
    number, kind, test, table = int(sys.argv[3]), sys.argv[4], sys.argv[5], sys.argv[6]
    text = lines[number - 1]
    new = mutate(text)
    with open(table, encoding="utf-8") as handle:
        rows = handle.read().strip().split("\n")
    # ids are never reused, so a row that left the table keeps its number
    last = max((int(row.split("\t")[0][1:]) for row in rows[1:]), default=0)
    row_id = f"M{last + 1:02d}"
    with open(table, "a", encoding="utf-8") as handle:
        handle.write("\t".join([row_id, path, str(number), kind, text.strip(), new.strip(), test])
                     + "\n")


if __name__ == "__main__":
    main()
