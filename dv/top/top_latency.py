import cocotb
from cocotb.triggers import RisingEdge

from common import finish, setup
from sywmodel import REGS
from sywtb import EOP
from sywtb.scoreboard import guard_violations

LIMIT = 10


async def schedule_all(tb):
    """Every row of the active bank allows ports 1 to 25, through a swap at
    the epoch start that entering master mode makes."""
    mask = (1 << tb.local_port) - 1
    for row in range(64):
        await tb.write(REGS.SCHED_MASK(row), mask)
    await tb.write(REGS.SWAP, 1)
    await tb.set_ctrl(sched=True, master=True)
    for _ in range(200):
        status = await tb.read(REGS.STATUS)
        if status & REGS.STATUS_SYNCED and not status & REGS.STATUS_SWAP_PENDING:
            return status
    return status


async def measure(tb, sb, rng, link, address, output, fast_next):
    source = tb.links.sources[link - 1]
    if fast_next:
        saved = source.data_cycles
        source.data_cycles = 1.0
    entry = sb.send_link(link, address, 12, rng)
    while entry.link_packet.lead_cycle is None or len(entry.link_packet.accepted) < 2:
        await RisingEdge(tb.dut.clk)
    lead = entry.link_packet.lead_cycle
    second = entry.link_packet.accepted[1][0]
    if fast_next:
        source.data_cycles = saved
    for _ in range(200):
        rises = [c for c in tb.links.valid_rise.get(output, []) if c > lead]
        if rises:
            break
        await RisingEdge(tb.dut.clk)
    await tb.idle()
    return (rises[0] - lead if rises else None), second - lead


@cocotb.test()
async def test_latency(dut):
    tb, sb, rng = await setup(dut, seed=41)
    errors = []
    await tb.set_route(40, [2], delete=False)
    await tb.set_route(41, [3], delete=True)
    await tb.port_ctrl(1, guard=True)
    status = await schedule_all(tb)
    if not status & REGS.STATUS_SYNCED or status & REGS.STATUS_SWAP_PENDING:
        errors.append(f"slot engine not ready for the measurement, STATUS {status:#x}")
    results = []
    for name, address, output, fast in [
        ("kept logical address", 40, 2, False),
        ("kept logical address, next character at once", 40, 2, True),
        ("deleted path address, next character in the following cycle", 4, 4, True),
        ("deleted logical address, next character in the following cycle", 41, 3, True),
    ]:
        latency, gap = await measure(tb, sb, rng, 1, address, output, fast)
        results.append((name, latency, gap))
        tb.log.info(f"latency, {name}: {latency} cycles (second character {gap} cycles after the address)")
        if latency is None or latency > LIMIT:
            errors.append(f"latency, {name}: {latency} cycles, limit {LIMIT}")
        if fast and gap != 1:
            errors.append(f"{name}: second character accepted {gap} cycles after the address, not 1")
    summary = sb.check()
    errors += sb.errors
    if summary["delivered"] != 4:
        errors.append(f"{summary['delivered']} packets delivered, expected 4")
    # every row allows every port, so the model's published row is the full mask
    full = (1 << tb.local_port) - 1
    errors += guard_violations(sb.expected.values(), {1}, lambda c: full, lambda c: True)
    guard = await tb.global_counters()
    for name in ("GUARD_SLOT", "GUARD_UNSYNC", "GUARD_TOKEN", "SPILL_WINDOW"):
        if guard[name]:
            errors.append(f"{name} = {guard[name]} during the latency runs")
    finish(tb, errors)
