import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

import pytest

from netlist_ports import PortError, check_bench, check_links, control_outputs, read_ports, write_watch
from reset_flops import FlopError, read_flops, read_values, summarize, write_checks, write_start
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
  DFFHQx4_ASAP7_75t_R \\state_reg[2]$_DFF_P_  (
    .CLK(clk),
    .D(d),
    .Q(s2)
  );
  DFFHQx4_ASAP7_75t_R \\state_reg[0]$_DFF_P_  (
    .CLK(clk),
    .D(d),
    .Q(s0)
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
$var reg 8 % cycle [7:0] $end
$scope module u_top $end
$scope module u_unit $end
$var reg 3 " count_reg [2:0] $end
$var reg 2 & state_reg [1:0] $end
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
b1 &
$end
#100
b10 "
#200
b1 !
#300
b0x0 "
1#
bx &
#400
b10 !
"""


def test_flops_named_by_register_bit(tmp_path):
    flops = read_flops(write(tmp_path, FLOP_NETLIST))
    assert flops == [
        ("u_unit.\\count_reg[1]$_SDFF_PN0_ ", "QN", "u_unit.count_reg[1]"),
        ("u_unit.\\g_slot[2].busy_reg$_SDFFE_PN0P_ ", "Q", "u_unit.g_slot[2].busy_reg"),
        ("u_unit.\\state_reg[2]$_DFF_P_ ", "Q", "u_unit.state_reg[2]"),
        ("u_unit.\\state_reg[0]$_DFF_P_ ", "Q", "u_unit.state_reg[0]"),
        ("_0042_", "Q", "_0042_"),
    ]


@pytest.mark.parametrize("cell", ["DHLx1_ASAP7_75t_R", "DFFLQNx1_ASAP7_75t_R", "ICGx1_ASAP7_75t_R"])
def test_cell_outside_the_random_start_fails(tmp_path, cell):
    with pytest.raises(FlopError, match=cell):
        read_flops(write(tmp_path, FLOP_NETLIST.replace("DFFHQx4_ASAP7_75t_R _0042_", f"{cell} _0042_")))


def test_values_at_each_point(tmp_path):
    points = read_values(write(tmp_path, FLOP_VCD, "rtl.vcd"))
    assert sorted(points) == [1, 2]
    assert "cycle" not in points[1] and "cycle[0]" not in points[1]
    assert points[1]["u_unit.count_reg[1]"] == "1" and points[1]["u_unit.count_reg[0]"] == "0"
    assert points[1]["u_unit.g_slot[2].busy_reg"] == "x"
    assert points[1]["u_unit.state_reg[0]"] == "1"
    assert points[2]["u_unit.count_reg[1]"] == "x" and points[2]["u_unit.count_reg[2]"] == "0"
    assert points[2]["u_unit.g_slot[2].busy_reg"] == "1"


def test_checks_follow_the_rtl(tmp_path):
    flops = read_flops(write(tmp_path, FLOP_NETLIST))
    points = read_values(write(tmp_path, FLOP_VCD, "rtl.vcd"))
    checks = tmp_path / "flops.vh"
    counts, reported, recoded, unmatched = write_checks(flops, points, checks)
    assert counts == {1: 1, 2: 1}
    assert recoded == ["u_unit.state_reg"]
    assert reported == {1: 2, 2: 0}
    assert unmatched == ["u_unit.state_reg[2]", "_0042_"]
    text = checks.read_text()
    assert "localparam FLOP_CHECKS = 1 + 1;" in text
    point_1, point_2 = text.split("if (flop_point == 2)")
    assert ('flop_check("u_top.u_unit.count_reg[1]", ~u_top.u_unit.\\count_reg[1]$_SDFF_PN0_ .QN, 1\'b1);'
            in point_1)
    assert 'flop_report("u_top.u_unit.state_reg[2]", u_top.u_unit.\\state_reg[2]$_DFF_P_ .Q);' in point_1
    assert "busy_reg" not in point_1
    assert ('flop_check("u_top.u_unit.g_slot[2].busy_reg", u_top.u_unit.\\g_slot[2].busy_reg$_SDFFE_PN0P_ .Q, '
            "1'b1);" in point_2)
    assert "count_reg" not in point_2 and "state_reg" not in point_2


@pytest.mark.parametrize("change", [
    ("$var reg 2 ! flop_point [1:0] $end", "$var reg 2 ! other_point [1:0] $end"),
    ("b1 !", "b0 !"),
    ("b10 !", "b1 !"),
    ("count_reg [2:0]", "count_reg [N:0]"),
])
def test_unusable_rtl_dump_fails(tmp_path, change):
    with pytest.raises(FlopError):
        read_values(write(tmp_path, FLOP_VCD.replace(*change), "rtl.vcd"))


def test_no_flop_to_check_fails(tmp_path):
    flops = read_flops(write(tmp_path, FLOP_NETLIST))
    points = read_values(write(tmp_path, FLOP_VCD.replace('b10 "', 'bx "').replace("1#", "x#"), "rtl.vcd"))
    with pytest.raises(FlopError):
        write_checks(flops, points, tmp_path / "flops.vh")


def test_netlist_without_flops_fails(tmp_path):
    with pytest.raises(FlopError):
        read_flops(write(tmp_path, NETLIST))


# random start

def test_start_forces_every_flop_from_the_seed(tmp_path):
    flops = read_flops(write(tmp_path, FLOP_NETLIST))
    write_start(flops, 7, tmp_path / "seven" / "start.vh")
    write_start(flops, 7, tmp_path / "again.vh")
    text = (tmp_path / "seven" / "start.vh").read_text()
    assert text == (tmp_path / "again.vh").read_text()
    assert "localparam START_FLOPS = 5;" in text and "localparam START_SEED = 7;" in text
    forces = re.findall(r"force `SYW_GATE_TOP\.(.*) = 1'b([01]);", text)
    releases = re.findall(r"release `SYW_GATE_TOP\.(.*);", text)
    assert [path for path, _ in forces] == [f"{instance}.{pin}" for instance, pin, _ in flops] == releases


def test_seeds_give_different_starts(tmp_path):
    flops = read_flops(write(tmp_path, FLOP_NETLIST)) * 20
    write_start(flops, 1, tmp_path / "one.vh")
    write_start(flops, 2, tmp_path / "two.vh")
    one = re.findall(r"= 1'b([01]);", (tmp_path / "one.vh").read_text())
    two = re.findall(r"= 1'b([01]);", (tmp_path / "two.vh").read_text())
    assert len(one) == len(two) == 100
    assert one != two and 20 < one.count("1") < 80


START_NETLIST = """\
module syw_top(clk, rst_n, q_reset, q_hold);
  input clk;
  input rst_n;
  output q_reset;
  output q_hold;
  wire d_reset;
  assign d_reset = rst_n ? ~q_reset : q_reset & ~q_reset;
  DFFHQx4_ASAP7_75t_R \\count_reg[0]$_SDFF_PN0_  (
    .CLK(clk),
    .D(d_reset),
    .Q(q_reset)
  );
  DFFHQx4_ASAP7_75t_R \\data_reg[0]$_DFF_P_  (
    .CLK(clk),
    .D(q_hold),
    .Q(q_hold)
  );
endmodule

module syw_gate_mini_tb;
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  wire q_reset;
  wire q_hold;
  always #1 clk = ~clk;
  syw_top u_top (
      .clk(clk),
      .rst_n(rst_n),
      .q_reset(q_reset),
      .q_hold(q_hold)
  );
  initial begin
    repeat (4) @(posedge clk);
    #0.5 $display("after reset %b %b", q_reset, q_hold);
    $finish;
  end
endmodule
"""


def run_start(tmp_path, seed):
    """Runs a flop whose reset term is Q AND NOT Q and a flop without reset,
    from the unknown state (no seed) or from a random start."""
    for tool in ("iverilog", "vvp"):
        assert shutil.which(tool), f"{tool} not found"
    cells = Path(os.environ.get("FLOW_HOME", "")) / "platforms" / "asap7" / "verilog" / "stdcell"
    model = next(iter(sorted(cells.glob("*SEQ_RVT*.v"))), None)
    assert model, f"no ASAP7 flop model in {cells}"
    folder = tmp_path / f"seed_{seed}"
    folder.mkdir()
    netlist = write(folder, START_NETLIST)
    sources = [str(netlist), str(model)]
    options = ["-s", "syw_gate_mini_tb"]
    expected = None
    if seed is not None:
        flops = read_flops(netlist)
        write_start(flops, seed, folder / "syw_gate_start.vh")
        expected = re.findall(r"data_reg.* = 1'b([01]);", (folder / "syw_gate_start.vh").read_text())[0]
        sources.append(str(HERE / "syw_gate_start.v"))
        options += ["-s", "syw_gate_start", "-D", "SYW_GATE_TOP=syw_gate_mini_tb.u_top", "-I", str(folder)]
    subprocess.run(["iverilog", "-g2005", "-o", str(folder / "start.vvp"), *options, *sources],
                   check=True, capture_output=True, text=True)
    result = subprocess.run(["vvp", "-n", str(folder / "start.vvp")], check=True, capture_output=True, text=True)
    line = re.search(r"after reset (\S) (\S)", result.stdout)
    assert line, result.stdout
    return line.group(1), line.group(2), expected, result.stdout


def test_random_start_resets_the_pessimistic_flop(tmp_path):
    assert run_start(tmp_path, None)[:2] == ("x", "x")
    for seed in (1, 2):
        reset, hold, expected, output = run_start(tmp_path, seed)
        assert f"random start: 2 flops, seed {seed}" in output
        assert reset == "0"
        assert hold == expected


def test_flop_without_reset_keeps_its_random_start(tmp_path):
    holds = {run_start(tmp_path, seed)[1] for seed in range(1, 9)}
    assert holds == {"0", "1"}


def test_forced_path_that_does_not_exist_fails(tmp_path):
    netlist = START_NETLIST.replace("\\data_reg[0]$_DFF_P_ ", "\\data_reg[1]$_DFF_P_ ")
    folder = tmp_path / "wrong"
    folder.mkdir()
    write_start(read_flops(write(folder, START_NETLIST)), 1, folder / "syw_gate_start.vh")
    model = sorted((Path(os.environ.get("FLOW_HOME", "")) / "platforms" / "asap7" / "verilog" / "stdcell")
                   .glob("*SEQ_RVT*.v"))
    assert model
    result = subprocess.run(["iverilog", "-g2005", "-o", str(folder / "start.vvp"), "-s", "syw_gate_mini_tb",
                             "-s", "syw_gate_start", "-D", "SYW_GATE_TOP=syw_gate_mini_tb.u_top", "-I", str(folder),
                             str(write(folder, netlist, "changed.v")), str(model[0]), str(HERE / "syw_gate_start.v")],
                            capture_output=True, text=True)
    assert result.returncode != 0
    assert "data_reg[0]" in result.stderr


# verdict over the three runs

def bench_log(lines, seed=None, result="PASS: netlist"):
    start = [f"random start: 5 flops, seed {seed}"] if seed is not None else []
    return "\n".join(["watching irq, width 1", *start, *lines, result, ""])


RUNS = {
    "unknown": [
        "cycle 1: flop u_top.u_rx.pack_count_reg[0] unknown after reset from unknown state",
        "cycle 200: flop u_top.u_route.resp_status_reg[0] is 1, RTL 0",
        "cycle 1: flop u_top.u_tx.state_reg[2] (re-encoded) is 1",
        "cycle 1: flop u_top.u_tx.state_reg[3] (re-encoded) is x",
    ],
    "seed1": [
        "cycle 200: flop u_top.u_route.resp_status_reg[0] is 1, RTL 0",
        "cycle 1: flop u_top.u_tx.state_reg[2] (re-encoded) is 1",
        "cycle 1: flop u_top.u_tx.state_reg[3] (re-encoded) is 0",
    ],
    "seed2": [
        "cycle 200: flop u_top.u_route.resp_status_reg[0] is 1, RTL 0",
        "cycle 1: flop u_top.u_tx.state_reg[2] (re-encoded) is 1",
        "cycle 1: flop u_top.u_tx.state_reg[3] (re-encoded) is 0",
    ],
}


def run_logs(tmp_path, runs):
    paths = []
    for number, (name, lines) in enumerate(runs.items()):
        paths.append(write(tmp_path, bench_log(lines, None if name == "unknown" else number), f"{name}.log"))
    return paths


def test_verdict_lists_pessimistic_and_rtl_optimistic_flops(tmp_path):
    unknown, *random_starts = run_logs(tmp_path, RUNS)
    failures, pessimistic, optimistic, reported = summarize(unknown, random_starts)
    assert failures == []
    assert pessimistic == [(1, "u_top.u_rx.pack_count_reg[0]")]
    assert optimistic == [(200, "u_top.u_route.resp_status_reg[0]")]
    assert reported == 2


@pytest.mark.parametrize("run, change", [
    # a flop without reset keeps its random start
    ("seed1", ["cycle 1: flop u_top.u_rx.pack_count_reg[0] is 1, RTL 0"]),
    ("seed2", ["cycle 1: flop u_top.u_rx.pack_count_reg[0] is x, RTL 0"]),
    # a flop that one random start leaves equal to the RTL
    ("seed2", []),
    # a flop that differs from the RTL only from the unknown state
    ("unknown", ["cycle 5: flop u_top.u_a.ready_reg is 1, RTL 0"]),
])
def test_verdict_fails_on_a_flop_that_depends_on_the_start(tmp_path, run, change):
    runs = {name: list(lines) for name, lines in RUNS.items()}
    if change:
        runs[run] += change
    else:
        runs[run] = [line for line in runs[run] if "resp_status" not in line]
    unknown, *random_starts = run_logs(tmp_path, runs)
    failures, _, _, _ = summarize(unknown, random_starts)
    assert len(failures) == 1


@pytest.mark.parametrize("run, old, new", [
    ("seed2", "state_reg[3] (re-encoded) is 0", "state_reg[3] (re-encoded) is 1"),
    ("seed1", "state_reg[3] (re-encoded) is 0", "state_reg[3] (re-encoded) is x"),
    ("unknown", "state_reg[2] (re-encoded) is 1", "state_reg[2] (re-encoded) is 0"),
])
def test_verdict_fails_on_a_state_register_that_depends_on_the_start(tmp_path, run, old, new):
    runs = {name: [line.replace(old, new) for line in lines] if name == run else lines
            for name, lines in RUNS.items()}
    unknown, *random_starts = run_logs(tmp_path, runs)
    failures, _, _, _ = summarize(unknown, random_starts)
    assert len(failures) == 1


@pytest.mark.parametrize("run, edit", [
    ("seed1", lambda text: text.replace("PASS: netlist\n", "")),
    ("seed1", lambda text: text.replace("random start: 5 flops, seed 1\n", "")),
    ("unknown", lambda text: "random start: 5 flops, seed 9\n" + text),
    ("seed2", lambda text: text + "cycle 3: flop u_top.u_a.ready_reg is known\n"),
    ("seed2", lambda text: text.replace("state_reg[3] (re-encoded) is 0\n", "")),
])
def test_unusable_bench_log_fails(tmp_path, run, edit):
    paths = run_logs(tmp_path, RUNS)
    path = tmp_path / f"{run}.log"
    path.write_text(edit(path.read_text()))
    with pytest.raises(FlopError):
        summarize(paths[0], paths[1:])


def test_one_random_start_is_not_enough(tmp_path):
    unknown, seed1, _ = run_logs(tmp_path, RUNS)
    with pytest.raises(FlopError):
        summarize(unknown, [seed1])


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
