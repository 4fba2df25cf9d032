#!/usr/bin/env python3
"""Write syn/tn_l1d.sdc with a port budget for every unit of tn_l1d.

The budgets follow from the connections of rtl/top/tn_l1d.sv and from what syn/feedthroughs.tcl
lists in syn/feedthroughs.txt for each unit's netlist: the input-to-output paths, and the time
that the unit needs from the edge to each output, from each input to its registers and from
each input bus to each output (make budgets writes both files). Every net bit between units
gets a required time at its driver. A receiver sees it one wire share later, so along any path
from register to register the shares of the units and wires add up to the period. Each unit's
share is its need times one factor, the largest that lets every chain fit the period.
"""

import argparse
import collections
import re
import sys
import textwrap
from pathlib import Path

PERIOD = 2604.0
WIRE_SHARE = 0.05
HOLD_SHARE = 0.01
CAPTURE_WINDOW = 0.06
PORT_LOAD = 9.2
DRIVING_CELL = "BUFx2_ASAP7_75t_R"
DRIVER_INPUT_SLEW = 50.0

# Nets that the top builds from other nets: the event sum from every unit's events, the snoop
# line from the tag unit's snoop check, and the error bundles from the units' bundles and from
# the reports of the units that send one report a cycle. Every driven bit of the sources counts
# as reaching every bit.
GLUE = {
    "ev_all": lambda nets: sorted(net for net in nets if net.startswith("ev_")),
    "snp_line": lambda nets: ["snp_check"],
    "err_unit": lambda nets: ["err", "err_unit"],
}
OUTSIDE = "outside"
TOP = "tn_l1d"

# The core, the L2 and the APB master are taken to launch and capture one wire share from
# their registers: a clock-to-output or a setup time and a port buffer.
OUTSIDE_NEED = PERIOD * WIRE_SHARE


class BudgetError(Exception):
    pass


def read_top(path):
    text = path.read_text()
    header = re.search(r"^module\s+\w+.*?\((.*?)^\);", text, re.M | re.S).group(1)
    top_ports = {}
    for direction, name in re.findall(r"^\s*(input|output)\b[^;]*?(\w+)\s*,?\s*$", header, re.M):
        top_ports[name] = direction
    instances = {}
    for match in re.finditer(r"^\s*(tn_\w+)\s+u_\w+\s*\((.*?)^\s*\);", text, re.M | re.S):
        instances[match.group(1)] = re.findall(r"\.(\w+)\s*\(\s*([^)]*?)\s*\)", match.group(2))
    return top_ports, instances


def read_feedthroughs(path):
    widths = {}
    directions = {}
    paths = collections.defaultdict(set)
    needs = Needs()
    ended = set()
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if words[0] == "port" and len(words) == 5:
            widths[(words[1], words[3])] = int(words[4])
            directions[(words[1], words[3])] = words[2]
        elif words[0] == "end" and len(words) == 2:
            ended.add(words[1])
        elif words[0] == "path" and len(words) >= 4:
            starts = [bit for word in words[3:] for bit in expand(word, path, number)]
            for output in expand(words[2], path, number):
                paths[(words[1], output)].update(starts)
        elif words[0] in ("launch", "capture") and len(words) == 4:
            table = needs.launch if words[0] == "launch" else needs.capture
            for port, bit in expand(words[3], path, number):
                table[(words[1], port, bit)] = float(words[2])
        elif words[0] == "through" and len(words) == 5:
            for port, bit in expand(words[3], path, number):
                needs.through[(words[1], port, bit)][words[4]] = float(words[2])
        else:
            raise BudgetError(f"{path}:{number}: cannot read '{line}'")
    for unit in sorted({unit for unit, _ in widths} - ended):
        raise BudgetError(f"{path}: the list of {unit} has no end line")

    # A register that captures a port must meet setup at the earliest clock arrival of its unit's
    # tree and hold at the latest, with hold buffers in the path, so no capture need counts as
    # less than that window.
    for key, need in needs.capture.items():
        needs.capture[key] = max(need, PERIOD * CAPTURE_WINDOW)
    for (unit, (port, bit)), starts in paths.items():
        for start_port, _ in starts:
            if start_port not in needs.through[(unit, port, bit)]:
                raise BudgetError(f"{path}: {unit}.{port}[{bit}] has a path from {start_port} but no time")
    return widths, directions, paths, needs


class Needs:
    """Times that each unit needs on its ports, from its own netlist."""

    def __init__(self):
        self.launch = {}
        self.capture = {}
        self.through = collections.defaultdict(dict)


def expand(word, path, number):
    match = re.fullmatch(r"(\w+)\[(\d+):(\d+)\]", word)
    if not match:
        raise BudgetError(f"{path}:{number}: cannot read the bits '{word}'")
    name, high, low = match.group(1), int(match.group(2)), int(match.group(3))
    return [(name, bit) for bit in range(low, high + 1)]


class Boundary:
    """Net bits between units, with their drivers, receivers and paths through units."""

    def __init__(self, top_ports, instances, widths, directions, paths):
        self.widths = widths
        self.paths = paths
        self.driver = {}
        self.receivers = collections.defaultdict(list)
        self.net_width = collections.Counter()
        self.units = sorted(unit for unit in instances if unit != "tn_rst_sync")
        receiving = []

        # DRIVERS
        for unit in self.units:
            for port, expr in instances[unit]:
                if (unit, port) not in widths:
                    raise BudgetError(f"{unit}.{port} is not in the feed-through list")
                match = re.fullmatch(r"(\w+)(?:\[(\d+)\])?", expr)
                if not match:
                    raise BudgetError(f"{unit}.{port}: cannot read the connection '{expr}'")
                net, index = match.group(1), match.group(2)
                width = widths[(unit, port)]
                offset = int(index) * width if index is not None else 0
                if port == "clk_i":
                    continue
                if directions[(unit, port)] == "output":
                    for bit in range(width):
                        self.driver[(net, offset + bit)] = (unit, port, bit)
                    self.net_width[net] = max(self.net_width[net], offset + width)
                else:
                    receiving.append((net, offset, unit, port, width))
                    if top_ports.get(net) == "input":
                        for bit in range(width):
                            self.driver[(net, offset + bit)] = (OUTSIDE, net, offset + bit)
        for port, expr in instances.get("tn_rst_sync", []):
            if port == "rst_no":
                self.driver[(expr, 0)] = ("tn_rst_sync", port, 0)
        for name, direction in top_ports.items():
            if direction == "output":
                for bit in range(self.net_width[name]):
                    self.receivers[(name, bit)].append((OUTSIDE, name, bit))

        # RECEIVERS
        driven_nets = {net for net, _ in self.driver}
        for net, offset, unit, port, width in receiving:
            if net in GLUE:
                sources = GLUE[net](driven_nets)
                for source in sources:
                    for bit in range(self.net_width[source]):
                        if (source, bit) not in self.driver:
                            continue
                        for receiver_bit in range(width):
                            self.receivers[(source, bit)].append((unit, port, receiver_bit))
            elif net in driven_nets:
                for bit in range(width):
                    if (net, offset + bit) not in self.driver:
                        raise BudgetError(f"{unit}.{port}[{bit}]: net {net} has no driver of bit {offset + bit}")
                    self.receivers[(net, offset + bit)].append((unit, port, bit))
            else:
                raise BudgetError(f"{unit}.{port}: net {net} is driven by no unit, top input or known glue")

        self.feeding = collections.defaultdict(list)
        for net_bit, receivers in self.receivers.items():
            for receiver in receivers:
                self.feeding[receiver].append(net_bit)
        self.forward = collections.defaultdict(list)
        for (unit, (port, bit)), starts in paths.items():
            for start_port, start_bit in starts:
                self.forward[(unit, start_port, start_bit)].append((unit, port, bit))
        self.net_of = {driver: net_bit for net_bit, driver in self.driver.items()}

    def depth_before(self, net_bit, memo, active):
        """Most units passed through logic alone between a register and this net bit."""
        if net_bit in memo:
            return memo[net_bit]
        if net_bit in active:
            raise BudgetError(f"a loop through units reaches net bit {net_bit}")
        active.add(net_bit)
        unit, port, bit = self.driver[net_bit]
        depth = 0
        for start_port, start_bit in self.paths.get((unit, (port, bit)), ()):
            for source in self.feeding[(unit, start_port, start_bit)]:
                depth = max(depth, self.depth_before(source, memo, active) + 1)
        active.discard(net_bit)
        memo[net_bit] = depth
        return depth

    def depth_after(self, net_bit, memo, active):
        """Most units passed through logic alone between this net bit and a register."""
        if net_bit in memo:
            return memo[net_bit]
        if net_bit in active:
            raise BudgetError(f"a loop through units reaches net bit {net_bit}")
        active.add(net_bit)
        depth = 0
        for receiver in self.receivers[net_bit]:
            for output in self.forward.get(receiver, ()):
                depth = max(depth, self.depth_after(self.net_of[output], memo, active) + 1)
        active.discard(net_bit)
        memo[net_bit] = depth
        return depth


def longest_chain(boundary, before, after):
    """Units along one chain of the most wires, from the launching to the capturing unit."""
    net_bit = max(boundary.driver, key=lambda n: (before[n] + after[n], n))
    units = []
    current = net_bit
    while True:
        unit, port, bit = boundary.driver[current]
        units.insert(0, unit)
        sources = [source
                   for start_port, start_bit in boundary.paths.get((unit, (port, bit)), ())
                   for source in boundary.feeding[(unit, start_port, start_bit)]
                   if before[source] == before[current] - 1]
        if before[current] == 0 or not sources:
            break
        current = min(sources)
    current = net_bit
    while True:
        outputs = [boundary.net_of[output]
                   for receiver in boundary.receivers[current]
                   for output in boundary.forward.get(receiver, ())
                   if after[boundary.net_of[output]] == after[current] - 1]
        if after[current] == 0 or not outputs:
            units.append(min(boundary.receivers[current])[0])
            break
        current = min(outputs)
        units.append(boundary.driver[current][0])
    return units


class Times:
    """Latest arrival at each net bit and longest way on to a register, for a factor on needs."""

    def __init__(self, boundary, needs, factor):
        self.boundary = boundary
        self.needs = needs
        self.factor = factor
        self.wire = PERIOD * WIRE_SHARE
        self.arrival = {}
        self.remaining = {}
        self.source = {}

    def launch(self, driver):
        unit, port, bit = driver
        if unit in (OUTSIDE, "tn_rst_sync"):
            return self.factor * OUTSIDE_NEED
        return self.factor * self.needs.launch.get(driver, 0.0)

    def arrive(self, net_bit):
        if net_bit in self.arrival:
            return self.arrival[net_bit]
        driver = self.boundary.driver[net_bit]
        unit, port, bit = driver
        best, source = self.launch(driver), None
        for start_port, start_bit in self.boundary.paths.get((unit, (port, bit)), ()):
            through = self.factor * self.needs.through[driver][start_port]
            for net in self.boundary.feeding[(unit, start_port, start_bit)]:
                time = self.arrive(net) + self.wire + through
                if time > best:
                    best, source = time, net
        self.arrival[net_bit] = best
        self.source[net_bit] = source
        return best

    def onward(self, net_bit):
        if net_bit in self.remaining:
            return self.remaining[net_bit]
        longest = 0.0
        for receiver in self.boundary.receivers[net_bit]:
            unit, port, bit = receiver
            if unit == OUTSIDE:
                longest = max(longest, self.factor * OUTSIDE_NEED)
                continue
            longest = max(longest, self.factor * self.needs.capture.get(receiver, 0.0))
            for output in self.boundary.forward.get(receiver, ()):
                through = self.factor * self.needs.through[output][port]
                longest = max(longest, through + self.onward(self.boundary.net_of[output]))
        self.remaining[net_bit] = self.wire + longest
        return self.remaining[net_bit]

    def longest(self):
        return max(self.arrive(n) + self.onward(n) for n in self.boundary.driver)

    def chain(self, net_bit):
        """Drivers and their net bits along the latest way into a net bit, from the first."""
        steps = []
        while net_bit is not None:
            steps.insert(0, (self.boundary.driver[net_bit], net_bit))
            net_bit = self.source[net_bit]
        return steps


def budget(boundary, needs, full):
    before, after = {}, {}
    for net_bit in boundary.driver:
        boundary.depth_before(net_bit, before, set())
        boundary.depth_after(net_bit, after, set())
    hops = max(before[n] + after[n] + 1 for n in boundary.driver)
    if Times(boundary, needs, 0.0).longest() > PERIOD:
        raise BudgetError(f"a chain of {hops} wires leaves no time for its units")

    # FACTOR
    # Need times factor grows every time along a chain, so the largest factor that fits is found
    # by halving the interval.
    low, high = 0.0, 4.0
    while high - low > 0.0005:
        middle = (low + high) / 2
        if Times(boundary, needs, middle).longest() <= PERIOD:
            low = middle
        else:
            high = middle
    times = Times(boundary, needs, low)

    # SLACK
    # A chain that needs less than the period passes the rest on to its units in proportion to
    # their needs. Each net bit's required time lies between its earliest and latest one at the
    # position of its arrival along its longest chain at full needs. That position never falls
    # from a unit's input to its output, so every segment keeps at least its need times the factor.
    required = {}
    for net_bit in boundary.driver:
        earliest = times.arrive(net_bit)
        latest = PERIOD - times.onward(net_bit)
        before_need = full.arrive(net_bit)
        position = before_need / (before_need + full.onward(net_bit))
        required[net_bit] = round(earliest + position * (latest - earliest), 1)

    # CHECK
    wire = PERIOD * WIRE_SHARE
    for net_bit, driver in boundary.driver.items():
        unit, port, bit = driver
        shares = [(required[net_bit] - times.launch(driver), "its launch")]
        for start_port, start_bit in boundary.paths.get((unit, (port, bit)), ()):
            through = low * needs.through[driver][start_port]
            for source in boundary.feeding[(unit, start_port, start_bit)]:
                shares.append((required[net_bit] - required[source] - wire - through, start_port))
        for receiver in boundary.receivers[net_bit]:
            need = OUTSIDE_NEED if receiver[0] == OUTSIDE else needs.capture.get(receiver, 0.0)
            shares.append((PERIOD - wire - required[net_bit] - low * need, f"{receiver[0]}.{receiver[1]}"))
        spare, where = min(shares)
        if spare < -0.2:
            raise BudgetError(f"net bit {net_bit} leaves {where} {spare:.1f} ps short of its need")
    return required, before, after, hops, low


def port_delays(boundary, required, top_ports):
    wire = PERIOD * WIRE_SHARE
    delays = {unit: {"input": collections.defaultdict(dict), "output": collections.defaultdict(dict)}
              for unit in boundary.units + [TOP]}
    for net_bit, (unit, port, bit) in boundary.driver.items():
        if unit in delays:
            delays[unit]["output"][port][bit] = round(PERIOD - required[net_bit], 1)
        elif unit == OUTSIDE:
            delays[TOP]["input"][port][bit] = round(required[net_bit] + wire, 1)
    for receiver, sources in boundary.feeding.items():
        unit, port, bit = receiver
        arrival = round(max(required[s] for s in sources) + wire, 1)
        if unit in delays:
            delays[unit]["input"][port][bit] = arrival
        elif unit == OUTSIDE:
            delays[TOP]["output"][port][bit] = round(PERIOD - arrival + wire, 1)

    # The reset input reaches only the synchronizer's registers.
    for port, direction in top_ports.items():
        if direction == "input" and port != "clk_i" and port not in delays[TOP]["input"]:
            delays[TOP]["input"][port][0] = round((PERIOD + wire) / 2, 1)
            boundary.widths[(TOP, port)] = 1
        elif port in delays[TOP][direction]:
            boundary.widths[(TOP, port)] = len(delays[TOP][direction][port])

    for (unit, port), width in boundary.widths.items():
        if port == "clk_i" or unit not in delays:
            continue
        kind = "output" if port in delays[unit]["output"] else "input"
        if len(delays[unit][kind][port]) != width:
            raise BudgetError(f"{unit}.{port}: {len(delays[unit][kind][port])} of {width} bits have a budget")
    return delays


def port_groups(bits, port, width):
    groups = collections.defaultdict(list)
    for bit, value in sorted(bits.items()):
        groups[value].append(bit)
    result = []
    for value, members in sorted(groups.items()):
        if len(members) == width:
            result.append((value, port))
        else:
            result.append((value, " ".join(f"{port}\\[{bit}\\]" for bit in members)))
    return result


def table_lines(boundary, delays):
    lines = []
    for unit in boundary.units + [TOP]:
        lines.append(f"  {unit} {{")
        for kind in ("input", "output"):
            entries = collections.defaultdict(list)
            for port in sorted(delays[unit][kind]):
                width = boundary.widths[(unit, port)]
                for value, names in port_groups(delays[unit][kind][port], port, width):
                    entries[value].append(names)
            lines.append(f"    {kind} {{")
            for value in sorted(entries):
                names = " ".join(entries[value]).split()
                lines.append(f"      {value:.1f} {{")
                line = "       "
                for name in names:
                    if len(line) + len(name) + 1 > 100:
                        lines.append(line)
                        line = "       "
                    line += " " + name
                lines.append(line)
                lines.append("      }")
            lines.append("    }")
        lines.append("  }")
    return lines


SDC_HEAD = """\
# Generated by syn/budgets.py from rtl/top/tn_l1d.sv and syn/feedthroughs.txt. Change the
# generator or its inputs and run it again instead of editing this file.

# Times are in picoseconds and capacitances in femtofarads, the units of the ASAP7 libraries.
set clk_period {period:g}

# PORT BUDGETS
# Every net between units has a required time at its driver. Its receivers see it one wire
# share later, so a path from a register of one unit to a register of another, through any
# number of units that pass it on without a register, uses the shares of those units and wires
# and at most one period. The wire share pays for about 150 um of repeated wire at WC, and for
# the adders and gates that the top puts between units. A unit's share of a path is the time
# that its own netlist needs for it (make budgets), times one factor for the whole block.
{chain}
set wire_share {wire_share}

# The ports of tn_l1d are timed as if the core, the L2 and the APB master were units of their
# own, each one wire share away, which need one more wire share to launch from their registers
# or to capture into them.

# HOLD
# A receiver may count on data staying {hold:.1f} ps after the edge, and every sender must hold it
# that long. The top's wires are taken as no delay for hold. A path from an input to a register
# gets at least {window:.1f} ps, in which it can meet setup and hold across the spread of the
# unit's clock tree.
set hold_time [expr {{$clk_period * {hold_share}}}]

# PORT DRIVE AND LOAD
# An input is driven by the flow's smallest port buffer, from the slew of a repeated wire at WC.
# An output drives 50 um of wire to the first repeater of the top and one buffer input.
set driving_cell {cell}
set driver_input_slew {slew:g}
set port_load {load:g}

# CLOCKS
# Port delays count from a virtual clock of the same period, which stands for the registers of
# the unit on the other side. The layout flow gives it the latency of this unit's own clock
# tree, so that a budget is the share of the period between two like trees. Without that it has
# no latency, and every output then also pays for the tree that launches it.
create_clock -name clk_i -period $clk_period [get_ports clk_i]
create_clock -name clk_io -period $clk_period

# INPUTS AND OUTPUTS
# The reset port is timed as a data input. Its paths to the asynchronous reset pins are left to
# the router's timing, once the reset tree has been buffered.
set data_inputs [all_inputs -no_clocks]
set_input_delay -min $hold_time -clock clk_io $data_inputs
set_output_delay -min [expr {{-$hold_time}}] -clock clk_io [all_outputs]
set_driving_cell -lib_cell $driving_cell -pin Y \\
  -input_transition_rise $driver_input_slew -input_transition_fall $driver_input_slew $data_inputs
set_load $port_load [all_outputs]

# An output reached from an input through logic alone changes no sooner than that input, which
# its sender holds for the hold share, so such a path needs no hold check here. The check would
# also launch it at the earliest latency of clk_io and capture it at the latest one.
set_false_path -hold -from $data_inputs -to [all_outputs]

# Every port starts from an even split and then takes the budget of its net from the table.
set even_delay [expr {{$clk_period * (1 + $wire_share) / 2}}]
set_input_delay -max $even_delay -clock clk_io $data_inputs
set_output_delay -max $even_delay -clock clk_io [all_outputs]

# Latest input arrival and output delay of the ports on chains, from the budgets of their nets
set port_budgets {{
"""

SDC_TAIL = """\
}

# UNIT
# Synthesis gives current_design as a handle, which get_name turns into the name.
set unit [current_design]
if {![dict exists $port_budgets $unit]} {
  set unit [get_name $unit]
}
if {![dict exists $port_budgets $unit]} {
  error "no port budgets for $unit"
}
foreach {delay ports} [dict get $port_budgets $unit input] {
  set_input_delay -max $delay -clock clk_io [get_ports $ports]
}
foreach {delay ports} [dict get $port_budgets $unit output] {
  set_output_delay -max $delay -clock clk_io [get_ports $ports]
}
"""


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--top", default="rtl/top/tn_l1d.sv", type=Path)
    parser.add_argument("--feedthroughs", default="syn/feedthroughs.txt", type=Path)
    parser.add_argument("--sdc", default="syn/tn_l1d.sdc", type=Path)
    parser.add_argument("--summary", action="store_true", help="print the chains of each depth")
    args = parser.parse_args()

    try:
        top_ports, instances = read_top(args.top)
        widths, directions, paths, needs = read_feedthroughs(args.feedthroughs)
        boundary = Boundary(top_ports, instances, widths, directions, paths)
        full = Times(boundary, needs, 1.0)
        required, before, after, hops, factor = budget(boundary, needs, full)
        delays = port_delays(boundary, required, top_ports)
    except BudgetError as error:
        print(f"budgets.py: {error}", file=sys.stderr)
        return 1

    units = ", ".join(longest_chain(boundary, before, after))
    worst = max(boundary.driver, key=lambda n: (full.arrive(n) + full.onward(n), n))
    critical = ", ".join(unit for (unit, _, _), _ in full.chain(worst))
    chain = textwrap.fill(f"The chain of the most wires has {hops} ({units}). Each unit's share is "
                          f"{factor:.3f} times its need. The chain that limits that factor needs "
                          f"{full.arrive(worst) + full.onward(worst):.0f} ps at its full needs "
                          f"({critical}, then its receivers).",
                          width=98, initial_indent="# ", subsequent_indent="# ")
    head = SDC_HEAD.format(period=PERIOD, chain=chain, wire_share=WIRE_SHARE,
                           hold=PERIOD * HOLD_SHARE, hold_share=HOLD_SHARE, window=PERIOD * CAPTURE_WINDOW,
                           cell=DRIVING_CELL,
                           slew=DRIVER_INPUT_SLEW, load=PORT_LOAD)
    args.sdc.write_text(head + "\n".join(table_lines(boundary, delays)) + "\n" + SDC_TAIL)

    if args.summary:
        depths = collections.Counter(before[n] + after[n] for n in boundary.driver)
        print(f"chain of the most wires: {hops} wires: {units}")
        for depth in sorted(depths):
            print(f"net bits on a chain through {depth} units: {depths[depth]}")
        print(f"share of each unit: {factor:.3f} times its need")
        over = sorted((n for n in boundary.driver if full.arrive(n) + full.onward(n) > PERIOD),
                      key=lambda n: -(full.arrive(n) + full.onward(n)))
        print(f"net bits whose chains need more than one period at full needs: {len(over)}")
        shown = set()
        for net_bit in over:
            steps = full.chain(net_bit)
            key = tuple((unit, port) for (unit, port, _), _ in steps)
            if key in shown:
                continue
            shown.add(key)
            text = " -> ".join(f"{unit}.{port}[{bit}] {full.arrive(net):.0f}"
                               for (unit, port, bit), net in steps)
            print(f"  {full.arrive(net_bit) + full.onward(net_bit):.0f} ps: {text}")
            if len(shown) == 20:
                break
    return 0


if __name__ == "__main__":
    sys.exit(main())
