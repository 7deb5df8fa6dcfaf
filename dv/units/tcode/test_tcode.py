import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from sywrun import RTL, run  # noqa: E402


def test_tcode():
    run(
        "tcode",
        "syw_tcode",
        [RTL / "syw_tcode.v", RTL / "checkers" / "syw_tcode_check.sv"],
        "tcode_bench",
        HERE,
        parameters={"N_LINKS": 24},
    )


def test_tcode_two_links():
    run(
        "tcode_n2",
        "syw_tcode",
        [RTL / "syw_tcode.v", RTL / "checkers" / "syw_tcode_check.sv"],
        "tcode_bench",
        HERE,
        parameters={"N_LINKS": 2},
        testcase="random_against_model",
    )
