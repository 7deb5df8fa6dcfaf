import os
import sys
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
DV = ROOT / "dv"
N_LINKS = 4
NETLIST = Path(os.environ.get(
    "SYW_NETLIST", ROOT / "build" / "syn" / "results" / "asap7" / f"syw_top_n{N_LINKS}" / "base" / "1_2_yosys.v"))


# the runner hands this process's path to the simulator
for path in (HERE, DV / "top", DV, DV / "model", DV / "tb"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))


def cell_models():
    library = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(library.glob("*RVT*.v")) + [library / "empty.v"]
    assert len(models) == 6, f"expected five RVT models and empty.v in {library}"
    return models


def test_link_node_tunnel():
    assert NETLIST.exists(), f"{NETLIST} is missing, run make -C syn synth N_LINKS={N_LINKS}"
    build_dir = ROOT / "build" / "gate"
    runner = get_runner("icarus")
    runner.build(
        sources=[str(path) for path in [NETLIST, *cell_models(), DV / "units" / "port_route" / "asap7_macro_models.v"]],
        hdl_toplevel="syw_top",
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        always=True,
    )
    results = runner.test(
        test_module="gate_top",
        hdl_toplevel="syw_top",
        test_dir=HERE,
        build_dir=build_dir,
        results_xml=str(build_dir / "gate_top.results.xml"),
        # the model reads whole output buses, whose idle lanes are unknown in a
        # netlist, so unknown bits read as random values and the control
        # outputs are watched for unknowns by the test itself
        extra_env={"SYW_N_LINKS": str(N_LINKS), "COCOTB_RESOLVE_X": "random"},
    )
    total, failed = get_results(results)
    assert total > 0, "gate_top: no test ran"
    assert failed == 0, f"gate_top: {failed} of {total} tests failed"
