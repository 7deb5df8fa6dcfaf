import os
import sys
from pathlib import Path
from xml.etree import ElementTree

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from sywrun import COVERAGE, ROOT, run  # noqa: E402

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


SYNC_CASES = [
    "sync_frames_between_tunnel_frames",
    "sync_frames_tunnel_off",
    "sync_frames_tag_rule",
    "sync_ethertype_edges",
]


def test_tun_rx_sync_frames():
    run_unit("tb_tun_rx", 4, testcase=SYNC_CASES)


FRAME_CASES = ["settings_written_in_header", "tunnel_off_in_header", "many_events_in_frame"]


def test_tun_rx_frame_settings_and_events():
    run_unit("tb_tun_rx", 4, testcase=FRAME_CASES)


@pytest.mark.parametrize("n_links", [4])
def test_tun_rx_parse(n_links):
    run_unit("tb_tun_rx_parse", n_links, extra_args=[str(HERE / "tb_tun_rx_parse.vlt")])


def case_results(test_module, n_links):
    """Failure message of every cocotb test of the last run_unit in this process, None for a pass.
    A skipped test is left out, and so is a test that did not run because the regression stopped
    at COCOTB_MAX_FAILURES, which cocotb lists as failed."""
    name = f"{test_module.removeprefix('tb_')}_n{n_links}"
    results = ROOT / "build" / ("cov" if COVERAGE else "") / name / f"{test_module}.{os.getpid()}.results.xml"
    if not results.is_file():
        return {}
    outcomes = {}
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        if case.find("skipped") is not None:
            continue
        failed = [*case.findall("failure"), *case.findall("error")]
        message = failed[0].get("message", "") if failed else None
        if message is not None and message.startswith("Regression stopped after"):
            continue
        outcomes[case.get("name")] = message
    return outcomes


# Cases that fail on the current design, with the text that each of their
# failures must hold and the reason. Such an entry is an expected failure only
# when its cases failed, each with that text. Any other failure fails it, and
# so does a case that passes, so the list follows the design.
KNOWN_FAILING = {}


def run_cases(test_module, n_links, group, cases):
    if group not in KNOWN_FAILING:
        run_unit(test_module, n_links, testcase=cases)
        return
    text, reason = KNOWN_FAILING[group]
    try:
        run_unit(test_module, n_links, testcase=cases)
    except (AssertionError, SystemExit):
        # the runner exits when a cocotb test fails, run asserts on its results
        outcomes = case_results(test_module, n_links)
        failures = [message for message in outcomes.values() if message is not None]
        if not failures or not all(text in message for message in failures):
            raise
        passed = [case for case, message in outcomes.items() if message is None]
        if passed:
            pytest.fail(f"the known failing cases {passed} pass: update KNOWN_FAILING")
        pytest.xfail(f"{reason}. " + " ".join(message.splitlines()[0] for message in failures))
    pytest.fail(f"the known failing cases {cases} pass: take {group!r} off KNOWN_FAILING")


RATE_CASES = {
    "target": ["every_queue_busy", "local_and_routed_busy", "one_link_stalled"],
    "minimum_records": ["minimum_records_spaced", "minimum_records_bursts"],
}


@pytest.mark.parametrize("group", list(RATE_CASES))
def test_tun_rx_rate(group):
    run_cases("tb_tun_rx_rate", 24, group, RATE_CASES[group])


# the full-size build runs only the cases whose fault needs 26 queues
@pytest.mark.parametrize(
    "n_links, cases", [(4, None), (24, ["frame_at_reset", "head_burst", "waiting_lanes", "head_burst_writer"])]
)
def test_tun_rx_engine(n_links, cases):
    run_unit("tb_tun_rx_engine", n_links, testcase=cases)
