import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from sywrun import RTL, run  # noqa: E402

SOURCES = [
    RTL / "syw_fifo.v",
    RTL / "syw_rr_arb.v",
    RTL / "syw_ram_1r1w.v",
    RTL / "syw_tun_tx_lane.v",
    RTL / "syw_tun_tx_plan.v",
    RTL / "syw_tun_tx_pack.v",
    RTL / "syw_tun_tx_mac.v",
    RTL / "syw_tun_tx.v",
    RTL / "checkers" / "syw_tun_tx_check.sv",
    RTL / "checkers" / "syw_tun_tx_lane_check.sv",
]

# the reduced size of the layout, every case that fits in five lanes
SMALL_CASES = [
    "reset_and_single_lengths",
    "empty_packets_and_late_end",
    "interleaved_sources_backpressure",
    "maximum_frame_size",
    "timecode_records",
    "vlan_on_and_off",
    "tunnel_off_mid_packet",
    "reset_in_mid_frame",
    "saturated_one_link",
    "saturated_four_links",
    "restart_flag",
    "session_register",
    "session_of_waiting_frames",
    "tunnel_off_before_first_data",
    "random_turn_offs",
    "frame_registers_during_build",
]


def test_tun_tx():
    run("tun_tx", "syw_tun_tx", SOURCES, "tun_tx_cases", HERE, parameters={"N_LINKS": 24})


def test_tun_tx_four_links():
    run(
        "tun_tx_n4",
        "syw_tun_tx",
        SOURCES,
        "tun_tx_cases",
        HERE,
        parameters={"N_LINKS": 4},
        testcase=SMALL_CASES,
        seed=2,
    )
