import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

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


def test_slot():
    run("slot", "syw_slot", SOURCES, "slot_bench", HERE, parameters={"N_LINKS": 24})


BACKBONE_CASES = [
    "backbone_entry_from_slave",
    "backbone_entry_from_master",
    "backbone_exit_to_slave",
    "backbone_exit_to_master",
]


def test_slot_backbone_four_links():
    run("slot_n4", "syw_slot", SOURCES, "slot_bench", HERE, parameters={"N_LINKS": 4}, testcase=BACKBONE_CASES)
