import cocotb
from cocotb.triggers import RisingEdge

from common import finish, setup, spill_checks
from sywmodel import REGS
from sywtb import EEP, EOP


@cocotb.test()
async def test_spill_reasons(dut):
    tb, sb, rng = await setup(dut, seed=11)
    n = tb.n
    await tb.set_route(40, [2])
    await tb.set_route(41, [3], valid=False)
    await tb.write(REGS.ROUTE(42), REGS.ROUTE_VALID)
    tb.router.set_entry(42, 0, valid=True)
    await tb.set_route(43, [4])
    await tb.set_route(44, [3, 4])
    await tb.set_allowed(1, [p for p in range(1, tb.ports + 1) if p != 4])

    for address in [0, n + 3, 27, 31]:
        sb.send_link(2, address, 8, rng)
    sb.send_link(2, 41, 8, rng)
    sb.send_link(2, 42, 8, rng)
    sb.send_link(1, 43, 8, rng)
    sb.send_link(1, 4, 8, rng)
    sb.send_link(2, 40, 8, rng)
    await tb.idle()

    # no running member: both group members stopped
    tb.links.set_running(3, False)
    tb.links.set_running(4, False)
    await tb.clocks(4)
    sb.add(2, *sb.payload(2, 44, 8, rng), running=tb.router.running_ports(0b0011, False))
    entry = sb.expected[(2, sb.sequence[2] - 1)]
    entry.link_packet = tb.links.send(2, entry.chars + [EOP])
    await tb.idle()

    # head-of-line timeout: unicast to a stopped link
    hol = 4
    await tb.set_hol(2, hol)
    await tb.write(REGS.IRQ_STATUS, 0xFFFFFFFF)
    await tb.write(REGS.IRQ_ENABLE, REGS.IRQ_SPILL)
    stuck = sb.send_link(2, 4, 8, rng)
    while stuck.link_packet.lead_cycle is None:
        await RisingEdge(dut.clk)
    while not int(dut.irq.value):
        await RisingEdge(dut.clk)
        if tb.cycle - stuck.link_packet.lead_cycle > hol * 64 + 200:
            break
    waited = tb.cycle - stuck.link_packet.lead_cycle
    tb.log.info(f"head-of-line spill {waited} cycles after the address (HOL = {hol})")
    errors = []
    if not (hol - 1) * 64 <= waited <= hol * 64 + 16:
        errors.append(f"head-of-line spill after {waited} cycles, expected {(hol - 1) * 64} to {hol * 64} and the pipeline")
    await tb.idle()
    tb.links.set_running(3, True)
    tb.links.set_running(4, True)
    sb.send_link(2, 40, 8, rng)
    await tb.idle()

    summary = sb.check()
    errors += sb.errors
    reasons = summary["reasons"]
    expected = {
        "SPILL_ADDR": 4,
        "SPILL_UNMAPPED": 2,
        "SPILL_DENIED": 2,
        "SPILL_NO_MEMBER": 1,
        "SPILL_TIMEOUT": 1,
    }
    if reasons != {"address": 4, "unmapped": 2, "denied": 2, "no_member": 1}:
        errors.append(f"model spill reasons {reasons}")
    summary["whole_missing"].pop(2, None)
    summary["static_spills"][2] = summary["static_spills"].get(2, 0) + 1
    errors += await spill_checks(tb, summary)
    counter_errors, counters = await tb.expect_counters(
        expected, names=list(expected) + ["SPILL_WINDOW", "EEP_LINK", "DRAIN", "MCAST_REMOVED"]
    )
    tb.log.info(f"spill counters {({k: counters[k] for k in expected})}")
    errors += counter_errors
    if not int(await tb.read(REGS.IRQ_STATUS)) & REGS.IRQ_SPILL:
        errors.append("IRQ_STATUS spill bit not set")
    finish(tb, errors)


@cocotb.test()
async def test_header_deletion(dut):
    tb, sb, rng = await setup(dut, seed=12)
    await tb.set_route(60, [3], delete=False)
    await tb.set_route(61, [3], delete=True)
    await tb.set_route(62, [2, 4], delete=True)
    for length in (1, 2, 3, 4, 9, 33):
        for address in (3, 60, 61):
            sb.send_link(1, address, max(length, 3), rng)
    sb.send_link(1, 62, 12, rng)
    await tb.idle()
    summary = sb.check()
    errors = list(sb.errors)
    if summary["delivered"] != 19:
        errors.append(f"{summary['delivered']} packets delivered, expected 19")
    finish(tb, errors)


@cocotb.test()
async def test_group_adaptive(dut):
    tb, sb, rng = await setup(dut, seed=13)
    await tb.set_route(70, [2, 3], delete=True)
    # output 2 busy with long packets from link 4
    for _ in range(3):
        sb.send_link(4, 2, 200, rng)
    await tb.clocks(100)
    for _ in range(6):
        sb.send_link(1, 70, 20, rng)
    await tb.idle()
    summary = sb.check()
    errors = list(sb.errors)
    spread = {}
    for entry in sb.expected.values():
        if entry.source == 1:
            for port in entry.deliveries:
                spread[port] = spread.get(port, 0) + 1
    tb.log.info(f"group-adaptive packets per member {spread}")
    if sum(spread.values()) != 6:
        errors.append(f"group-adaptive packets delivered {spread}, expected 6")
    if spread.get(3, 0) == 0:
        errors.append("no group-adaptive packet used the idle member 3")
    errors += await spill_checks(tb, summary)
    finish(tb, errors)


@cocotb.test()
async def test_distribution(dut):
    tb, sb, rng = await setup(dut, seed=14)
    await tb.set_route(80, [2, 3, tb.local_port], delete=False)
    await tb.set_route(81, [1, 4], distribution=True, delete=True)
    await tb.set_route(82, [2, 3, 4], distribution=True)
    for i in range(4):
        sb.send_link(1, 82, 10 + 7 * i, rng)
        sb.send_link(2, 81, 5 + 3 * i, rng)
        sb.send_link(3, 82, 40, rng)
        sb.send_link(4, 3, 20, rng)
    await tb.idle()
    summary = sb.check()
    errors = list(sb.errors)
    if summary["delivered"] != 4 * 3 + 4 * 2 + 4 * 3 + 4:
        errors.append(f"{summary['delivered']} deliveries, expected 36")
    errors += await spill_checks(tb, summary)
    finish(tb, errors)


@cocotb.test()
async def test_distribution_disconnect(dut):
    tb, sb, rng = await setup(dut, seed=15)
    await tb.set_route(90, [2, 3, 4], distribution=True, delete=True)
    long = sb.send_link(1, 90, 120, rng)
    while len(long.link_packet.accepted) < 40:
        await RisingEdge(dut.clk)
    tb.links.set_running(3, False)
    await tb.idle()
    tb.links.set_running(3, True)
    await tb.clocks(200)

    # member stopped before the packet starts is removed
    tb.links.set_running(4, False)
    await tb.clocks(10)
    sb.send_link(1, 90, 30, rng)
    await tb.idle()
    tb.links.set_running(4, True)
    await tb.clocks(200)
    sb.send_link(1, 90, 12, rng)
    await tb.idle()

    summary = sb.check()
    errors = list(sb.errors)
    tb.log.info(f"partial {summary['partial']} missing members {summary['member_missing']}")
    if summary["partial"] != {3: 1}:
        errors.append(f"partial deliveries {summary['partial']}, expected one at output 3")
    if summary["member_missing"] != {4: 1}:
        errors.append(f"missing members {summary['member_missing']}, expected one at output 4")
    drain3 = (await tb.port_counters(3))["DRAIN"]
    drain4 = (await tb.port_counters(4))["DRAIN"]
    if drain3 != 1 or drain4 != 1:
        errors.append(f"DRAIN counters: port 3 {drain3}, port 4 {drain4}, expected 1 and 1")
    counter_errors, _ = await tb.expect_counters(
        {"DRAIN": 1, "MCAST_REMOVED": 1}, names=["DRAIN", "MCAST_REMOVED", "SPILL_TIMEOUT"]
    )
    errors += counter_errors
    finish(tb, errors)
