import cocotb
from cocotb.triggers import RisingEdge

from common import finish, setup, spill_checks
from sywtb import EOP


async def configure(tb):
    local = tb.local_port
    await tb.set_route(40, [1])
    await tb.set_route(41, [2], delete=True)
    await tb.set_route(42, [3, 4])
    await tb.set_route(43, [1, 2, local], distribution=True, delete=True)
    await tb.set_route(44, [local])
    await tb.set_route(45, [1, 2, 3, 4], delete=True)
    await tb.set_route(46, [3, 4], distribution=True)
    await tb.set_route(47, [4])
    await tb.set_route(50, [2], valid=False)
    await tb.set_allowed(1, [1, 2, 3, local])


ADDRESSES = [1, 2, 3, 4, 5, 40, 41, 42, 43, 44, 45, 46, 47, 40, 41, 42, 45, 0, 9, 50]


async def traffic(tb, sb, rng, packets, local_packets, errors_on=True):
    """Random packets from every link and from local stream 0."""
    for _ in range(packets):
        for link in range(1, tb.n + 1):
            address = rng.choice(ADDRESSES)
            length = rng.choice([3, 4, 5, 8, 16, 30, 64, rng.randint(3, 120)])
            sb.send_link(link, address, length, rng)
    for _ in range(local_packets):
        address = rng.choice([1, 2, 3, 4, 40, 41, 42, 45])
        seq, chars = sb.payload(tb.local_port, address, rng.randint(3, 40), rng)
        sb.add(tb.local_port, seq, chars)
        await tb.ln_send(0, chars)


async def link_errors(tb, rng, count, spacing):
    """Error pulses inside packets (after at least four characters) and
    between packets."""
    for _ in range(count):
        await tb.clocks(rng.randint(spacing // 2, spacing))
        link = rng.randint(1, tb.n)
        source = tb.links.sources[link - 1]
        if rng.random() < 0.7:
            for _ in range(3000):
                packet = source.packet
                if packet is not None and 4 <= len(packet.accepted) < len(packet.chars) - 1:
                    break
                await RisingEdge(tb.dut.clk)
            else:
                continue
        tb.links.error(link)


async def link_stops(tb, rng, count, spacing):
    for _ in range(count):
        await tb.clocks(rng.randint(spacing // 2, spacing))
        link = rng.randint(1, tb.n)
        tb.links.set_running(link, False)
        await tb.clocks(rng.randint(500, 5000))
        tb.links.set_running(link, True)


@cocotb.test()
async def test_random_traffic(dut):
    tb, sb, rng = await setup(dut, seed=cocotb.RANDOM_SEED)
    await configure(tb)
    for link in range(1, tb.n + 1):
        tb.links.sink_pause(link, 0.02, (1, 60))
    tb.ln_rx[0].set_pause_generator(iter(lambda: rng.random() < 0.3, None))

    # phase 1: errors and backpressure, every link running
    await traffic(tb, sb, rng, 25, 20)
    await link_errors(tb, rng, 12, 1500)
    end = await tb.idle(timeout=400000)
    tb.log.info(f"phase 1 settled at cycle {end}")
    summary = sb.check()
    errors = list(sb.errors)
    missing = sb.missing(summary)
    tb.log.info(
        f"phase 1: {summary['delivered']} deliveries, static spills {summary['static_spills']},"
        f" link EEPs {summary['eep_link']}, missing {missing}"
    )
    if missing:
        errors.append(f"phase 1: {missing} deliveries missing with every link running: {summary}")
    errors += await spill_checks(tb, summary)
    reasons = summary["reasons"]
    expected = {
        "SPILL_ADDR": reasons.get("address", 0),
        "SPILL_UNMAPPED": reasons.get("unmapped", 0),
        "SPILL_DENIED": reasons.get("denied", 0),
        "EEP_LINK": sum(summary["eep_link"].values()),
        "LN_PID_DROP": sum(summary["ln_discards"].values()),
    }
    counter_errors, counters = await tb.expect_counters(
        expected, names=list(expected) + ["SPILL_NO_MEMBER", "SPILL_TIMEOUT", "DRAIN", "MCAST_REMOVED"]
    )
    errors += counter_errors
    tb.log.info(f"phase 1 counters {({k: v for k, v in counters.items() if v})}")
    finish(tb, errors)

    # phase 2: link stops as well
    await tb.clear_counters()
    sb.expected.clear()
    for port in range(1, tb.local_port + 1):
        await tb.set_hol(port, 48)
    await traffic(tb, sb, rng, 20, 10)
    stopper = cocotb.start_soon(link_stops(tb, rng, 6, 3000))
    await link_errors(tb, rng, 6, 2000)
    await stopper
    end = await tb.idle(timeout=600000)
    tb.log.info(f"phase 2 settled at cycle {end}")
    summary = sb.check()
    errors = list(sb.errors)
    drains = 0
    for port in range(1, tb.local_port + 1):
        counters = await tb.port_counters(port)
        drains += counters["DRAIN"]
        partial = summary["partial"].get(port, 0)
        if partial > counters["DRAIN"]:
            errors.append(f"output {port}: {partial} packets cut short, DRAIN {counters['DRAIN']}")
    spill_dynamic = 0
    for port in range(1, tb.local_port + 1):
        counters = await tb.port_counters(port)
        spill_dynamic += counters["SPILL"] - summary["static_spills"].get(port, 0)
    whole = sum(summary["whole_missing"].values())
    local_drops = sum(summary["ln_discards"].values())
    counted_drops = await tb.global_counter("LN_PID_DROP")
    tb.log.info(
        f"phase 2: {summary['delivered']} deliveries, {whole} packets never left,"
        f" {spill_dynamic} spills beyond the model's, {drains} drains, partial {summary['partial']},"
        f" LN_PID_DROP {counted_drops} of {local_drops} in the model"
    )

    # a packet the local node would drop either reaches it or is spilled first
    if counted_drops > local_drops:
        errors.append(f"phase 2: LN_PID_DROP {counted_drops}, the model drops {local_drops}")
    if spill_dynamic < 0 or spill_dynamic > whole + local_drops - counted_drops:
        errors.append(
            f"phase 2: {spill_dynamic} dynamic spills for {whole} packets that never left"
            f" and {local_drops - counted_drops} the local node did not drop"
        )
    if whole + local_drops > spill_dynamic + drains + counted_drops:
        errors.append(
            f"phase 2: {whole} packets never left and {local_drops} dropped by the model's local node,"
            f" only {spill_dynamic} spills, {drains} drains and LN_PID_DROP {counted_drops}"
        )
    errors += await spill_checks(tb, summary, exact_dynamic=False)
    finish(tb, errors)
