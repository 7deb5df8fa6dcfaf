import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for path in (HERE.parents[1], HERE.parents[1] / "model"):
    sys.path.insert(0, str(path))

from sywrun import RTL, run  # noqa: E402

SOURCES = [
    RTL / "syw_ecc_enc.v",
    RTL / "syw_ecc_dec.v",
    RTL / "syw_ram_1r1w.v",
    RTL / "syw_slot_div.v",
    RTL / "syw_slot_bank.v",
    RTL / "syw_slot_timer.v",
    RTL / "syw_slot.v",
    RTL / "checkers" / "syw_slot_check.sv",
]


@pytest.mark.parametrize("n_links", [24, 4])
def test_slot_ecc(n_links):
    run(f"slotecc{n_links}", "syw_slot", SOURCES, "slot_ecc_bench", HERE, parameters={"N_LINKS": n_links})
