import argparse
import re
import sys
from pathlib import Path

CONTROL = re.compile(r"(valid|ready|tlast|tick|pslverr|irq)$")
DECLARATION = re.compile(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;\s*$")
MAX_WIDTH = 64


class PortError(Exception):
    pass


def read_ports(netlist, top="syw_top"):
    """Ports of the top module in the order of its header, as (direction, name, width)."""
    header = None
    declared = {}
    inside = False
    with open(netlist) as lines:
        for number, line in enumerate(lines, 1):
            if not inside:
                if header is None and re.match(rf"module\s+{top}\s*\(", line):
                    header = line
                elif header is not None:
                    header += line
                inside = header is not None and ");" in header
                continue
            if re.match(r"\s*endmodule\b", line):
                break
            if re.match(r"\s*(input|output|inout)\b", line):
                match = DECLARATION.match(line)
                if not match:
                    raise PortError(f"{netlist}:{number}: port declaration not understood: {line.strip()}")
                direction, msb, lsb, name = match.groups()
                if name in declared:
                    raise PortError(f"{netlist}:{number}: {name} declared twice")
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                declared[name] = (direction, width)
    if header is None:
        raise PortError(f"{netlist}: module {top} not found")
    if not inside:
        raise PortError(f"{netlist}: header of {top} not closed")
    if not declared:
        raise PortError(f"{netlist}: no port declarations in {top}")

    names = re.sub(r"\s+", "", header[header.index("(") + 1:header.index(");")]).split(",")
    if not all(re.fullmatch(r"\w+", name) for name in names):
        raise PortError(f"{netlist}: port list of {top} not understood")
    missing = [name for name in names if name not in declared]
    extra = sorted(set(declared) - set(names))
    if missing or extra:
        raise PortError(f"{netlist}: header and declarations of {top} differ "
                        f"(undeclared {missing}, not in header {extra})")
    return [(declared[name][0], name, declared[name][1]) for name in names]


def control_outputs(ports):
    controls = [(name, width) for direction, name, width in ports if direction == "output" and CONTROL.search(name)]
    if not controls:
        raise PortError("no control outputs among the ports")
    return controls


def check_links(ports, links):
    widths = {name: width for _, name, width in ports}
    if widths.get("s_link_valid") != links:
        raise PortError(f"s_link_valid is {widths.get('s_link_valid')} bits wide, the netlist is not N_LINKS = {links}")


def write_watch(controls, path):
    lines = [f"localparam WATCH_PORTS = {len(controls)};", "", "task watch;", "  begin"]
    for name, width in controls:
        if width > MAX_WIDTH:
            raise PortError(f"{name} is {width} bits wide, the reset bench checks up to {MAX_WIDTH}")
        lines.append(f'    check("{name}", u_top.{name}, {width});')
    lines += ["  end", "endtask", ""]
    Path(path).write_text("\n".join(lines))


def check_bench(ports, bench):
    """Every port of the netlist is connected by name in the reset bench."""
    text = Path(bench).read_text()
    open_ports = [name for _, name, _ in ports if not re.search(rf"\.{name}\s*\(", text)]
    if open_ports:
        raise PortError(f"{bench} leaves ports of the netlist open: {', '.join(open_ports)}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--links", type=int, required=True)
    parser.add_argument("--bench", required=True)
    parser.add_argument("--watch", required=True)
    args = parser.parse_args()
    try:
        ports = read_ports(args.netlist)
        check_links(ports, args.links)
        check_bench(ports, args.bench)
        controls = control_outputs(ports)
        write_watch(controls, args.watch)
    except (OSError, PortError) as error:
        print(f"netlist_ports: {error}")
        return 1
    print(f"{len(ports)} ports, {len(controls)} control outputs "
          f"({sum(width for _, width in controls)} bits) to watch: {', '.join(name for name, _ in controls)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
