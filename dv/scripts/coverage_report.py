#!/usr/bin/env python3
"""RTL coverage report"""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

FIELD_START = "\x01"
VALUE_START = "\x02"
POINT = re.compile(r"^C '(.*)' (\d+)$")
SPAN = re.compile(r"^(\d+)(?:-(\d+))?$")
CONDITIONAL = re.compile(r"^`ifn?def\b")
BLOCK_OPEN = re.compile(r"\bbegin$")
BLOCK_WORD = re.compile(r"\b(begin|end)\b")


class ReportError(Exception):
    pass


class Waiver:
    def __init__(self, number, pattern, anchor, reason):
        self.number = number
        self.pattern = pattern
        self.anchor = anchor
        self.reason = reason
        self.lines = defaultdict(set)

    def describe(self):
        what = "every line" if self.anchor == "*" else f"'{self.anchor}'"
        return f"{self.pattern}: {what}: {self.reason}"


def read_points(path):
    points = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(text)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line")
            fields = {}
            for part in match.group(1).split(FIELD_START)[1:]:
                key, _, value = part.partition(VALUE_START)
                fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    raise ReportError(f"{path}:{number}: point without field {key}")
            points.append((fields, int(match.group(2))))
    if not points:
        raise ReportError(f"{path}: no coverage points")
    return points


def span_lines(fields):
    span = fields.get("S")
    if not span:
        return {int(fields["l"])}
    lines = set()
    for part in span.split(","):
        match = SPAN.match(part)
        if not match:
            raise ReportError(f"{fields['f']}:{fields['l']}: unparsed line span '{span}'")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.update(range(first, last + 1))
    return lines


def find_anchor(source, anchor):
    # Each step after the first is the next line of that text below the last
    found = None
    for step in (part.strip() for part in anchor.split(">>")):
        matches = [index for index, text in enumerate(source, 1) if text.strip() == step]
        if found is None:
            found = set(matches)
        else:
            found = {min((index for index in matches if index > start), default=0)
                     for start in found} - {0}
    return found


def found_text(source, found):
    return source[min(found) - 1].strip()


def block_region(source, start, name):
    depth = 0
    for index in range(start, len(source) + 1):
        for word in BLOCK_WORD.findall(source[index - 1].split("//")[0]):
            depth += 1 if word == "begin" else -1
        if depth <= 0:
            return set(range(start, index + 1))
    raise ReportError(f"{name}:{start}: no end closes the block")


def function_region(source, start, name):
    for index in range(start, len(source) + 1):
        if source[index - 1].strip().startswith("endfunction"):
            return set(range(start, index + 1))
    raise ReportError(f"{name}:{start}: no endfunction closes the function")


def conditional_region(source, start, name):
    depth = 0
    for index in range(start, len(source) + 1):
        text = source[index - 1].strip()
        if CONDITIONAL.match(text):
            depth += 1
        elif text.startswith("`endif"):
            depth -= 1
            if not depth:
                return set(range(start, index + 1))
    raise ReportError(f"{name}:{start}: no `endif closes the region")


def read_waivers(path):
    waivers = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            parts = text.split("\t")
            if len(parts) != 3 or not all(part.strip() for part in parts):
                raise ReportError(f"{path}:{number}: expected file, line text and reason "
                                  "separated by tabs")
            waivers.append(Waiver(number, parts[0].strip(), parts[1].strip(), parts[2].strip()))
    return waivers


def resolve_waivers(waivers, root):
    # Tie each waiver to the source lines it names, so that an edit that moves or
    # removes the line shows here instead of waiving the wrong code.
    for waiver in waivers:
        files = sorted(path for path in root.glob(waiver.pattern) if path.is_file())
        if not files:
            raise ReportError(f"waiver on line {waiver.number}: no file matches {waiver.pattern}")
        for path in files:
            name = path.relative_to(root).as_posix()
            source = path.read_text(encoding="utf-8").splitlines()
            if waiver.anchor == "*":
                waiver.lines[name] = set(range(1, len(source) + 1))
                continue
            found = find_anchor(source, waiver.anchor)
            if found and CONDITIONAL.match(found_text(source, found)):
                found = set().union(*(conditional_region(source, start, name) for start in found))
            elif found and found_text(source, found).startswith("function"):
                found = set().union(*(function_region(source, start, name) for start in found))
            elif found and BLOCK_OPEN.search(found_text(source, found)):
                found = set().union(*(block_region(source, start, name) for start in found))
            if found:
                waiver.lines[name] = found
        if not waiver.lines:
            raise ReportError(f"waiver on line {waiver.number}: '{waiver.anchor}' "
                              f"is not a line of {waiver.pattern}")


def waived(waivers, name, line):
    for waiver in waivers:
        if line in waiver.lines.get(name, ()):
            return waiver
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--include", default="rtl/*.sv", help="design files measured")
    parser.add_argument("--cover", action="append", default=[],
                        help="files whose cover points are reported")
    parser.add_argument("--target", type=float, required=True,
                        help="percentage of lines and branches needed")
    parser.add_argument("--report", required=True, help="report file written")
    args = parser.parse_args()

    root = Path(args.root)
    points = read_points(args.data)
    waivers = read_waivers(args.waivers)
    resolve_waivers(waivers, root)

    # Merge instances, so a point counts as hit when any instance hit it
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    covers = defaultdict(int)
    waived_points = defaultdict(int)
    for fields, count in points:
        name = fields["f"]
        kind = fields["t"]
        if kind in ("line", "branch") and fnmatch.fnmatch(name, args.include):
            line = int(fields["l"])
            waiver = waived(waivers, name, line)
            if waiver:
                waived_points[waiver.number] += 1
                continue
            if kind == "line":
                for number in span_lines(fields):
                    lines[name][number] += count
            else:
                key = (line, fields.get("n", ""), fields.get("o", ""))
                branches[name][key] += count
        elif kind not in ("line", "branch") and any(fnmatch.fnmatch(name, pattern)
                                                    for pattern in args.cover):
            label = fields.get("o") or fields.get("page", "")
            covers[(name, int(fields["l"]), label)] += count

    # A waiver that removes no point is stale
    stale = [waiver for waiver in waivers if not waived_points[waiver.number]]

    # Sum per module, one module per file
    report = []
    header = f"{'module':<24} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}"
    report.append(header)
    totals = [0, 0, 0, 0]
    misses = []
    for name in sorted(set(lines) | set(branches)):
        line_hit = sum(1 for count in lines[name].values() if count)
        line_total = len(lines[name])
        branch_hit = sum(1 for count in branches[name].values() if count)
        branch_total = len(branches[name])
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total)):
            totals[index] += value
        module = Path(name).stem
        report.append(f"{module:<24} {line_hit:>7}/{line_total:<7} "
                      f"{percent(line_hit, line_total):>7.1f} "
                      f"{branch_hit:>7}/{branch_total:<7} {percent(branch_hit, branch_total):>8.1f}")
        for number in sorted(number for number, count in lines[name].items() if not count):
            misses.append(f"{name}:{number}: line never run")
        for (number, column, label), count in sorted(branches[name].items()):
            if not count:
                misses.append(f"{name}:{number}: branch '{label}' at column {column} never taken")
    # Name the design files that hold no procedural code to instrument
    measured = set(lines) | set(branches)
    for path in sorted(root.glob(args.include)):
        name = path.relative_to(root).as_posix()
        if name not in measured and not any(name in waiver.lines for waiver in waivers):
            report.append(f"{path.stem:<24} {'no line or branch point':>49}")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    report.append(f"{'total':<24} {totals[0]:>7}/{totals[1]:<7} {line_percent:>7.1f} "
                  f"{totals[2]:>7}/{totals[3]:<7} {branch_percent:>8.1f}")
    if not totals[1] or not totals[3]:
        raise ReportError(f"no line or branch point of {args.include} in {args.data}")

    report.append("")
    report.append("cover points")
    for (name, number, label), count in sorted(covers.items()):
        report.append(f"  {count:>9}  {label} ({name}:{number})")
    missed_covers = [key for key, count in covers.items() if not count]

    report.append("")
    report.append("waivers")
    for waiver in waivers:
        report.append(f"  {waived_points[waiver.number]:>5} points  {waiver.describe()}")

    report.append("")
    report.append("points never reached")
    report.extend(f"  {miss}" for miss in misses)

    Path(args.report).write_text("\n".join(report) + "\n", encoding="utf-8")

    # Print the tables and the verdict
    for text in report:
        if text == "points never reached":
            break
        print(f"coverage: {text}" if text else "coverage:")
    print(f"coverage: {len(misses)} points never reached, listed in {args.report}")
    failed = False
    for kind, value in (("line", line_percent), ("branch", branch_percent)):
        if value < args.target:
            print(f"coverage: {kind} coverage {value:.1f}% misses the {args.target:g}% target")
            failed = True
        else:
            print(f"coverage: {kind} coverage {value:.1f}% meets the {args.target:g}% target")
    if not covers:
        print("coverage: no cover point found")
        failed = True
    for name, number, label in sorted(missed_covers):
        print(f"coverage: cover point {label} ({name}:{number}) never reached")
        failed = True
    if stale:
        for waiver in stale:
            print(f"coverage: FAIL: waiver on line {waiver.number} removes no point: "
                  f"{waiver.describe()}")
        return 2
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError) as error:
        print(f"coverage: FAIL: {error}")
        sys.exit(2)
