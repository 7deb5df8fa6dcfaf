from pathlib import Path

import pytest

import sywrun

HERE = Path(__file__).resolve().parent


def run_tunnel(module, n_links, testcase=None, seed=1):
    sywrun.run_top(module, HERE, n_links, seed=seed, testcase=testcase)


# transmit target
@pytest.mark.full_size
def test_transmit_24_links():
    run_tunnel("tunnel_tx", 24, "test_transmit_24_links")


@pytest.mark.full_size
def test_transmit_4_links():
    run_tunnel("tunnel_tx", 24, "test_transmit_4_links")


@pytest.mark.full_size
def test_transmit_1_link():
    run_tunnel("tunnel_tx", 24, "test_transmit_1_link")


# receive target and loads
@pytest.mark.full_size
def test_receive_target():
    run_tunnel("tunnel_rx", 24, "test_receive_target")


@pytest.mark.full_size
def test_minimum_records():
    run_tunnel("tunnel_rx", 24, "test_minimum_records")


@pytest.mark.full_size
def test_interleaved_long_packets():
    run_tunnel("tunnel_rx", 24, "test_interleaved_long_packets")


# corner cases
def test_lost_frame():
    run_tunnel("tunnel_corner", 4, "test_lost_frame")


def test_bad_frame():
    run_tunnel("tunnel_corner", 4, "test_bad_frame")


def test_short_and_foreign_frames():
    run_tunnel("tunnel_corner", 4, "test_short_and_foreign_frames")


def test_malformed_records():
    run_tunnel("tunnel_corner", 4, "test_malformed_records")


def test_queue_limit():
    run_tunnel("tunnel_corner", 4, "test_queue_limit")


def test_refused_segment_followers():
    run_tunnel("tunnel_corner", 4, "test_refused_segment_followers")


def test_refused_segment_followers_no_cell():
    run_tunnel("tunnel_corner", 4, "test_refused_segment_followers_no_cell")


def test_short_packets():
    run_tunnel("tunnel_corner", 4, "test_short_packets")


def test_empty_packets():
    run_tunnel("tunnel_corner", 4, "test_empty_packets")


def test_receive_off_on():
    run_tunnel("tunnel_corner", 4, "test_receive_off_on")


def test_remote_restart():
    run_tunnel("tunnel_corner", 4, "test_remote_restart")


def test_transmit_off_on():
    run_tunnel("tunnel_corner", 4, "test_transmit_off_on")


def test_stopped_link():
    run_tunnel("tunnel_corner", 4, "test_stopped_link")


# packets caught by turning the tunnel off
def test_turn_off_offsets():
    run_tunnel("tunnel_stop", 4, "test_turn_off_offsets")


def test_turn_off_held_lane():
    run_tunnel("tunnel_stop", 4, "test_turn_off_held_lane")


def test_turn_off_random():
    run_tunnel("tunnel_stop", 4, "test_turn_off_random")


# sessions and time-code records
def test_restart_first_frame_lost():
    run_tunnel("tunnel_session", 4, "test_restart_first_frame_lost")


def test_session_register():
    run_tunnel("tunnel_session", 4, "test_session_register")


def test_time_code_records():
    run_tunnel("tunnel_session", 4, "test_time_code_records")


# slot engine resynchronization through an out-of-sequence code
def test_resync_after_lost_code():
    run_tunnel("tunnel_sync", 4, "test_resync_after_lost_code")


# registers written while frames are built or parsed
def test_transmit_vlan_written():
    run_tunnel("tunnel_registers", 4, "test_transmit_vlan_written")


def test_transmit_header_registers_written():
    run_tunnel("tunnel_registers", 4, "test_transmit_header_registers_written")


def test_receive_vlan_written():
    run_tunnel("tunnel_registers", 4, "test_receive_vlan_written")


def test_receive_address_ethertype_written():
    run_tunnel("tunnel_registers", 4, "test_receive_address_ethertype_written")


# more than 255 receive events of one kind in a frame
def test_orphan_count():
    run_tunnel("tunnel_events", 4, "test_orphan_count")


def test_eep_end_count():
    run_tunnel("tunnel_events", 4, "test_eep_end_count")


def test_queue_drop_count():
    run_tunnel("tunnel_events", 4, "test_queue_drop_count")
