import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from sywrun import RTL, run  # noqa: E402


def run_tcode(name, n_links, testcase=None):
    run(
        name,
        "syw_tcode",
        [RTL / "syw_tcode.v", RTL / "checkers" / "syw_tcode_check.sv"],
        "tcode_bench",
        HERE,
        parameters={"N_LINKS": n_links},
        testcase=testcase,
    )


def test_tcode():
    run_tcode("tcode", 24)


def test_tcode_two_links():
    run_tcode("tcode_n2", 2, testcase="random_against_model")


BACKBONE_CASES = [
    "backbone_marks",
    "backbone_first_mark",
    "backbone_mark_ahead_of_codes",
    "backbone_enables_and_timer",
    "backbone_number_wrap",
    "backbone_mode_changes",
    "random_backbone_against_model",
]


def test_tcode_backbone_four_links():
    run_tcode("tcode_n4", 4, testcase=BACKBONE_CASES)
