import os
import shutil
import subprocess
import sys
from pathlib import Path

import pytest

from netlist_ports import PortError, check_bench, check_links, control_outputs, read_ports, write_watch
from reset_flops import FlopError, read_flops, read_known, write_checks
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


# flops checked after reset

FLOP_NETLIST = """\
module \\syw_unit$syw_top.u_unit (clk, d);
  input clk;
  input d;
  DFFHQNx1_ASAP7_75t_R \\count_reg[1]$_SDFF_PN0_  (
    .CLK(clk),
    .D(d),
    .QN(n1)
  );
  DFFHQx4_ASAP7_75t_R \\g_slot[2].busy_reg$_SDFFE_PN0P_  (
    .CLK(clk),
    .D(d),
    .Q(busy)
  );
endmodule

module syw_top(clk, d);
  input clk;
  input d;
  \\syw_unit$syw_top.u_unit  u_unit (
    .clk(clk),
    .d(d)
  );
  DFFHQx4_ASAP7_75t_R _0042_ (
    .CLK(clk),
    .D(d),
    .Q(q)
  );
endmodule
"""

FLOP_VCD = """\
$timescale 1ps $end
$scope module syw_gate_reset_tb $end
$var reg 2 ! flop_point [1:0] $end
$scope module u_top $end
$scope module u_unit $end
$var reg 3 " count_reg [2:0] $end
$scope module g_slot[2] $end
$var reg 1 # busy_reg $end
$upscope $end
$upscope $end
$upscope $end
$upscope $end
$enddefinitions $end
#0
$dumpvars
b0 !
bx "
x#
$end
#100
b10 "
#200
b1 !
#300
b0x0 "
1#
#400
b10 !
"""


def test_flops_named_by_register_bit(tmp_path):
    flops = read_flops(write(tmp_path, FLOP_NETLIST))
    assert flops == [
        ("u_top.u_unit.\\count_reg[1]$_SDFF_PN0_ .QN", "u_top.u_unit.count_reg[1]"),
        ("u_top.u_unit.\\g_slot[2].busy_reg$_SDFFE_PN0P_ .Q", "u_top.u_unit.g_slot[2].busy_reg"),
        ("u_top._0042_.Q", "u_top._0042_"),
    ]


def test_known_bits_at_each_point(tmp_path):
    known = read_known(write(tmp_path, FLOP_VCD, "rtl.vcd"))
    assert sorted(known) == [1, 2]
    assert known[1]["u_top.u_unit.count_reg[1]"] and known[1]["u_top.u_unit.count_reg[2]"]
    assert not known[1]["u_top.u_unit.g_slot[2].busy_reg"]
    assert not known[2]["u_top.u_unit.count_reg[1]"] and known[2]["u_top.u_unit.count_reg[2]"]
    assert known[2]["u_top.u_unit.g_slot[2].busy_reg"]


def test_checks_follow_the_rtl(tmp_path):
    flops = read_flops(write(tmp_path, FLOP_NETLIST))
    known = read_known(write(tmp_path, FLOP_VCD, "rtl.vcd"))
    checks = tmp_path / "flops.vh"
    counts, unmatched = write_checks(flops, known, checks)
    assert counts == {1: 1, 2: 1}
    assert unmatched == ["u_top._0042_"]
    text = checks.read_text()
    assert "localparam FLOP_CHECKS = 1 + 1;" in text
    point_1, point_2 = text.split("if (flop_point == 2)")
    assert "count_reg[1]$_SDFF_PN0_ .QN !== 1'b0" in point_1 and "busy_reg" not in point_1
    assert "busy_reg$_SDFFE_PN0P_ .Q !== 1'b0" in point_2 and "count_reg" not in point_2


@pytest.mark.parametrize("change", [
    ("$var reg 2 ! flop_point [1:0] $end", "$var reg 2 ! other_point [1:0] $end"),
    ("b1 !", "b0 !"),
    ("b10 !", "b1 !"),
    ("count_reg [2:0]", "count_reg [N:0]"),
])
def test_unusable_rtl_dump_fails(tmp_path, change):
    with pytest.raises(FlopError):
        read_known(write(tmp_path, FLOP_VCD.replace(*change), "rtl.vcd"))


def test_no_flop_to_check_fails(tmp_path):
    flops = read_flops(write(tmp_path, FLOP_NETLIST))
    known = read_known(write(tmp_path, FLOP_VCD.replace('b10 "', 'bx "').replace("1#", "x#"), "rtl.vcd"))
    with pytest.raises(FlopError):
        write_checks(flops, known, tmp_path / "flops.vh")


def test_netlist_without_flops_fails(tmp_path):
    with pytest.raises(FlopError):
        read_flops(write(tmp_path, NETLIST))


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
