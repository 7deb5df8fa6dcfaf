import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for path in (HERE.parents[1], HERE.parents[1] / "model"):
    sys.path.insert(0, str(path))

from sywrun import run  # noqa: E402
from test_slot import SOURCES  # noqa: E402


@pytest.mark.parametrize("n_links", [24, 4])
def test_slot_ecc(n_links):
    run(f"slotecc{n_links}", "syw_slot", SOURCES, "slot_ecc_bench", HERE, parameters={"N_LINKS": n_links})
