#!/usr/bin/env python3
import re
import sys
from pathlib import Path

NUMBER = r"(-?[0-9.]+)"
PATTERNS = {
    "unit": re.compile(r"unit (\S+) nickname (\S+)$"),
    "cells": re.compile(r"cells (\d+) macros (\d+) cell_area " + NUMBER + r" macro_area " + NUMBER +
                        r" core_area " + NUMBER + r"$"),
    "timing": re.compile(r"timing (WC|BC) (setup|hold) wns " + NUMBER + r" tns " + NUMBER + r"$"),
    "unrouted": re.compile(r"unrouted (\S+)$"),
    "nets": re.compile(r"nets (\d+) unrouted (\d+)$"),
    "reference": re.compile(r"reference (\S+) WC " + NUMBER + ":" + NUMBER + r" applied (\S+) BC " + NUMBER +
                           ":" + NUMBER + r" applied (\S+)$"),
    "insertion": re.compile(r"insertion WC sinks (\d+) min " + NUMBER + r" median " + NUMBER + r" max " +
                            NUMBER + r"$"),
}
CHECKS = [(corner, check) for corner in ("WC", "BC") for check in ("setup", "hold")]


def fail(message):
    print(f"table: {message}", file=sys.stderr)
    sys.exit(1)


def read_unit(directory):
    path = directory / "7_unit_report.txt"
    if not path.exists():
        fail(f"{path} is missing")
    unit = {"timing": {}, "unrouted_names": []}
    for line in path.read_text().splitlines():
        for key, pattern in PATTERNS.items():
            match = pattern.match(line)
            if match:
                break
        else:
            fail(f"{path}: unparsed line: {line}")
        if key == "unit":
            unit["name"], unit["nickname"] = match.groups()
        elif key == "cells":
            unit["cells"], unit["macros"] = int(match.group(1)), int(match.group(2))
            unit["cell_area"], unit["macro_area"], unit["core_area"] = map(float, match.groups()[2:])
        elif key == "timing":
            unit["timing"][match.group(1), match.group(2)] = (float(match.group(3)), float(match.group(4)))
        elif key == "reference":
            # every output check takes the clock at the reference pin of its corner
            unit["reference"] = {}
            for corner, (early, late, applied) in zip(("WC", "BC"), (match.groups()[1:4], match.groups()[4:7])):
                early, late = float(early), float(late)
                for value in applied.split(","):
                    if not early - 0.05 <= float(value) <= late + 0.05:
                        fail(f"{path}: an output check at {corner} takes the clock at {value} ps, "
                             f"not the reference's arrival of {early}:{late} ps")
                unit["reference"][corner] = late
        elif key == "insertion":
            unit["sinks"] = int(match.group(1))
            unit["insertion"] = tuple(map(float, match.groups()[1:]))
        elif key == "unrouted":
            unit["unrouted_names"].append(match.group(1))
        else:
            unit["nets"], unit["unrouted"] = int(match.group(1)), int(match.group(2))
    for key in ("name", "cells", "nets", "reference", "insertion"):
        if key not in unit:
            fail(f"{path}: no {key} line")
    for check in CHECKS:
        if check not in unit["timing"]:
            fail(f"{path}: no {check[0]} {check[1]} timing line")
    if unit["unrouted"] != len(unit["unrouted_names"]):
        fail(f"{path}: unrouted count does not match the listed nets")

    # the router writes one record per violation
    drc = directory / "5_route_drc.rpt"
    if not drc.exists():
        fail(f"{drc} is missing")
    unit["drc"] = sum(1 for line in drc.read_text().splitlines() if line.startswith("violation type:"))
    return unit


def main():
    if len(sys.argv) < 2:
        fail("no report directory given")
    units = [read_unit(Path(argument)) for argument in sys.argv[1:]]

    header = ["unit", "cells", "macros", "area um2", "util %"]
    header += [f"{corner} {check} wns/tns ps" for corner, check in CHECKS]
    header += ["port clock WC/BC ps", "insertion min/median/max ps", "drc", "unrouted", "result"]
    rows = []
    misses = 0
    for unit in units:
        area = unit["cell_area"] + unit["macro_area"]
        row = [unit["nickname"], str(unit["cells"]), str(unit["macros"]), f"{area:.0f}",
               f"{100 * area / unit['core_area']:.1f}"]
        met = unit["drc"] == 0 and unit["unrouted"] == 0
        for check in CHECKS:
            wns, tns = unit["timing"][check]
            row.append(f"{wns:.1f} / {tns:.1f}")
            met = met and wns >= 0
        row += [f"{unit['reference']['WC']:.1f} / {unit['reference']['BC']:.1f}", " / ".join(f"{delay:.1f}" for delay in unit["insertion"])]
        row += [str(unit["drc"]), str(unit["unrouted"]), "met" if met else "MISSED"]
        misses += not met
        rows.append(row)

    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.rjust(width) if column else cell.ljust(width)
                        for column, (cell, width) in enumerate(zip(row, widths))))
    if misses:
        print(f"{misses} unit(s) missed timing, routing or DRC")
        sys.exit(1)


if __name__ == "__main__":
    main()
