from pathlib import Path

import sywrun

HERE = Path(__file__).resolve().parent


def run_sched(module, n_links=4, seed=1, testcase=None):
    sywrun.run_top(module, HERE, n_links, seed=seed, testcase=testcase)


def test_slot_timing():
    run_sched("sched_timing")


def test_time_code_corners():
    run_sched("sched_codes", testcase=["test_forwarding_loops", "test_swap_timing", "test_range_rule"])


def test_guard():
    run_sched("sched_guard", testcase=["test_guard_invariant", "test_leads_at_slot_end"])


def test_local_node():
    run_sched("sched_lnode")


def test_mode_changes():
    run_sched("sched_modes")


# guard invariant at the crossbar entry around mode and sync changes
def test_sync_rise_race():
    run_sched("sched_races", testcase="test_sync_rise_race")


def test_scheduling_on_race():
    run_sched("sched_races", testcase="test_scheduling_on_race")


def test_guard_on_race():
    run_sched("sched_races", testcase="test_guard_on_race")


# corner cases of the requirements
def test_code_at_last_slot_expiry():
    run_sched("sched_codes", testcase="test_code_at_expiry")


def test_third_irrelevant_code_in_flight():
    run_sched("sched_guard", testcase="test_sync_loss_in_flight")


def test_scheduling_on_unsynchronized():
    run_sched("sched_guard", testcase="test_scheduling_on_unsynchronized")


def test_swap_in_last_slot():
    run_sched("sched_codes", testcase="test_swap_in_last_slot")


# codes that reach the slot engine while the division for an earlier code runs
def test_rejected_resync_pair():
    run_sched("sched_division", testcase="test_rejected_pair")


def test_rejected_resync_gaps_short():
    run_sched("sched_division", testcase="test_rejected_pair_gaps_short")


def test_rejected_resync_gaps_long():
    run_sched("sched_division", testcase="test_rejected_pair_gaps_long")


def test_code_in_resync_division():
    run_sched("sched_division", testcase="test_code_in_resync_division")


def test_code_in_early_division():
    run_sched("sched_division", testcase="test_code_in_early_division")


def test_code_in_late_division():
    run_sched("sched_division", testcase="test_code_in_late_division")


def test_jump_in_rejected_division():
    run_sched("sched_division", testcase="test_jump_in_rejected_division")


def test_code_in_rejected_correction_division():
    run_sched("sched_division", testcase="test_code_in_rejected_correction_division")


def test_jump_in_rejected_correction_division():
    run_sched("sched_division", testcase="test_jump_in_rejected_correction_division")
