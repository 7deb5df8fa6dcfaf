import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from sywrun import RTL, run  # noqa: E402


@pytest.mark.parametrize("module", ["guard_bench", "guard_pp_bench"])
def test_guard(module):
    run(
        "guard",
        "syw_guard",
        [RTL / "syw_guard.v", RTL / "checkers" / "syw_guard_check.sv"],
        module,
        HERE,
        parameters={"N_LINKS": 24, "PORT": 3},
    )
