import cocotb
from cocotb.triggers import RisingEdge

from common import finish, setup, spill_checks
from sywmodel import REGS
from sywtb import EEP, EOP


@cocotb.test()
async def test_transmit_stream(dut):
    tb, sb, rng = await setup(dut, seed=61)
    await tb.set_route(44, [3])
    await tb.set_route(45, [2, 4], distribution=True, delete=True)
    sent = 0
    for length in [3, 4, 5, 6, 7, 8, 9, 31, 64, 200]:
        for address in (2, 44, 45):
            seq, chars = sb.payload(tb.local_port, address, length, rng)
            eep = length == 31
            sb.add(tb.local_port, seq, chars, end=EEP if eep else EOP)
            await tb.ln_send(0, chars, eep=eep)
            sent += 1
    await tb.idle(timeout=300000)
    summary = sb.check()
    errors = list(sb.errors)
    if summary["delivered"] != 40:
        errors.append(f"{summary['delivered']} deliveries from the local node, expected 40")
    errors += await spill_checks(tb, summary)
    finish(tb, errors)


@cocotb.test()
async def test_receive_stream(dut):
    tb, sb, rng = await setup(dut, seed=62)
    local = tb.local_port
    await tb.set_route(50, [local])
    # the identifier is the second character, the source tag
    await tb.set_pid(1, 2)
    await tb.set_pid(2, 0, valid=False)
    expected_drops = 0
    for length in [3, 4, 5, 6, 7, 8, 9, 17, 64]:
        sb.send_link(1, 50, length, rng)
        sb.send_link(2, 50, length, rng)
        sb.send_link(3, 50, length, rng, end=EEP if length == 9 else EOP)
        expected_drops += 1
    # one data character only
    tb.links.send(4, [50, EOP])
    expected_drops += 1
    await tb.idle(timeout=200000)
    for entry in sb.expected.values():
        if entry.source == 2:
            entry.result = type(entry.result)("spill", reason="map")
    summary = sb.check()
    errors = list(sb.errors)
    streams = {}
    for entry in sb.expected.values():
        for port in entry.deliveries:
            streams[entry.source] = streams.get(entry.source, 0) + 1
    tb.log.info(f"delivered per source {streams}")
    if streams != {1: 9, 3: 9}:
        errors.append(f"delivered per source {streams}, expected 9 from link 1 and 9 from link 3")
    counter = await tb.global_counter("LN_PID_DROP")
    if counter != expected_drops:
        errors.append(f"LN_PID_DROP {counter}, expected {expected_drops}")
    if int(await tb.read(REGS.PIDMAP(1))) != (2 | REGS.PIDMAP_VALID):
        errors.append("protocol map entry 1 reads back wrong")
    if int(await tb.read(REGS.PIDMAP(7))) != REGS.PIDMAP_VALID:
        errors.append("protocol map entry 7 not at its reset value")
    finish(tb, errors)


@cocotb.test()
async def test_receive_cut_to_one_character(dut):
    tb, sb, rng = await setup(dut, seed=63)
    local = tb.local_port
    await tb.set_route(44, [local])
    await tb.set_route(43, [1, 2, local], distribution=True, delete=True)

    # a link error after the kept address, then after the character behind a
    # deleted address, so output 25 gets one data character and an EEP each time
    cut = []
    for address, accepted in ((44, 1), (43, 2)):
        packet = sb.send_link(4, address, 30, rng).link_packet
        while len(packet.accepted) < accepted:
            await RisingEdge(tb.dut.clk)
        tb.links.error(4)
        await tb.idle()
        cut.append(packet.cut)
    sb.send_link(4, 44, 8, rng)
    await tb.idle()

    summary = sb.check()
    errors = list(sb.errors)
    if cut != [1, 2]:
        errors.append(f"packets cut after {cut} characters, expected 1 and 2")
    drops = sum(summary["ln_discards"].values())
    tb.log.info(f"{summary['delivered']} deliveries, model drops {drops} at the local node")
    if sb.missing(summary) or summary["delivered"] != 3:
        errors.append(
            f"{summary['delivered']} deliveries and {sb.missing(summary)} missing, expected 3 and none: {summary}"
        )
    counter = await tb.global_counter("LN_PID_DROP")
    if counter != drops:
        errors.append(f"LN_PID_DROP {counter}, the model drops {drops}")
    errors += await spill_checks(tb, summary)
    finish(tb, errors)
