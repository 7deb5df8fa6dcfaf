import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from sywrun import RTL, run  # noqa: E402

SOURCES = [
    RTL / "syw_rr_arb.v",
    RTL / "syw_xbar_lane.v",
    RTL / "syw_xbar_out.v",
    RTL / "syw_xbar.v",
    RTL / "checkers" / "syw_xbar_check.sv",
]


def run_xbar(n_links, testcase, seed=1, cycles=None):
    env = {"XBAR_N_LINKS": str(n_links), "XBAR_SEED": str(seed)}
    if cycles is not None:
        env["XBAR_CYCLES"] = str(cycles)
    run(
        name=f"xbar_n{n_links}",
        toplevel="syw_xbar",
        sources=SOURCES,
        test_module="xbar_tests",
        test_dir=HERE,
        parameters={"N_LINKS": n_links},
        testcase=testcase,
        seed=seed,
        extra_env=env,
    )


@pytest.mark.parametrize("seed", [1, 2, 3, 4, 5, 6])
def test_random_n4(seed):
    run_xbar(4, "test_random", seed=seed)


def test_random_n24():
    run_xbar(24, "test_random", seed=7, cycles=6000)


def test_latency():
    run_xbar(4, "test_latency")


def test_group_starvation():
    run_xbar(8, "test_group_starvation")


@pytest.mark.parametrize("case", ["test_dist_alternation", "test_dist_alternation_direct",
                                  "test_dist_alternation_group", "test_dist_alternation_mixed"])
def test_dist_alternation(case):
    run_xbar(4, case)
