from pathlib import Path

import pytest

import sywrun

HERE = Path(__file__).resolve().parent


def run_top(module, n_links, seed=1, testcase=None):
    sywrun.run_top(module, HERE, n_links, seed=seed, testcase=testcase)


def test_routing():
    run_top("top_routing", 4, testcase=[
        "test_spill_reasons", "test_header_deletion", "test_group_adaptive", "test_distribution"])


def test_distribution_member_disconnect():
    run_top("top_routing", 4, testcase="test_distribution_disconnect")


# errors at the input, from a codec that offers characters while its link is stopped
def test_link_stop_open_packet():
    run_top("top_link_stop", 4, testcase="test_stop_open_packet")


def test_link_stop_between_packets():
    run_top("top_link_stop", 4, testcase="test_stop_between_packets")


def test_link_stop_character_at_fall():
    run_top("top_link_stop", 4, testcase="test_stop_character_at_fall")


def test_link_error_mid_packet():
    run_top("top_link_stop", 4, testcase="test_error_mid_packet")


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


# table protection
def test_ecc_routing_copies():
    run_top("top_ecc", 4, testcase="test_routing_copies")


@pytest.mark.full_size
def test_ecc_routing_copies_full_size():
    run_top("top_ecc", 24, testcase="test_routing_copies")


def test_ecc_injection_register():
    run_top("top_ecc", 4, testcase="test_injection_register")


def test_ecc_schedule_banks():
    run_top("top_ecc", 4, testcase="test_schedule_banks")


def test_ecc_window_read_errors():
    run_top("top_ecc", 4, testcase="test_window_read_errors")


def test_ecc_table_error_spills():
    run_top("top_ecc", 4, testcase="test_table_error_spills")


def test_ecc_row0_active_bank():
    run_top("top_ecc", 4, testcase="test_row0_active_bank")


def test_ecc_half_row_write():
    run_top("top_ecc", 4, testcase="test_half_row_write")


def test_ecc_window_write_after_reset():
    run_top("top_ecc", 4, testcase="test_window_write_after_reset")


def test_ecc_tables_ready():
    run_top("top_ecc", 4, testcase="test_tables_ready")


def test_ecc_active_row_repair():
    run_top("top_ecc", 4, testcase="test_active_row_repair")


def test_ecc_closed_slot_guard():
    run_top("top_ecc", 4, testcase="test_closed_slot_guard")


def test_ecc_closed_slot_local_node():
    run_top("top_ecc", 4, testcase="test_closed_slot_local_node")


def test_ecc_scrub_repair():
    run_top("top_ecc", 4, testcase="test_scrub_repair")


def test_ecc_scrub_write_back_race():
    run_top("top_ecc", 4, testcase="test_scrub_write_back_race")


# class mask words of the schedule
def test_ecc_class_word_errors():
    run_top("top_ecc", 4, testcase="test_class_word_errors")


@pytest.mark.full_size
def test_ecc_class_word_errors_full_size():
    run_top("top_ecc", 24, testcase="test_class_word_errors")


def test_ecc_class_word_window():
    run_top("top_ecc", 4, testcase="test_class_word_window")


def test_ecc_class_word_in_use():
    run_top("top_ecc", 4, testcase="test_class_word_in_use")


@pytest.mark.full_size
def test_ecc_class_word_in_use_full_size():
    run_top("top_ecc", 24, testcase="test_class_word_in_use")


def test_ecc_scrub_class_words():
    run_top("top_ecc", 4, testcase="test_scrub_class_words")


def test_ecc_scrub_pass_length():
    run_top("top_ecc", 4, testcase="test_scrub_pass_length")


@pytest.mark.full_size
def test_ecc_scrub_pass_length_full_size():
    run_top("top_ecc", 24, testcase="test_scrub_pass_length")


def test_ecc_scrub_class_word_race():
    run_top("top_ecc", 4, testcase="test_scrub_class_word_race")


def test_ecc_scrub_held_class_words():
    run_top("top_ecc", 4, testcase="test_scrub_held_class_words")
