import cocotb
from cocotb.triggers import RisingEdge

from common import finish, setup, spill_checks
from sywmodel import REGS, DataRecord, build_frame
from sywtb import EEP, EOP


RESET_VALUES = [
    ("ID", 0x53595701),
    ("CTRL", 0),
    ("DTS_INT", 4250),
    ("DTS_FRAC", 0),
    ("CTS", 16),
    ("K", 2),
    ("TOL", 16),
    ("IRQ_ENABLE", 0),
    ("LN_PRIO", 0),
    ("MAC_LOCAL_LO", 0x00000001),
    ("MAC_LOCAL_HI", 0x0200),
    ("MAC_REMOTE_LO", 0x00000002),
    ("MAC_REMOTE_HI", 0x0200),
    ("VLAN", 0),
    ("ETHERTYPE", 0x88B5),
    ("MAX_FRAME", 1514),
    ("FLUSH", 1024),
]


async def first_cycle_sampler(tb, result):
    """Records the edge at which each interface first completes a transfer
    after the reset is released."""
    dut = tb.dut
    while True:
        await RisingEdge(dut.clk)
        cycle = tb.cycle
        if tb.links.release_cycle is None:
            continue
        if "mac" not in result and int(dut.s_mac_axis_tvalid.value) and int(dut.s_mac_axis_tready.value):
            result["mac"] = cycle
        if "apb" not in result and int(dut.s_apb_psel.value) and int(dut.s_apb_penable.value) \
                and int(dut.s_apb_pready.value):
            result["apb"] = cycle
            result["apb_data"] = int(dut.s_apb_prdata.value)
        for s in range(4):
            key = f"ln{s}"
            bus = getattr(dut, f"s_ln{s}_axis_tready")
            if key not in result and int(bus.value) and int(getattr(dut, f"s_ln{s}_axis_tvalid").value):
                result[key] = cycle
        if len(result) >= 7:
            return


@cocotb.test()
async def test_reset_mid_traffic(dut):
    tb, sb, rng = await setup(dut, seed=31)
    errors = []
    await tb.set_route(40, [2, 3], distribution=True)
    await tb.set_ctrl(tunnel=True)
    for link in range(1, tb.n + 1):
        sb.send_link(link, (link % tb.n) + 1, 100, rng)
    await tb.clocks(700)
    for link in range(1, tb.n + 1):
        if tb.links.sources[link - 1].packet is None:
            errors.append(f"link {link} not inside a packet at the reset")

    # reset in mid-packet on every link and output
    tb.dut.rst_n.value = 0
    await tb.clocks(5)
    sb.collect()
    sb.expected.clear()
    sb.reset_eeps.clear()
    sb.errors.clear()
    sb.tunnel_checker.restart()
    tb.router = type(tb.router)(tb.n)
    tb.tunnel = type(tb.tunnel)()
    tb.ctrl = 0
    for source in tb.links.sources:
        source.next_time = 0.0

    # every interface is offered a transfer from the first cycle after reset
    result = {}
    sampler = cocotb.start_soon(first_cycle_sampler(tb, result))
    for s in range(4):
        seq, chars = sb.payload(tb.local_port, 1 + s % tb.n, 6, rng)
        sb.add(tb.local_port, seq, chars)
        await tb.ln_send(s, chars)
    frame = build_frame(tb.tunnel, 0, [DataRecord(1, bytes([2, 26, 0, 0]))], dst=tb.tunnel.local)
    await tb.mac_rx.send(frame)
    tb.dut.rst_n.value = 1
    # the first edge with rst_n high releases the reset; the setup phase is
    # driven right after it, without waiting for the link driver to notice
    await RisingEdge(dut.clk)

    # APB setup phase in the first cycle after reset, access phase next
    dut.s_apb_paddr.value = REGS.ID
    dut.s_apb_pwrite.value = 0
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    await RisingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    await RisingEdge(dut.clk)
    release = tb.links.release_cycle
    first = release + 1
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    for _ in range(2000):
        if sampler.done():
            break
        await RisingEdge(dut.clk)
    sampler.cancel() if not sampler.done() else None

    tb.log.info(f"reset released at edge {release}, first transfers {result}")
    if result.get("mac") != first:
        errors.append(f"MAC receive: first beat taken at edge {result.get('mac')}, expected {first}")
    if result.get("apb") != first + 1:
        errors.append(f"APB access started in the first cycle: completed at edge {result.get('apb')}, expected {first + 1}")
    if result.get("apb_data") != REGS.ID_VALUE:
        errors.append(f"ID read in the first access: {result.get('apb_data')}")
    for link in range(1, tb.n + 1):
        accepted = [t for p in tb.links.sources[link - 1].sent for t, _ in p.accepted if t >= release]
        if not accepted or min(accepted) != first:
            errors.append(f"link {link}: first character after reset accepted at {min(accepted) if accepted else None}, expected {first}")
    for s in range(4):
        if f"ln{s}" not in result:
            errors.append(f"local stream {s}: nothing taken after reset")

    # tails are dropped uncounted, new packets pass
    await tb.idle(timeout=100000)
    for link in range(1, tb.n + 1):
        sb.send_link(link, ((link + 1) % tb.n) + 1, 12, rng)
    await tb.idle(timeout=100000)
    summary = sb.check()
    errors += sb.errors
    delivered = summary["delivered"]
    tb.log.info(f"after reset: {delivered} deliveries, reset markers {sb.reset_eeps}")
    if delivered != tb.n + 4:
        errors.append(f"{delivered} deliveries after reset, expected {tb.n + 4}")
    for port in range(1, tb.n + 1):
        if sb.reset_eeps.get(port, 0) != 1:
            errors.append(f"output {port}: {sb.reset_eeps.get(port, 0)} EEPs before the first packet, expected 1")
    for s in range(4):
        if sb.reset_eeps.get((tb.local_port, s), 0) != 1:
            errors.append(f"local receive stream {s}: no reset beat")
    if sb.reset_eeps.get(tb.tunnel_port, 0) != 1:
        errors.append("MAC transmit stream: no aborted beat after reset")
    errors += await spill_checks(tb, summary)
    counter_errors, _ = await tb.expect_counters({"RX_IGNORED": 1})
    errors += counter_errors

    for name, value in RESET_VALUES:
        seen = await tb.read(getattr(REGS, name))
        if seen != value:
            errors.append(f"{name} after reset {seen:#x}, expected {value:#x}")
    params = await tb.read(REGS.PARAMS)
    if params != tb.n | (tb.n + 2) << 8:
        errors.append(f"PARAMS {params:#x}")
    for port in (1, tb.n, tb.tunnel_port):
        ctrl = await tb.read(REGS.PORT_CTRL(port))
        if ctrl != REGS.PORT_CTRL_TC_RX_EN | REGS.PORT_CTRL_TC_TX_EN:
            errors.append(f"PORT_CTRL({port}) {ctrl:#x} after reset")
        if await tb.read(REGS.PORT_HOL(port)) != 1024:
            errors.append(f"PORT_HOL({port}) after reset")
    if await tb.read(REGS.ROUTE(40)) >> 31:
        errors.append("routing entry 40 still valid after reset")
    finish(tb, errors)
