import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
DV = HERE.parent
for path in (DV, DV / "model", DV / "tb"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import sywrun  # noqa: E402


def run_top(module, n_links, seed=1, testcase=None):
    sywrun.run_top(module, HERE, n_links, seed=seed, testcase=testcase)


def test_routing():
    run_top("top_routing", 4, testcase=[
        "test_spill_reasons", "test_header_deletion", "test_group_adaptive", "test_distribution"])


def test_distribution_member_disconnect():
    run_top("top_routing", 4, testcase="test_distribution_disconnect")


def test_random_traffic():
    run_top("top_random", 4, seed=1)


def test_random_traffic_seed2():
    run_top("top_random", 4, seed=2)


# seeds whose random state at the first clock edge once tripped the checkers
def test_random_traffic_seed5():
    run_top("top_random", 4, seed=5)


def test_random_traffic_seed10():
    run_top("top_random", 4, seed=10)


def test_random_traffic_seed11():
    run_top("top_random", 4, seed=11)


def test_random_traffic_seed12():
    run_top("top_random", 4, seed=12)


@pytest.mark.full_size
def test_all_ports():
    run_top("top_ports", 24)


def test_reset():
    run_top("top_reset", 4, testcase="test_reset_mid_traffic")


def test_reset_scheduled_tunnel_busy():
    run_top("top_reset", 4, testcase="test_reset_scheduled_tunnel_busy")


def test_latency():
    run_top("top_latency", 4)


def test_time_codes():
    run_top("top_timecode", 4)


def test_local_node():
    run_top("top_lnode", 4)


def test_tunnel():
    run_top("top_tunnel", 4)
