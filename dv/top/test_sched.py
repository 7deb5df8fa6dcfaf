import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parent
for path in (DV, DV / "model", DV / "tb"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import sywrun  # noqa: E402


def sources():
    return sywrun.rtl_files() + sywrun.rtl_files("syw_check.f")


def run_sched(module, n_links=4, seed=1, testcase=None):
    path = os.pathsep.join(str(p) for p in (HERE, DV, DV / "model", DV / "tb"))
    sywrun.run(
        name=f"sched{n_links}_{module}",
        toplevel="syw_top",
        sources=sources(),
        test_module=module,
        test_dir=HERE,
        parameters={"N_LINKS": n_links},
        testcase=testcase,
        seed=seed,
        extra_env={"PYTHONPATH": path, "SYW_N_LINKS": str(n_links)},
    )


def test_slot_timing():
    run_sched("sched_timing")


def test_time_code_corners():
    run_sched("sched_codes")


def test_guard():
    run_sched("sched_guard")


def test_local_node():
    run_sched("sched_lnode")


def test_mode_changes():
    run_sched("sched_modes")
