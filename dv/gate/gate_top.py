import cocotb

from common import finish, setup, spill_checks
from sywmodel import REGS, DataRecord, build_frame


@cocotb.test()
async def test_link_node_tunnel(dut):
    tb, sb, rng = await setup(dut, seed=81)
    errors = []
    local = tb.local_port
    tunnel = tb.tunnel_port

    await tb.set_ctrl(tunnel=True)
    for _ in range(50):
        if await tb.read(REGS.STATUS) & REGS.STATUS_TUNNEL_RUNNING:
            break
    else:
        errors.append("STATUS.TUNNEL_RUNNING not set")
    await tb.set_route(40, [local])
    await tb.set_route(41, [tunnel])
    # the identifier is the source tag, so link 1 lands on stream 1
    await tb.set_pid(1, 1)

    # link to link, link to local node, link to tunnel
    for length in (4, 17):
        sb.send_link(1, 2, length, rng)
        sb.send_link(1, 40, length, rng)
        sb.send_link(3, 41, length, rng)

    # local node to link and to tunnel
    for address in (3, tunnel):
        seq, chars = sb.payload(local, address, 12, rng)
        sb.add(local, seq, chars)
        await tb.ln_send(0, chars)

    # tunnel to link
    config = tb.tunnel
    seq, chars = sb.payload(tunnel, 4, 10, rng)
    sb.add(tunnel, seq, chars)
    await tb.mac_rx.send(build_frame(config, 0, [DataRecord(3, bytes(chars))],
                                     dst=config.local, src=config.remote))
    await tb.mac_rx.wait()

    await tb.idle(timeout=40000, quiet=1300)
    summary = sb.check()
    errors += sb.errors
    tb.log.info(f"{summary['delivered']} packets delivered")
    if summary["delivered"] != 9:
        errors.append(f"{summary['delivered']} packets delivered, expected 9")
    errors += await spill_checks(tb, summary)
    finish(tb, errors)
