#!/usr/bin/env python3
"""Write the unit port budgets into the block SDC from the port times of the full-size netlist.

A port bus gets one budget where its bits' times lie within SPREAD of each other, else one per bit.
A unit placed more than once is budgeted from the tighter of its places, and the ports facing
any of its places take the same figures."""

import argparse
import math
import re
import sys
from collections import defaultdict

PERIOD = 2560
UNCERTAINTY = 50
HOLD_UNCERTAINTY = 20
STEP = 1
WINDOW = PERIOD - UNCERTAINTY
CROSSING = 100
SPREAD = 50
DEFAULT_INPUT = (850, 40)
DEFAULT_OUTPUT = (850, 20)

UNITS = {
    "u_txm": "jmm_txm",
    "u_rxm": "jmm_rxm",
    "u_tas": "jmm_tas",
    "u_csr": "jmm_csr",
    "g_tsu.u_tsu": "jmm_tsu",
    "u_crc_tx": "jmm_crc",
    "u_crc_rx": "jmm_crc",
    "u_vfy": "jmm_vfy",
}

BEGIN = "# BEGIN GENERATED BUDGETS"
END = "# END GENERATED BUDGETS"


def read_times(path):
    """Pin lines: instance, pin, direction, net, port or net, then arrival and slack if timed."""
    times = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) == 5:
                arrival = slack = None
            elif len(fields) == 7:
                arrival, slack = float(fields[5]), float(fields[6])
                if abs(slack) > 1e20:
                    arrival = slack = None
            else:
                sys.exit(f"{path}:{number}: unparsed line: {line.rstrip()}")
            instance, pin, direction, net, kind = fields[:5]
            if direction not in ("input", "output") or kind not in ("input", "output", "net"):
                sys.exit(f"{path}:{number}: unparsed line: {line.rstrip()}")
            times[(instance, pin)] = (direction, net, kind, arrival, slack)

    # A block output counts as a port only where no other unit reads it
    readers = defaultdict(set)
    for (instance, _), (direction, net, _, _, _) in times.items():
        if direction == "input":
            readers[net].add(instance)
    for key, (direction, net, kind, arrival, slack) in times.items():
        if kind != direction or (kind == "output" and readers[net]):
            times[key] = (direction, net, "net", arrival, slack)
    return times


def down(value):
    return int(math.floor(value / STEP) * STEP)


def up(value):
    return int(math.ceil(value / STEP) * STEP)


def late_time(direction, value):
    """Time by which the net settles: the port's own delay at a block port, else the arrival
    plus a share of the slack of the worst path through the port. Each side of the port keeps
    slack in proportion to its delay plus CROSSING, so a path that runs through a unit from
    input to output keeps its share as well."""
    _, _, kind, arrival, slack = value
    if kind == direction:
        return arrival if direction == "input" else arrival + slack
    delay = WINDOW - slack
    return arrival + slack * (arrival + CROSSING) / (delay + 2 * CROSSING)


def early_time(direction, value):
    _, _, kind, arrival, slack = value
    if kind == direction:
        return arrival if direction == "input" else arrival - slack
    return arrival - slack / 2


def spread(times):
    return max(times) - min(times) if times else 0


def note_margin(worst, unit, margin):
    worst[unit] = min(worst.get(unit, margin), margin)


def tighter(direction, late, times):
    """The time that leaves the unit the least room: the latest settle time at an input and the
    earliest at an output, the reverse for early times."""
    latest = (direction == "input") == late
    return max(times) if latest else min(times)


def tightest(direction, pairs):
    """Late and early figures of a pin from several (late, early) pairs, None where none is
    timed."""
    figure = []
    for index, late in ((0, True), (1, False)):
        times = [pair[index] for pair in pairs if pair[index] is not None]
        figure.append(tighter(direction, late, times) if times else None)
    return tuple(figure)


def bracket(values, late):
    """Worst of a port's bits: latest (or earliest) arrival and least slack."""
    timed = [value for value in values if value[3] is not None]
    if not timed:
        return "not timed"
    arrival = max(v[3] for v in timed) if late else min(v[3] for v in timed)
    return "%.0f %.0f" % (arrival, min(v[4] for v in timed))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--late", required=True, help="port times at the slow corner, max delays")
    parser.add_argument("--early", required=True, help="port times at the fast corner, min delays")
    parser.add_argument("--sdc", required=True, help="SDC whose generated section is rewritten")
    args = parser.parse_args()

    late = read_times(args.late)
    early = read_times(args.early)
    if set(late) != set(early):
        sys.exit("the two port time files list different pins")
    listed = {instance for instance, _ in late}
    if listed != set(UNITS):
        sys.exit(f"the port times list instances {sorted(listed)}, the budgets expect {sorted(UNITS)}")

    instances = defaultdict(list)
    for instance, unit in UNITS.items():
        instances[unit].append(instance)
    repeated = {unit for unit, places in instances.items() if len(places) > 1}

    # Units on each side of a net, and the unit pins on it
    drivers = defaultdict(set)
    readers = defaultdict(set)
    pins_on_net = defaultdict(list)
    for (instance, pin), (direction, net, _, _, _) in late.items():
        (drivers if direction == "output" else readers)[net].add(UNITS[instance])
        pins_on_net[net].append((instance, pin, direction))

    # SETTLE TIMES
    # Own times of each instance pin, then one figure per unit pin. A unit placed more than once
    # takes the tightest of its places, and the pins that face one of its places take that same
    # figure, so both sides of the net are laid out against one time.
    own = {}
    for key, value in late.items():
        direction = value[0]
        late_value = late_time(direction, value) if value[3] is not None else None
        early_value = early_time(direction, early[key]) if early[key][3] is not None else None
        own[key] = (late_value, early_value)

    unit_figure = {}
    setter = defaultdict(dict)
    for unit, places in instances.items():
        for pin in {pin for instance, pin in late if instance in places}:
            direction = late[(places[0], pin)][0]
            figure = tightest(direction, [own[(place, pin)] for place in places])
            for index, kind in ((0, True), (1, False)):
                if figure[index] is None:
                    continue
                setting = [place for place in places if own[(place, pin)][index] == figure[index]]
                setter[kind][(unit, pin)] = setting[0] if len(setting) == 1 else "both places"
            unit_figure[(unit, pin)] = figure

    figures = {}
    faces_repeated = {}
    for (instance, pin), (direction, net, _, _, _) in late.items():
        unit = UNITS[instance]
        if unit in repeated:
            figures[(instance, pin)] = unit_figure[(unit, pin)]
            continue
        facing = [(other, other_pin) for other, other_pin, other_direction in pins_on_net[net]
                  if other_direction != direction and UNITS[other] != unit]
        shared = [unit_figure[(UNITS[other], other_pin)] for other, other_pin in facing
                  if UNITS[other] in repeated]
        if not shared:
            figures[(instance, pin)] = own[(instance, pin)]
            continue
        faces_repeated[(instance, pin)] = {UNITS[other] for other, _ in facing if UNITS[other] in repeated}
        # An output also read by a unit placed once, or by the block port, keeps its own time too
        if direction == "output" and (late[(instance, pin)][2] == "output" or any(
                UNITS[other] not in repeated for other, _ in facing)):
            shared.append(own[(instance, pin)])
        figures[(instance, pin)] = tightest(direction, shared)

    # PORT GROUPS
    buses = defaultdict(list)
    for (instance, pin), value in late.items():
        if pin == "clk":
            continue
        base = re.sub(r"\[\d+\]$", "", pin)
        buses[(UNITS[instance], base, pin != base)].append((instance, pin, value, early[(instance, pin)]))

    lines = []
    worst_margin = {}
    for unit, places in instances.items():
        lines.append(f"if {{$unit eq \"{unit}\"}} {{")
        for (bus_unit, base, indexed), entries in sorted(buses.items()):
            if bus_unit != unit:
                continue
            direction = entries[0][2][0]
            pins = list(dict.fromkeys(pin for _, pin, _, _ in entries))
            verb = "from" if direction == "input" else "to"

            # Reason: the other side and the worst figures of each place
            reasons = []
            for place in places:
                sides = set()
                place_entries = [e for e in entries if e[0] == place]
                for _, _, value, _ in place_entries:
                    _, net, kind, _, _ = value
                    if kind == direction:
                        sides.add("block input" if direction == "input" else "block output")
                    others = drivers[net] if direction == "input" else readers[net]
                    sides.update(others - {unit})
                side = ", ".join(sorted(sides)) if sides else "no other unit"
                if len(places) > 1:
                    side += f" at {place}"
                reasons.append(f"{side} [{bracket([e[2] for e in place_entries], True)} / "
                               f"{bracket([e[3] for e in place_entries], False)}]")
            reason = f"{verb} " + " and ".join(reasons)
            if unit in repeated:
                for kind, label in ((True, "late"), (False, "early")):
                    counts = defaultdict(int)
                    for pin in pins:
                        if (unit, pin) in setter[kind]:
                            counts[setter[kind][(unit, pin)]] += 1
                    if len(counts) == 1:
                        reason += f", {label} from {next(iter(counts))}"
                    elif counts:
                        reason += f", {label} from " + ", ".join(
                            f"{place} on {count}" for place, count in sorted(counts.items()))
            else:
                faced = set()
                for place, pin, _, _ in entries:
                    faced.update(faces_repeated.get((place, pin), ()))
                if faced:
                    reason += ", at the budget of " + ", ".join(sorted(faced))

            late_times = [figures[(e[0], e[1])][0] for e in entries if figures[(e[0], e[1])][0] is not None]
            early_times = [figures[(e[0], e[1])][1] for e in entries if figures[(e[0], e[1])][1] is not None]
            # Bus-wide figures where every bit keeps its margin, else one budget per bit
            if direction == "input":
                command = "set_input_delay"
                defaults = DEFAULT_INPUT
                late_budget = up(max(late_times)) if late_times else None
                apart = late_budget is not None and any(
                    value[3] + value[4] < late_budget for _, _, value, _ in entries if value[3] is not None
                )
            else:
                command = "set_output_delay"
                defaults = DEFAULT_OUTPUT
                late_budget = down(min(late_times)) if late_times else None
                apart = late_budget is not None and any(
                    value[3] > late_budget for _, _, value, _ in entries if value[3] is not None
                )
            apart = apart or spread(late_times) > SPREAD or spread(early_times) > SPREAD
            lines.append(f"  # {reason}" + (", bit by bit" if apart else ""))
            if apart:
                targets = [(f"[get_ports {{{pin}}}]", [pin]) for pin in pins]
            else:
                target = f"[get_ports {{{base}[*]}}]" if indexed else f"[get_ports {base}]"
                targets = [(target, pins)]
            for name, group in targets:
                group_entries = [e for e in entries if e[1] in group]
                late_bits = [figures[(e[0], e[1])][0] for e in group_entries if figures[(e[0], e[1])][0] is not None]
                early_bits = [figures[(e[0], e[1])][1] for e in group_entries if figures[(e[0], e[1])][1] is not None]
                if direction == "input":
                    maximum = up(max(late_bits)) if late_bits else defaults[0]
                    minimum = down(min(early_bits)) if early_bits else defaults[1]
                    for _, _, v, _ in group_entries:
                        if v[3] is not None:
                            note_margin(worst_margin, unit, v[3] + v[4] - maximum)
                else:
                    maximum = PERIOD - UNCERTAINTY - down(min(late_bits)) if late_bits else defaults[0]
                    minimum = HOLD_UNCERTAINTY - up(max(early_bits)) if early_bits else defaults[1]
                    for _, _, v, _ in group_entries:
                        if v[3] is not None:
                            note_margin(worst_margin, unit, PERIOD - UNCERTAINTY - maximum - v[3])
                lines.append(f"  {command} -clock clk_port_setup -max {maximum} {name}")
                lines.append(f"  {command} -clock clk_port_hold -min -add_delay {minimum} {name}")
        lines.append("}")

    with open(args.sdc) as handle:
        text = handle.read()
    start = text.index(BEGIN)
    start = text.index("\n", start) + 1
    stop = text.index(END)
    line_start = text.rindex("\n", 0, stop) + 1
    indent = text[line_start:stop]
    body = "".join(indent + line + "\n" for line in lines)
    with open(args.sdc, "w") as handle:
        handle.write(text[:start] + body + text[line_start:])

    for unit, margin in worst_margin.items():
        print(f"budget {unit}: least late margin of a bit inside its port budget {margin:.0f} ps")


if __name__ == "__main__":
    main()
