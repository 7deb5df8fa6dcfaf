from pathlib import Path

import pytest

import sywrun

HERE = Path(__file__).resolve().parent


def run_protocol(testcase, n_links=4, seed=1):
    sywrun.run_top("top_protocol", HERE, n_links, seed=seed, testcase=testcase)


def test_class_slots():
    run_protocol("test_class_slots")


def test_identifier_positions():
    run_protocol("test_identifier_positions")


def test_end_before_identifier():
    run_protocol("test_end_before_identifier")


def test_snapshot_at_lead():
    run_protocol("test_snapshot_at_lead")


# guard invariant with class at the crossbar entry around mode and sync changes
def test_sync_gain_race():
    run_protocol("test_sync_gain_race")


def test_scheduling_on_race():
    run_protocol("test_scheduling_on_race")


def test_guard_on_race():
    run_protocol("test_guard_on_race")


def test_header_deletion():
    run_protocol("test_header_deletion")


def test_bucket_charged_at_result():
    run_protocol("test_bucket_charged_at_result")


def test_mode_switch_with_waiting_packets():
    run_protocol("test_mode_switch_with_waiting_packets")


def test_window_and_overrun_per_class():
    run_protocol("test_window_and_overrun_per_class")


def test_group_line_rate():
    run_protocol("test_group_line_rate")


@pytest.mark.full_size
def test_group_line_rate_full_size():
    run_protocol("test_group_line_rate", n_links=24)


def test_identifier_latency():
    run_protocol("test_identifier_latency")


def test_group_latency():
    run_protocol("test_group_latency")


@pytest.mark.full_size
def test_group_latency_full_size():
    run_protocol("test_group_latency", n_links=24)


def test_released_beside():
    run_protocol("test_released_beside")


def test_back_to_back_packets():
    run_protocol("test_back_to_back_packets")


def test_mode_switch_before_identifier():
    run_protocol("test_mode_switch_before_identifier")
