import os
import shutil
import subprocess
import sys
from pathlib import Path

import pytest

from netlist_ports import PortError, check_bench, check_links, control_outputs, read_ports, write_watch
from test_gate import passed_tests

HERE = Path(__file__).resolve().parent

NETLIST = """\
module syw_cell(a, y);
  input a;
  output y;
endmodule

module syw_top(clk, rst_n, s_link_valid, s_link_ready, m_link_data
, s_apb_pready, irq);
  (* hdlname = "clk" *)
  input clk;
  wire clk;
  input rst_n;
  input [3:0] s_link_valid;
  output [3:0] s_link_ready;
  output [35:0] m_link_data;
  output s_apb_pready;
  output irq;
  wire [3:0] internal_valid;
endmodule
"""


def write(tmp_path, text, name="netlist.v"):
    path = tmp_path / name
    path.write_text(text)
    return path


# port list

def test_ports_in_header_order(tmp_path):
    ports = read_ports(write(tmp_path, NETLIST))
    assert [name for _, name, _ in ports] == [
        "clk", "rst_n", "s_link_valid", "s_link_ready", "m_link_data", "s_apb_pready", "irq"]
    assert ports[4] == ("output", "m_link_data", 36)


def test_control_outputs(tmp_path):
    ports = read_ports(write(tmp_path, NETLIST))
    assert control_outputs(ports) == [("s_link_ready", 4), ("s_apb_pready", 1), ("irq", 1)]


def test_watch_file(tmp_path):
    ports = read_ports(write(tmp_path, NETLIST))
    watch = tmp_path / "watch.vh"
    write_watch(control_outputs(ports), watch)
    text = watch.read_text()
    assert "localparam WATCH_PORTS = 3;" in text
    assert 'check("s_link_ready", u_top.s_link_ready, 4);' in text


@pytest.mark.parametrize("change", [
    ("  output irq;", "  output reg irq;"),
    ("  output irq;", "  output [N-1:0] irq;"),
    ("  output irq;", "  output irq, extra;"),
    ("  output irq;", ""),
    ("module syw_top(", "module syw_core("),
    (", s_apb_pready, irq);", ", s_apb_pready, irq"),
    ("rst_n, s_link_valid", "rst_n, .valid(s_link_valid)"),
])
def test_unparsed_port_list_fails(tmp_path, change):
    with pytest.raises(PortError):
        read_ports(write(tmp_path, NETLIST.replace(*change)))


def test_missing_netlist_fails(tmp_path):
    with pytest.raises(OSError):
        read_ports(tmp_path / "missing.v")


def test_no_control_outputs_fails(tmp_path):
    ports = read_ports(write(tmp_path, NETLIST.replace("output s_apb_pready", "output s_apb_prdata")
                                              .replace("s_apb_pready", "s_apb_prdata")
                                              .replace("output irq", "output irq_line")
                                              .replace(" irq)", " irq_line)")
                                              .replace("[3:0] s_link_ready", "[3:0] s_link_data")
                                              .replace("s_link_ready,", "s_link_data,")))
    with pytest.raises(PortError):
        control_outputs(ports)


def test_link_count(tmp_path):
    ports = read_ports(write(tmp_path, NETLIST))
    check_links(ports, 4)
    with pytest.raises(PortError):
        check_links(ports, 24)


def test_open_bench_port_fails(tmp_path):
    ports = read_ports(write(tmp_path, NETLIST))
    bench = write(tmp_path, ".clk(clk), .rst_n(rst_n), .s_link_valid(0), .s_link_ready(ready), "
                            ".m_link_data(data), .s_apb_pready(pready)", "bench.v")
    with pytest.raises(PortError, match="irq"):
        check_bench(ports, bench)


# cocotb results

RESULTS = """\
<testsuites><testsuite name="all" package="all" tests="{tests}" failures="0" skipped="0">
{cases}
</testsuite></testsuites>
"""


@pytest.mark.parametrize("cases, passed", [
    ('<testcase name="test_link_node_tunnel" classname="gate_top"/>', ["test_link_node_tunnel"]),
    ("", []),
    ('<testcase name="test_link_node_tunnel" classname="gate_top"><skipped/></testcase>', []),
    ('<testcase name="test_link_node_tunnel" classname="gate_top"><failure/></testcase>', []),
    ('<testcase name="test_link_node_tunnel" classname="gate_top"><error/></testcase>', []),
])
def test_results(tmp_path, cases, passed):
    results = write(tmp_path, RESULTS.format(tests=cases.count("<testcase"), cases=cases), "results.xml")
    assert passed_tests(results) == passed


# make targets

def make(target, tmp_path, **variables):
    env = dict(os.environ, TMPDIR="/tmp")
    env.update(variables)
    arguments = [f"{name}={value}" for name, value in variables.items()]
    return subprocess.run([shutil.which("make"), "-C", str(HERE), "--no-print-directory", target, *arguments],
                          env=env, capture_output=True, text=True)


@pytest.mark.parametrize("target", ["reset", "top"])
def test_make_fails_on_missing_netlist(tmp_path, target):
    result = make(target, tmp_path, NETLIST=str(tmp_path / "missing.v"))
    assert result.returncode != 0
    assert "missing.v is missing" in result.stdout


@pytest.mark.parametrize("target", ["reset", "top"])
def test_make_fails_on_missing_tool(tmp_path, target):
    # a search path with the shell and Python but no simulator
    folder = tmp_path / "bin"
    folder.mkdir()
    for tool in ("bash", "sh", "grep"):
        (folder / tool).symlink_to(shutil.which(tool))
    (folder / "python3").symlink_to(sys.executable)
    path = str(folder)
    result = make(target, tmp_path, PATH=path, NETLIST=str(write(tmp_path, NETLIST)))
    assert result.returncode != 0
    assert "iverilog not found" in result.stdout
