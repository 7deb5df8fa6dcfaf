import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from sywmodel import REGS  # noqa: E402
from sywmodel.classify import (  # noqa: E402
    GCNT_GUARD_CLASS,
    GCNT_GUARD_UNCLASSIFIED,
    PORT_CTRL_LA_TWO,
    PORT_CTRL_PER_PROTOCOL,
    GuardProtocolMap,
    class_counter_address,
    class_word_address,
    class_words,
    classify,
    find_identifier,
    guard_map_address,
    pack_class_words,
    unclassified_counter_address,
    unpack_class_words,
)
from sywmodel.guard import (  # noqa: E402
    WINDOW_NONE,
    WINDOW_PORT,
    Guard,
    GuardConfig,
    guard_counts,
)
from sywmodel.routing import EEP, EOP  # noqa: E402

PID = 0x5A


def protocol_guard(port=1, **fields):
    config = GuardConfig(enabled=True, per_protocol=True, **fields)
    return Guard(port, config)


def one_class_map(identifier=PID, cls=2):
    guard_map = GuardProtocolMap()
    guard_map.set(identifier, cls)
    return guard_map


# header rule

@pytest.mark.parametrize("chars, la_two, index", [
    ([40, PID, 1, 2, EOP], False, 1),
    ([3, 7, 40, PID, 9, EOP], False, 3),
    ([40, 200, PID, 9, EOP], True, 2),
    ([2, 40, 200, PID, EOP], True, 3),
])
def test_header_table(chars, la_two, index):
    header = find_identifier(chars, la_two)
    assert header.found and header.index == index and header.identifier == PID


def test_header_path_characters():
    for paths in range(7):
        chars = [5] * paths + [40, PID, EOP]
        header = find_identifier(chars)
        assert header.identifier == PID and header.index == paths + 1
    header = find_identifier([5] * 7 + [40, PID, EOP])
    assert not header.found and header.reason == "bound" and header.index == 7


def test_header_second_address_any_value():
    # the second logical address may be below 32, and a value below 32 after
    # the logical address is the identifier in the one-address form
    assert find_identifier([40, 3, PID, EOP], la_two=True).identifier == PID
    assert find_identifier([40, 3, PID, EOP], la_two=False).identifier == 3
    assert find_identifier([5] * 5 + [40, 200, PID], la_two=True).index == 7
    assert find_identifier([5] * 5 + [40, 200, 250, PID], la_two=True).identifier == 250
    header = find_identifier([5] * 6 + [40, 200, PID], la_two=True)
    assert header.reason == "bound"


def test_header_end_before_identifier():
    assert find_identifier([40, EOP]).reason == "end"
    assert find_identifier([3, EEP]).reason == "end"
    assert find_identifier([40, 200, EEP], la_two=True).index == 2
    # the end marker at character 7 also ends the search
    header = find_identifier([5] * 7 + [EOP])
    assert header.reason == "end" and header.index == 7


def test_header_open_until_settled():
    assert not find_identifier([3, 7]).settled
    assert not find_identifier([40], la_two=False).settled
    assert not find_identifier([40, 200], la_two=True).settled
    assert not find_identifier([5] * 7).settled
    assert find_identifier([5] * 8).settled


def test_header_is_taken_as_arrived():
    # the identifier position does not depend on the routing of the leading
    # character, so a deleted header byte is still character 0
    chars = [40, PID, 0x11]
    assert classify(chars, False, one_class_map()).cls == 2


def test_guard_map():
    guard_map = GuardProtocolMap()
    assert all(guard_map.lookup(i) is None for i in range(256))
    guard_map.write(7, 0b110)
    assert guard_map.lookup(7) == 2 and guard_map.read(7) == 6
    guard_map.write(7, 0b011)
    assert guard_map.lookup(7) is None
    classification = classify([40, 7, EOP], False, guard_map)
    assert not classification.classified and classification.reason == "unmapped"


# verdicts

def test_verdict_order():
    guard = protocol_guard(fail_open=False, interval=1000, depth=1)
    guard_map = one_class_map(cls=2)
    row = 1
    allowed = guard.snapshot(True, True, row, 0b0100)
    wrong_class = guard.snapshot(True, True, row, 0b1011)
    no_port = guard.snapshot(True, True, 0, 0b1111)
    unsynced = guard.snapshot(True, False, 0, 0)
    chars = [40, PID, EOP]
    end_first = [40, EOP]

    assert guard.judge(0, unsynced, end_first, guard_map)[1] == "unsync"
    assert guard.judge(0, wrong_class, end_first, guard_map)[1] == "unclassified"
    assert guard.judge(0, wrong_class, chars, guard_map)[1] == "class"
    assert guard.judge(0, no_port, chars, guard_map)[1] == "class"
    assert guard.judge(0, allowed, chars, guard_map)[1] == "pass"
    assert guard.judge(1, allowed, chars, guard_map)[1] == "token"


def test_verdict_without_slot_rules():
    guard = protocol_guard()
    guard_map = one_class_map()
    for scheduled, synced in ((False, True), (False, False)):
        snap = guard.snapshot(scheduled, synced, 0, 0)
        classification, verdict = guard.judge(0, snap, [40, 9, EOP], guard_map)
        assert verdict == "pass" and guard.select(classification) == WINDOW_NONE
    # unsynchronized on a fail-open port: no class check, even unclassified
    guard = protocol_guard(fail_open=True)
    snap = guard.snapshot(True, False, 0, 0)
    assert guard.judge(0, snap, [40, EOP], guard_map)[1] == "pass"
    classification, verdict = guard.judge(0, snap, [40, PID, EOP], guard_map)
    assert verdict == "pass" and guard.select(classification) == 2
    # guard off: slot rules never apply
    guard = Guard(1, GuardConfig(enabled=False, per_protocol=True))
    snap = guard.snapshot(True, True, 0, 0)
    assert guard.judge(0, snap, [40, EOP], guard_map)[1] == "pass"


def test_snapshot_decides():
    # the state at the lead is kept, whatever the row when the class is known
    guard = protocol_guard()
    guard_map = one_class_map(cls=1)
    lead = guard.snapshot(True, True, 1, 0b0010)
    assert guard.result(500, lead, classify([40, PID], False, guard_map)) == "pass"
    lead = guard.snapshot(True, True, 1, 0b0001)
    assert guard.result(500, lead, classify([40, PID], False, guard_map)) == "class"


# bucket

def test_bucket_charged_only_on_pass():
    """Depth 2: class and unclassified discards, and unsynchronized ones on
    a fail-closed port, take no token."""
    guard = protocol_guard(depth=2, interval=60000)
    guard.turn_on(0, guard.config)
    guard_map = one_class_map(cls=0)
    guard_map.set(0x33, 3)
    open_row = guard.snapshot(True, True, 1, 0b0001)
    unsynced = guard.snapshot(True, False, 1, 0b0001)
    sequence = [
        (open_row, [40, 0x33, EOP], "class"),
        (open_row, [40, EOP], "unclassified"),
        (unsynced, [40, PID, EOP], "unsync"),
        (open_row, [40, PID, EOP], "pass"),
        (open_row, [40, 0x33, EOP], "class"),
        (open_row, [40, PID, EOP], "pass"),
        (open_row, [40, PID, EOP], "token"),
        (open_row, [40, 0x33, EOP], "class"),
    ]
    for cycle, (snap, chars, want) in enumerate(sequence):
        assert guard.judge(cycle * 100, snap, chars, guard_map)[1] == want, (cycle, want)
    assert guard.tokens == 0
    guard._refill(60000)
    assert guard.judge(60000, open_row, [40, PID, EOP], guard_map)[1] == "pass"


def test_bucket_off_with_zero_interval():
    guard = protocol_guard(depth=1, interval=0)
    snap = guard.snapshot(True, True, 1, 0b0001)
    guard_map = one_class_map(cls=0)
    assert all(guard.judge(c, snap, [40, PID], guard_map)[1] == "pass" for c in range(5))


def test_released_mode_takes_token_at_lead():
    guard = Guard(1, GuardConfig(enabled=True, depth=1, interval=60000))
    assert guard.verdict(0, True, True, 0) == "slot"
    assert guard.verdict(1, True, True, 1) == "pass"
    assert guard.verdict(2, True, True, 1) == "token"


# windows

def test_window_per_class():
    guard = protocol_guard(fail_open=False)
    assert guard.window_open_for(1, True, True, 1, 0b0010)
    assert not guard.window_open_for(1, True, True, 1, 0b1101)
    assert not guard.window_open_for(1, True, True, 0, 0b1111)
    assert not guard.window_open_for(1, True, False, 1, 0b1111)
    assert guard.window_open_for(1, False, True, 0, 0)
    assert not guard.window_open_for(WINDOW_NONE, True, True, 1, 0b1111)
    assert not guard.window_open_for(WINDOW_NONE, True, False, 1, 0b1111)
    assert guard.window_open_for(WINDOW_NONE, False, True, 0, 0)
    assert guard.window_open_for(WINDOW_PORT, True, True, 1, 0)
    assert not guard.window_open_for(WINDOW_PORT, True, True, 0, 0xF)

    guard = protocol_guard(fail_open=True)
    assert guard.window_open_for(3, True, False, 0, 0)
    assert not guard.window_open_for(WINDOW_NONE, True, False, 0, 0)
    guard.config.enabled = False
    assert guard.window_open_for(WINDOW_NONE, True, True, 0, 0)


def test_window_select():
    guard = protocol_guard()
    snap = guard.snapshot(False, True, 0, 0)
    classification, _ = guard.judge(0, snap, [40, PID], one_class_map(cls=3))
    assert guard.select(classification) == 3
    classification, _ = guard.judge(0, snap, [40, EEP], one_class_map(cls=3))
    assert guard.select(classification) == WINDOW_NONE


# registers and counters

def test_class_words():
    assert class_words(24) == 4 and class_words(4) == 1 and class_words(7) == 2
    words = pack_class_words({1: 0x1, 6: 0x8, 7: 0xF, 24: 0x5, 25: 0xF}, 24)
    assert words == [0x800001, 0xF, 0, 0x500000]
    assert unpack_class_words(words, 24)[24] == 0x5
    assert pack_class_words({5: 3}, 4) == [0]
    assert class_word_address(63, 3) == 0x2400 + 0x3F0 + 12


def test_register_addresses():
    assert PORT_CTRL_PER_PROTOCOL == 0x10 and PORT_CTRL_LA_TWO == 0x20
    assert guard_map_address(255) == 0x37FC
    assert class_counter_address(1) == 0xC00 and unclassified_counter_address(24) == 0xCBC
    assert REGS.GCNT(GCNT_GUARD_CLASS) == 0xAC4 and REGS.GCNT(GCNT_GUARD_UNCLASSIFIED) == 0xAC8
    config = GuardConfig.from_registers(0x3F, 2 | 100 << 16, 0, 0)
    assert config.per_protocol and config.la_two and config.interval == 100
    # the register header, where it names the new fields, agrees
    names = REGS.names()
    for name, value in (("PORT_CTRL_PER_PROTOCOL", PORT_CTRL_PER_PROTOCOL),
                        ("PORT_CTRL_LA_TWO", PORT_CTRL_LA_TWO),
                        ("GCNT_GUARD_CLASS", GCNT_GUARD_CLASS),
                        ("GCNT_GUARD_UNCLASSIFIED", GCNT_GUARD_UNCLASSIFIED)):
        if name in names:
            assert getattr(REGS, name) == value, name
    for link in (1, 24):
        if "PCNT_CLASS" in names:
            assert REGS.PCNT_CLASS(link) == class_counter_address(link)
            assert REGS.PCNT_UNCLASSIFIED(link) == unclassified_counter_address(link)
    if "GMAP" in names:
        assert all(REGS.GMAP(i) == guard_map_address(i) for i in (0, 255))
    if "SCHED_CLASS" in names:
        assert REGS.SCHED_CLASS(63, 3) == class_word_address(63, 3)


def test_guard_counts():
    totals, ports = guard_counts([(1, "class"), (1, "unclassified"), (2, "slot"), (2, "pass"),
                                  (1, "window"), (3, "overrun")])
    assert totals == {"GUARD_CLASS": 1, "GUARD_UNCLASSIFIED": 1, "GUARD_SLOT": 1, "GUARD_OVERRUN": 1}
    assert ports[1] == {"GUARD": 2, "CLASS": 1, "UNCLASSIFIED": 1}
    assert ports[2] == {"GUARD": 1, "CLASS": 0, "UNCLASSIFIED": 0}
