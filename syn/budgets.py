#!/usr/bin/env python3
"""Unit port budgets from the synthesized top level"""

import argparse
import json
import re
import sys
from pathlib import Path

CLOCK_PORT = "clk_i"

PORT = re.compile(r"^\s*(input|output)\b[^;]*?\b(\w+)\s*(?:\[[^\]]*\]\s*)*,?\s*(?://.*)?$")
INSTANCE = re.compile(r"^\s*(mbp_\w+)\s*(?:#\s*\(.*?\)\s*)?(u_\w+)\s*\((.*?)\);", re.M | re.S)
CONNECTION = re.compile(r"\.(\w+)\s*\(\s*([^)]*?)\s*\)")
NAME = re.compile(r"^(\w+)")


class BudgetError(Exception):
    pass


def read_top(path):
    """Return the top's ports and every unit port with the top net it is on"""
    text = Path(path).read_text()
    header = text.split(");", 1)[0]
    ports = {}
    for line in header.splitlines():
        match = PORT.match(line)
        if match:
            ports[match.group(2)] = match.group(1)
    connections = []
    for match in INSTANCE.finditer(text):
        unit, instance, body = match.groups()
        for port, expression in CONNECTION.findall(body):
            net = NAME.match(expression)
            if not net:
                raise BudgetError(f"{unit}.{port}: cannot read the connection {expression!r}")
            connections.append((unit, instance, port, net.group(1)))
    return ports, connections


def read_widths(path):
    """Width and direction of every port of every unit, from the port listing"""
    modules = json.loads(Path(path).read_text())["modules"]
    return {
        unit: {port: (fields["direction"], len(fields["bits"])) for port, fields in body["ports"].items()}
        for unit, body in modules.items()
    }


def unit_ports(top, widths):
    """Unit ports between units, each with its unit, width and direction"""
    ports, connections = read_top(top)
    rows = []
    for unit, instance, port, net in connections:
        if port == CLOCK_PORT or net in ports:
            continue
        if unit not in widths or port not in widths[unit]:
            raise BudgetError(f"{unit}.{port}: not in the port listing")
        direction, width = widths[unit][port]
        rows.append((unit, instance, port, direction, width))
    return rows


def read_crossings(path):
    """Arrival and required time of every port bit, by port pin and bit"""
    bits = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) == 4 and fields[3] in ("untimed", "absent"):
            bits[(fields[0], int(fields[1]))] = (fields[2], fields[3])
            continue
        if len(fields) != 5:
            raise BudgetError(f"{path}:{number}: expected five fields: {line!r}")
        port, index, net, arrival, required = fields
        try:
            bits[(port, int(index))] = (net, (float(arrival), float(required)))
        except ValueError:
            raise BudgetError(f"{path}:{number}: not a number in {line!r}") from None
    return bits


def window(times, latency, whole, floor):
    """Earliest and latest boundary time of a bit, and the scaled time

    The driver's logic runs from its register behind the clock tree to the
    arrival, and the receiver's from the required time to the end of the
    period, so the setup time of the capturing register counts as the
    receiver's. Each side keeps the floor, and the path is scaled to the rest
    of the period, so each side keeps the share of the slack that its logic
    takes of the path, and every segment of a path that crosses several units
    keeps its share too.
    """
    arrival, required = times
    driver = arrival - latency
    receiver = whole - (required - latency)
    if driver + receiver <= 0:
        raise BudgetError(f"no logic on a path: arrival {arrival}, required {required}")
    return driver, required - latency, floor + driver * (whole - 2 * floor) / (driver + receiver)


def shared_times(bits, drivers, latency, whole, spread, floor):
    """Boundary time of every timed net, shared by the runs of bits of one driving port

    A run shares the time of its worst bit where that lies within the window
    of every bit and within the spread of each bit's own time.
    """
    times = {}
    for port, width in drivers:
        run = []
        for index in range(width + 1):
            entry = bits.get((port, index)) if index < width else None
            timed = entry is not None and isinstance(entry[1], tuple) and entry[0] not in times
            if timed:
                earliest, latest, scaled = window(entry[1], latency, whole, floor)
                candidate = run + [(entry[0], latest - earliest, earliest, latest, scaled)]
                worst = min(candidate, key=lambda item: item[1])[4]
                if all(low <= worst <= high and abs(worst - own) <= spread for _, _, low, high, own in candidate):
                    run = candidate
                    continue

            # Close the run and start the next
            if run:
                worst = min(run, key=lambda item: item[1])[4]
                for net, *_ in run:
                    times[net] = worst
            run = []
            if timed:
                earliest, latest, scaled = window(entry[1], latency, whole, floor)
                run = [(entry[0], latest - earliest, earliest, latest, scaled)]
    return times


def bit_rows(unit, port, width, values):
    """Rows for the runs of bits of a port that share their budget"""
    rows = []
    low = 0
    for index in range(1, width + 1):
        if index < width and values[index] == values[low]:
            continue
        bits = "-" if low == 0 and index == width else f"{index - 1}:{low}"
        rows.append((unit, port, bits, *values[low]))
        low = index
    return rows


def write_table(args):
    ports, connections = read_top(args.top)
    widths = read_widths(args.ports)
    bits = read_crossings(args.crossings)
    whole = args.period - args.setup_uncertainty
    external = {"input": args.external, "output": whole - args.external}
    rows = []

    # Leave the top's own ports, and the unit ports on them, their external budget
    for port, direction in sorted(ports.items()):
        if port == CLOCK_PORT:
            continue
        rows.append(("mbp_top", port, "-", external[direction], args.minimum, "external"))
    for unit, instance, port, net in connections:
        if net in ports and port != CLOCK_PORT:
            rows.append((unit, port, "-", external[ports[net]], args.minimum, "external"))

    # Share one time among the bits of a driving port where the windows of
    # their paths overlap
    between = unit_ports(args.top, widths)
    drivers = [(f"{instance}/{port}", width) for _, instance, port, direction, width in between if direction == "output"]
    times = shared_times(bits, drivers, args.latency, whole, args.spread, args.floor)

    # Give every bit its time. A bit that no path in the top crosses carries a
    # constant or is not read there, so its driver keeps the whole period and
    # its receiver gets the data at the clock edge.
    counts = {}
    for unit, instance, port, direction, width in between:
        values = []
        for index in range(width):
            entry = bits.get((f"{instance}/{port}", index))
            if entry is None:
                raise BudgetError(f"{instance}/{port}[{index}]: not in the crossings")
            net, figures = entry
            if isinstance(figures, tuple):
                if net not in times:
                    times[net] = window(figures, args.latency, whole, args.floor)[2]
                time, source = times[net], "measured"
            else:
                time = whole if direction == "output" else 0.0
                source = "untimed"
                if figures == "absent":
                    source = "absent"
            counts[source] = counts.get(source, 0) + 1
            values.append((round(time), args.minimum, source))
        rows.extend(bit_rows(unit, port, width, values))

    lines = [
        "# Generated by syn/budgets.py table from the crossing times that make budgets measured.",
        "# unit\tport\tbits\tboundary_max_ps\tboundary_min_ps\tsource",
    ]
    for unit, port, span, time, minimum, source in sorted(rows, key=lambda row: (row[0], row[1], span_low(row[2]))):
        lines.append(f"{unit}\t{port}\t{span}\t{time:.0f}\t{minimum:.0f}\t{source}")
    Path(args.output).write_text("\n".join(lines) + "\n")
    summary = ", ".join(f"{count} {source}" for source, count in sorted(counts.items()))
    print(f"budgets: {len(rows)} rows written to {args.output} (bits between units: {summary})")


def span_low(span):
    return -1 if span == "-" else int(span.split(":")[1])


def write_glue(args):
    """Keep only the top module of a netlist, so that the units can be read from their own netlists"""
    text = Path(args.netlist).read_text()
    match = re.search(rf"^module {re.escape(args.top)}\b.*?^endmodule\b", text, re.M | re.S)
    if not match:
        raise BudgetError(f"{args.netlist}: no module {args.top}")
    sys.stdout.write(match.group(0) + "\n")


def list_ports(args):
    """Name each unit port between units as a pin of its instance, with its width"""
    for _, instance, port, _, width in unit_ports(args.top, read_widths(args.ports)):
        print(f"{instance}/{port}\t{width}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    ports = commands.add_parser("ports", help="list the unit ports between units")
    ports.add_argument("top")
    ports.add_argument("ports")
    ports.set_defaults(run=list_ports)
    glue = commands.add_parser("glue", help="write the top module of a netlist alone")
    glue.add_argument("netlist")
    glue.add_argument("top")
    glue.set_defaults(run=write_glue)
    table = commands.add_parser("table", help="write the budget table")
    table.add_argument("top")
    table.add_argument("ports")
    table.add_argument("output")
    table.add_argument("--crossings", required=True)
    table.add_argument("--period", type=float, default=2500)
    table.add_argument("--setup-uncertainty", type=float, default=50)
    table.add_argument("--external", type=float, default=1000)
    table.add_argument("--minimum", type=float, default=30)
    table.add_argument("--latency", type=float, default=100)
    table.add_argument("--spread", type=float, default=25)
    table.add_argument("--floor", type=float, default=150)
    table.set_defaults(run=write_table)
    args = parser.parse_args()
    try:
        args.run(args)
    except BudgetError as error:
        print(f"budgets: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
