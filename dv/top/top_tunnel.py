import cocotb

from common import finish, setup, spill_checks
from sywmodel import REGS, DataRecord, TimeCodeRecord, TunnelReceiver, build_frame
from sywtb import EEP, EOP
from tunnel_common import tunnel_on


@cocotb.test()
async def test_transmit_one_packet_per_frame(dut):
    tb, sb, rng = await setup(dut, seed=71)
    errors = []
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set")
    tunnel = tb.tunnel_port
    await tb.set_route(60, [tunnel])
    await tb.set_route(61, [tunnel], delete=True)
    count = 0
    for length in [3, 4, 5, 7, 8, 9, 15, 16, 17, 64, 90]:
        for link, address in [(1, tunnel), (2, 60), (3, 61)]:
            entry = sb.send_link(link, address, length, rng, end=EEP if length == 7 else EOP)
            start = tb.cycle
            await tb.idle(timeout=20000, quiet=1300)
            count += 1
    seq, chars = sb.payload(tb.local_port, tunnel, 20, rng)
    sb.add(tb.local_port, seq, chars)
    await tb.ln_send(0, chars)
    count += 1
    await tb.idle(timeout=20000, quiet=1300)
    sb.collect()
    single = sb.tunnel_checker.frames

    # a packet that arrives over more than FLUSH cycles or stages more than
    # 128 bytes may be sent as segments
    for link, length in ((1, 300), (2, 120), (3, 300)):
        sb.send_link(link, tunnel, length, rng)
        count += 1
    await tb.idle(timeout=40000, quiet=1300)
    summary = sb.check()
    errors += sb.errors
    frames = sb.tunnel_checker.frames
    tb.log.info(f"three long packets took {frames - single} frames")
    tb.log.info(f"{summary['delivered']} packets through the tunnel in {frames} frames")
    if summary["delivered"] != count:
        errors.append(f"{summary['delivered']} packets through the tunnel, expected {count}")
    if single != count - 3:
        errors.append(f"{single} frames for {count - 3} packets of at most 91 bytes sent one at a time")
    sent_frames = await tb.global_counter("TX_FRAME")
    if sent_frames != frames:
        errors.append(f"TX_FRAME {sent_frames}, MAC saw {frames}")
    seq_reg = await tb.read(REGS.TUN_SEQ)
    if seq_reg & 0xFFFF != frames & 0xFFFF:
        errors.append(f"TUN_SEQ transmit {seq_reg & 0xFFFF}, expected {frames}")
    errors += await spill_checks(tb, summary)
    finish(tb, errors)


@cocotb.test()
async def test_receive_one_packet_per_frame(dut):
    tb, sb, rng = await setup(dut, seed=72)
    errors = []
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set")
    tunnel = tb.tunnel_port
    await tb.set_route(70, [2])
    await tb.set_route(71, [3, 4], delete=True)
    await tb.set_route(72, [1, tb.local_port], distribution=True)
    model = TunnelReceiver(tb.tunnel, tb.router)
    model.set_on(True)
    config = tb.tunnel
    sequence = 0
    for length in [3, 4, 5, 8, 9, 40, 64, 250]:
        for address in (1, 70, 71, 72, tb.local_port):
            seq, chars = sb.payload(tunnel, address, length, rng)
            eep = length == 9
            sb.add(tunnel, seq, chars, end=EEP if eep else EOP)
            frame = build_frame(config, sequence, [DataRecord(3, bytes(chars), eep=eep)],
                                dst=config.local, src=config.remote)
            model.frame(frame)
            await tb.mac_rx.send(frame)
            sequence += 1
    # ignored, bad, gap and a time-code record
    ignored = build_frame(config, sequence, [DataRecord(3, bytes([2, 0, 0, 0]))],
                          dst=0x020000000099, src=config.remote)
    await tb.mac_rx.send(ignored)
    model.frame(ignored)
    seq, chars = sb.payload(tunnel, 2, 8, rng)
    bad = build_frame(config, sequence, [DataRecord(3, bytes(chars))], dst=config.local)
    await tb.mac_rx.send(bad, bad=True)
    model.frame(bad, bad=True)
    seq, chars = sb.payload(tunnel, 3, 8, rng)
    sb.add(tunnel, seq, chars)
    gap = build_frame(config, sequence + 5, [DataRecord(3, bytes(chars)), TimeCodeRecord(1, 1)],
                      dst=config.local)
    await tb.mac_rx.send(gap)
    model.frame(gap)
    await tb.mac_rx.wait()
    await tb.idle(timeout=200000)
    summary = sb.check()
    errors += sb.errors
    want = sum(len(q) for q in model.queues.values())
    for chars, end, result in model.queues[tunnel]:
        want += len(result.ports) - 1 if result.kind == "distribution" else 0
    tb.log.info(f"{summary['delivered']} deliveries from the tunnel, model {want}, counts {model.counts}")
    if summary["delivered"] != want:
        errors.append(f"{summary['delivered']} deliveries from the tunnel, model gives {want}")
    counters = await tb.global_counters()
    for name, key in [("RX_FRAME", "good"), ("RX_BAD", "bad"), ("RX_IGNORED", "ignored"), ("RX_GAP", "gap")]:
        if counters[name] != model.counts.get(key, 0):
            errors.append(f"{name} {counters[name]}, model {model.counts.get(key, 0)}")
    forwarded = [c for c in tb.links.tc_received if c[2] == 1]
    if sorted(p for _, p, _, _ in forwarded) != list(range(1, tb.n + 1)):
        errors.append(f"time-code record forwarded to links {[p for _, p, _, _ in forwarded]}")
    finish(tb, errors)
