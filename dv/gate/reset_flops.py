import argparse
import re
import sys
from collections import Counter
from pathlib import Path

MODULE = re.compile(r"module\s+(\\\S+|[^\s(]+)")
INSTANCE = re.compile(r"\s+(\\\S+|\w+)\s+(\\\S+|\w+)\s*\(\s*$")
PIN = re.compile(r"\.(\w+)\(")
MAX_REPORTED = 50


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


def read_flops(netlist, top="syw_top", bench_top="u_top"):
    """Flops below top, as (output as seen from the bench, register bit in the RTL).

    Synthesis names a flop after its register bit and adds the cell's origin
    after a dollar sign (pack_count_reg[0]$_SDFF_PN0_), so the part before the
    dollar sign, with the instance path, names the bit in the RTL.
    """
    modules = read_instances(netlist)
    if top not in modules:
        raise FlopError(f"{netlist}: module {top} not found")
    flops = []

    def walk(module, bench_path, rtl_path):
        for cell, name, pins in modules[module]:
            bare = name.lstrip("\\")
            if cell in modules:
                walk(cell, bench_path + [reference(name)], rtl_path + [bare])
            elif "DFF" in cell or cell.startswith("SDF"):
                outputs = [pin for pin in ("Q", "QN") if pin in pins]
                if len(outputs) != 1:
                    raise FlopError(f"{netlist}: flop {bare} of cell {cell} has no single Q or QN pin")
                flops.append((".".join(bench_path + [reference(name)]) + "." + outputs[0],
                              ".".join(rtl_path + [bare.split("$")[0]])))

    walk(top, [bench_top], [bench_top])
    if not flops:
        raise FlopError(f"{netlist}: no flops below {top}")
    return flops


def read_known(vcd, marker="flop_point"):
    """For each value of the marker, the RTL register bits and whether each
    was known (0 or 1) at the end of the time step in which the marker took
    that value."""
    names = {}
    marker_code = None
    values = {}
    known = {}
    scope = []
    pending = None

    def take(point):
        if point in known:
            raise FlopError(f"{vcd}: marker {marker} set to {point} twice")
        known[point] = snapshot(names, values)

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
                elif words[1] == "reg":
                    width = int(words[2])
                    msb, lsb = width - 1, 0
                    if words[5] != "$end":
                        bounds = re.fullmatch(r"\[(-?\d+):(-?\d+)\]", words[5])
                        if not bounds:
                            raise FlopError(f"{vcd}: range of {words[4]} not understood: {words[5]}")
                        msb, lsb = int(bounds.group(1)), int(bounds.group(2))
                    path = ".".join(scope[1:] + [words[4]])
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
    known.pop(0, None)
    if not known:
        raise FlopError(f"{vcd}: marker {marker} never set")
    return known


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
                bits[name] = char in "01"
    return bits


def write_checks(flops, known, path):
    """A task that checks, at each marker value, every flop whose register bit
    was known in the RTL at that point. Returns the checks per point and the
    flops matched to no register bit."""
    points = sorted(known)
    counts = {}
    lines = ["task check_flops;", "  begin"]
    for point in points:
        lines.append(f"    if (flop_point == {point}) begin")
        checked = [(output, bit) for output, bit in flops if known[point].get(bit)]
        for output, bit in checked:
            lines.append(f"      if ({output} !== 1'b0 && {output} !== 1'b1) begin")
            lines.append(f"        if (flop_errors < {MAX_REPORTED}) $display(\"cycle %0d: flop %0s is unknown\", cycle, \"{bit}\");")
            lines.append("        flop_errors = flop_errors + 1;")
            lines.append("      end")
        lines.append("    end")
        counts[point] = len(checked)
    lines += ["  end", "endtask", ""]
    lines.insert(0, "localparam FLOP_CHECKS = " + " + ".join(str(counts[point]) for point in points) + ";")
    if sum(counts.values()) == 0:
        raise FlopError("no flop of the netlist matches a register bit that the RTL knows after reset")
    Path(path).write_text("\n".join(lines))
    every_bit = set().union(*known.values())
    unmatched = [bit for _, bit in flops if bit not in every_bit]
    return counts, unmatched


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--vcd", required=True)
    parser.add_argument("--checks", required=True)
    args = parser.parse_args()
    try:
        flops = read_flops(args.netlist)
        known = read_known(args.vcd)
        counts, unmatched = write_checks(flops, known, args.checks)
    except (OSError, FlopError) as error:
        print(f"reset_flops: {error}")
        return 1
    print(f"{len(flops)} flops, checked where the RTL knows them: "
          + ", ".join(f"{counts[point]} at check {point}" for point in sorted(counts)))
    # memories, which the RTL dump leaves out, and flops named after a port or a net
    groups = Counter(re.sub(r"\[\d+\]", "[]", bit) for bit in unmatched)
    print(f"{len(unmatched)} flops match no register bit of the RTL dump, largest groups: "
          + ", ".join(f"{name} ({count})" for name, count in groups.most_common(8)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
