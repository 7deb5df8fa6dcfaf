import cocotb

from common import finish, setup, spill_checks


@cocotb.test()
async def test_all_ports(dut):
    """Every link sends to every other link and to the local node by path
    address, and one logical address per port with its header kept."""
    tb, sb, rng = await setup(dut, seed=21)
    n = tb.n
    for port in range(1, tb.local_port + 1):
        await tb.set_route(100 + port, [port])
    for link in range(1, n + 1):
        targets = [p for p in range(1, tb.local_port + 1) if p != link]
        rng.shuffle(targets)
        for target in targets:
            sb.send_link(link, target, rng.randint(3, 12), rng)
        sb.send_link(link, 100 + (link % tb.local_port) + 1, 6, rng)
    for target in range(1, n + 1):
        seq, chars = sb.payload(tb.local_port, target, 8, rng)
        sb.add(tb.local_port, seq, chars)
        await tb.ln_send(0, chars)
    end = await tb.idle(timeout=600000)
    summary = sb.check()
    errors = list(sb.errors)
    want = n * tb.local_port + n
    tb.log.info(f"{summary['delivered']} deliveries of {want} by cycle {end}")
    if summary["delivered"] != want:
        errors.append(f"{summary['delivered']} deliveries, expected {want}")
    errors += await spill_checks(tb, summary)
    for port in range(1, n + 1):
        if sb.reset_eeps.get(port, 0) != 1:
            errors.append(f"output {port}: {sb.reset_eeps.get(port, 0)} reset EEPs, expected 1")
    finish(tb, errors)
