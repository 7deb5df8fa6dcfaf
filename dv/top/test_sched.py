import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parent
for path in (DV, DV / "model", DV / "tb"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import sywrun  # noqa: E402


def run_sched(module, n_links=4, seed=1, testcase=None):
    sywrun.run_top(f"sched{n_links}_{module}", module, HERE, n_links, seed=seed, testcase=testcase)


def run_shared(module, testcase=None):
    sywrun.run_top("top4", module, HERE, 4, testcase=testcase)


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


# guard invariant at the crossbar entry around mode and sync changes
def test_sync_rise_race():
    run_shared("sched_races", "test_sync_rise_race")


def test_scheduling_on_race():
    run_shared("sched_races", "test_scheduling_on_race")


def test_guard_on_race():
    run_shared("sched_races", "test_guard_on_race")
