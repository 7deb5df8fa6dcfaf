import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from sywrun import RTL, run  # noqa: E402


def test_guard():
    run(
        "guard",
        "syw_guard",
        [RTL / "syw_guard.v", RTL / "checkers" / "syw_guard_check.sv"],
        "guard_bench",
        HERE,
        parameters={"N_LINKS": 24, "PORT": 3},
    )
