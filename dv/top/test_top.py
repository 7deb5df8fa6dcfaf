import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
DV = HERE.parent
for path in (DV, DV / "model", DV / "tb"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import sywrun  # noqa: E402


def sources():
    files = sywrun.rtl_files()
    if (sywrun.RTL / "syw_check.f").exists():
        files += sywrun.rtl_files("syw_check.f")
    return files


def run_top(module, n_links, seed=1, testcase=None):
    path = os.pathsep.join(str(p) for p in (HERE, DV, DV / "model", DV / "tb"))
    sywrun.run(
        name=f"top{n_links}",
        toplevel="syw_top",
        sources=sources(),
        test_module=module,
        test_dir=HERE,
        parameters={"N_LINKS": n_links},
        testcase=testcase,
        seed=seed,
        extra_env={"PYTHONPATH": path, "SYW_N_LINKS": str(n_links)},
    )


def test_routing():
    run_top("top_routing", 4)


def test_random_traffic():
    run_top("top_random", 4, seed=1)


def test_random_traffic_seed2():
    run_top("top_random", 4, seed=2)


def test_all_ports():
    run_top("top_ports", 24)


def test_reset():
    run_top("top_reset", 4)


def test_latency():
    run_top("top_latency", 4)


def test_time_codes():
    run_top("top_timecode", 4)


def test_local_node():
    run_top("top_lnode", 4)


def test_tunnel():
    run_top("top_tunnel", 4)
