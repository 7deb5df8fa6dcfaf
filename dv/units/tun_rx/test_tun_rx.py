import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from sywrun import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent
RTL = ROOT / "rtl"

SOURCES = [
    RTL / "syw_ram_1rw.v",
    RTL / "syw_ram_1r1w.v",
    RTL / "syw_tun_rx_pick.v",
    RTL / "syw_tun_rx_cells.v",
    RTL / "syw_tun_rx_parse.v",
    RTL / "syw_tun_rx_write.v",
    RTL / "syw_tun_rx_state.v",
    RTL / "syw_tun_rx_lane.v",
    RTL / "syw_tun_rx_engine.v",
    RTL / "syw_tun_rx.v",
    RTL / "checkers" / "syw_tun_rx_check.sv",
    RTL / "checkers" / "syw_tun_rx_lane_check.sv",
    RTL / "checkers" / "syw_tun_rx_engine_check.sv",
]


def run_unit(test_module, n_links, **kwargs):
    run(
        name=f"{test_module.removeprefix('tb_')}_n{n_links}",
        toplevel="syw_tun_rx",
        sources=SOURCES,
        test_module=test_module,
        test_dir=HERE,
        parameters={"N_LINKS": n_links},
        extra_env={"SYW_N_LINKS": str(n_links)},
        **kwargs,
    )


@pytest.mark.parametrize("n_links", [4])
def test_tun_rx(n_links):
    run_unit("tb_tun_rx", n_links)


@pytest.mark.parametrize("n_links", [4])
def test_tun_rx_parse(n_links):
    run_unit("tb_tun_rx_parse", n_links, extra_args=[str(HERE / "tb_tun_rx_parse.vlt")])


def test_tun_rx_rate():
    run_unit("tb_tun_rx_rate", 24)


# the full-size build runs only the cases whose fault needs 26 queues
@pytest.mark.parametrize("n_links, cases", [(4, None), (24, ["frame_at_reset", "head_burst", "waiting_lanes"])])
def test_tun_rx_engine(n_links, cases):
    run_unit("tb_tun_rx_engine", n_links, testcase=cases)
