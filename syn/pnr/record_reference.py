#!/usr/bin/env python3
"""Record a unit's port clock reference, found by make latency.

Usage: record_reference.py TABLE NICKNAME LATENCY_REPORT

Reads the "reference <pin> <delay>" line of the latency report and puts
"<nickname> <pin>" into the table, replacing the unit's earlier line.
"""
import re
import sys
from pathlib import Path


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: record_reference.py TABLE NICKNAME LATENCY_REPORT")
    table, nickname, report = Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3])
    found = [match.group(1) for match in
             (re.fullmatch(r"reference (\S+) -?[0-9.]+", line) for line in report.read_text().splitlines())
             if match]
    if len(found) != 1:
        sys.exit(f"record_reference: {report} has {len(found)} reference lines, not one")
    lines = [line for line in table.read_text().splitlines() if line.split()[:1] != [nickname]]
    lines.append(f"{nickname} {found[0]}")
    table.write_text("\n".join(lines) + "\n")
    print(f"{nickname}: port clock reference {found[0]}")


if __name__ == "__main__":
    main()
