#!/usr/bin/env python3
import os
import re
import sys

NUMBER = r"(-?[0-9.]+)"
UNIT_LINE = re.compile(r"unit (\S+) instances (\d+) cells (\d+) flops (\d+) macros (\d+)$")
MACRO_LINE = re.compile(r"macro (\S+) (\S+) (\S+)$")
TIMING_LINE = re.compile(
    r"timing (\S+) endpoints (\d+) near (\d+) failing (\d+) wns " + NUMBER +
    r" tns " + NUMBER + r" start (\S+) end (\S+)$")
HOLD_LINE = re.compile(r"hold (\S+) failing (\d+) wns " + NUMBER + r" start (\S+) end (\S+)$")
SECTIONS = ["checks", "worst paths per unit", "setup slack", "hold slack", "end"]

# every path before placement keeps 15% of the clock period for the wires
MARGIN_SHARE = 0.15
SDC_FILE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "constraint.sdc")


def fail(message):
    print(f"summary: {message}", file=sys.stderr)
    sys.exit(1)


def clock_period(path):
    match = re.search(r"^set clk_period ([0-9.]+)$", open(path).read(), re.M)
    if not match:
        fail(f"{path}: no clock period")
    return float(match.group(1))


def yosys_total(path):
    text = open(path).read()
    match = re.search(r"=== design hierarchy ===.*?\n\s*(\d+)\s+(\S+)\s+syw_top\n", text, re.S)
    if not match:
        fail(f"{path}: no design hierarchy total for syw_top")
    area = re.search(r"Chip area for top module '\\syw_top': ([0-9.]+)", text)
    if not area:
        fail(f"{path}: no chip area for syw_top")
    return int(match.group(1)), float(area.group(1))


def read_units(path):
    units, macros, timing, hold = {}, [], {}, {}
    for line in open(path).read().splitlines():
        if match := UNIT_LINE.match(line):
            units[match.group(1)] = [int(value) for value in match.groups()[1:]]
        elif match := MACRO_LINE.match(line):
            macros.append(match.groups())
        elif match := TIMING_LINE.match(line):
            name, *values = match.groups()
            timing[name] = [int(v) for v in values[:3]] + [float(v) for v in values[3:5]] + values[5:]
        elif match := HOLD_LINE.match(line):
            name, failing, worst, start, end = match.groups()
            hold[name] = [int(failing), float(worst), start, end]
        else:
            fail(f"{path}: unparsed line: {line}")
    return units, macros, timing, hold


def read_sta_log(path):
    sections = {}
    current = None
    for line in open(path).read().splitlines():
        if line.startswith("section "):
            current = line[len("section "):]
            sections[current] = []
        elif current is not None:
            sections[current].append(line)
        elif re.match(r"(Error|\[ERROR)", line):
            fail(f"{path}: {line}")
    for name in SECTIONS:
        if name not in sections:
            fail(f"{path}: section '{name}' missing")
    if any(line.strip() for line in sections["end"]):
        fail(f"{path}: output after the last section")
    return sections


def parse_figures(lines, names, section):
    figures = {}
    for line in lines:
        match = re.fullmatch(r"(\D+) " + NUMBER, line.strip())
        if match and match.group(1) in names:
            figures[match.group(1)] = float(match.group(2))
        elif line.strip():
            fail(f"sta log, {section}: unparsed line: {line}")
    for name in names:
        if name not in figures:
            fail(f"sta log, {section}: '{name}' not reported")
    return figures


def parse_checks(lines):
    unconstrained = []
    for line in lines:
        if re.fullmatch(r"Warning: There (?:is|are) \d+ unconstrained endpoints?\.", line):
            continue
        if re.fullmatch(r"  \S+", line):
            unconstrained.append(line.strip())
        elif line.strip():
            fail(f"sta log: check_setup reported: {line}")
    return unconstrained


def parse_worst_paths(lines):
    groups = set()
    for line in lines:
        if match := re.fullmatch(r"Path Group: (\S+)", line):
            groups.add(match.group(1))
        if re.match(r"\s*(Error|Warning)", line):
            fail(f"sta log: {line.strip()}")
    return groups


def main():
    if len(sys.argv) != 4:
        fail("usage: summary.py synth_stat.txt sta_units.txt sta.log")
    margin = MARGIN_SHARE * clock_period(SDC_FILE)
    total, area = yosys_total(sys.argv[1])
    units, macros, timing, hold_units = read_units(sys.argv[2])
    sections = read_sta_log(sys.argv[3])
    unconstrained = parse_checks(sections["checks"])
    groups = parse_worst_paths(sections["worst paths per unit"])
    setup = parse_figures(sections["setup slack"], ["wns max", "tns max"], "setup slack")
    wns, tns = setup["wns max"], setup["tns max"]
    hold = parse_figures(sections["hold slack"], ["worst slack min"], "hold slack")["worst slack min"]

    counted = sum(values[1] for values in units.values())
    if counted != total:
        fail(f"cells counted by unit ({counted}) differ from the Yosys total ({total})")
    if groups != set(timing):
        fail(f"path groups {sorted(groups)} differ from the timed units {sorted(timing)}")
    empty = [name for name, values in units.items() if values[2] > 0 and name not in timing]
    if empty:
        fail(f"units with flops but no timed endpoint: {empty}")

    print("Cells per unit")
    print(f"{'unit':<14}{'instances':>10}{'cells':>10}{'per copy':>10}{'flops':>9}{'macros':>8}")
    for name, (copies, cells, flops, count) in sorted(units.items(), key=lambda item: -item[1][1]):
        print(f"{name:<14}{copies:>10}{cells:>10}{cells // copies:>10}{flops:>9}{count:>8}")
    print(f"{'total':<14}{'':>10}{total:>10}")
    print(f"area {area:.0f} um2, macros included")
    print()

    print("Macros")
    print(f"{'unit':<14}{'cell':<22}instance")
    for unit, instance, cell in sorted(macros):
        print(f"{unit:<14}{cell:<22}{instance}")
    print()

    print("Setup timing per unit, slow corner (ps, near is slack under 10% of the period,")
    print(f"spare is the worst slack less the required {margin:.0f} ps)")
    print(f"{'unit':<14}{'endpoints':>10}{'near':>7}{'failing':>8}{'wns':>9}{'spare':>9}{'tns':>10}  worst path")
    short = []
    for name, (ends, near, failing, worst, negative, start, end) in sorted(
            timing.items(), key=lambda item: item[1][3]):
        print(f"{name:<14}{ends:>10}{near:>7}{failing:>8}{worst:>9.1f}{worst - margin:>9.1f}"
              f"{negative:>10.1f}  {start} -> {end}")
        if worst < margin:
            short.append(name)
    print()

    if hold_units:
        print("Hold violations per unit, slow corner (ps)")
        print(f"{'unit':<14}{'failing':>8}{'wns':>9}  worst path")
        for name, (failing, worst, start, end) in sorted(hold_units.items(), key=lambda item: item[1][1]):
            print(f"{name:<14}{failing:>8}{worst:>9.1f}  {start} -> {end}")
        print()

    print(f"setup wns {wns:.1f} ps, tns {tns:.1f} ps, hold worst slack {hold:.1f} ps")
    print(f"unconstrained endpoints: {len(unconstrained)}")
    for pin in unconstrained:
        print(f"  {pin}")

    if (hold < 0) != bool(hold_units):
        fail("hold violations per unit disagree with the worst hold slack")
    if wns < 0 or hold < 0:
        fail("timing is not met")
    if short:
        fail(f"setup slack below {margin:.0f} ps in {', '.join(short)}")


if __name__ == "__main__":
    main()
