import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from sywmodel import REGS, Router, TableProtection, TunnelConfig, TunnelReceiver, WordKey  # noqa: E402
from sywmodel.ecc import (  # noqa: E402
    FOUND_SCRUB,
    FOUND_USE,
    FOUND_WINDOW,
    MASK,
    PROTOCOL,
    PROTOCOL_BITS,
    ROUTING,
    SCHEDULE,
    Injection,
    code_width,
    data_positions,
    decode,
    encode,
    flip_set,
    hamming_bits,
    inject_value,
    mask_data_bits,
    routing_copies,
    routing_copy,
    routing_data,
    routing_data_bits,
    routing_word,
    scrub_race,
    status_of,
)
from sywmodel.tunnel import DataRecord, build_frame  # noqa: E402


def brute_force_r(k):
    return next(r for r in range(1, 10) if 2 ** r >= k + r + 1)


def test_widths_of_the_specification():
    assert code_width(routing_data_bits(24)) == 36
    assert code_width(mask_data_bits(24)) == 31
    assert code_width(PROTOCOL_BITS) == 7
    assert code_width(routing_data_bits(4)) == 14
    assert code_width(mask_data_bits(4)) == 10
    for k in range(1, 60):
        assert hamming_bits(k) == brute_force_r(k)


def test_code_layout():
    assert data_positions(4) == [3, 5, 6, 7]
    assert encode(0, 29) == 0
    # data bit 0 sits at position 3, so it sets check bits 0 and 1
    k = 4
    word = encode(1, k)
    assert word & 0xF == 1
    assert word >> k & 0x7 == 0b011
    assert word >> (k + 3) & 1 == 1
    for k in (3, 9, 25, 29):
        rng = random.Random(k)
        for _ in range(50):
            word = encode(rng.getrandbits(k), k)
            assert bin(word).count("1") % 2 == 0


@pytest.mark.parametrize("k", [3, 5, 9, 25, 29])
def test_decoder_every_single_and_double(k):
    rng = random.Random(k)
    width = code_width(k)
    for _ in range(6):
        data = rng.getrandbits(k)
        word = encode(data, k)
        assert decode(word, k) == ("ok", data)
        for a in range(width):
            assert decode(word ^ 1 << a, k) == ("corrected", data)
            for b in range(a + 1, width):
                assert decode(word ^ 1 << a ^ 1 << b, k)[0] == "uncorrectable"


def test_syndrome_naming_no_bit():
    # three flips can give an odd word whose syndrome lies past the last
    # data position, which the decoder must not take as a correction
    k = 3
    positions = data_positions(k)
    seen = False
    for a in range(7):
        for b in range(a + 1, 7):
            for c in range(b + 1, 7):
                status, _ = decode(1 << a | 1 << b | 1 << c, k)
                seen |= status == "uncorrectable"
    assert positions == [3, 5, 6]
    assert seen


def test_flip_set():
    assert flip_set([], 14) == set()
    assert flip_set([3], 14) == {3}
    assert flip_set([3, 5], 14) == {3, 5}
    assert flip_set([4, 4], 14) == set()
    assert flip_set([13, 14], 14) == {13}
    assert flip_set([14, 63], 14) == set()

    # the status a decode finds is the one the flips predict
    k = 9
    width = code_width(k)
    rng = random.Random(5)
    for _ in range(200):
        data = rng.getrandbits(k)
        bits = [rng.randrange(width + 3) for _ in range(rng.randrange(3))]
        flips = flip_set(bits, width)
        word = encode(data, k)
        for bit in flips:
            word ^= 1 << bit
        status, _ = decode(word, k)
        assert status == status_of(flips), (bits, status)


def test_routing_packing():
    word = 0b1010 | REGS.ROUTE_DELETE | REGS.ROUTE_VALID
    data = routing_data(word, 4)
    assert data == 0b1010 | 1 << 6 | 1 << 8
    assert routing_word(data, 4) == word
    assert routing_data(0xFFFFFFFF, 24) == (1 << 29) - 1


def test_copy_selection():
    assert routing_copies(24) == [0, 1, 2, 3]
    assert routing_copies(4) == [0, 3]
    assert routing_copies(9) == [0, 1, 3]
    assert [routing_copy(s, 24) for s in (1, 8, 9, 16, 17, 24, 25, 26)] == [0, 0, 1, 1, 2, 2, 3, 3]
    assert [routing_copy(s, 4) for s in (1, 4, 5, 6)] == [0, 0, 3, 3]


def test_injection_semantics():
    injection = Injection()
    injection.write(inject_value(3))
    assert injection.flips(14) == {3}
    injection.write(inject_value(3, 5))
    assert injection.flips(14) == {3, 5}
    injection.write(inject_value(3, 3))
    assert injection.flips(14) == set()
    injection.write(inject_value(20))
    assert injection.flips(14) == set()
    injection.write(inject_value(20, 2))
    assert injection.flips(14) == {2}
    injection.write(0xFFFFFFFF)
    assert injection.value == 0x3F3F37
    assert injection.store == SCHEDULE and injection.copy == 3


def test_injection_arms_one_write_of_its_store():
    protection = TableProtection(4)
    protection.write_inject(inject_value(2, schedule=True))
    protection.route_write(40)
    assert protection.injection.armed
    assert not protection.bad_words()
    protection.sched_write(5, PROTOCOL)
    assert not protection.injection.armed
    assert protection.bad_words() == {WordKey(SCHEDULE, 1, 5, PROTOCOL): "corrected"}

    # a copy that does not exist takes the arm and nothing is planted
    protection = TableProtection(4)
    protection.write_inject(inject_value(2, copy=1))
    protection.route_write(40)
    assert not protection.injection.armed
    assert not protection.bad_words()

    protection.write_inject(inject_value(2, 7, copy=3))
    protection.route_write(41)
    assert protection.bad_words() == {WordKey(ROUTING, 3, 41): "uncorrectable"}
    protection.route_write(41)
    assert not protection.bad_words()


def test_lookup_by_copy_and_table_error():
    protection = TableProtection(24)
    router = Router(24, protection=protection)
    router.set_entry(40, 1 << 2)
    protection.write_inject(inject_value(0, 1, copy=1))
    protection.route_write(40)
    assert router.route(9, 40).reason == "table"
    assert router.route(8, 40).ports == (3,)
    assert router.route(17, 40).ports == (3,)
    assert router.route(25, 40).ports == (3,)
    assert router.route(26, 40).ports == (3,)
    assert protection.counters == {35: 1, 42: 1}
    assert protection.port_spills == {9: 1}
    assert protection.irq == (1 << 17 | 1)
    log = protection.log
    assert (log & 1, log >> 1 & 1, log >> 2 & 1, log >> 3 & 3, log >> 6 & 3, log >> 8) == (1, 1, 0, 1, FOUND_USE, 40)

    # path addresses never read the table
    assert router.route(9, 3).ports == (3,)
    assert protection.counters == {35: 1, 42: 1}


def test_table_error_checked_before_unmapped():
    protection = TableProtection(4)
    router = Router(4, protection=protection)
    protection.write_inject(inject_value(1, 2, copy=3))
    protection.route_write(50)
    assert router.route(5, 50).reason == "table"
    assert router.route(1, 50).reason == "unmapped"
    assert protection.counters == {35: 1, 44: 1}


def test_unready_table_is_unmapped_without_a_read():
    protection = TableProtection(4, ready=False)
    router = Router(4, protection=protection)
    protection.flips[WordKey(ROUTING, 0, 40)] = frozenset({1, 2})
    router.set_entry(40, 1)
    assert router.route(1, 40).reason == "unmapped"
    assert protection.counters == {}
    protection.sweep()
    assert router.route(1, 40).ports == (1,)


def test_tunnel_table_spill_counted_apart():
    protection = TableProtection(4)
    router = Router(4, protection=protection)
    router.set_entry(60, 1 << 1)
    protection.write_inject(inject_value(4, 5, copy=3))
    protection.route_write(60)
    config = TunnelConfig()
    receiver = TunnelReceiver(config, router)
    receiver.set_on(True)
    frame = build_frame(config, 0, [DataRecord(3, bytes([60, 1, 2, 3]))], dst=config.local)
    assert receiver.frame(frame) == "good"
    assert receiver.counts.get("spill_table") == 1
    assert "spill" not in receiver.counts
    assert protection.counters == {36: 1, 44: 1}
    assert protection.port_spills == {6: 1}


def test_log_priority_and_replacement():
    protection = TableProtection(24)
    k0 = WordKey(ROUTING, 2, 33)
    k1 = WordKey(ROUTING, 1, 34)
    k2 = WordKey(SCHEDULE, 0, 7, PROTOCOL)
    protection.flips = {k0: frozenset({1}), k1: frozenset({1}), k2: frozenset({1, 2})}
    protection.read(k0, FOUND_USE)
    first = protection.log
    protection.read(k1, FOUND_USE)
    assert protection.log == first
    protection.read(k2, FOUND_WINDOW)
    assert protection.log & 0b111 == 0b111
    assert protection.log >> 5 & 1 == 1 and protection.log >> 8 == 7 and protection.log >> 6 & 3 == 1
    after = protection.log
    protection.read(k0, FOUND_USE)
    assert protection.log == after

    # several in one cycle: the routing table, then the lower copy
    from sywmodel.ecc import Finding
    protection.clear_log()
    protection.record([Finding(k2, "corrected", 0), Finding(k0, "corrected", 0), Finding(k1, "corrected", 0)])
    assert protection.log >> 3 & 3 == 1 and protection.log >> 2 & 1 == 0
    protection.clear_log()
    protection.record([Finding(k1, "corrected", 0), Finding(k2, "uncorrectable", 0)])
    assert protection.log >> 2 & 1 == 1 and protection.log >> 1 & 1 == 1

    # a row use before a read of the same bank
    row = WordKey(SCHEDULE, 0, 9, MASK)
    protection.clear_log()
    protection.record([Finding(k2, "uncorrectable", FOUND_WINDOW), Finding(row, "uncorrectable", FOUND_USE)])
    assert protection.log >> 8 == 9 and protection.log >> 6 & 3 == FOUND_USE
    assert protection.counters[47] == 4


def test_row_use_counts_one_event():
    protection = TableProtection(4)
    protection.write_inject(inject_value(0, schedule=True))
    protection.sched_write(3, MASK)
    protection.write_inject(inject_value(0, 1, schedule=True))
    protection.sched_write(3, PROTOCOL)
    protection.swap()
    assert protection.active_bank == 1
    assert protection.row_use(3) == "uncorrectable"
    assert protection.counters == {48: 1}
    assert protection.log >> 5 & 1 == 1
    assert protection.effective_row(1, 3, 0xFF) == 0
    assert protection.effective_row(1, 4, 0xFF) == 0xFF
    assert protection.row_use(4) == "ok"

    protection.write_inject(inject_value(2, schedule=True))
    protection.sched_write(0, PROTOCOL)
    protection.swap()
    assert protection.row_use(0) == "corrected"
    assert protection.effective_row(0, 0, 0x3F) == 0x3F
    assert protection.counters == {48: 1, 45: 1}


def test_window_reads():
    protection = TableProtection(4)
    protection.write_inject(inject_value(1, 2, copy=0))
    protection.route_write(40)
    assert not protection.window_read_route(40)
    protection.write_inject(inject_value(1, 2, copy=3))
    protection.route_write(40)
    assert protection.window_read_route(40)
    protection.write_inject(inject_value(6, schedule=True))
    protection.sched_write(9, PROTOCOL)
    assert not protection.window_read_sched(9, PROTOCOL)
    assert protection.counters == {44: 1, 46: 1}


def test_scrub_pass():
    protection = TableProtection(4)
    assert protection.pass_steps == 704
    assert TableProtection(24).pass_steps == 1152
    order = protection.scrub_order()
    assert len(order) == 704
    assert order[0] == WordKey(ROUTING, 0, 32)
    assert order[224] == WordKey(ROUTING, 3, 32)
    assert order[448:451] == [WordKey(SCHEDULE, 0, 0, MASK), WordKey(SCHEDULE, 0, 0, PROTOCOL),
                              WordKey(SCHEDULE, 0, 1, MASK)]
    assert order[576] == WordKey(SCHEDULE, 1, 0, MASK)

    protection.write_inject(inject_value(3, copy=0))
    protection.route_write(40)
    protection.write_inject(inject_value(3, 4, copy=3))
    protection.route_write(41)
    protection.write_inject(inject_value(1, schedule=True))
    protection.sched_write(2, PROTOCOL)
    protection.scrub_pass()
    assert protection.counters == {37: 1, 44: 1, 46: 1}
    assert protection.bad_words() == {WordKey(ROUTING, 3, 41): "uncorrectable"}
    assert protection.log >> 6 & 3 == FOUND_SCRUB
    protection.scrub_pass()
    assert protection.counters == {37: 1, 44: 2, 46: 1}
    assert protection.scrub_passes == 2


def test_scrub_write_back_dropped():
    protection = TableProtection(4)
    key = WordKey(ROUTING, 0, 40)
    protection.flips[key] = frozenset({2})
    assert protection.scrub_step(key, rewritten=True) == "corrected"
    assert protection.bad_words() == {key: "corrected"}
    protection.route_write(40)
    assert not protection.bad_words()
    assert scrub_race(5, 6) == (0, True)
    assert scrub_race(6, 6) == (1, True)
    assert scrub_race(9, 6) == (1, True)


def test_reset_and_sweep():
    protection = TableProtection(4)
    protection.flips[WordKey(ROUTING, 0, 40)] = frozenset({2})
    protection.counters[37] = 3
    protection.swap()
    protection.reset()
    assert not protection.ready and protection.active_bank == 0 and not protection.counters
    protection.sweep()
    assert protection.ready and not protection.bad_words()
