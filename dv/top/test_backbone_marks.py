from pathlib import Path

import sywrun

HERE = Path(__file__).resolve().parent

N_LINKS = 4


def run_marks(testcase, seed=1):
    sywrun.run_top("backbone_marks", HERE, N_LINKS, seed=seed, testcase=testcase)


def test_marks_in_window():
    run_marks("test_marks_in_window")


def test_marks_outside_window():
    run_marks("test_marks_outside_window")


def test_late_after_timer_start():
    run_marks("test_late_after_timer_start")


def test_redundant_copies():
    run_marks("test_redundant_copies")


def test_overlap():
    run_marks("test_overlap")


def test_mark_sequence():
    run_marks("test_mark_sequence")


def test_late_rule():
    run_marks("test_late_rule")


def test_correction_range():
    run_marks("test_correction_range")
