import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from sywrun import RTL, run  # noqa: E402

SOURCES = [RTL / "syw_tun_sync.v", RTL / "checkers" / "syw_tun_sync_check.sv"]


def test_tun_sync():
    run("tun_sync", "syw_tun_sync", SOURCES, "tun_sync_bench", HERE)


# a 12-bit counter wraps every 4,096 cycles, so the dues of the short tests
# cross it many times
SMALL_COUNTER_CASES = ["late_boundary", "back_to_back", "counter_wrap", "random_against_reference"]


def test_tun_sync_small_counter():
    run(
        "tun_sync_t12",
        "syw_tun_sync",
        SOURCES,
        "tun_sync_bench",
        HERE,
        parameters={"TIME_W": 12},
        testcase=SMALL_COUNTER_CASES,
    )
