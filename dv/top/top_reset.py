import cocotb
from cocotb.triggers import RisingEdge

from common import finish, setup, spill_checks
from sched_common import configure_slots, write_rows
from sywmodel import REGS, DataRecord, build_frame
from sywtb import EEP, EOP
from tunnel_common import idle_free_errors, tunnel_on


RESET_VALUES = [
    ("ID", 0x53595710),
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
    await reset_in_traffic(tb, sb, rng, errors)
    finish(tb, errors)


async def reset_in_traffic(tb, sb, rng, errors, mac_cut=False, code_link=None):
    """Reset with every interface offered a transfer in the first cycle after
    it, then the checks of what the block owes after a reset. With `mac_cut`
    the MAC transmit stream was inside a frame at the reset, so the aborted
    beat ends that frame's beats. With `code_link` that link also delivers a
    time-code in the first cycle."""
    dut = tb.dut

    # reset in mid-packet on every link and output
    tb.dut.rst_n.value = 0
    await tb.clocks(5)
    sb.collect()
    sb.expected.clear()
    sb.reset_eeps.clear()
    sb.errors.clear()
    sb.tunnel_checker.reset()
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
    codes_before = len(tb.links.tc_received)
    if code_link is not None:
        tb.links.time_code(code_link, 1)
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
    if code_link is not None:
        sent = [c for c, link, _, _ in tb.links.tc_sent if link == code_link and c >= release]
        if sent[:1] != [first]:
            errors.append(f"time-code on link {code_link} sampled in {sent[:1]}, expected {first}")
        forwarded = sorted(link for _, link, value, _ in tb.links.tc_received[codes_before:]
                           if value == 1)
        want = [link for link in range(1, tb.n + 1) if link != code_link]
        if forwarded != want:
            errors.append(f"time-code taken in the first cycle forwarded to {forwarded}, expected {want}")
    if mac_cut:
        errors += cut_frame_errors(tb, sb)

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
    expected = {"RX_IGNORED": 1}
    if code_link is not None:
        # the code starts an epoch of the reset D_TS (4,250 cycles, 16 slots);
        # every later epoch started by the timer counts a late event when its
        # window closes at its first boundary without a code
        expected["SLOT_SYNC_GAINED"] = 1
        elapsed = tb.cycle - (first + 2)
        expected["SLOT_LATE"] = max(0, (elapsed - 4250) // (16 * 4250))
    counter_errors, _ = await tb.expect_counters(expected)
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


def cut_frame_errors(tb, sb):
    """The beats of the frame cut by the reset and the aborted beat arrive as
    one frame at the MAC model. It must end with the one-byte beat, zero,
    with tuser set, and it is the MAC's reset marker."""
    frames = tb.mac_tx.frames()
    if not frames:
        return ["MAC transmit stream: no aborted beat after the reset"]
    data, user, frame = frames[0]
    errors = []
    last_keep = list(frame.tkeep[-8:])
    if not user or data[-1:] != b"\x00" or last_keep != [1] + [0] * 7:
        errors.append(f"MAC transmit stream: frame cut by the reset ends with keep {last_keep}, "
                      f"tuser {user}, last byte {data[-1:].hex()}")
    else:
        sb.reset_eeps[tb.tunnel_port] = sb.reset_eeps.get(tb.tunnel_port, 0) + 1
        sb.tunnel_checker.reset()
    for data, user, _ in frames[1:]:
        sb.tunnel_checker.frame(data) if not user else errors.append(
            f"MAC transmit stream: second frame with tuser after the reset, {len(data)} bytes")
    return errors


@cocotb.test()
async def test_reset_scheduled_tunnel_busy(dut):
    """Reset while scheduling runs with guarded ports, links carry packets to
    each other and to the tunnel, the transmitter is inside a frame to the MAC
    and the receiver's queues feed the links. After it, every interface and a
    time-code are offered in the first cycle, and the tunnel works again once
    it is turned on."""
    tb, sb, rng = await setup(dut, seed=32)
    errors = []
    tunnel = tb.tunnel_port
    every = (1 << (tb.n + 1)) - 1
    for link in range(1, tb.n + 1):
        await tb.set_route(40 + link, [link])
    await tb.set_route(50, [tunnel])
    await tb.write(REGS.FLUSH, 256)
    await configure_slots(tb, 1024, 4)
    await write_rows(tb, [every] * 4)
    await tb.write(REGS.SWAP, 1)
    await tb.set_ctrl(master=True)
    await tb.port_ctrl(1, guard=True, fail_open=True)
    await tb.port_ctrl(2, guard=True)
    await tb.set_ctrl(sched=True)
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set")

    # received packets for every link, then traffic between links and into the tunnel
    records = [DataRecord(1 + link % 25, bytes([40 + link]) + bytes(rng.randrange(256) for _ in range(199)))
               for link in range(1, tb.n + 1)]
    frame = build_frame(tb.tunnel, 0, records, dst=tb.tunnel.local, src=tb.tunnel.remote)
    await tb.mac_rx.send(frame)
    for link in range(1, tb.n + 1):
        address = 50 if link <= 2 else 40 + (link % tb.n) + 1
        sb.send_link(link, address, 150, rng)
    await tb.mac_rx.wait()
    in_frame = False
    for _ in range(20000):
        await RisingEdge(dut.clk)
        if int(dut.m_mac_axis_tvalid.value) and not int(dut.m_mac_axis_tlast.value):
            in_frame = True
            break
    if not in_frame:
        errors.append("the tunnel transmitter never started a frame before the reset")
    busy_outputs = [k.link for k in tb.links.sinks if k.current is not None]
    status = await tb.read(REGS.STATUS)
    tb.log.info(f"at the reset: outputs inside a packet {busy_outputs}, STATUS {status:#x}")
    if not status & REGS.STATUS_SYNCED:
        errors.append("not synchronized before the reset")
    for link in range(1, tb.n + 1):
        if tb.links.sources[link - 1].packet is None:
            errors.append(f"link {link} not inside a packet at the reset")
    if not int(dut.m_mac_axis_tvalid.value):
        errors.append("MAC transmit stream not inside a frame at the reset")

    await reset_in_traffic(tb, sb, rng, errors, mac_cut=True, code_link=3)

    # slave mode after reset: the code taken in the first cycle synchronizes
    status = await tb.read(REGS.STATUS)
    if not status & REGS.STATUS_SYNCED or status >> REGS.STATUS_TIME_SHIFT & 0x3F != 1:
        errors.append(f"STATUS {status:#x} after the first-cycle time-code, expected synced and time 1")
    if await tb.read(REGS.TUN_SEQ) != 0:
        errors.append("TUN_SEQ not zero after reset")
    errors += await idle_free_errors(tb)

    # the tunnel works again both ways
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set after the reset")
    await tb.set_route(50, [tunnel])
    await tb.set_route(42, [2])
    entry = sb.send_link(1, 50, 30, rng)
    sequence, received = sb.payload(tunnel, 42, 30, rng)
    back = sb.add(tunnel, sequence, received)
    frame = build_frame(tb.tunnel, 0, [DataRecord(4, bytes(received))], dst=tb.tunnel.local,
                        src=tb.tunnel.remote)
    await tb.mac_rx.send(frame)
    await tb.idle(timeout=40000, quiet=1200)
    summary = sb.check()
    errors += sb.errors
    if tunnel not in entry.deliveries:
        errors.append("packet into the tunnel after the reset not sent")
    if 2 not in back.deliveries:
        errors.append("packet received from the tunnel after the reset not delivered at link 2")
    tb.log.info(f"after the reset: {summary['delivered']} deliveries")
    finish(tb, errors)
