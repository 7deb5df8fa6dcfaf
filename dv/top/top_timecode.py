import cocotb

from common import finish, setup
from sywmodel import REGS


def codes_since(tb, start):
    return [c for c in tb.links.tc_received if c[0] > start]


async def inject(tb, codes, wait=40):
    start = tb.cycle
    for link, value, flags in codes:
        tb.links.time_code(link, value, flags)
    await tb.clocks(wait)
    sent = [s for s in tb.links.tc_sent if s[0] > start]
    return sent, codes_since(tb, start)


def check_forward(tb, errors, name, sent, seen, expected_ports, value, flags):
    ports = sorted(p for _, p, _, _ in seen)
    if ports != sorted(expected_ports):
        errors.append(f"{name}: sent on links {ports}, expected {sorted(expected_ports)}")
    for cycle, port, v, f in seen:
        if (v, f) != (value, flags):
            errors.append(f"{name}: link {port} got value {v} flags {f}, expected {value} {flags}")
    if seen and sent:
        delay = min(c for c, *_ in seen) - sent[0][0]
        tb.log.info(f"{name}: forwarded {delay} cycles after arrival")


@cocotb.test()
async def test_slave_forwarding(dut):
    tb, sb, rng = await setup(dut, seed=51)
    errors = []
    links = list(range(1, tb.n + 1))

    cases = [
        ("plus one", [(1, 1, 2)], 1, 2, [p for p in links if p != 1]),
        ("equal", [(2, 1, 0)], None, None, []),
        ("other value", [(3, 10, 1)], None, None, []),
        ("plus one after a jump", [(4, 11, 3)], 11, 3, [p for p in links if p != 4]),
    ]
    expected_seq = 0
    for name, codes, value, flags, ports in cases:
        for link, v, f in codes:
            action = tb.tcode.receive(link, v, f)
            expected_seq += action.kind == "jump"
        sent, seen = await inject(tb, codes)
        check_forward(tb, errors, name, sent, seen, ports, value, flags)
    status = await tb.read(REGS.STATUS)
    if (status >> REGS.STATUS_TIME_SHIFT & 0x3F, status >> REGS.STATUS_TFLAGS_SHIFT & 3) != (11, 3):
        errors.append(f"STATUS time {status >> 16 & 0x3F} flags {status >> 22 & 3}, expected 11 and 3")
    if not status & REGS.STATUS_SYNCED:
        errors.append("slot engine not synchronized after epoch time-codes")

    # enables
    await tb.port_ctrl(2, tc_rx=False)
    await tb.port_ctrl(3, tc_tx=False)
    sent, seen = await inject(tb, [(2, 12, 0)])
    check_forward(tb, errors, "receive disabled", sent, seen, [], None, None)
    tb.tcode.receive(2, 12, 0)
    sent, seen = await inject(tb, [(1, 12, 0)])
    tb.tcode.receive(1, 12, 0)
    check_forward(tb, errors, "transmit disabled on 3", sent, seen, [p for p in links if p not in (1, 3)], 12, 0)
    await tb.port_ctrl(2)
    await tb.port_ctrl(3)

    # same cycle: port order, one a cycle
    codes = [(3, 13, 1), (1, 13, 2), (2, 14, 0)]
    actions = tb.tcode.receive_many(codes)
    tb.log.info(f"model for three codes in one cycle: {[(p, a.kind) for _, p, a in actions]}")
    sent, seen = await inject(tb, codes, wait=60)
    by_value = {}
    for _, port, v, f in seen:
        by_value.setdefault((v, f), []).append(port)
    want = {}
    for _, port, action in actions:
        if action.kind == "forward":
            want[(action.value, action.flags)] = sorted(action.ports)
        expected_seq += action.kind == "jump"
    got = {k: sorted(v) for k, v in by_value.items()}
    if got != want:
        errors.append(f"three codes in one cycle: forwarded {got}, expected {want}")
    counters = await tb.global_counters()
    if counters["TC_OUT_OF_SEQ"] != expected_seq:
        errors.append(f"TC_OUT_OF_SEQ {counters['TC_OUT_OF_SEQ']}, expected {expected_seq}")
    finish(tb, errors)


@cocotb.test()
async def test_master(dut):
    tb, sb, rng = await setup(dut, seed=52)
    errors = []
    dts, cts = 1024, 2
    await tb.write(REGS.DTS_FRAC, 0)
    await tb.write(REGS.DTS_INT, dts)
    await tb.write(REGS.CTS, cts)
    await tb.port_ctrl(4, tc_tx=False)
    start = tb.cycle
    await tb.set_ctrl(master=True, tc_flags=2)
    written = tb.cycle
    await tb.clocks(dts * cts * 5 + 100)
    seen = codes_since(tb, start)
    ticks = sorted({c for c, *_ in seen})
    per_tick = {}
    for cycle, port, value, flags in seen:
        per_tick.setdefault(cycle, []).append((port, value, flags))
    tb.log.info(f"master ticks at {ticks}, CTRL write returned at {written}")
    spacing = [b - a for a, b in zip(ticks, ticks[1:])]
    if not ticks or any(s != dts * cts for s in spacing) or len(ticks) < 5:
        errors.append(f"master ticks spaced {spacing}, expected {dts * cts}")
    if ticks:
        tb.log.info(f"first master code {ticks[0] - written} cycles after the CTRL write returned")
    for index, cycle in enumerate(ticks):
        entries = per_tick[cycle]
        ports = sorted(p for p, _, _ in entries)
        values = {(v, f) for _, v, f in entries}
        if ports != [p for p in range(1, tb.n + 1) if p != 4]:
            errors.append(f"tick {index}: sent on {ports}")
        if values != {((index + 1) % 64, 2)}:
            errors.append(f"tick {index}: values {values}, expected {(index + 1) % 64} flags 2")

    # received codes are counted and ignored
    before = len(tb.links.tc_received)
    tb.links.time_code(1, 40, 0)
    tb.links.time_code(2, 9, 0)
    await tb.clocks(50)
    extra = [c for c in tb.links.tc_received[before:] if c[2] in (40, 9)]
    if extra:
        errors.append(f"master forwarded received codes {extra}")
    counters = await tb.global_counters()
    if counters["TC_MASTER_IGNORED"] != 2:
        errors.append(f"TC_MASTER_IGNORED {counters['TC_MASTER_IGNORED']}, expected 2")
    status = await tb.read(REGS.STATUS)
    if not status & REGS.STATUS_SYNCED:
        errors.append("master not synchronized")
    finish(tb, errors)
