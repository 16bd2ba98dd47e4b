#!/usr/bin/env python3
"""One summary line per laid-out unit, or for the joined units, from the flow's reports."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CORNER_LINE = re.compile(r"^(setup|hold) (\w+) wns (-?[0-9.]+) tns (-?[0-9.]+)$")
UNROUTED_LINE = re.compile(r"^unrouted ([0-9]+)$")
EQUIV_LINE = re.compile(r"^(\w+) ([0-9]+)$")
JOIN_UNIT_LINE = re.compile(
    r"^unit (\S+) latency (-?[0-9.]+) early (-?[0-9.]+) late (-?[0-9.]+) registers ([0-9]+)$"
)
JOIN_PATH_LINE = re.compile(
    r"^path (units|ports) (\S+) (hold|setup) (?:none|(-?[0-9.]+) from (\S+) to (\S+))$"
)
JOIN_ALL_LINE = re.compile(r"^all (hold|setup) wns (-?[0-9.]+) tns (-?[0-9.]+)$")
JOIN_MISSING_LINE = re.compile(r"^missing (\S+)$")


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


def summarize_join(join_dir):
    path = join_dir / "join.txt"
    if not path.is_file():
        raise ReportError(f"missing {path}")
    units = []
    paths = []
    whole = {}
    missing = []
    for line in path.read_text().splitlines():
        if match := JOIN_UNIT_LINE.match(line):
            units.append(match.group(1))
        elif match := JOIN_PATH_LINE.match(line):
            source, place, check, slack, start, end = match.groups()
            paths.append((source, place, check, None if slack is None else float(slack), start, end))
        elif match := JOIN_ALL_LINE.match(line):
            whole[match.group(1)] = (float(match.group(2)), float(match.group(3)))
        elif match := JOIN_MISSING_LINE.match(line):
            missing.append(match.group(1))
        else:
            raise ReportError(f"{path}: cannot read '{line}'")
    if not units:
        raise ReportError(f"{path} times no unit")
    for check in ("hold", "setup"):
        if check not in whole:
            raise ReportError(f"{path} has no {check} line for the whole join")
        for source in ("units", "ports"):
            for place in units + ["ports"]:
                if (source, place) == ("ports", "ports"):
                    continue
                if not any(entry[:3] == (source, place, check) for entry in paths):
                    raise ReportError(f"{path} has no {check} line from the {source} into {place}")
    (seconds,) = read_line(join_dir / "run_time_s", re.compile(r"^([0-9]+)$"))

    # with every unit in place, each unit and the outputs take a timed path from another unit
    untimed = sorted({entry[1] for entry in paths if entry[0] == "units" and entry[3] is None})
    timed = [entry for entry in paths if entry[3] is not None]
    passed = (
        not missing
        and not untimed
        and all(wns >= 0 for wns, _ in whole.values())
        and all(entry[3] >= 0 for entry in timed)
    )
    parts = [f"{'PASS' if passed else 'FAIL'} join instances {len(units)}"]
    parts += [f"{check}_BC {whole[check][0]:.1f}/{whole[check][1]:.1f}" for check in ("setup", "hold")]
    for source in ("units", "ports"):
        for check in ("setup", "hold"):
            worst = min(
                (entry for entry in timed if entry[0] == source and entry[2] == check),
                key=lambda entry: entry[3],
                default=None,
            )
            if worst:
                parts.append(f"from_{source}_{check} {worst[3]:.1f} {worst[4]} to {worst[5]}")
    if untimed:
        parts.append(f"no_path_from_units {','.join(untimed)}")
    if missing:
        parts.append(f"missing {','.join(missing)}")
    parts.append(f"join_s {seconds}")
    print(" ".join(parts))
    return passed


def main():
    if len(sys.argv) == 3 and sys.argv[1] == "--join":
        try:
            return 0 if summarize_join(Path(sys.argv[2])) else 1
        except (ReportError, ValueError, OSError) as error:
            print(f"FAIL join report: {error}")
            return 1
    if len(sys.argv) < 3:
        print("usage: summary.py PNR_DIR UNIT.. | summary.py --join JOIN_DIR", file=sys.stderr)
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
