#!/usr/bin/env python3
"""Unit port budgets from the segment times of the units and the wiring of the top"""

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
WIRE = re.compile(r"^\s*(?:input|output|wire)\s*\[(\d+):(\d+)\]\s*(\w+)\s*;", re.M)
GLUE_INSTANCE = re.compile(r"^\s*(mbp_\w+)\s+(u_\w+)\s*\((.*?)\);", re.M | re.S)
GLUE_CONNECTION = re.compile(r"\.(\w+)\((.*?)\)(?=\s*[,)]?\s*(?:\.|$))", re.S)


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


def read_glue(path):
    """Net of every bit of every unit port in the wiring of the top, lowest bit first"""
    text = Path(path).read_text()
    vectors = {name: (int(high), int(low)) for high, low, name in WIRE.findall(text)}
    pins = {}
    for unit, instance, body in GLUE_INSTANCE.findall(text):
        for port, expression in GLUE_CONNECTION.findall(body):
            expression = expression.strip()
            parts = [part.strip() for part in expression.strip("{} ").split(",")] if expression.startswith("{") else [expression]
            nets = []
            for part in parts:
                if part in vectors:
                    high, low = vectors[part]
                    nets.extend(f"{part}[{index}]" for index in range(high, low - 1, -1))
                elif part:
                    nets.append(part)
            pins[(unit, instance, port)] = list(reversed(nets))
    if not pins:
        raise BudgetError(f"{path}: no unit instance")
    return pins


def read_segments(path):
    """Segments of every unit timed alone: launch, capture and through paths by port bit"""
    launch, capture, through = {}, {}, {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        try:
            if fields[0] == "latency":
                continue
            if fields[0] == "launch" and len(fields) == 5:
                launch[(fields[1], fields[2], int(fields[3]))] = float(fields[4])
            elif fields[0] == "capture" and len(fields) == 7:
                capture[(fields[1], fields[2], int(fields[3]))] = (float(fields[4]), int(fields[5]), int(fields[6]))
            elif fields[0] == "through" and len(fields) == 7:
                key = (fields[1], fields[2], int(fields[3]))
                through.setdefault(key, []).append((fields[4], int(fields[5]), float(fields[6])))
            else:
                raise ValueError
        except ValueError:
            raise BudgetError(f"{path}:{number}: cannot read {line!r}") from None
    return launch, capture, through


class Graph:
    """Crossing nets between the fixed times of registers and top ports

    Every segment of a path is an edge with a floor and the delay of its logic.
    The floor is kept whatever the scale, and the logic is scaled.
    """

    def __init__(self):
        self.fixed = {}
        self.edges = {}
        self.labels = {}

    def node(self, name, time=None):
        if time is not None:
            self.fixed[name] = time
        return name

    def edge(self, source, target, floor, delay, label):
        key = (source, target)
        old = self.edges.get(key)
        if old is None or floor + delay > old[0] + old[1]:
            self.edges[key] = (floor, max(delay, 0.0))
            self.labels[key] = label

    def worst_path(self, node, placed):
        """Segments of the worst path through a placed node, with their delay and budget"""
        time, scale = placed[node]

        def when(other):
            return self.fixed[other] if other in self.fixed else placed[other][0]

        def tightest(candidates):
            return min(candidates, key=lambda item: item[0]) if candidates else None

        segments = []
        current = node
        while current not in self.fixed:
            step = tightest([
                (when(current) - when(source) - floor - scale * delay, source)
                for (source, target), (floor, delay) in self.edges.items()
                if target == current and (source in self.fixed or source in placed)
            ])
            if step is None:
                break
            source = step[1]
            segments.insert(0, (self.labels[(source, current)], self.edges[(source, current)][1], when(current) - when(source)))
            current = source
        current = node
        while current not in self.fixed:
            step = tightest([
                (when(target) - when(current) - floor - scale * delay, target)
                for (source, target), (floor, delay) in self.edges.items()
                if source == current and (target in self.fixed or target in placed)
            ])
            if step is None:
                break
            target = step[1]
            segments.append((self.labels[(current, target)], self.edges[(current, target)][1], when(target) - when(current)))
            current = target
        return segments

    def order(self):
        """Free nodes in an order where every edge runs forward"""
        free = {node for edge in self.edges for node in edge if node not in self.fixed}
        incoming = {node: 0 for node in free}
        outgoing = {}
        for source, target in self.edges:
            outgoing.setdefault(source, []).append(target)
            if target in free and source in free:
                incoming[target] += 1
        ready = sorted(node for node in free if incoming[node] == 0)
        order = []
        while ready:
            node = ready.pop()
            order.append(node)
            for target in outgoing.get(node, []):
                if target in free:
                    incoming[target] -= 1
                    if incoming[target] == 0:
                        ready.append(target)
        if len(order) != len(free):
            raise BudgetError("the paths between units form a loop")
        return order


def scales():
    """Scales at which the graph is timed, finest around the clock"""
    import numpy as np

    values = [-2.0 + 0.05 * index for index in range(50)]
    values += [0.5 + 0.002 * index for index in range(1000)]
    values += [2.5 * 1.05**index for index in range(1, 120)]
    return np.array(values)


def solve(graph, latest):
    """Boundary time and scale of every free node

    At scale s every edge takes its floor plus s times its delay. For each
    node the earliest time E(s) after its fixed predecessors and the latest
    time L(s) before its fixed successors are found, and the node is placed at
    the largest scale at which E(s) <= L(s), where the two meet. That is the
    scale of the node's worst path, and every edge then keeps its floor plus
    its delay times the scale of the worse of its two nodes.
    """
    # Only the table derivation needs NumPy, so the check runs without it
    import numpy as np

    grid = scales()
    order = graph.order()
    before = {node: [] for node in order}
    after = {node: [] for node in order}
    for (source, target), (floor, delay) in graph.edges.items():
        if target in before:
            before[target].append((source, floor, delay))
        if source in after:
            after[source].append((target, floor, delay))

    early, late = {}, {}
    for node in order:
        times = np.full(len(grid), -np.inf)
        for source, floor, delay in before[node]:
            start = graph.fixed.get(source)
            start = early[source] if start is None else start
            np.maximum(times, start + floor + grid * delay, out=times)
        early[node] = times
    for node in reversed(order):
        times = np.full(len(grid), np.inf)
        for target, floor, delay in after[node]:
            end = graph.fixed.get(target)
            end = late[target] if end is None else end
            np.minimum(times, end - floor - grid * delay, out=times)
        late[node] = times

    placed = {}
    for node in order:
        first, last = early[node], late[node]
        if not np.isfinite(first[0]) or not np.isfinite(last[0]):
            continue
        fits = np.nonzero(first <= last)[0]
        if len(fits) == 0:
            placed[node] = ((first[0] + last[0]) / 2, grid[0])
            continue
        index = fits[-1]
        if index == len(grid) - 1:
            placed[node] = ((first[index] + last[index]) / 2, np.inf)
            continue
        room = last[index] - first[index]
        over = first[index + 1] - last[index + 1]
        part = room / (room + over) if room + over > 0 else 0.0
        placed[node] = (
            first[index] + part * (first[index + 1] - first[index]),
            grid[index] + part * (grid[index + 1] - grid[index]),
        )

    # Settle the rounding of the grid, worst nodes first, against the nodes
    # already placed
    settled = {}
    for node in sorted(placed, key=lambda node: placed[node][1]):
        time, scale = placed[node]
        low, high = -np.inf, np.inf
        for source, floor, delay in before[node]:
            if source in graph.fixed:
                low = max(low, graph.fixed[source] + floor + min(scale, 1e3) * delay)
            elif source in settled:
                low = max(low, settled[source][0] + floor + min(scale, settled[source][1]) * delay)
        for target, floor, delay in after[node]:
            if target in graph.fixed:
                high = min(high, graph.fixed[target] - floor - min(scale, 1e3) * delay)
            elif target in settled:
                high = min(high, settled[target][0] - floor - min(scale, settled[target][1]) * delay)
        if low <= high:
            time = min(max(time, low), high)
        settled[node] = (time, scale)

    # Give a node that no path leaves, because nothing reads it, all of the
    # period but the floor, or more where a path through its driver reaches
    # it later with its logic
    unread = {}
    for node in order:
        if node in settled or not np.isfinite(early[node][0]):
            continue
        time = latest
        for source, floor, delay in before[node]:
            start = graph.fixed.get(source)
            start = start if start is not None else settled.get(source, unread.get(source, (None,)))[0]
            if start is not None:
                time = max(time, start + floor + delay)
        unread[node] = (time, np.inf)
    return settled, unread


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
    launch, capture, through = read_segments(args.segments)
    whole = args.period - args.setup_uncertainty
    external = {"input": args.external, "output": whole - args.external}
    rows = []

    # Leave the top's own ports, and the unit ports on them, their external budget
    for port, direction in sorted(ports.items()):
        if port == CLOCK_PORT:
            continue
        rows.append(("mbp_top", port, "-", external[direction], args.minimum, "external"))
    outside = {}
    for unit, instance, port, net in connections:
        if net in ports and port != CLOCK_PORT:
            rows.append((unit, port, "-", external[ports[net]], args.minimum, "external"))
            outside[(unit, port)] = ports[net]

    # Name every crossing net by the driver of its bits
    between = unit_ports(args.top, widths)
    glue = read_glue(args.glue)
    pin_net = {}
    drivers = {}
    for unit, instance, port, direction, width in between:
        nets = glue.get((unit, instance, port))
        if nets is None or len(nets) != width:
            raise BudgetError(f"{instance}/{port}: the wiring holds {len(nets or [])} of its {width} bits")
        for index, net in enumerate(nets):
            if "'" in net:
                continue
            pin_net[(unit, port, index)] = net
            if direction == "output":
                drivers[net] = (unit, port, index)

    # Build the paths: from the driver's registers to its output, from a
    # receiver's input to its registers, and through a unit from an input to
    # an output
    graph = Graph()
    start = graph.node("registers launch", 0.0)
    end = graph.node("registers capture", whole)
    port_in = graph.node("top inputs", external["input"])
    port_out = graph.node("top outputs", external["output"])
    wide = set()
    for (unit, port, index), net in pin_net.items():
        if net not in drivers:
            continue
        if drivers[net] == (unit, port, index):
            if (unit, port, index) in launch:
                graph.edge(start, net, args.floor, launch[(unit, port, index)], (unit, "registers", f"{port}[{index}]"))
            continue
        if (unit, port, index) in capture:
            required, registers, macros = capture[(unit, port, index)]
            floor = args.floor
            if macros > 0 or registers >= args.wide_registers:
                floor = args.wide_floor
                wide.add(net)
            graph.edge(net, end, floor, whole - required, (unit, f"{port}[{index}]", "registers"))
    for (unit, port, index), reaches in through.items():
        if (unit, port) in outside:
            source = port_in if outside[(unit, port)] == "input" else None
        else:
            source = pin_net.get((unit, port, index))
            source = source if source in drivers else None
        if source is None:
            continue
        for out_port, out_index, delay in reaches:
            if (unit, out_port) in outside:
                target = port_out if outside[(unit, out_port)] == "output" else None
            else:
                target = pin_net.get((unit, out_port, out_index))
                target = target if target in drivers else None
            if target is None or (source in graph.fixed and target in graph.fixed):
                continue
            graph.edge(source, target, args.through_floor, delay, (unit, f"{port}[{index}]", f"{out_port}[{out_index}]"))
    placed, unread = solve(graph, whole - args.floor)

    # Give every bit its time. A bit on no path between registers carries a
    # constant or is not read on the other side. Its receiver gets the data at
    # the clock edge, and its driver keeps all of the period but the floor.
    counts = {}
    worst = {}
    for unit, instance, port, direction, width in between:
        values = []
        for index in range(width):
            net = pin_net.get((unit, port, index))
            if net in placed:
                time, scale = placed[net]
                source = "measured"
                worst.setdefault(unit, []).append((scale, port, index))
            elif net in unread:
                time, source = unread[net][0], "unread"
            else:
                time = whole - args.floor if direction == "output" else 0.0
                source = "untimed"
            counts[source] = counts.get(source, 0) + 1
            values.append((round(time), args.minimum, source))
        rows.extend(bit_rows(unit, port, width, values))

    lines = [
        "# Generated by syn/budgets.py table from the segment times that make budgets measured.",
        "# unit\tport\tbits\tboundary_max_ps\tboundary_min_ps\tsource",
    ]
    for unit, port, span, time, minimum, source in sorted(rows, key=lambda row: (row[0], row[1], span_low(row[2]))):
        lines.append(f"{unit}\t{port}\t{span}\t{time:.0f}\t{minimum:.0f}\t{source}")
    Path(args.output).write_text("\n".join(lines) + "\n")

    # Report the scale of the worst path of every unit
    summary = ", ".join(f"{count} {source}" for source, count in sorted(counts.items()))
    print(f"budgets: {len(rows)} rows written to {args.output} (bits between units: {summary})")
    print(f"budgets: {len(graph.edges)} segments, {len(wide)} nets into macros or wide register arrays")
    for unit in sorted(worst):
        scale, port, index = min(worst[unit])
        print(f"budgets: {unit}: worst path through {port}[{index}] at {scale:.3f} times its logic")
        for (owner, source, target), delay, budget in graph.worst_path(pin_net[(unit, port, index)], placed):
            print(f"budgets:   {owner}: {source} to {target}, logic {delay:.0f} ps, budget {budget:.0f} ps")


def read_budgets(path):
    """Boundary times of every port bit in the table, with the source of the row"""
    budgets = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        try:
            unit, port, span, maximum, minimum, source = fields
            low, high = (0, 0) if span == "-" else (int(span.split(":")[1]), int(span.split(":")[0]))
            bits = budgets.setdefault((unit, port), {})
            for index in range(low, high + 1):
                bits[index] = (int(maximum), int(minimum), source)
        except ValueError:
            raise BudgetError(f"{path}:{number}: cannot read {line!r}") from None
    return budgets


def check_table(args):
    ports, connections = read_top(args.top)
    budgets = read_budgets(args.table)
    whole = args.period - args.setup_uncertainty
    errors = []
    unchecked = []

    # Check the rows of the top's own ports
    for port in sorted(ports):
        if port != CLOCK_PORT and ("mbp_top", port) not in budgets:
            errors.append(f"mbp_top.{port} has no row")

    # Collect the pins of every net between units. A packed-array element
    # (unit_events[5]) is taken as one slice of the receiver's port, and a
    # member select is not checked because its bits need the elaboration.
    text = Path(args.top).read_text()
    expressions = {}
    for match in INSTANCE.finditer(text):
        for port, expression in CONNECTION.findall(match.group(3)):
            expressions[(match.group(1), port)] = expression.strip()
    nets = {}
    for unit, instance, port, net in connections:
        if port == CLOCK_PORT:
            continue
        if (unit, port) not in budgets:
            errors.append(f"{unit}.{port} has no row")
            continue
        expression = expressions[(unit, port)]
        element = re.fullmatch(r"(\w+)\[(\d+)\]", expression)
        if expression == net:
            nets.setdefault(net, []).append((unit, port, 0))
        elif element:
            width = len(budgets[(unit, port)])
            nets.setdefault(net, []).append((unit, port, int(element.group(2)) * width))
        else:
            unchecked.append(f"{unit}.{port} ({expression})")

    # Check that the driver and every receiver of a bit share its time
    pairs = 0
    for net, pins in sorted(nets.items()):
        drivers = [pin for pin in pins if pin[1].endswith("_o")]
        receivers = [pin for pin in pins if not pin[1].endswith("_o")]
        if net in ports:
            continue
        for unit, port, offset in drivers:
            for index, (maximum, minimum, source) in budgets[(unit, port)].items():
                for other, other_port, other_offset in receivers:
                    bits = budgets[(other, other_port)]
                    key = index + offset - other_offset
                    if len(bits) == 1 and len(budgets[(unit, port)]) == 1:
                        key = 0
                    if key not in bits:
                        errors.append(f"{other}.{other_port}[{key}] on {net} has no row")
                        continue
                    pairs += 1
                    received = bits[key]

                    # Accept a bit on no path, which the receiver has at the
                    # clock edge while the driver keeps all but the floor
                    if received[2] == "untimed" and received[0] == 0 and maximum == whole - args.floor:
                        continue
                    if received[:2] != (maximum, minimum):
                        errors.append(
                            f"{net}: {unit}.{port}[{index}] leaves at {maximum}/{minimum} ps, "
                            f"{other}.{other_port}[{key}] takes it at {received[0]}/{received[1]} ps"
                        )

    for line in unchecked:
        print(f"budgets: not checked, a member select: {line}")
    for line in errors:
        print(f"budgets: {line}")
    print(f"budgets: {pairs} driver and receiver bits compared, {len(errors)} errors, {len(unchecked)} ports not checked")
    if errors:
        raise BudgetError("the table FAILED its check")


def span_low(span):
    return -1 if span == "-" else int(span.split(":")[1])


def write_glue(args):
    """Keep only the top module of a netlist, so that the units can be read from their own netlists"""
    text = Path(args.netlist).read_text()
    match = re.search(rf"^module {re.escape(args.top)}\b.*?^endmodule\b", text, re.M | re.S)
    if not match:
        raise BudgetError(f"{args.netlist}: no module {args.top}")
    sys.stdout.write(match.group(0) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    glue = commands.add_parser("glue", help="write the top module of a netlist alone")
    glue.add_argument("netlist")
    glue.add_argument("top")
    glue.set_defaults(run=write_glue)
    table = commands.add_parser("table", help="write the budget table")
    table.add_argument("top")
    table.add_argument("ports")
    table.add_argument("glue")
    table.add_argument("output")
    table.add_argument("--period", type=float, default=2500)
    table.add_argument("--setup-uncertainty", type=float, default=50)
    table.add_argument("--external", type=float, default=1000)
    table.add_argument("--minimum", type=float, default=30)
    table.add_argument("--segments", required=True)
    table.add_argument("--floor", type=float, default=150)
    table.add_argument("--through-floor", type=float, default=150)
    table.add_argument("--wide-floor", type=float, default=300)
    table.add_argument("--wide-registers", type=int, default=64)
    table.set_defaults(run=write_table)
    check = commands.add_parser("check", help="check that every port has a row and every crossing agrees")
    check.add_argument("top")
    check.add_argument("table")
    check.add_argument("--period", type=float, default=2500)
    check.add_argument("--setup-uncertainty", type=float, default=50)
    check.add_argument("--floor", type=float, default=150)
    check.set_defaults(run=check_table)
    args = parser.parse_args()
    try:
        args.run(args)
    except BudgetError as error:
        print(f"budgets: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
