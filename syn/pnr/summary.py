#!/usr/bin/env python3
"""One summary line per laid-out unit, from the flow's reports."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CORNER_LINE = re.compile(r"^(setup|hold) (\w+) wns (-?[0-9.]+) tns (-?[0-9.]+)$")
UNROUTED_LINE = re.compile(r"^unrouted ([0-9]+)$")
EQUIV_LINE = re.compile(r"^(\w+) ([0-9]+)$")


class ReportError(Exception):
    pass


def read_json(path, keys):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    data = json.loads(path.read_text())
    missing = [key for key in keys if key not in data]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    return data


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    slack = {}
    unrouted = None
    for line in path.read_text().splitlines():
        if match := CORNER_LINE.match(line):
            check, corner, wns, tns = match.groups()
            slack[(check, corner)] = (float(wns), float(tns))
        elif match := UNROUTED_LINE.match(line):
            unrouted = int(match.group(1))
        else:
            raise ReportError(f"{path}: cannot read '{line}'")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if (check, corner) not in slack:
                raise ReportError(f"{path} has no {check} line for {corner}")
    if unrouted is None:
        raise ReportError(f"{path} has no unrouted count")
    return slack, unrouted


def read_line(path, pattern):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    text = path.read_text().strip()
    match = pattern.match(text)
    if not match:
        raise ReportError(f"{path}: cannot read '{text}'")
    return match.groups()


def summarize(unit_dir):
    unit = unit_dir.name
    layout = unit_dir / "layout"
    logs = layout / "logs" / "asap7" / unit / "base"
    reports = layout / "reports" / "asap7" / unit / "base"
    final = read_json(
        logs / "6_report.json",
        (
            "finish__design__instance__count__stdcell",
            "finish__design__instance__count__class:tap_cell",
            "finish__design__instance__count__macros",
            "finish__design__instance__area",
            "finish__design__instance__utilization",
        ),
    )
    route = read_json(logs / "5_2_route.json", ("detailedroute__route__drc_errors",))
    slack, unrouted = read_corners(reports / "corners.txt")
    equiv, equiv_seconds = read_line(unit_dir / "equiv" / "result.txt", EQUIV_LINE)
    (layout_seconds,) = read_line(layout / "run_time_s", re.compile(r"^([0-9]+)$"))

    cells = (
        final["finish__design__instance__count__stdcell"]
        - final["finish__design__instance__count__class:tap_cell"]
    )
    drc = route["detailedroute__route__drc_errors"]
    passed = (
        drc == 0
        and unrouted == 0
        and all(wns >= 0 for wns, _ in slack.values())
        and equiv == "equivalent"
    )
    timing = " ".join(
        f"{check}_{corner} {slack[(check, corner)][0]:.1f}/{slack[(check, corner)][1]:.1f}"
        for corner in CORNERS
        for check in ("setup", "hold")
    )
    print(
        f"{'PASS' if passed else 'FAIL'} {unit} cells {cells}"
        f" macros {final['finish__design__instance__count__macros']}"
        f" area_um2 {final['finish__design__instance__area']:.0f}"
        f" util {100 * final['finish__design__instance__utilization']:.1f}%"
        f" wns/tns_ps {timing} drc {drc} unrouted {unrouted} equivalence {equiv}"
        f" layout_s {layout_seconds} equivalence_s {equiv_seconds}"
    )
    return passed


def main():
    if len(sys.argv) < 3:
        print("usage: summary.py PNR_DIR UNIT..", file=sys.stderr)
        return 2
    pnr_dir = Path(sys.argv[1])
    status = 0
    for unit in sys.argv[2:]:
        try:
            if not summarize(pnr_dir / unit):
                status = 1
        except (ReportError, ValueError, OSError) as error:
            print(f"FAIL {unit} report: {error}")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
