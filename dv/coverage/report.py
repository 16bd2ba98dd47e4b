#!/usr/bin/env python3
"""Line, branch and cover point report from merged Verilator coverage data."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
RTL = Path("rtl")
MACROS = Path("rtl/macro")


class Problem(Exception):
    pass


def read_points(path):
    """Each point of the data file as a dict of its keys, with its count."""
    points = []
    with open(path, encoding="utf-8", errors="strict") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise Problem(f"{path}:{number}: line not understood: {line[:80]}")
            fields = {}
            for part in match.group(1).split("\x01")[1:]:
                key, sep, value = part.partition("\x02")
                if not sep:
                    raise Problem(f"{path}:{number}: field not understood: {part[:40]}")
                fields[key] = value
            for key in ("t", "f", "l"):
                if key not in fields:
                    raise Problem(f"{path}:{number}: point without '{key}'")
            points.append((fields, int(match.group(2))))
    if not points:
        raise Problem(f"{path}: no coverage points")
    return points


def unit_of(path, rtl_files):
    """The unit of a file is the shortest name prefix, at an underscore, that is a file of rtl/."""
    parts = path.stem.split("_")
    for count in range(1, len(parts) + 1):
        stem = "_".join(parts[:count])
        if stem in rtl_files:
            return stem
    return path.stem


def find(lines, text, start=0):
    return [index for index in range(start, len(lines)) if lines[index].strip() == text]


def read_exclusions(path):
    """Lines: FILE <tab> text of the first line <tab> [after TEXT | occurrence N | to TEXT <tab>..]
    reason."""
    exclusions = []
    for number, line in enumerate(Path(path).read_text(encoding="utf-8").splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        where = f"{path}:{number}"
        fields = [field.strip() for field in line.split("\t")]
        if len(fields) < 3 or not all(fields):
            raise Problem(f"{where}: want file, text, any of after, occurrence and to, and reason, "
                          "separated by tabs")
        if not re.fullmatch(r"rtl/[\w/.]+", fields[0]):
            raise Problem(f"{where}: file not understood: {fields[0]}")
        source, text = Path(fields[0]), fields[1]
        options = {}
        for field in fields[2:-1]:
            match = re.fullmatch(r"(after|to) (.+)|(occurrence) ([1-9]\d*)", field)
            if not match:
                raise Problem(f"{where}: '{field}' is not after TEXT, occurrence N or to TEXT")
            key = match.group(1) or match.group(3)
            if key in options:
                raise Problem(f"{where}: {key} is given twice")
            options[key] = (match.group(2) or match.group(4)).strip()
        if not source.is_file():
            raise Problem(f"{where}: {source} does not exist")
        lines = source.read_text(encoding="utf-8").splitlines()

        # the anchor narrows the search to the lines after it
        start, scope = 0, ""
        if "after" in options:
            anchors = find(lines, options["after"])
            if len(anchors) != 1:
                raise Problem(f"{where}: the anchor '{options['after']}' is found {len(anchors)} "
                              f"times in {source}, not once")
            start, scope = anchors[0] + 1, f" after line {anchors[0] + 1}"
        found = find(lines, text, start)
        nth = int(options.get("occurrence", 1 if "after" in options else 0))
        if not found:
            raise Problem(f"{where}: no line of {source}{scope} reads '{text}'")
        if nth > len(found):
            raise Problem(f"{where}: only {len(found)} lines of {source}{scope} read '{text}', "
                          f"so there is no occurrence {nth}")
        if nth:
            found = [found[nth - 1]]
        if len(found) > 1:
            numbers = ", ".join(str(index + 1) for index in found)
            raise Problem(f"{where}: lines {numbers} of {source} all read '{text}', so the rule "
                          "needs occurrence N or after TEXT")
        first = last = found[0]
        if "to" in options:
            ends = find(lines, options["to"], first + 1)
            if not ends:
                raise Problem(f"{where}: no line of {source} after line {first + 1} reads "
                              f"'{options['to']}'")
            last = ends[0]
        exclusions.append((str(source), first + 1, last + 1, fields[-1], number))
    return exclusions


def read_known(path):
    known = {}
    if Path(path).is_file():
        for line in Path(path).read_text(encoding="utf-8").splitlines():
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            name, _, reason = line.strip().partition(" ")
            known[name] = reason.strip()
    return known


def read_cover_list(path):
    """Lines: the bin's name as the data gives it (group.point.bin, or the cover property's scope)."""
    names = []
    for number, line in enumerate(Path(path).read_text(encoding="utf-8").splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        if len(line.split()) != 1:
            raise Problem(f"{path}:{number}: one bin name per line")
        names.append(line)
    if not names:
        raise Problem(f"{path}: lists no cover point")
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--holes")
    args = parser.parse_args()

    try:
        points = read_points(args.data)
        exclusions = read_exclusions(args.exclusions)
        known = read_known(args.known)
        listed = read_cover_list(args.points)
    except (OSError, UnicodeDecodeError, Problem) as error:
        print(f"FAIL  coverage report: {error}")
        return 1

    rtl_files = {path.stem for path in RTL.glob("*.sv")}
    failures = []
    known_short = []

    # code points of the shipped rtl, one per source position whatever the instance
    code = {}
    for fields, count in points:
        kind = fields["t"]
        if kind not in ("line", "branch"):
            continue
        path = Path(fields["f"])
        if path.is_absolute():
            try:
                path = path.relative_to(Path.cwd())
            except ValueError:
                continue
        if path.parent != RTL or path.suffix != ".sv" or MACROS in path.parents:
            continue
        key = (str(path), int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
        code[key] = code.get(key, 0) + count

    if not code:
        print("FAIL  coverage report: no line or branch point of rtl/ in the data")
        return 1

    used = defaultdict(lambda: defaultdict(int))
    totals = defaultdict(lambda: [0, 0])
    units = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    holes = []
    excluded = defaultdict(int)
    for (path, line, _, kind, what), count in sorted(code.items()):
        rule = next((e for e in exclusions if e[0] == path and e[1] <= line <= e[2]), None)
        if rule is not None:
            used[rule[4]][kind] += 1
            excluded[kind] += 1
            continue
        unit = unit_of(Path(path), rtl_files)
        units[unit][kind][1] += 1
        totals[kind][1] += 1
        if count > 0:
            units[unit][kind][0] += 1
            totals[kind][0] += 1
        else:
            holes.append(f"{path}:{line} {kind} {what}")

    def figure(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    def judge(name, kind, pair):
        value = figure(pair)
        text = f"{value:6.2f}% {pair[0]:>6}/{pair[1]:<6}"
        if value >= TARGET:
            return "PASS ", text
        entry = f"coverage.{name}.{kind}"
        if entry in known:
            known_short.append(f"{entry} at {value:.2f}%: {known[entry]}")
            return "KNOWN", text
        failures.append(f"{kind} coverage of {name} {value:.2f}%, under {TARGET:.0f}%")
        return "FAIL ", text

    print(f"{'unit':<16} {'line':<27} branch")
    for unit in sorted(units):
        cells = []
        for kind in ("line", "branch"):
            verdict, text = judge(unit, kind, units[unit][kind])
            cells.append(f"{verdict} {text}")
        print(f"{unit:<16} {cells[0]:<27} {cells[1]}")
    cells = []
    for kind in ("line", "branch"):
        verdict, text = judge("total", kind, totals[kind])
        cells.append(f"{verdict} {text}")
    print(f"{'total':<16} {cells[0]:<27} {cells[1]}")
    print(f"excluded: {excluded['line']} line and {excluded['branch']} branch points by "
          f"{len(exclusions)} rules of {args.exclusions}")
    for rule in exclusions:
        span = f"{rule[0]}:{rule[1]}" + (f"-{rule[2]}" if rule[2] > rule[1] else "")
        counts = used.get(rule[4], {})
        print(f"  rule on line {rule[4]}: {span}, {counts.get('line', 0)} line and "
              f"{counts.get('branch', 0)} branch points")
        if not counts:
            failures.append(f"exclusion {args.exclusions}:{rule[4]} at {span} matches no "
                            "coverage point")

    # cover bins of covergroups and cover properties, summed over instances
    bins = {}
    for fields, count in points:
        if fields["t"] == "covergroup":
            name = fields.get("h")
        elif fields["t"] == "user":
            scope = fields.get("page", "").partition("/")[2]
            name = f"{scope}.{fields.get('o', '')}" if scope and fields.get("o") else None
        else:
            continue
        if not name:
            print("FAIL  coverage report: cover point without a name")
            return 1
        bins[name] = bins.get(name, 0) + count
    hit = sum(1 for count in bins.values() if count > 0)
    print(f"cover bins: {hit} of {len(bins)} hit")
    for name in listed:
        if name not in bins:
            failures.append(f"cover point {name} is not in the data")
    for name, count in sorted(bins.items()):
        if count > 0:
            continue
        entry = f"cover.{name}"
        if entry in known:
            known_short.append(f"{entry} not hit: {known[entry]}")
            print(f"KNOWN cover {name} not hit")
        else:
            failures.append(f"cover bin {name} not hit")

    if args.holes:
        Path(args.holes).write_text("\n".join(holes) + "\n", encoding="utf-8")
        print(f"{len(holes)} code points not hit, listed in {args.holes}")
    for line in known_short:
        print(f"KNOWN {line}")
    for line in failures:
        print(f"FAIL  {line}")
    print("coverage: " + ("FAILED" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
