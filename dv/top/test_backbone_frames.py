from pathlib import Path

import sywrun

HERE = Path(__file__).resolve().parent

N_LINKS = 4


def run_frames(testcase, seed=1):
    sywrun.run_top("backbone_frames", HERE, N_LINKS, seed=seed, testcase=testcase)


def test_rejected_content():
    run_frames("test_rejected_content")


def test_rejected_address_and_tag():
    run_frames("test_rejected_address_and_tag")


def test_rejected_span_and_truncated():
    run_frames("test_rejected_span_and_truncated")


def test_frames_in_master_and_slave():
    run_frames("test_frames_in_master_and_slave")


def test_missing_marks_in_phase():
    run_frames("test_missing_marks_in_phase")


def test_missing_marks_off_phase():
    run_frames("test_missing_marks_off_phase")
