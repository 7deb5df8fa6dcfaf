import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from sywmodel import (  # noqa: E402
    REGS,
    Mark,
    MarkRule,
    SyncConfig,
    SyncModel,
    TimeCodeUnit,
    backbone_ideal_epoch_start,
    build_sync_frame,
    due_offset,
    sync_verdict,
)
from sywmodel.backbone import run_marks, sync_fields  # noqa: E402
from sywmodel.regs import RESET  # noqa: E402
from sywmodel.slot import FRACTION, SLOT_LEAD, SlotConfig, SlotEngine  # noqa: E402

RATE = 0x6CCCCD
TEN_US = 10_000 << 16
NS = 1 << 16

# one cycle per nanosecond, so an offset of n cycles is a distance of n ns
UNIT_RATE = 1 << 24
BASE = 50_000


def ns(value):
    return value << 16


def unit_config(**values):
    return SyncConfig(clock_rate=UNIT_RATE, permanence=ns(BASE), **values)


def frame(number, offset, **values):
    """Sync frame whose due lies `offset` cycles after its first beat under
    unit_config()."""
    return build_sync_frame(number=number, correction=ns(BASE - offset), **values)


# register map

def test_backbone_registers():
    assert REGS.CTRL_BACKBONE == 0x40
    addresses = [REGS.SYNC_ETHERTYPE, REGS.SYNC_GROUP_LO, REGS.SYNC_GROUP_HI, REGS.SYNC_DOMAIN,
                 REGS.PERMANENCE, REGS.CLOCK_RATE, REGS.SYNC_LAST]
    assert addresses == [0x0C0, 0x0C4, 0x0C8, 0x0CC, 0x0D0, 0x0D4, 0x0D8]
    assert RESET["SYNC_ETHERTYPE"] == 0x88B6
    assert (RESET["SYNC_GROUP_HI"], RESET["SYNC_GROUP_LO"]) == (0x0300, 0)
    assert RESET["SYNC_DOMAIN"] == 0 and RESET["SYNC_LAST"] == 0
    assert RESET["PERMANENCE"] == 10_000 * 65536
    assert RESET["CLOCK_RATE"] == 0x6CCCCD
    counters = [REGS.GCNT_SYNC_VALID, REGS.GCNT_SYNC_REJECTED, REGS.GCNT_SYNC_LATE,
                REGS.GCNT_SYNC_DUPLICATE, REGS.GCNT_SYNC_OVERLAP, REGS.GCNT_SYNC_MODE_DROP,
                REGS.GCNT_MARK_DUPLICATE, REGS.GCNT_MARK_OUT_OF_SEQ]
    assert counters == list(range(51, 59))
    assert REGS.GCNT_COUNT == 59
    assert REGS.GCNT(58) == 0xAE8
    assert (REGS.IRQ_MARK_LATE, REGS.IRQ_SYNC_OVERLAP) == (1 << 18, 1 << 19)
    assert REGS.IRQ_TC_OUT_OF_SEQ == 1 << 5


def test_config_from_registers():
    assert SyncConfig.from_registers({}) == SyncConfig()
    cfg = SyncConfig.from_registers({
        "SYNC_GROUP_HI": 0x1_0311, "SYNC_GROUP_LO": 0x22334455, "VLAN": 0x1_A00B,
        "SYNC_DOMAIN": 0x1FE, "CLOCK_RATE": 0xFC00_0001,
    })
    assert cfg.sync_group == 0x031122334455
    assert cfg.vlan_en and cfg.vlan_tci == 0xA00B
    assert cfg.domain == 0xFE and cfg.clock_rate == 1


# frame layout

def test_sync_frame_bytes():
    data = build_sync_frame(number=0x01020304, correction=0xA0B0C0D0, flags=0xFE, domain=7)
    assert len(data) == 60
    assert data[:14].hex() == "030000000000" "020000000002" "88b6"
    assert data[14:26].hex() == "01" "07" "fe" "00" "01020304" "a0b0c0d0"
    assert data[26:] == bytes(34)

    tagged = build_sync_frame(number=1, correction=0, vid=0x2005, length=64, pad=0x5A)
    assert tagged[12:18].hex() == "8100" "2005" "88b6"
    assert tagged[18] == 1 and tagged[30:] == b"\x5a" * 34

    assert sync_fields(data, SyncConfig()) == (0x01020304, 0xA0B0C0D0, 2)


# due cycle

@pytest.mark.parametrize("correction, offset", [
    (0, 4250),                  # 10 us x 0.425000012 = 4250.0001
    (ns(5_000), 2125),          # 5 us
    (ns(9_900), 43),            # 100 ns = 42.5000012 cycles, rounds up
    (ns(9_933), 28),            # 67 ns = 28.475 cycles
    (ns(9_932), 29),            # 68 ns = 28.9 cycles
    (TEN_US - 1, 0),            # 2^-16 ns
    (TEN_US, None),
    (TEN_US + 1, None),
    (0xFFFFFFFF, None),
])
def test_due_offset_default_rate(correction, offset):
    assert due_offset(TEN_US, correction, RATE) == offset


def test_due_offset_half_cycle():
    # exact halves round up, anything below rounds down
    assert due_offset(NS // 2, 0, UNIT_RATE) == 1
    assert due_offset(NS // 2 - 1, 0, UNIT_RATE) == 0
    assert due_offset(3 * NS // 2, 0, UNIT_RATE) == 2
    assert due_offset(3 * NS // 2 - 1, 0, UNIT_RATE) == 1
    assert due_offset(NS, 0, 1 << 23) == 1
    assert due_offset(NS - 1, 0, 1 << 23) == 0


def test_due_offset_full_range():
    # 65536 ns less 2^-16 ns at 0.425000012 cycles per ns is 27852.80
    assert due_offset(0xFFFFFFFF, 0, RATE) == 27853
    assert due_offset(0xFFFFFFFF, 0xFFFFFFFE, RATE) == 0
    assert due_offset(0xFFFFFFFF, 0xFFFFFFFF, RATE) is None
    # 26-bit rate field, 4 cycles per ns less 2^-24
    assert due_offset(ns(1000), 0, 0x3FFFFFF) == 4000


# verdicts

def test_sync_verdict_valid_forms():
    cfg = SyncConfig()
    assert sync_verdict(build_sync_frame(number=1, correction=0), False, 19, cfg) == "valid"
    local = build_sync_frame(number=1, correction=0, dst=0x020000000001, length=64)
    assert sync_verdict(local, False, 4095, cfg) == "valid"
    tagged = SyncConfig(vlan_en=True, vlan_tci=0x0123)
    data = build_sync_frame(number=1, correction=0, vid=0xE123)
    assert sync_verdict(data, False, 0, tagged) == "valid"
    # bits 7:2 of the flags byte and byte H+3 are ignored
    data = bytearray(build_sync_frame(number=1, correction=0, flags=0xFF))
    data[17] = 0x99
    assert sync_verdict(bytes(data), False, 0, cfg) == "valid"


@pytest.mark.parametrize("case, data, bad, span, cfg", [
    ("address", build_sync_frame(number=1, correction=0, dst=0x020000000002), False, 0, SyncConfig()),
    ("group", build_sync_frame(number=1, correction=0, dst=0x030000000001), False, 0, SyncConfig()),
    ("tag present", build_sync_frame(number=1, correction=0, vid=0), False, 0, SyncConfig()),
    ("tag missing", build_sync_frame(number=1, correction=0), False, 0,
     SyncConfig(vlan_en=True, vlan_tci=5)),
    ("tag vid", build_sync_frame(number=1, correction=0, vid=6), False, 0,
     SyncConfig(vlan_en=True, vlan_tci=5)),
    ("bad fcs", build_sync_frame(number=1, correction=0), True, 0, SyncConfig()),
    ("short", build_sync_frame(number=1, correction=0, length=59), False, 0, SyncConfig()),
    ("long", build_sync_frame(number=1, correction=0, length=65), False, 0, SyncConfig()),
    ("span", build_sync_frame(number=1, correction=0), False, 4096, SyncConfig()),
    ("version", build_sync_frame(number=1, correction=0, version=2), False, 0, SyncConfig()),
    ("domain", build_sync_frame(number=1, correction=0, domain=1), False, 0, SyncConfig()),
])
def test_sync_verdict_rejects(case, data, bad, span, cfg):
    assert sync_verdict(data, bad, span, cfg) == "rejected", case


def test_sync_verdict_not_sync():
    cfg = SyncConfig()
    assert sync_verdict(build_sync_frame(number=1, correction=0, ethertype=0x88B5), False, 0, cfg) == "not_sync"
    assert sync_verdict(build_sync_frame(number=1, correction=0, length=13), False, 0, cfg) == "not_sync"
    assert sync_verdict(build_sync_frame(number=1, correction=0, length=14), False, 0, cfg) == "rejected"
    tagged = build_sync_frame(number=1, correction=0, vid=0)
    assert sync_verdict(tagged[:17], False, 0, cfg) == "not_sync"
    assert sync_verdict(tagged[:18], False, 0, cfg) == "rejected"
    inner = build_sync_frame(number=1, correction=0, ethertype=0x88B5, vid=0)
    assert sync_verdict(inner, False, 0, cfg) == "not_sync"
    # a tunnel EtherType set equal to the sync one leaves the frame a sync frame
    assert sync_verdict(build_sync_frame(number=1, correction=0, ethertype=0x88B5), False, 0,
                        SyncConfig(sync_ethertype=0x88B5)) == "valid"


# sync path

def test_counts_outside_backbone():
    model = SyncModel(unit_config())
    assert model.frame(100, 120, frame(1, 10)) == "valid"
    assert model.frame(200, 220, frame(2, 1000, domain=3)) == "rejected"
    assert model.frame(300, 320, frame(3, 1000, ethertype=0x0800)) == "not_sync"
    assert model.marks() == []
    assert model.counters == {"valid": 1, "rejected": 1, "late": 0, "duplicate": 0,
                              "overlap": 0, "mode_drop": 0}
    assert model.interrupts == set()


def test_late_at_known_cycle():
    # last beat 1020, due known in 1028
    model = SyncModel(unit_config(), backbone=True)
    assert model.frame(1000, 1020, frame(1, 28)) == "late"
    assert model.frame(2000, 2020, frame(2, 29)) == "waiting"
    assert model.marks() == [Mark(2029, 2, 0)]
    assert model.counters["late"] == 1 and model.counters["valid"] == 2
    assert model.interrupts == {18}


def test_late_correction():
    model = SyncModel(unit_config(), backbone=True)
    data = build_sync_frame(number=1, correction=ns(BASE))
    assert model.frame(1000, 1020, data) == "late"
    data = build_sync_frame(number=1, correction=0xFFFFFFFF)
    assert model.frame(2000, 2020, data) == "late"
    assert model.counters["late"] == 2 and model.marks() == []


def test_default_rate_minimum_frame():
    # a 60-byte frame over 20 cycles needs 68 ns of the 10 us
    model = SyncModel(SyncConfig(), backbone=True)
    late = build_sync_frame(number=1, correction=ns(9_933))
    in_time = build_sync_frame(number=2, correction=ns(9_932))
    assert model.frame(1000, 1020, late) == "late"
    assert model.frame(5000, 5020, in_time) == "waiting"
    assert model.marks() == [Mark(5029, 2, 0)]


def test_duplicate_and_overlap():
    model = SyncModel(unit_config(), backbone=True)
    assert model.frame(1000, 1020, frame(7, 1000, flags=0xFE)) == "waiting"
    assert model.frame(1100, 1120, frame(7, 990)) == "duplicate"
    assert model.frame(1200, 1220, frame(8, 1000)) == "overlap"
    assert model.frame(1300, 1320, frame(9, 10)) == "late"
    assert model.marks() == [Mark(2000, 7, 2)]
    assert model.counters == {"valid": 4, "rejected": 0, "late": 1, "duplicate": 1,
                              "overlap": 1, "mode_drop": 0}
    assert model.interrupts == {18, 19}


def test_due_known_in_due_cycle():
    # the mark waits up to and including its due cycle
    model = SyncModel(unit_config(), backbone=True)
    model.frame(1000, 1020, frame(1, 1000))
    assert model.frame(1980, 1992, frame(1, 500)) == "duplicate"
    assert model.frame(1981, 1993, frame(2, 500)) == "waiting"
    assert model.marks() == [Mark(2000, 1, 0), Mark(2481, 2, 0)]


def test_back_to_back_copies():
    model = SyncModel(unit_config(), backbone=True)
    assert model.frame(1000, 1019, frame(4, 500)) == "waiting"
    assert model.frame(1020, 1039, frame(4, 480)) == "duplicate"
    assert [m.known for m in model.marks()] == [1027]


@pytest.mark.parametrize("change, dropped", [(1029, True), (1500, True), (1600, True), (1601, False)])
def test_mode_drop(change, dropped):
    # mark due 1600, waiting from 1029
    model = SyncModel(unit_config(), backbone=True)
    model.frame(1000, 1020, frame(1, 600))
    model.set_mode(change, False)
    assert model.counters["mode_drop"] == int(dropped)
    assert model.marks() == ([] if dropped else [Mark(1600, 1, 0)])


def test_mode_change_judges_due():
    # a due known in the cycle of the change takes the new mode
    model = SyncModel(unit_config())
    model.set_mode(1028, True)
    assert model.frame(1000, 1019, frame(1, 600)) == "valid"
    assert model.frame(1001, 1020, frame(2, 600)) == "waiting"
    assert model.marks() == [Mark(1601, 2, 0)]
    model = SyncModel(unit_config(), backbone=True)
    model.set_mode(1028, False)
    assert model.frame(1000, 1020, frame(1, 600)) == "valid"
    assert model.counters["mode_drop"] == 0 and model.marks() == []


def test_calls_out_of_order():
    model = SyncModel(unit_config(), backbone=True)
    assert model.frame(1000, 1020, frame(1, 600)) == "waiting"
    assert model.frame(3000, 3020, frame(2, 600)) == "waiting"
    model.set_mode(1200, False)
    model.set_mode(2000, True)
    assert [f.outcome for f in model.frames] == ["waiting", "waiting"]
    assert model.counters["mode_drop"] == 1
    assert model.marks() == [Mark(3600, 2, 0)]
    model.set_mode(1100, False)
    assert model.counters["mode_drop"] == 1


def test_config_at_last_beat():
    model = SyncModel(unit_config(), backbone=True)
    model.set_config(1020, domain=5)
    assert model.frame(900, 1019, frame(1, 600)) == "waiting"
    assert model.frame(2000, 2020, frame(2, 600)) == "rejected"
    model.set_config(1019, permanence=ns(BASE - 500))
    assert model.frames[0].outcome == "late"


def test_marks_until():
    model = SyncModel(unit_config(), backbone=True)
    model.frame(1000, 1020, frame(1, 600))
    assert model.marks(until=1599) == []
    assert model.marks(until=1600) == [Mark(1600, 1, 0)]


# forwarding rule for marks

def test_mark_rule_first_mark():
    for number, kind in ((1, "epoch"), (0, "duplicate"), (2, "out_of_sequence"),
                         (0xFFFFFFFF, "out_of_sequence")):
        rule = MarkRule()
        rule.last = 77
        rule.enter_backbone()
        assert rule.handle(number, 1) == kind
        assert rule.interrupts == ({5} if kind == "out_of_sequence" else set())


def test_mark_rule_sequence():
    rule = MarkRule()
    assert rule.handle(1, 2) == "epoch"
    assert (rule.last, rule.counter, rule.flags) == (1, 1, 2)
    assert rule.handle(1, 3) == "duplicate"
    assert rule.flags == 2
    assert rule.handle(0x12345678, 3) == "out_of_sequence"
    assert (rule.last, rule.counter, rule.flags) == (0x12345678, 0x38, 3)
    assert rule.handle(0x12345679, 0) == "epoch"
    assert rule.counts == {"duplicate": 1, "out_of_sequence": 1}
    assert rule.interrupts == {5}


def test_mark_rule_wrap():
    rule = MarkRule()
    rule.handle(0xFFFFFFFE, 0)
    assert rule.handle(0xFFFFFFFF, 0) == "epoch" and rule.counter == 63
    assert rule.handle(0, 1) == "epoch" and (rule.last, rule.counter) == (0, 0)
    assert rule.handle(1, 1) == "epoch"


def test_time_code_unit_marks():
    unit = TimeCodeUnit(4, tunnel_on=True)
    unit.receive(1, 5, 0)
    unit.set_backbone(True)
    assert unit.last == 0 and unit.counter == 5
    action = unit.mark(0x41, 1)
    assert (action.kind, action.value) == ("jump", 1)
    action = unit.mark(0x42, 3)
    assert (action.kind, action.ports, action.value, action.flags) == ("send", (1, 2, 3, 4, 6), 2, 3)
    assert unit.mark(0x42, 0).kind == "duplicate_mark"
    assert unit.receive(2, 3, 0).kind == "master_ignored"
    unit.set_backbone(True)
    assert unit.last == 0x42
    unit.set_backbone(False)
    assert unit.receive(2, 3, 0).kind == "forward"


# slot engine

def test_engine_backbone_entry():
    config = SlotConfig(dts=1024 * FRACTION, cts=4, k=2, tol=16)
    engine = SlotEngine(config, master=True)
    engine.set_mode(1000, "backbone")
    assert not engine.synced and not engine.master
    assert engine.counts() == {"sync_gained": 1, "sync_lost": 1}
    assert engine.code(5000) == "first"
    assert engine.synced

    # from a synchronized slave
    engine = SlotEngine(config)
    engine.code(100)
    engine.set_mode(2000, "backbone")
    assert not engine.synced and engine.code(3000) == "first"

    # back to slave goes on, to master restarts
    engine.set_mode(3500, "slave")
    assert engine.synced and engine.epochs[-1].start == 3000
    engine.set_mode(3600, "master")
    assert engine.master and engine.epochs[-1].start == 3600


def test_marks_drive_engine():
    # one mark per 4,096-cycle epoch, due 4,250 cycles after each dispatch
    config = SlotConfig(dts=1024 * FRACTION, cts=4, k=2, tol=16)
    permanence = 4250
    dispatches = [10_000 + 4096 * n for n in range(4)]
    marks = [Mark(d + permanence, n + 1, 0) for n, d in enumerate(dispatches)]
    engine, rule, log = run_marks(marks, 40_000, config, mode="backbone")
    assert [kind for *_, kind in log] == ["epoch"] * 4
    assert engine.epochs[0].cause == "first"
    starts = engine.epoch_starts(until=30_000)
    assert starts[:4] == [backbone_ideal_epoch_start(d, permanence) for d in dispatches]
    assert starts[0] == 10_000 + 4250 + 1 + SLOT_LEAD


def test_marks_after_mode_entry():
    config = SlotConfig(dts=1024 * FRACTION, cts=4, k=2, tol=16)
    marks = [Mark(2000, 9, 0), Mark(6096, 10, 0), Mark(12000, 3, 0), Mark(16096, 1, 0)]
    modes = [(8000, "master"), (10000, "backbone")]
    engine, rule, log = run_marks(marks, 20_000, config, modes=modes)
    assert [kind for *_, kind in log] == ["out_of_sequence", "epoch", "out_of_sequence",
                                          "out_of_sequence"]
    assert engine.epochs[0].start == 6097 and engine.epochs[0].cause == "first"
    assert not engine.synced
    assert rule.counts == {"duplicate": 0, "out_of_sequence": 3}


def test_time_counter_across_modes():
    # marks 1 and 2, three master epochs from 7,000, then slave codes
    config = SlotConfig(dts=1024 * FRACTION, cts=4, k=2, tol=16)
    marks = [Mark(2000, 1, 2), Mark(6096, 2, 2)]
    modes = [(7000, "master"), (16000, "slave")]
    codes = [(9000, 1, 40, 0), (18000, 3, 6, 1), (22000, 3, 9, 0)]
    engine, rule, log = run_marks(marks, 30_000, config, modes=modes, codes=codes,
                                  tc_flags=[(0, 1)])
    assert [kind for *_, kind in log] == ["epoch", "epoch"]
    assert rule.sent == [(2001, 1, 2, None), (6097, 2, 2, None), (7003, 3, 1, None),
                         (11099, 4, 1, None), (15195, 5, 1, None), (18002, 6, 1, 3)]
    assert rule.code_counts == {"out_of_sequence": 1, "ignored": 1}
    assert rule.interrupts == {5}
    assert (rule.last, rule.counter, rule.flags) == (2, 9, 0)
    assert [(e.start, e.cause) for e in engine.epochs[:6]] == [
        (2001, "first"), (6097, "timer"), (7000, "master"), (11096, "timer"),
        (15192, "timer"), (18002, "first")]


def test_slave_code_after_backbone():
    # the engine goes on in slave mode and judges the next code by its window
    config = SlotConfig(dts=1024 * FRACTION, cts=4, k=2, tol=16)
    marks = [Mark(2000, 1, 0), Mark(6096, 2, 0)]
    modes = [(7000, "slave")]
    codes = [(10_190, 2, 3, 0)]
    engine, rule, log = run_marks(marks, 20_000, config, modes=modes, codes=codes)
    # one cycle early against the timer's end in 10,193
    assert engine.synced
    assert [(e.start, e.cause) for e in engine.epochs[:4]] == [
        (2001, "first"), (6097, "timer"), (10_192, "early"), (14_287, "timer")]
    assert engine.dts == 1024 * FRACTION - FRACTION // 4
    assert rule.sent[-1] == (10_192, 3, 0, 2)


def test_master_entry_at_timer_end():
    # the slave's timer ends in 6,097, the cycle master mode is entered
    config = SlotConfig(dts=1024 * FRACTION, cts=4, k=2, tol=16)
    engine, rule, log = run_marks([], 8000, config, modes=[(6097, "master")],
                                  codes=[(1999, 1, 1, 0)], mode="slave")
    assert [e.start for e in engine.epochs] == [2001, 6097, 6097]
    assert rule.sent == [(2001, 1, 0, 1), (6100, 2, 0, None)]
