import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from sywmodel import (  # noqa: E402
    REGS,
    DataRecord,
    LinkInput,
    ProtocolMap,
    Router,
    SlotConfig,
    TimeCodeRecord,
    TimeCodeUnit,
    TunnelConfig,
    TunnelReceiver,
    TunnelTxChecker,
    build_frame,
    parse_frame,
)
from sywmodel.routing import EEP, EOP  # noqa: E402
from sywmodel.slot import FRACTION, SlotEngine, run  # noqa: E402
from sywmodel.tunnel import FrameError, turn_off_fates  # noqa: E402


def test_register_header():
    assert REGS.ID_VALUE == 0x53595710
    assert (REGS.ID_CODE(REGS.ID_VALUE), REGS.ID_MAJOR(REGS.ID_VALUE), REGS.ID_MINOR(REGS.ID_VALUE)) == (0x535957, 1, 0)
    assert REGS.PORT_CTRL(26) == 0x720
    assert REGS.PCNT_DRAIN(26) == 0x800 + 0x10 * 25 + 0xC
    assert REGS.GCNT(REGS.GCNT_RX_TIMEOUT) == 0xA88
    assert REGS.ROUTE(32) == 0x1080
    assert REGS.SCHED_PROTO(63) == 0x2000 + 8 * 63 + 4


def test_route_order():
    router = Router(24)
    router.set_entry(40, 1 << 2)
    router.set_entry(41, 0b11 << 3)
    router.set_entry(42, 0b11 << 3, distribution=True, delete=True)
    router.set_entry(43, 0, valid=True)
    router.allowed[1] = router.all_mask & ~(1 << 3)
    assert router.route(2, 0).reason == "address"
    assert router.route(2, 27).reason == "address"
    assert router.route(2, 31).reason == "address"
    assert router.route(2, 26).kind == "unicast"
    assert router.route(2, 50).reason == "unmapped"
    assert router.route(2, 43).reason == "unmapped"
    assert router.route(1, 41).reason == "denied"
    assert router.route(1, 4).reason == "denied"
    assert router.route(2, 40).ports == (3,)
    assert router.route(2, 41, running={25}).reason == "no_member"
    assert router.route(2, 41, running={5}).kind == "group"
    assert router.route(2, 42, running=set()).kind == "distribution"
    assert router.output_chars([42, 1, 2], router.route(2, 42)) == [1, 2]
    assert router.output_chars([40, 1, 2], router.route(2, 40)) == [40, 1, 2]


def test_small_router_addresses():
    router = Router(4)
    assert router.route(1, 6).ports == (6,)
    assert router.route(1, 7).reason == "address"


def test_time_code_rule():
    unit = TimeCodeUnit(4)
    assert unit.receive(1, 1, 2).ports == (2, 3, 4)
    assert unit.receive(2, 1, 0).kind == "ignore"
    assert unit.receive(3, 10, 0).kind == "jump"
    unit.tunnel_on = True
    assert unit.receive(4, 11, 0).ports == (1, 2, 3, 6)
    unit.master = True
    assert unit.receive(1, 12, 0).kind == "master_ignored"
    assert unit.master_epoch(3).value == 12


def test_slot_master_timeline():
    engine = SlotEngine(SlotConfig(dts=1024 * FRACTION + 128, cts=3), master=True)
    engine.advance(20000)
    starts = engine.epoch_starts(published=False)
    assert starts[:3] == [0, 3073, 6146]
    assert [b for b, _ in engine.boundaries(published=False)][:4] == [0, 1024, 2049, 3073]
    assert engine.epoch_starts()[1] == 3076


def test_slot_corrections():
    config = SlotConfig(dts=2000 * FRACTION, cts=4, k=2, tol=16)
    period = 8000
    # first code synchronizes, the next arrives 40 cycles late, then early
    engine = run([(100, "seq"), (100 + period + 40, "seq")], 30000, config)
    assert engine.epochs[0].cause == "first"
    late = [e for e in engine.epochs if e.cause == "late"]
    assert late and late[0].dts == 2000 * FRACTION + 40 * FRACTION // 4
    assert [c for c, n in engine.events if n == "late"][0] == 100 + period + 40
    engine = run([(100, "seq"), (100 + period - 30, "seq")], 30000, config)
    early = [e for e in engine.epochs if e.cause == "early"]
    assert early and early[0].dts == 2000 * FRACTION - 30 * FRACTION // 4
    on_time = run([(100, "seq"), (100 + period, "seq")], 17000, config)
    assert on_time.epochs[1].cause == "timer" and len(on_time.epochs) >= 2
    assert not on_time.counts().get("late") and not on_time.counts().get("early")


def test_slot_resync_and_range():
    config = SlotConfig(dts=2000 * FRACTION, cts=4, k=2, tol=16)
    codes = [(100, "seq"), (3100, "seq"), (4100, "seq"), (5100, "seq"), (5100 + 12000, "seq")]
    engine = run(codes, 40000, config)
    assert engine.counts()["sync_lost"] == 1
    resync = [e for e in engine.epochs if e.cause == "resync"]
    assert resync and resync[0].dts == 12000 * FRACTION // 4
    # two codes a few cycles apart after the loss are out of range
    codes = codes[:4] + [(5110, "seq")]
    engine = run(codes, 20000, config)
    assert engine.counts()["range"] == 1 and not engine.synced


def test_slot_missed_window():
    config = SlotConfig(dts=2000 * FRACTION, cts=4, k=2, tol=16)
    engine = run([(0, "seq")], 8000 + 2000 + 5, config)
    assert ("late" in dict((n, c) for c, n in engine.events)) and engine.late


def test_frame_round_trip():
    config = TunnelConfig(vlan_en=True, tci=0x6123)
    records = [DataRecord(3, bytes(range(13)), first=True, last=False), TimeCodeRecord(9, 1),
               DataRecord(3, b"", first=False, last=True, eep=True)]
    data = build_frame(config, 7, records, session=0x1235)
    assert data[18:20] == bytes([0x02, 0x00]) and data[24:26] == bytes([0x12, 0x35])
    frame = parse_frame(data, strict=True)
    assert frame.vlan == 0x6123 and frame.sequence == 7 and frame.count == 3
    assert frame.session == 0x1235
    checker = TunnelTxChecker(TunnelConfig(vlan_en=True, tci=0x6123), 4)
    checker.sequence = 7
    checker.first = False
    checker.session = 0x1235
    checker.frame(data)
    assert not checker.errors
    assert checker.packets[0][:3] == (3, list(range(13)), EEP)



def test_transmit_settings_taken_whole():
    start = TunnelConfig(vlan_en=True, tci=0x0CA1)
    later = TunnelConfig(vlan_en=False, tci=0x035E, ethertype=0x88B7, max_frame=128)
    records = [DataRecord(2, bytes([3, 1]))]

    def frames(*configs):
        return [build_frame(config, n, records, restart=n == 0, session=1)
                for n, config in enumerate(configs)]

    # each frame from one setting, in the order written
    checker = TunnelTxChecker(start, 4)
    checker.written(later, cycle=100)
    for data, cycle in zip(frames(start, start, later, later), (50, 120, 130, 140)):
        checker.frame(data, cycle)
    assert not checker.errors

    # the old EN with the new TCI matches neither
    mixed = TunnelConfig(vlan_en=True, tci=0x035E)
    checker = TunnelTxChecker(start, 4)
    checker.written(later)
    for data in frames(start, mixed):
        checker.frame(data)
    assert len(checker.errors) == 1 and "tag 0x035e" in checker.errors[0]

    # no going back to an earlier setting, and none written after the first beat
    checker = TunnelTxChecker(start, 4)
    checker.written(later, cycle=100)
    for data, cycle in zip(frames(later, start), (150, 160)):
        checker.frame(data, cycle)
    assert len(checker.errors) == 1
    checker = TunnelTxChecker(start, 4)
    checker.written(later, cycle=100)
    checker.frame(frames(later)[0], 90)
    assert len(checker.errors) == 1

    # the size limit is the matched setting's
    checker = TunnelTxChecker(start, 4)
    checker.written(later)
    checker.frame(build_frame(later, 0, [DataRecord(2, bytes(120))], restart=True, session=1))
    assert len(checker.errors) == 1 and "146 bytes" in checker.errors[0]

def test_two_time_code_records():
    config = TunnelConfig()
    records = [TimeCodeRecord(1), DataRecord(2, bytes([3, 1])), TimeCodeRecord(2)]
    data = build_frame(config, 0, records, dst=config.local)
    with pytest.raises(FrameError):
        parse_frame(data)
    receiver = TunnelReceiver(config, Router(4))
    receiver.set_on(True)
    assert receiver.frame(data) == "bad"
    assert receiver.time_codes == [] and receiver.queues[3] == []
    assert receiver.expected is None
    one = build_frame(config, 0, records[:2], dst=config.local)
    assert receiver.frame(one) == "good" and receiver.time_codes == [(1, 0)]


def test_restart_flag_and_session():
    config = TunnelConfig()
    records = [DataRecord(2, bytes([3, 1]))]
    data = build_frame(config, 0, records, restart=True, session=1)
    assert data[15] == 0x01
    assert parse_frame(data, strict=True).restart
    assert not parse_frame(build_frame(config, 0, records), strict=True).restart
    checker = TunnelTxChecker(config, 4)
    checker.frame(data)
    checker.frame(build_frame(config, 1, records, session=1))
    assert not checker.errors
    checker.frame(build_frame(config, 2, records, restart=True, session=1))
    checker.restart()
    checker.frame(build_frame(config, 0, records, session=2))
    assert len(checker.errors) == 2
    checker.frame(build_frame(config, 1, records, session=3))
    assert len(checker.errors) == 3

    # a written SESSION is the base of the next session, a reset clears it
    checker = TunnelTxChecker(config, 4)
    checker.write_session(0x1234)
    checker.frame(build_frame(config, 0, records, restart=True, session=0x1235))
    checker.reset()
    checker.frame(build_frame(config, 0, records, restart=True, session=1))
    checker.restart()
    checker.write_session(0xFFFF)
    checker.frame(build_frame(config, 0, records, restart=True, session=0))
    assert not checker.errors


def test_receive_session():
    router = Router(4)
    config = TunnelConfig()
    receiver = TunnelReceiver(config, router)
    receiver.set_on(True)
    opening = DataRecord(2, bytes([3, 1, 2]), first=True, last=False)
    tail = DataRecord(2, bytes([7]), first=False, last=True)

    def send(sequence, session, records, restart=False, bad=False):
        data = build_frame(config, sequence, records, dst=config.local, restart=restart,
                           session=session)
        return receiver.frame(data, bad=bad)

    # the first frame takes any session and number
    assert send(65535, 1, [opening]) == "good"
    assert receiver.session == 1 and receiver.expected == 0

    # a new session with RESTART and number 0: the open packet ends, no gap
    assert send(0, 2, [tail], restart=True) == "good"
    assert receiver.counts.get("gap", 0) == 0
    assert receiver.counts["eep_end"] == 1 and receiver.counts["orphan"] == 1
    assert receiver.queues[3] == [([1, 2], EEP, receiver.queues[3][0][2])]

    # a new session without RESTART, number 0: the same
    assert send(1, 2, [opening]) == "good"
    assert send(0, 3, [tail]) == "good"
    assert receiver.counts.get("gap", 0) == 0 and receiver.counts["eep_end"] == 2
    assert receiver.counts["orphan"] == 2

    # first frame of the new session lost, and the losses end exactly at the
    # number the receiver expects: the session tells, and the gap is counted
    assert send(1, 3, [opening]) == "good"
    assert receiver.expected == 2
    assert send(2, 4, [tail]) == "good"
    assert receiver.counts["gap"] == 1 and receiver.counts["eep_end"] == 3
    assert receiver.counts["orphan"] == 3
    assert all(len(chars) == 2 for chars, _, _ in receiver.queues[3])

    # RESTART in the same session starts a new one too
    assert send(3, 4, [opening]) == "good"
    assert send(0, 4, [tail], restart=True) == "good"
    assert receiver.counts["eep_end"] == 4 and receiver.counts["gap"] == 1

    # a bad frame of a new session changes nothing
    assert send(1, 4, [opening]) == "good"
    assert send(0, 9, [tail], bad=True) == "bad"
    assert receiver.session == 4 and receiver.expected == 2
    assert send(2, 4, [tail]) == "good"
    assert receiver.queues[3][-1][:2] == ([1, 2, 7], EOP)

    # turning the tunnel off keeps the session, the next frame is taken as it is
    receiver.set_on(False)
    assert receiver.session == 4
    receiver.set_on(True)
    assert send(7, 5, [opening]) == "good"
    assert receiver.counts["eep_end"] == 4 and receiver.counts["gap"] == 1


def test_receive_gap_and_orphan():
    router = Router(4)
    config = TunnelConfig()
    receiver = TunnelReceiver(config, router)
    receiver.set_on(True)
    first = build_frame(config, 0, [DataRecord(2, bytes([3, 1, 2, 3]), first=True, last=False)],
                        dst=config.local)
    gap = build_frame(config, 2, [DataRecord(2, bytes([9]), first=False, last=True)],
                      dst=config.local)
    assert receiver.frame(first) == "good"
    assert receiver.frame(gap) == "good"
    assert receiver.counts["gap"] == 1 and receiver.counts["eep_end"] == 1
    assert receiver.counts["orphan"] == 1
    assert receiver.queues[3] == [([1, 2, 3], EEP, receiver.queues[3][0][2])]
    wrong = build_frame(config, 3, [], dst=0x1234)
    assert receiver.frame(wrong) == "ignored"
    assert receiver.frame(build_frame(config, 3, [], dst=config.local), bad=True) == "bad"
    loop = build_frame(config, 3, [DataRecord(1, bytes([6, 0]))], dst=config.local)
    receiver.frame(loop)
    assert receiver.counts["spill"] == 1


def receiver_with_open_packet(config):
    receiver = TunnelReceiver(config, Router(4))
    receiver.set_on(True)
    head = DataRecord(2, bytes([3, 1, 2]), first=True, last=False)
    assert receiver.frame(build_frame(config, 0, [head], dst=config.local, session=1)) == "good"
    return receiver


def state(receiver):
    return (dict(receiver.counts), receiver.session, receiver.expected, list(receiver.contexts),
            {port: list(queue) for port, queue in receiver.queues.items()})


def test_receive_short_frames():
    config = TunnelConfig()
    receiver = receiver_with_open_packet(config)
    tail = DataRecord(2, bytes([7]), first=False, last=True)
    whole = build_frame(config, 1, [tail], dst=config.local, session=1)
    before = state(receiver)

    # frames that end in the Ethernet header are ignored, marked bad or not
    for length in (1, 6, 12, 13):
        assert receiver.frame(whole[:length]) == "ignored"
        assert receiver.frame(whole[:length], bad=True) == "ignored"
    assert receiver.counts == dict(before[0], ignored=8)
    assert state(receiver)[1:] == before[1:]

    # the open packet and the sequence carry on as if nothing came
    assert receiver.frame(whole) == "good"
    assert receiver.queues[3] == [([1, 2, 7], EOP, receiver.queues[3][0][2])]
    assert "gap" not in receiver.counts and "eep_end" not in receiver.counts

    # with a tag the Ethernet header ends after the tag
    tagged = TunnelConfig(vlan_en=True, tci=0x0123)
    receiver = receiver_with_open_packet(tagged)
    frame = build_frame(tagged, 1, [tail], dst=tagged.local, session=1)
    for length in (13, 14, 16, 17):
        assert receiver.frame(frame[:length], bad=True) == "ignored"
    assert receiver.counts == {"good": 1, "ignored": 4} and receiver.expected == 1

    # a whole Ethernet header that passes the filter but ends before the
    # tunnel header is malformed
    receiver = receiver_with_open_packet(config)
    before = state(receiver)
    for length in (14, 21):
        assert receiver.frame(whole[:length]) == "bad"
    assert receiver.counts == dict(before[0], bad=2)
    assert state(receiver)[1:] == before[1:]


def test_receive_filter_before_bad_mark():
    config = TunnelConfig()
    receiver = receiver_with_open_packet(config)
    records = [DataRecord(2, bytes([9]), first=False, last=True)]
    before = state(receiver)
    foreign = build_frame(config, 1, records, dst=config.local, ethertype=0x0800, session=1)
    assert receiver.frame(foreign) == "ignored"
    assert receiver.frame(foreign, bad=True) == "ignored"
    assert receiver.frame(foreign[:14]) == "ignored"
    assert receiver.frame(foreign[:14], bad=True) == "ignored"
    assert receiver.frame(build_frame(config, 1, records, dst=0x1234, session=1), bad=True) == "ignored"
    assert receiver.frame(build_frame(config, 1, records, dst=config.local, vlan=0, session=1)) == "ignored"
    assert receiver.counts == dict(before[0], ignored=6)
    assert state(receiver)[1:] == before[1:]

    # a frame that passes the filter and is marked bad is rolled back whole
    good = build_frame(config, 1, records, dst=config.local, session=1)
    assert receiver.frame(good, bad=True) == "bad"
    assert receiver.counts["bad"] == 1 and state(receiver)[1:] == before[1:]

    # the tunnel state comes first
    receiver.set_on(False)
    assert receiver.frame(good, bad=True) == "ignored" and receiver.frame(b"\x02") == "ignored"
    assert receiver.counts["ignored"] == 8 and receiver.counts["bad"] == 1


def test_receive_malformed_frames():
    config = TunnelConfig()
    tail = DataRecord(2, bytes([7]), first=False, last=True)

    def frame(records, **options):
        return build_frame(config, 1, records, dst=config.local, session=1, **options)

    malformed = {
        "version": frame([tail], version=0x01),
        "count above the records": frame([tail], count=2),
        "record past the frame": frame([DataRecord(4, bytes(60))], pad=False)[:-4],
        "record padding past the frame": frame([DataRecord(4, bytes(61))], pad=False)[:-3],
        "record padding cut short": frame([DataRecord(4, bytes(61))], pad=False)[:-1],
        "source port 0": frame([tail, DataRecord(0, bytes([40]))]),
        "source port above N_LINKS + 1": frame([tail, DataRecord(6, bytes([40]))]),
        "record of 257 bytes": frame([tail, DataRecord(4, bytes([40]) + bytes(256))]),
        "two time-code records": frame([TimeCodeRecord(1), tail, TimeCodeRecord(2)]),
    }
    unknown = bytearray(frame([tail]))
    unknown[22] = unknown[22] & 0x3F | 0xC0
    malformed["record type 3"] = bytes(unknown)
    for name, data in malformed.items():
        receiver = receiver_with_open_packet(config)
        before = state(receiver)
        assert receiver.frame(data) == "bad", name
        assert receiver.counts == dict(before[0], bad=1), name
        assert state(receiver)[1:] == before[1:], name

    # the limits themselves are good: source N_LINKS + 1, 256 bytes, and a
    # frame that ends with the last record's padding
    receiver = receiver_with_open_packet(config)
    edge = frame([tail, DataRecord(5, bytes([1]) + bytes(255)), DataRecord(1, bytes([1]))])
    assert receiver.frame(edge) == "good"
    assert receiver.counts == {"good": 2}
    assert [len(chars) for chars, _, _ in receiver.queues[1]] == [255, 0]
    ending = build_frame(config, 2, [DataRecord(1, bytes([1]) + bytes(60))], dst=config.local,
                         session=1, pad=False)
    assert len(ending) == 14 + 8 + 4 + 64
    assert receiver.frame(ending) == "good" and receiver.counts == {"good": 3}


def test_slot_loss_starts_epoch():
    config = SlotConfig(dts=2000 * FRACTION, cts=4, k=2, tol=16)
    engine = run([(100, "seq"), (3100, "seq"), (4100, "seq"), (5100, "seq")], 40000, config)
    assert [e.cause for e in engine.epochs] == ["first", "lost"]
    lost = engine.epochs[1]
    assert lost.start == 5100 and lost.stop == 5100 and not lost.synced
    assert engine.counts() == {"sync_gained": 1, "irrelevant": 3, "sync_lost": 1}

    # the engine stays in slot 0 of that epoch with its timer stopped
    assert engine.boundaries(published=False)[-3:] == [(2100, 1), (4100, 2), (5100, 0)]
    assert engine.slot_at(39000, published=False) == 0
    assert engine.epoch_starts() == [103, 5103]


def test_slot_rejected_resync():
    config = SlotConfig(dts=2000 * FRACTION, cts=4, k=2, tol=16)
    lost = [(100, "seq"), (3100, "seq"), (4100, "seq"), (5100, "seq")]
    engine = run(lost + [(5110, "seq"), (5110 + 12000, "seq")], 40000, config)
    causes = [(e.start, e.cause, e.stop) for e in engine.epochs]
    assert causes == [(100, "first", None), (5100, "lost", 5100), (5110, "resync", 5110),
                      (17110, "resync", None), (29110, "timer", None)]
    assert engine.epochs[3].dts == 12000 * FRACTION // 4
    assert engine.counts()["range"] == 1 and engine.counts()["irrelevant"] == 4
    assert [v for _, v in engine.sync_changes] == [True, False, True]

    # no slot starts while stopped
    assert [c for c, _ in engine.boundaries(published=False) if 5100 < c < 17110] == [5110]


def test_slot_out_of_sequence_restarts_measure():
    config = SlotConfig(dts=2000 * FRACTION, cts=4, k=2, tol=16)
    codes = [(100, "seq"), (3100, "seq"), (4100, "seq"), (5100, "seq"), (6000, "jump"),
             (6000 + 10000, "seq")]
    engine = run(codes, 16100, config)
    assert engine.epochs[-1].cause == "resync" and engine.epochs[-1].start == 16000
    assert engine.epochs[-1].dts == 10000 * FRACTION // 4


@pytest.mark.parametrize("jump", [False, True])
def test_slot_code_after_rejected_resync(jump):
    # A's D_TS of 20 cycles is rejected, and B comes 1 to 80 cycles later
    config = SlotConfig(dts=1024 * FRACTION, cts=2, k=2, tol=16)
    for gap in range(1, 81):
        engine = SlotEngine(config)
        for cycle in (100, 110, 612, 1114):
            engine.code(cycle)
        a = 1154
        assert engine.code(a) == "range"
        if jump:
            engine.jump(a + gap)
        else:
            assert engine.code(a + gap) == "range"
        assert not engine.synced and engine.measure_from == a + gap
        assert engine.code(a + gap + 3000) == "resync"
        assert engine.dts == 1500 * FRACTION
        starts = [e.start for e in engine.epochs if e.start >= a]
        assert starts == ([a] if jump else [a, a + gap]) + [a + gap + 3000]
        counts = engine.counts()
        assert counts["range"] == (1 if jump else 2)
        assert counts["irrelevant"] == 3 + counts["range"]


@pytest.mark.parametrize("jump", [False, True])
def test_slot_code_after_rejected_third_correction(jump):
    # early by 48 cycles: 1024 - 48 / 2 = 1000 cycles is rejected, third of the run
    config = SlotConfig(dts=1024 * FRACTION, cts=2, k=2, tol=16)
    for gap in range(1, 81):
        engine = SlotEngine(config)
        for cycle in (100, 110, 612):
            engine.code(cycle)
        early = 100 + 2048 - 48
        assert engine.code(early) == "range"
        assert not engine.synced and engine.measure_from == early
        if jump:
            engine.jump(early + gap)
        else:
            assert engine.code(early + gap) == "range"
        assert engine.code(early + gap + 3000) == "resync"
        assert engine.dts == 1500 * FRACTION
        assert engine.counts()["early"] == 1


@pytest.mark.parametrize("lead", ["resync", "early", "late"])
def test_slot_code_after_forced_epoch(lead):
    # a code 1 to 80 cycles after an epoch that a code started is irrelevant
    config = SlotConfig(dts=2000 * FRACTION, cts=2, k=2, tol=16)
    for gap in range(1, 81):
        engine = SlotEngine(config)
        engine.code(100)
        if lead == "resync":
            for cycle in (110, 612, 1114):
                engine.code(cycle)
            first = 4114
        elif lead == "early":
            first = 100 + 4000 - 40
        else:
            first = 100 + 4000 + 40
        assert engine.code(first) == lead
        dts, epochs, counts = engine.dts, len(engine.epochs), engine.counts()
        assert engine.code(first + gap) == "irrelevant"
        assert engine.synced and engine.dts == dts and len(engine.epochs) == epochs
        assert engine.counts()["irrelevant"] == counts.get("irrelevant", 0) + 1


def test_slot_watchdog_flags():
    config = SlotConfig(dts=2000 * FRACTION, cts=4, k=2, tol=16)
    engine = SlotEngine(config)
    engine.code(100)
    engine.code(engine.epoch.end - 30)
    assert (engine.early, engine.late) == (True, False)
    engine.advance(engine.epoch.end)
    engine.code(engine.epoch.start + 40)
    assert (engine.early, engine.late) == (False, True)
    engine.advance(engine.epoch.end)
    engine.code(engine.epoch.start + 10)
    assert (engine.early, engine.late) == (False, False)
    assert engine.counts() == {"sync_gained": 1, "early": 1, "late": 1}


def test_slot_rejected_correction_sets_flag():
    # early by 700 at C_TS 64: 1024 - 700 / 64 cycles is below the limit
    config = SlotConfig(dts=1024 * FRACTION, cts=64, k=2, tol=16)
    engine = SlotEngine(config)
    engine.code(0)
    end = engine.epoch.end
    assert engine.code(end - 700) == "range"
    assert engine.early and not engine.late
    assert engine.events[-3:] == [(end - 700, "early"), (end - 700, "range"),
                                  (end - 700, "irrelevant")]
    assert engine.epoch.start == end - 700 and engine.epoch.dts == 1024 * FRACTION
    assert engine.dts == 1024 * FRACTION


def test_slot_third_rejected_correction():
    # two irrelevant codes, then a rejected correction: no further epoch start
    config = SlotConfig(dts=1024 * FRACTION, cts=64, k=2, tol=16)
    engine = SlotEngine(config)
    engine.code(0)
    engine.code(3000)
    engine.code(5000)
    end = engine.epoch.end
    engine.code(end - 700)
    assert [e.cause for e in engine.epochs] == ["first", "early"]
    assert engine.epoch.stop == end - 700 and not engine.synced
    assert engine.measure_from == end - 700
    engine.advance(end + 100000)
    assert len(engine.epochs) == 2


def test_slot_missed_window_clears_early():
    config = SlotConfig(dts=2000 * FRACTION, cts=4, k=2, tol=16)
    engine = SlotEngine(config)
    engine.code(100)
    engine.code(engine.epoch.end - 30)
    assert engine.early
    timer_start = engine.epoch.end
    engine.advance(timer_start + engine.epoch.dts // FRACTION)
    assert (engine.early, engine.late) == (False, True)
    assert engine.events[-1] == (timer_start + engine.epoch.dts // FRACTION, "late")


def test_slot_same_dts_write_reloads():
    config = SlotConfig(dts=2000 * FRACTION, cts=4, k=2, tol=16)
    engine = SlotEngine(config)
    engine.code(100)
    engine.code(engine.epoch.end + 40)
    corrected = 2000 * FRACTION + 40 * FRACTION // 4
    assert engine.dts == corrected
    engine.write_config(engine.epoch.start + 100, dts=2000 * FRACTION)
    assert engine.dts == corrected
    engine.advance(engine.epoch.end)
    assert engine.epoch.cause == "timer" and engine.epoch.dts == 2000 * FRACTION


def test_slot_correction_replaces_write():
    config = SlotConfig(dts=2000 * FRACTION, cts=4, k=2, tol=16)
    engine = SlotEngine(config)
    engine.code(100)
    engine.write_config(200, dts=3000 * FRACTION)
    engine.code(engine.epoch.end - 30)
    assert engine.dts == 2000 * FRACTION - 30 * FRACTION // 4

    # a rejected correction leaves the written value in force
    config = SlotConfig(dts=1024 * FRACTION, cts=64, k=2, tol=16)
    engine = SlotEngine(config)
    engine.code(0)
    engine.write_config(100, dts=1500 * FRACTION)
    assert engine.code(engine.epoch.end - 700) == "range"
    assert engine.dts == 1500 * FRACTION and engine.epoch.dts == 1500 * FRACTION


def test_slot_dts_before_first_code():
    engine = SlotEngine(SlotConfig(dts=2000 * FRACTION, cts=4))
    engine.write_config(10, dts=3000 * FRACTION)
    assert engine.dts == 3000 * FRACTION


def test_slot_division_uses_new_cts():
    config = SlotConfig(dts=2000 * FRACTION, cts=4, k=2, tol=16)
    engine = SlotEngine(config)
    engine.code(100)
    engine.write_config(200, cts=8)
    end = engine.epoch.end
    engine.code(end - 100)
    assert engine.epoch.cts == 8
    assert engine.dts == 2000 * FRACTION - 100 * FRACTION // 8

    engine = SlotEngine(config)
    engine.code(100)
    engine.advance(engine.epoch.end)
    engine.write_config(engine.epoch.start + 10, cts=5)
    start = engine.epoch.start
    engine.code(start + 77)
    assert engine.epoch.cts == 5
    assert engine.dts == 2000 * FRACTION + 77 * FRACTION // 5


def test_slot_master_entry_and_exit():
    config = SlotConfig(dts=1024 * FRACTION, cts=4, k=2, tol=16)
    engine = SlotEngine(config)
    engine.set_master(50, True)
    assert engine.synced and engine.epochs[-1].start == 50
    engine.set_master(50 + 4096 + 1000, False)
    assert not engine.synced
    assert engine.counts() == {"sync_gained": 1, "sync_lost": 1}

    # boundaries end where the timer stopped
    engine.advance(50 + 5 * 4096)
    starts = engine.boundaries(published=False)
    assert starts == [(50 + 1024 * k, k % 4) for k in range(5)]

    # the next code synchronizes with the configured D_TS
    assert engine.code(60000) == "first"
    assert engine.counts()["sync_gained"] == 2


def test_slot_boundaries_until():
    engine = SlotEngine(SlotConfig(dts=1024 * FRACTION, cts=2), master=True)
    engine.advance(10000)
    assert engine.slot_starts(until=2051) == [(3, 0, 0), (1027, 1, 0), (2051, 0, 0)]
    assert engine.epoch_starts(until=2051) == [3, 2051]


def test_protocol_map_discards():
    pid_map = ProtocolMap()
    pid_map.set(7, 2, valid=False)
    assert pid_map.deliver([], EOP) is None
    assert pid_map.discards == 0
    assert pid_map.deliver([40], EOP) is None
    assert pid_map.discards == 1
    assert pid_map.deliver([40, 7, 1], EEP) is None
    assert pid_map.discards == 2
    assert [pid_map.outcome(c) for c in ([], [40], [40, 7], [40, 9])] == [
        "empty", "discard", "discard", "deliver"]
    assert pid_map.discards == 2
    stream, beats = pid_map.deliver([40, 9, 1, 2, 3], EEP)
    assert stream == 0 and beats == [(0x0201_0928, 0xF, False, False), (0x03, 0x1, True, True)]
    assert pid_map.discards == 2


def link_input(steps):
    """Runs a LinkInput over (char, running, error) steps, one a cycle."""
    port = LinkInput()
    for char, running, error in steps:
        port.cycle(char, running, error)
    return port


def test_link_stop_open_packet():
    # the stop closes [40 1], the 40 accepted while stopped opens the next
    steps = [(40, True, False), (1, True, False), (None, False, False), (40, False, False)]
    steps += [(c, True, False) for c in (5, 6, 7, 8, EOP)]
    port = link_input(steps)
    assert port.packets == [([40, 1], EEP), ([40, 5, 6, 7, 8], EOP)]
    assert port.eeps == 1


def test_link_stop_between_packets():
    steps = [(40, True, False), (1, True, False), (EOP, True, False), (None, False, False)]
    steps += [(c, False, False) for c in (40, 5, 6, 7, 8, EOP)]
    steps += [(None, True, False)]
    port = link_input(steps)
    assert port.packets == [([40, 1], EOP), ([40, 5, 6, 7, 8], EOP)]
    assert port.eeps == 0


def test_link_stop_character_in_the_same_cycle():
    # a character accepted in the cycle of the fall or of the pulse comes
    # after the EEP, and an end marker there is an empty packet
    port = link_input([(40, True, False), (1, True, False), (40, False, False), (5, False, False),
                       (EOP, True, False)])
    assert port.packets == [([40, 1], EEP), ([40, 5], EOP)] and port.eeps == 1
    port = link_input([(40, True, False), (2, True, False), (40, True, True), (6, True, False),
                       (EOP, True, False)])
    assert port.packets == [([40, 2], EEP), ([40, 6], EOP)] and port.eeps == 1
    port = link_input([(40, True, False), (3, True, False), (EOP, True, True), (40, True, False),
                       (EOP, True, False)])
    assert port.packets == [([40, 3], EEP), ([40], EOP)] and port.eeps == 1


def test_link_error_owed_once():
    # a pulse in the cycle of the fall, a pulse between packets, and a pulse
    # while the link does not run
    port = link_input([(40, True, False), (1, True, False), (None, False, True),
                       (None, False, True), (None, True, True)])
    assert port.packets == [([40, 1], EEP)] and port.eeps == 1
    port = link_input([(None, False, False), (40, False, False), (7, False, False),
                       (None, False, True), (8, False, False), (EOP, True, False)])
    assert port.packets == [([40, 7], EEP), ([8], EOP)] and port.eeps == 1


def test_turn_off_fates():
    config = TunnelConfig(flush=2600)
    assert turn_off_fates(100, 98, 31, config) == {"sent"}
    assert turn_off_fates(100, 99, 31, config) == {"sent"}
    assert turn_off_fates(100, 103, 31, config) == {"sent", "spilled"}
    assert turn_off_fates(100, 109, 31, config) == {"spilled"}
    assert turn_off_fates(100, 140, 31, config) == {"spilled"}
    assert turn_off_fates(100, 2700, 31, config) == {"sent", "spilled"}
    with pytest.raises(ValueError):
        turn_off_fates(100, 140, 129, config)
