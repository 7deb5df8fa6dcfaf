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
    CLASS,
    CLASS_WORD_BITS,
    MASK,
    PROTOCOL,
    PROTOCOL_BITS,
    ROUTING,
    SCHEDULE,
    Finding,
    Injection,
    class_field,
    class_groups,
    class_word,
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
    row_fields,
    scrub_race,
    status_of,
    with_class_word,
)
from sywmodel.slot import SlotConfig, SlotEngine  # noqa: E402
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
    assert protection.log >> 5 & 1 == 1 and protection.log >> 8 & 0xFF == 7 and protection.log >> 6 & 3 == 1
    assert protection.log >> 16 == PROTOCOL
    after = protection.log
    protection.read(k0, FOUND_USE)
    assert protection.log == after

    # several in one cycle: the routing table, then the lower copy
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
    assert protection.log >> 8 & 0xFF == 9 and protection.log >> 6 & 3 == FOUND_USE
    assert protection.log >> 16 == MASK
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
    assert protection.pass_steps == 832
    assert TableProtection(24).pass_steps == 1664
    order = protection.scrub_order()
    assert len(order) == 832
    assert order[0] == WordKey(ROUTING, 0, 32)
    assert order[224] == WordKey(ROUTING, 3, 32)
    assert order[448:452] == [WordKey(SCHEDULE, 0, 0, MASK), WordKey(SCHEDULE, 0, 0, PROTOCOL),
                              WordKey(SCHEDULE, 0, 0, CLASS), WordKey(SCHEDULE, 0, 1, MASK)]
    assert order[640] == WordKey(SCHEDULE, 1, 0, MASK)
    assert order[-1] == WordKey(SCHEDULE, 1, 63, CLASS)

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


# class mask words

def test_class_word_layout():
    assert [class_groups(n) for n in (2, 4, 6, 7, 12, 13, 24)] == [1, 1, 1, 2, 2, 3, 4]
    assert code_width(CLASS_WORD_BITS) == 30
    assert row_fields(24) == [MASK, PROTOCOL, CLASS, CLASS + 1, CLASS + 2, CLASS + 3]
    assert row_fields(4) == [MASK, PROTOCOL, CLASS]
    assert TableProtection(4).width(WordKey(SCHEDULE, 0, 0, class_field(0))) == 30

    # link l in bits 4l-1 to 4l-4, word g holds links 6g+1 to 6g+6
    classes = 0
    for link in range(1, 25):
        classes |= (link % 16) << 4 * (link - 1)
    assert class_word(classes, 0, 24) == classes & 0xFFFFFF
    assert class_word(classes, 1, 24) & 0xF == 7
    assert class_word(classes, 3, 24) >> 20 == 24 % 16
    assert with_class_word(0, 2, 0xABCDEF, 24) == 0xABCDEF << 48
    assert with_class_word(classes, 1, 0, 24) == classes & ~(0xFFFFFF << 24)

    # links above N_LINKS are not stored and read zero
    assert with_class_word(0, 0, 0xFFFFFF, 4) == 0xFFFF
    assert class_word(0xFFFFFF, 0, 4) == 0xFFFF


def test_class_word_injection_and_window_read():
    protection = TableProtection(4)
    assert protection.class_word_mapped(0)
    assert not protection.class_word_mapped(1)
    word = WordKey(SCHEDULE, 1, 6, CLASS)

    # the word is 30 bits wide at every size, so bit 29 is its parity bit
    protection.write_inject(inject_value(29, schedule=True))
    protection.sched_write(6, CLASS)
    assert protection.bad_words() == {word: "corrected"}
    protection.write_inject(inject_value(30, schedule=True))
    protection.sched_write(6, CLASS)
    assert not protection.bad_words() and not protection.injection.armed

    protection.write_inject(inject_value(3, 17, schedule=True))
    protection.sched_write(6, CLASS)
    assert protection.window_read_sched(6, CLASS)
    assert not protection.window_read_sched(6, MASK)
    assert protection.counters == {48: 1}
    log = protection.log
    assert (log & 1, log >> 1 & 1, log >> 2 & 1, log >> 3 & 3, log >> 5 & 1, log >> 6 & 3, log >> 8 & 0xFF,
            log >> 16) == (1, 1, 1, 1, 0, FOUND_WINDOW, 6, 2)
    assert protection.irq == 1 << 17


def test_row_use_class_words():
    protection = TableProtection(24)
    keys = {f: WordKey(SCHEDULE, 0, 5, f) for f in row_fields(24)}

    # a lone class word names itself
    for group in range(4):
        protection.flips = {keys[class_field(group)]: frozenset({group})}
        protection.clear_log()
        assert protection.row_use(5) == "corrected"
        assert protection.log >> 16 == 2 + group and not protection.log >> 5 & 1
    assert protection.counters == {45: 4}

    # the first word of the reported kind
    cases = [
        ({class_field(1): {0}, class_field(3): {0, 1}}, "uncorrectable", 5),
        ({MASK: {4}, class_field(0): {2, 9}}, "uncorrectable", 2),
        ({PROTOCOL: {1}, class_field(0): {7}}, "corrected", 1),
        ({class_field(2): {1, 2}, PROTOCOL: {0, 3}}, "uncorrectable", 1),
        ({class_field(3): {1}, MASK: {0, 6}}, "uncorrectable", 0),
    ]
    for flips, status, word in cases:
        protection.counters = {}
        protection.flips = {keys[f]: frozenset(bits) for f, bits in flips.items()}
        protection.clear_log()
        assert protection.row_use(5) == status
        assert protection.counters == {45 if status == "corrected" else 47: 1}
        assert protection.log >> 16 == word, (flips, protection.log)
        assert protection.log >> 5 & 1 == (word == PROTOCOL)


def test_uncorrectable_class_word_in_use():
    protection = TableProtection(24)
    classes = (1 << 96) - 1
    row = 0x1234 | 0b101 << 25
    protection.flips = {WordKey(SCHEDULE, 0, 2, class_field(1)): frozenset({3, 4})}
    assert protection.effective_row(0, 2, row) == row
    assert protection.effective_classes(0, 2, classes) == classes & ~(0xFFFFFF << 24)
    assert protection.effective_classes(1, 2, classes) == classes
    assert protection.effective_classes(0, 3, classes) == classes

    # a corrected class word is used as corrected
    protection.flips = {WordKey(SCHEDULE, 0, 2, class_field(1)): frozenset({3})}
    assert protection.effective_classes(0, 2, classes) == classes

    # a bad mask or protocol field closes the slot to every port and class
    for which in (MASK, PROTOCOL):
        protection.flips = {WordKey(SCHEDULE, 0, 2, which): frozenset({3, 4})}
        assert protection.effective_row(0, 2, row) == 0
        assert protection.effective_classes(0, 2, classes) == 0

    # bits of links above N_LINKS never count
    assert TableProtection(4).effective_classes(0, 0, classes) == 0xFFFF


def test_scrub_class_words():
    protection = TableProtection(4)
    protection.write_inject(inject_value(11, schedule=True))
    protection.sched_write(9, CLASS)
    protection.write_inject(inject_value(0, 1, schedule=True))
    protection.sched_write(10, CLASS)
    protection.swap()
    protection.write_inject(inject_value(28, schedule=True))
    protection.sched_write(63, CLASS)
    protection.scrub_pass()
    assert protection.counters == {46: 1, 45: 1, 48: 1}
    assert protection.bad_words() == {WordKey(SCHEDULE, 1, 10, CLASS): "uncorrectable"}
    assert protection.log >> 6 & 3 == FOUND_SCRUB and protection.log >> 16 == CLASS
    protection.counters = {}
    protection.scrub_pass()
    assert protection.counters == {48: 1}


def test_slot_engine_class_rows():
    cycles = 1024
    engine = SlotEngine(SlotConfig(dts=cycles * 256, cts=2), master=True)
    engine.write_row(0, 0b11)
    engine.write_row(1, 0b01)
    engine.write_classes(0, 0x21)
    engine.write_classes(1, 0x40)
    assert engine.classes_at(100) == 0
    engine.request_swap(500)
    engine.advance(3 * cycles)

    # published three cycles after the internal epoch start that swaps
    swap = 2 * cycles
    assert engine.swaps == [swap]
    assert engine.classes_at(swap + 2) == 0
    assert engine.classes_at(swap + 3) == 0x21
    assert engine.link_classes_at(swap + 3, 1) == 1 and engine.link_classes_at(swap + 3, 2) == 2
    assert engine.classes_at(swap + cycles + 3) == 0x40
    assert engine.link_classes_at(swap + cycles + 3, 2) == 4
    assert engine.shadow_classes[:2] == [0, 0]
