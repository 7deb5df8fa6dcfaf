import os
import sys
from pathlib import Path
from xml.etree import ElementTree

from cocotb_tools.runner import get_runner

from netlist_ports import check_links, control_outputs, read_ports
from reset_flops import read_flops, write_start

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
DV = ROOT / "dv"
N_LINKS = int(os.environ.get("SYW_N_LINKS", "4"))
NETLIST = Path(os.environ.get(
    "SYW_NETLIST", ROOT / "build" / "syn" / "results" / "asap7" / f"syw_top_n{N_LINKS}" / "base" / "1_2_yosys.v"))
SEED = int(os.environ.get("SYW_GATE_SEED", "1"))


# the runner hands this process's path to the simulator
for path in (HERE, DV / "top", DV, DV / "model", DV / "tb"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))


def cell_models():
    library = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(library.glob("*RVT*.v")) + [library / "empty.v"]
    assert len(models) == 6, f"expected five RVT models and empty.v in {library}"
    return models


def passed_tests(results_file):
    """Names of the tests that passed. A skipped test has not passed."""
    passed = []
    for case in ElementTree.parse(results_file).getroot().iter("testcase"):
        if not any(case.find(outcome) is not None for outcome in ("failure", "error", "skipped")):
            passed.append(case.get("name"))
    return passed


def test_link_node_tunnel():
    assert NETLIST.exists(), f"{NETLIST} is missing, run make -C syn synth N_LINKS={N_LINKS}"
    ports = read_ports(NETLIST)
    check_links(ports, N_LINKS)
    inputs = [name for direction, name, _ in ports if direction == "input" and name != "clk"]
    controls = [name for name, _ in control_outputs(ports)]
    build_dir = ROOT / "build" / "gate"
    # Icarus looks for an include in its working directory first, so the
    # forces are written there
    flops = read_flops(NETLIST)
    write_start(flops, SEED, build_dir / "syw_gate_start.vh")
    print(f"random start of {len(flops)} flops, seed {SEED}")

    runner = get_runner("icarus")
    runner.build(
        sources=[str(path) for path in [NETLIST, *cell_models(), DV / "units" / "port_route" / "asap7_macro_models.v",
                                        HERE / "syw_gate_start.v"]],
        includes=[str(build_dir)],
        defines={"SYW_GATE_TOP": "syw_top"},
        build_args=["-s", "syw_gate_start"],
        hdl_toplevel="syw_top",
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        always=True,
    )
    log = build_dir / "gate_top.log"
    log.unlink(missing_ok=True)
    try:
        results = runner.test(
            test_module="gate_top",
            hdl_toplevel="syw_top",
            test_dir=HERE,
            build_dir=build_dir,
            results_xml=str(build_dir / "gate_top.results.xml"),
            log_file=log,
            # the model reads whole output buses, whose idle lanes are unknown in a
            # netlist, so unknown bits read as random values and the control
            # outputs are watched for unknowns by the test itself
            extra_env={
                "SYW_N_LINKS": str(N_LINKS),
                "COCOTB_RESOLVE_X": "random",
                "SYW_GATE_INPUTS": " ".join(inputs),
                "SYW_GATE_CONTROLS": " ".join(controls),
            },
        )
    except SystemExit as stop:
        # the runner exits on a failed test and, with the simulator's status, on a missing results file
        raise AssertionError(f"gate_top: the runner stopped with status {stop.code}") from None
    finally:
        if log.exists():
            print(log.read_text())
    assert f"random start: {len(flops)} flops, seed {SEED}" in log.read_text(), "gate_top: no random start"
    passed = passed_tests(results)
    assert passed == ["test_link_node_tunnel"], f"gate_top: passed {passed}, expected test_link_node_tunnel only"
