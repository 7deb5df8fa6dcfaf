import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path.insert(0, str(DV))

import sywrun  # noqa: E402


def sources():
    names = ("syw_slot", "syw_ecc", "syw_ram_1r1w")
    files = [f for f in sywrun.rtl_files() if f.name.startswith(names)]
    checks = [f for f in sywrun.rtl_files("syw_check.f") if f.name.startswith("syw_slot")]
    return files + checks


def run_bench(testcase=None):
    sywrun.run(
        name="slotmodel",
        toplevel="syw_slot",
        sources=sources(),
        test_module="slot_model_bench",
        test_dir=HERE,
        parameters={"N_LINKS": 4},
        testcase=testcase,
        python_path=(DV / "model", DV / "top"),
    )


def test_slot_against_model():
    run_bench()
