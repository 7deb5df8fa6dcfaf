import argparse
import random
import re
import sys
from collections import Counter
from pathlib import Path

MODULE = re.compile(r"module\s+(\\\S+|[^\s(]+)")
INSTANCE = re.compile(r"\s+(\\\S+|\w+)\s+(\\\S+|\w+)\s*\(\s*$")
PIN = re.compile(r"\.(\w+)\(")
MAX_NAME = 200
FLOP_CELL = re.compile(r"(DFFH|SDFH|DFFASRH)\w*_ASAP7_75t_[RLS]L?$")
# The random start is latched on a rising edge, so any other cell with state
# is refused rather than left to start unknown.
OTHER_STATE = re.compile(r"(DFFL|SDFL|DHL|DLL|ICG)\w*_ASAP7_75t_[RLS]L?$")


class FlopError(Exception):
    pass


def read_instances(netlist):
    """Instances of every module, as (cell or module, instance name, pins)."""
    modules = {}
    current = None
    instance = None
    with open(netlist) as lines:
        for line in lines:
            if current is None:
                match = MODULE.match(line)
                if match:
                    current = modules.setdefault(match.group(1), [])
                continue
            if re.match(r"\s*endmodule\b", line):
                current = None
                continue
            if instance is not None:
                instance[2].extend(PIN.findall(line))
                if ");" in line:
                    instance = None
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in ("module", "input", "output", "inout", "wire", "reg", "assign"):
                instance = (match.group(1), match.group(2), [])
                current.append(instance)
    return modules


def reference(name):
    # an escaped name ends at white space, so the bench needs one before the dot
    return name + " " if name.startswith("\\") else name


def read_flops(netlist, top="syw_top"):
    """Flops below top, as (instance path, output pin, register bit in the RTL).

    Synthesis names a flop after its register bit and adds the cell's origin
    after a dollar sign (pack_count_reg[0]$_SDFF_PN0_), so the part before the
    dollar sign, with the instance path, names the bit in the RTL.
    """
    modules = read_instances(netlist)
    if top not in modules:
        raise FlopError(f"{netlist}: module {top} not found")
    flops = []

    def walk(module, path, rtl_path):
        for cell, name, pins in modules[module]:
            bare = name.lstrip("\\")
            if cell in modules:
                walk(cell, path + [reference(name)], rtl_path + [bare])
            elif FLOP_CELL.match(cell):
                outputs = [pin for pin in ("Q", "QN") if pin in pins]
                if len(outputs) != 1:
                    raise FlopError(f"{netlist}: flop {bare} of cell {cell} has no single Q or QN pin")
                flops.append((".".join(path + [reference(name)]), outputs[0],
                              ".".join(rtl_path + [bare.split("$")[0]])))
            elif OTHER_STATE.match(cell):
                raise FlopError(f"{netlist}: {bare} is a {cell}, which the random start does not cover")

    walk(top, [], [])
    if not flops:
        raise FlopError(f"{netlist}: no flop cell below {top}")
    return flops


def read_values(vcd, marker="flop_point", top="u_top"):
    """For each value of the marker, the value (0, 1 or x) of every register
    bit below top, named from there, at the end of the time step in which the
    marker took that value."""
    names = {}
    marker_code = None
    values = {}
    points = {}
    scope = []
    pending = None

    def take(point):
        if point in points:
            raise FlopError(f"{vcd}: marker {marker} set to {point} twice")
        points[point] = snapshot(names, values)

    with open(vcd) as lines:
        for line in lines:
            words = line.split()
            if not words:
                continue
            if words[0] == "$scope":
                scope.append(words[2])
            elif words[0] == "$upscope":
                scope.pop()
            elif words[0] == "$var":
                if words[4] == marker:
                    marker_code = words[3]
                elif words[1] == "reg" and scope[1:2] == [top]:
                    width = int(words[2])
                    msb, lsb = width - 1, 0
                    if words[5] != "$end":
                        bounds = re.fullmatch(r"\[(-?\d+):(-?\d+)\]", words[5])
                        if not bounds:
                            raise FlopError(f"{vcd}: range of {words[4]} not understood: {words[5]}")
                        msb, lsb = int(bounds.group(1)), int(bounds.group(2))
                    path = ".".join(scope[2:] + [words[4]])
                    names.setdefault(words[3], []).append((path, width, msb, lsb, words[5] != "$end"))
            elif line[0] == "#":
                if pending is not None:
                    take(pending)
                    pending = None
            elif line[0] in "bB" and len(words) == 2:
                values[words[1]] = words[0][1:]
                if words[1] == marker_code and re.fullmatch(r"[01]+", words[0][1:]):
                    pending = int(words[0][1:], 2)
            elif line[0] in "01xXzZ" and len(words) == 1 and len(words[0]) > 1:
                values[words[0][1:]] = line[0]
                if words[0][1:] == marker_code and line[0] in "01":
                    pending = int(line[0])
    if pending is not None:
        take(pending)
    if marker_code is None:
        raise FlopError(f"{vcd}: marker {marker} not found")
    points.pop(0, None)
    if not points:
        raise FlopError(f"{vcd}: marker {marker} never set")
    return points


def snapshot(names, values):
    bits = {}
    for code, declarations in names.items():
        value = values.get(code)
        if value is None:
            continue
        for path, width, msb, lsb, vector in declarations:
            padded = value.rjust(width, value[0] if value[0] in "xXzZ" else "0")
            step = -1 if msb >= lsb else 1
            for position, char in enumerate(padded):
                name = f"{path}[{msb + step * position}]" if vector else path
                bits[name] = char if char in "01" else "x"
    return bits


def output_value(prefix, instance, pin):
    signal = f"{prefix}.{instance}.{pin}"
    return f"~{signal}" if pin == "QN" else signal


def register(bit):
    return re.sub(r"\[-?\d+\]$", "", bit)


def reencoded(flops, points):
    """Registers that synthesis re-encoded (FSM recoding), found as those
    with a netlist bit that the RTL register does not have."""
    rtl_bits = set().union(*points.values())
    rtl_registers = {register(bit) for bit in rtl_bits}
    return {register(bit) for _, _, bit in flops if bit not in rtl_bits and register(bit) in rtl_registers}


def write_checks(flops, points, path, prefix="u_top"):
    """A task that compares, at each marker value, every flop whose register
    bit the RTL knew at that point with the RTL value. A flop of a register
    that synthesis re-encoded is only reported with its value, when the RTL
    knew every bit of the register. Returns the compared and reported flops
    per point and the flops matched to no register bit."""
    recoded = reencoded(flops, points)
    counts = {}
    reported = {}
    lines = ["task check_flops;", "  begin"]
    for point in sorted(points):
        values = points[point]
        known_registers = {register(bit) for bit in values if values[bit] != "x"}
        known_registers -= {register(bit) for bit in values if values[bit] == "x"}
        lines.append(f"    if (flop_point == {point}) begin")
        counts[point] = reported[point] = 0
        for instance, pin, bit in flops:
            name = f"{prefix}.{bit}"
            if len(name) > MAX_NAME:
                raise FlopError(f"flop name longer than {MAX_NAME} characters: {name}")
            signal = output_value(prefix, instance, pin)
            if register(bit) in recoded:
                if register(bit) in known_registers:
                    lines.append(f"      flop_report(\"{name}\", {signal});")
                    reported[point] += 1
                continue
            expected = values.get(bit, "x")
            if expected == "x":
                continue
            lines.append(f"      flop_check(\"{name}\", {signal}, 1'b{expected});")
            counts[point] += 1
        lines.append("    end")
    lines += ["  end", "endtask", ""]
    lines.insert(0, "localparam FLOP_CHECKS = " + " + ".join(str(counts[point]) for point in sorted(points)) + ";")
    lines.insert(1, "localparam FLOP_REPORTS = " + " + ".join(str(reported[point]) for point in sorted(points)) + ";")
    if sum(counts.values()) == 0:
        raise FlopError("no flop of the netlist matches a register bit that the RTL knows after reset")
    Path(path).write_text("\n".join(lines))
    every_bit = set().union(*points.values())
    unmatched = [bit for _, _, bit in flops if bit not in every_bit]
    return counts, reported, sorted(recoded), unmatched


def write_start(flops, seed, path):
    """Tasks for syw_gate_start.v that force the output of every flop to a bit
    drawn from the seed and release it again."""
    draw = random.Random(seed)
    Path(path).parent.mkdir(parents=True, exist_ok=True)
    forces = [f"    force `SYW_GATE_TOP.{instance}.{pin} = 1'b{draw.getrandbits(1)};" for instance, pin, _ in flops]
    releases = [f"    release `SYW_GATE_TOP.{instance}.{pin};" for instance, pin, _ in flops]
    lines = [f"localparam START_FLOPS = {len(flops)};", f"localparam START_SEED = {seed};", "",
             "task start_force;", "  begin", *forces, "  end", "endtask", "",
             "task start_release;", "  begin", *releases, "  end", "endtask", ""]
    Path(path).write_text("\n".join(lines))


UNKNOWN_LINE = re.compile(r"cycle (\d+): flop (\S+) unknown after reset from unknown state$")
DIFFERS_LINE = re.compile(r"cycle (\d+): flop (\S+) is (\S+), RTL ([01])$")
REPORT_LINE = re.compile(r"cycle (\d+): flop (\S+) \(re-encoded\) is (\S+)$")
START_LINE = re.compile(r"random start: (\d+) flops, seed (\d+)$")
RESULT_LINE = re.compile(r"(PASS|FAIL): ")


def read_log(log):
    """From one run of the reset bench: the result line, the random start line,
    the flops reported unknown, the values of the flops that differ from the
    RTL, and the values of the flops of re-encoded registers."""
    result = None
    start = None
    unknown = set()
    differs = {}
    reported = {}
    with open(log) as lines:
        for line in lines:
            line = line.rstrip("\n")
            if RESULT_LINE.match(line):
                if result is not None:
                    raise FlopError(f"{log}: more than one result line")
                result = line
            elif START_LINE.match(line):
                start = line
            elif UNKNOWN_LINE.match(line):
                cycle, name = UNKNOWN_LINE.match(line).groups()
                unknown.add((int(cycle), name))
            elif DIFFERS_LINE.match(line):
                cycle, name, value, _ = DIFFERS_LINE.match(line).groups()
                differs[(int(cycle), name)] = value
            elif REPORT_LINE.match(line):
                cycle, name, value = REPORT_LINE.match(line).groups()
                reported[(int(cycle), name)] = value
            elif "flop" in line:
                raise FlopError(f"{log}: line not understood: {line}")
    if result is None:
        raise FlopError(f"{log}: no result line")
    return result, start, unknown, differs, reported


def same_known(first, others):
    values = {first, *others}
    return len(values) == 1 and values <= {"0", "1"}


def summarize(unknown_log, random_logs):
    """Judges the flops over the run from the unknown state and the runs from
    random starts. Returns the failures, the flops unknown from the unknown
    state only (X-pessimism), the flops with the same known value from every
    start that differs from the RTL, and the number of checks of flops of
    re-encoded registers."""
    _, start, unknown, unknown_differs, unknown_reports = read_log(unknown_log)
    if start is not None:
        raise FlopError(f"{unknown_log}: the run from the unknown state had a random start")
    if len(random_logs) < 2:
        raise FlopError("two runs from random starts are needed")
    runs = []
    for log in random_logs:
        _, start, _, differs, reports = read_log(log)
        if start is None:
            raise FlopError(f"{log}: no random start line")
        if set(reports) != set(unknown_reports):
            raise FlopError(f"{log}: not the same flops reported as in {unknown_log}")
        runs.append((differs, reports))

    failures = []
    optimistic = []
    for key in sorted(set(unknown_differs).union(*(differs for differs, _ in runs))):
        values = [differs.get(key, "RTL") for differs, _ in runs]
        if key in unknown_differs and same_known(unknown_differs[key], values):
            optimistic.append(key)
        else:
            failures.append(f"cycle {key[0]}: {key[1]} differs from the RTL, "
                            f"unknown start {unknown_differs.get(key, '-')}, random starts {' '.join(values)}")
    pessimistic = [key for key in sorted(unknown) if all(key not in differs for differs, _ in runs)]
    for key, value in sorted(unknown_reports.items()):
        values = [reports[key] for _, reports in runs]
        if not same_known(values[0], values[1:]) or value not in ("x", values[0]):
            failures.append(f"cycle {key[0]}: {key[1]} (re-encoded), "
                            f"unknown start {value}, random starts {' '.join(values)}")
    return failures, pessimistic, optimistic, len(unknown_reports)


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    checks = commands.add_parser("checks")
    checks.add_argument("netlist")
    checks.add_argument("--vcd", required=True)
    checks.add_argument("--checks", required=True)
    checks.add_argument("--start", nargs=2, action="append", metavar=("SEED", "FILE"), default=[])
    summary = commands.add_parser("summary")
    summary.add_argument("unknown_log")
    summary.add_argument("random_logs", nargs="+")
    args = parser.parse_args()
    try:
        if args.command == "summary":
            failures, pessimistic, optimistic, reported = summarize(args.unknown_log, args.random_logs)
            for cycle, name in pessimistic:
                print(f"X-pessimistic: cycle {cycle}: {name}")
            for cycle, name in optimistic:
                print(f"same from every start, not the RTL value: cycle {cycle}: {name}")
            for line in failures:
                print(f"FAIL: {line}")
            print(f"{len({name for _, name in pessimistic})} flops ({len(pessimistic)} checks) unknown from the "
                  f"unknown state only, {len({name for _, name in optimistic})} flops ({len(optimistic)} checks) "
                  f"with one known value from every start that is not the RTL value, {reported} checks of re-encoded flops, "
                  f"{len(failures)} failures")
            return 1 if failures else 0
        flops = read_flops(args.netlist)
        points = read_values(args.vcd)
        counts, reported, recoded, unmatched = write_checks(flops, points, args.checks)
        for seed, path in args.start:
            write_start(flops, int(seed), path)
    except (OSError, ValueError, FlopError) as error:
        print(f"reset_flops: {error}")
        return 1
    print(f"{len(flops)} flops, compared where the RTL knows them: "
          + ", ".join(f"{counts[point]} at check {point}" for point in sorted(counts)))
    print(f"{len(recoded)} registers re-encoded by synthesis, their flops reported at the checks: "
          + ", ".join(f"{reported[point]} at check {point}" for point in sorted(reported)))
    # memories, which the RTL dump leaves out, and flops named after a port or a net
    groups = Counter(re.sub(r"\[\d+\]", "[]", bit) for bit in unmatched)
    print(f"{len(unmatched)} flops match no register bit of the RTL dump, largest groups: "
          + ", ".join(f"{name} ({count})" for name, count in groups.most_common(8)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
