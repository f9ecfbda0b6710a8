#!/usr/bin/env python3
"""Layout sign-off check"""

import argparse
import json
import sys
from pathlib import Path

CLOCK_TREES = Path(__file__).resolve().parent / "clock_trees.tsv"

# The constraints time a unit's ports against the tree latency that
# clock_trees.tsv gives it, so that row must be the layout's own tree within
# this much, or the port delays were not the ones the layout had.
TREE_TOLERANCE_PS = 20

HOLD_BUFFER_METRICS = {
    "4_1_cts.json": "cts__design__instance__count__hold_buffer",
    "5_1_grt.json": "globalroute__design__instance__count__hold_buffer",
}


class SignoffError(Exception):
    pass


def read_metric(path, key):
    try:
        metrics = json.loads(path.read_text())
    except (OSError, ValueError) as error:
        raise SignoffError(f"cannot read {path}: {error}") from None
    if key not in metrics:
        raise SignoffError(f"{path} has no {key}")
    return metrics[key]


def read_signoff(path, corners):
    try:
        rows = dict(line.split("\t") for line in path.read_text().splitlines() if line)
    except (OSError, ValueError) as error:
        raise SignoffError(f"cannot read {path}: {error}") from None
    figures = {}
    for corner in corners:
        for check in ("setup", "hold"):
            name = f"{corner} {check} slack"
            if name not in rows:
                raise SignoffError(f"{path} has no line for {name}")
            try:
                figures[name] = float(rows[name])
            except ValueError:
                raise SignoffError(f"{path}: {name} is {rows[name]!r}, not a slack") from None
    for corner in corners:
        name = f"{corner} clock latency"
        try:
            earliest, latest = (float(value) for value in rows[name].split())
        except (KeyError, ValueError):
            raise SignoffError(f"{path} has no {name} from the earliest to the latest register") from None
        figures[f"{corner} clock tree middle ps"] = round((earliest + latest) / 2)
        figures[f"{corner} clock skew ps"] = round(latest - earliest)
    if "unrouted nets" not in rows or not rows["unrouted nets"].isdigit():
        raise SignoffError(f"{path} has no count of unrouted nets")
    figures["unrouted nets"] = int(rows["unrouted nets"])
    return figures


def read_tree_row(design, corners):
    try:
        lines = CLOCK_TREES.read_text().splitlines()
    except OSError as error:
        raise SignoffError(f"cannot read {CLOCK_TREES}: {error}") from None
    for line in lines:
        fields = line.split("\t")
        if line.startswith("#") or fields[0] != design:
            continue
        try:
            return {corner: float(value) for corner, value in zip(corners, fields[1:3], strict=True)}
        except ValueError:
            raise SignoffError(f"{CLOCK_TREES}: row of {design} has no latency for {corners}") from None
    raise SignoffError(f"{CLOCK_TREES} has no row for {design}")


def check(args):
    reports = args.work / "reports" / "asap7" / args.design / "base"
    logs = args.work / "logs" / "asap7" / args.design / "base"

    # Collect the figures
    figures = read_signoff(reports / "signoff.txt", args.corners)
    figures["router DRC violations"] = int(read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"))
    figures["hold buffers"] = sum(int(read_metric(logs / name, key)) for name, key in HOLD_BUFFER_METRICS.items())
    figures["cells"] = int(read_metric(logs / "6_report.json", "finish__design__instance__count__stdcell"))
    figures["macros"] = int(read_metric(logs / "6_report.json", "finish__design__instance__count__macros"))
    figures["area um2"] = float(read_metric(logs / "6_report.json", "finish__design__instance__area"))
    for name, value in figures.items():
        print(f"pnr: {args.design} {name} {value}")

    # Judge them
    failures = [name for name, value in figures.items() if name.endswith("slack") and value < 0]
    for corner, assumed in read_tree_row(args.design, args.corners).items():
        measured = figures[f"{corner} clock tree middle ps"]
        if abs(measured - assumed) > TREE_TOLERANCE_PS:
            print(f"pnr: {args.design} {corner} clock tree middle {measured} ps, constraints assumed {assumed:g} ps")
            failures.append(f"{corner} clock tree latency")
    failures += [name for name in ("unrouted nets", "router DRC violations") if figures[name] > 0]

    # Record one row for the summary table
    columns = [args.design, figures["cells"], figures["macros"], f"{figures['area um2']:.1f}"]
    columns += [figures[f"{corner} {check} slack"] for corner in args.corners for check in ("setup", "hold")]
    columns += [figures["router DRC violations"], figures["unrouted nets"], figures["hold buffers"]]
    columns += [figures[f"{corner} clock tree middle ps"] for corner in args.corners]
    columns.append("FAILED " + ", ".join(failures) if failures else "passed")
    (args.work / "summary.tsv").write_text("\t".join(str(column) for column in columns) + "\n")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="the layout flow's working folder of the design")
    parser.add_argument("design")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    args = parser.parse_args()
    try:
        failures = check(args)
    except SignoffError as error:
        print(f"pnr: {args.design} sign-off cannot be read: {error}")
        return 1
    if failures:
        print(f"pnr: {args.design} fails sign-off: {', '.join(failures)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
