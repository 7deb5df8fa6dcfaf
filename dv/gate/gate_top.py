import os

import cocotb
from cocotb.triggers import RisingEdge, Timer

from common import finish, setup, spill_checks
from sywmodel import REGS, DataRecord, build_frame


# the ports come from the netlist, so every input is driven and every control output watched
INPUTS = os.environ.get("SYW_GATE_INPUTS", "").split()
CONTROLS = os.environ.get("SYW_GATE_CONTROLS", "").split()
LASTS = [(name, name[:-len("tlast")] + "tvalid") for name in CONTROLS if name.endswith("tlast")]
STATES = [name for name in CONTROLS if not name.endswith("tlast")]


async def watch_unknown(dut, found):
    """Records every cycle in which a control output is unknown, and tlast
    while its stream is valid."""
    cycle = 0
    while True:
        await RisingEdge(dut.clk)
        cycle += 1
        for name in STATES:
            if not getattr(dut, name).value.is_resolvable:
                found.append(f"cycle {cycle}: {name} is {getattr(dut, name).value}")
        for last, valid in LASTS:
            if str(getattr(dut, valid).value) == "1" and not getattr(dut, last).value.is_resolvable:
                found.append(f"cycle {cycle}: {last} is {getattr(dut, last).value} while {valid} is high")


@cocotb.test()
async def test_link_node_tunnel(dut):
    assert INPUTS and CONTROLS, "SYW_GATE_INPUTS and SYW_GATE_CONTROLS must list the netlist's ports"
    for last, valid in LASTS:
        assert valid in CONTROLS, f"{last} has no {valid}"
    dut._log.info(f"watching {len(CONTROLS)} control outputs: {', '.join(CONTROLS)}")

    # Icarus starts undriven inputs at z and the link model samples rst_n in
    # its first step, so every input is driven low before the testbench starts.
    # syw_gate_start.v latches its random start on the first rising edge.
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.clk.value = 0
    await Timer(1, unit="ps")

    # the reset is synchronous, so the outputs stay unknown until a clock edge
    # with rst_n low, and the stream models sample ready on their first edge
    for _ in range(4):
        dut.clk.value = 1
        await Timer(1176, unit="ps")
        dut.clk.value = 0
        await Timer(1176, unit="ps")

    tb, sb, rng = await setup(dut, seed=81)
    unknown = []
    cocotb.start_soon(watch_unknown(dut, unknown))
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
    errors += unknown[:20]
    finish(tb, errors)
