import cocotb
from cocotb.triggers import ClockCycles

from common import finish, setup
from sywmodel import REGS, DataRecord, build_frame
from sywtb import EOP
from tunnel_common import compare_link, idle_free_errors, port26_errors
from tunnel_corner import receiver_errors, receiver_setup

EVENTS = 300


async def send_back_to_back(remote, record_lists):
    """Frames queued at the MAC together, so each starts in the cycle after
    the one before ends, as far as the delivery rate allows."""
    tb = remote.tb
    config = tb.tunnel
    for records in record_lists:
        data = build_frame(config, remote.sequence, records, dst=config.local, src=config.remote,
                           session=remote.session)
        remote.sequence = (remote.sequence + 1) & 0xFFFF
        remote.model.frame(data)
        await tb.mac_rx.send(data)
    await tb.mac_rx.wait()


async def settle(tb):
    # events are counted one a cycle after the commit
    await tb.idle(timeout=60000, quiet=400)
    await ClockCycles(tb.dut.clk, 2 * EVENTS)


async def counter_step_errors(tb, step, want):
    errors = []
    counters = await tb.global_counters()
    for counter, value in want.items():
        if counters[counter] != value:
            errors.append(f"{step}: {counter} {counters[counter]}, expected {value}")
    if "RX_EEP_END" in want:
        eep = await tb.read(REGS.PCNT_EEP(tb.tunnel_port))
        if eep != want["RX_EEP_END"]:
            errors.append(f"{step}: port {tb.tunnel_port} EEP {eep}, expected {want['RX_EEP_END']}")
    tb.log.info(f"{step}: " + ", ".join(f"{n} {v}" for n, v in counters.items()
                                        if n.startswith("RX_") and v))
    return errors


def orphans(tb):
    """Zero-length last segments without a first, from every source port in
    turn. None of the sources has a packet open."""
    return [DataRecord(index % (tb.n + 1) + 1, b"", first=False, last=True)
            for index in range(EVENTS)]


@cocotb.test()
async def test_orphan_count(dut):
    """One good frame of 300 continuation records whose sources have no open
    packet, then two such frames back to back. RX_ORPHAN must rise by 300
    for each."""
    tb, rng, remote, errors = await receiver_setup(dut, 131)
    records = orphans(tb)

    await remote.send(records)
    await settle(tb)
    if remote.model.counts.get("orphan") != EVENTS:
        errors.append(f"the model counts {remote.model.counts} for one frame")
    errors += await counter_step_errors(tb, "one frame", {"RX_FRAME": 1, "RX_ORPHAN": EVENTS})

    await send_back_to_back(remote, [records, orphans(tb)])
    await settle(tb)
    errors += await counter_step_errors(tb, "back to back", {"RX_FRAME": 3, "RX_ORPHAN": 3 * EVENTS})
    errors += await receiver_errors(tb, remote)
    finish(tb, errors)


def ended_by_first(tb, rng, source):
    """300 first segments of one source, each of one character for the
    links in turn, so that each ends the packet before it with EEP. A last
    segment closes the final packet."""
    records = [DataRecord(source, bytes([40 + index % tb.n]), first=True, last=False)
               for index in range(EVENTS)]
    records.append(DataRecord(source, bytes([rng.randrange(256)]), first=False, last=True))
    return records


@cocotb.test()
async def test_eep_end_count(dut):
    """One good frame in which 299 packets are ended with EEP by a later
    first segment of their source, then two such frames back to back.
    RX_EEP_END and port 26's EEP counter must rise by 299 for each, and every
    cut packet must leave with its one character and an EEP."""
    tb, rng, remote, errors = await receiver_setup(dut, 132)
    ends = EVENTS - 1

    await remote.send(ended_by_first(tb, rng, 3))
    await settle(tb)
    if remote.model.counts.get("eep_end") != ends:
        errors.append(f"the model counts {remote.model.counts} for one frame")
    errors += await counter_step_errors(tb, "one frame", {"RX_FRAME": 1, "RX_EEP_END": ends})

    await send_back_to_back(remote, [ended_by_first(tb, rng, 2), ended_by_first(tb, rng, 5)])
    await settle(tb)
    errors += await counter_step_errors(tb, "back to back", {"RX_FRAME": 3, "RX_EEP_END": 3 * ends})
    for link in range(1, tb.n + 1):
        compare_link(tb, link, remote.expected(link), errors, "packets ended by a first segment")
    errors += await receiver_errors(tb, remote)
    finish(tb, errors)


@cocotb.test()
async def test_queue_drop_count(dut):
    """Queue 2 is limited to one cell, the reserve cell it always holds, so
    every first segment with data for it is refused. One frame carries 300
    whole packets for it, then two such frames come back to back.
    RX_QUEUE_DROP must rise by 300 for each, and no packet may leave. With
    the limit back at its reset value a packet passes again."""
    tb, rng, remote, errors = await receiver_setup(dut, 133)
    await tb.write(REGS.PORT_QUEUE_LIMIT(2), 1)

    def refused():
        return [DataRecord(index % (tb.n + 1) + 1, bytes([41, rng.randrange(256)]))
                for index in range(EVENTS)]

    await remote.send(refused())
    await settle(tb)
    errors += await counter_step_errors(tb, "one frame", {"RX_FRAME": 1, "RX_QUEUE_DROP": EVENTS})

    await send_back_to_back(remote, [refused(), refused()])
    await settle(tb)
    errors += await counter_step_errors(tb, "back to back", {"RX_FRAME": 3, "RX_QUEUE_DROP": 3 * EVENTS})

    await tb.write(REGS.PORT_QUEUE_LIMIT(2), 256)
    passing = bytes([41] + [rng.randrange(256) for _ in range(20)])
    await remote.send([DataRecord(3, passing)])
    await tb.idle(timeout=40000, quiet=400)
    compare_link(tb, 2, [(list(passing), EOP)], errors, "queue limit")
    counters = await tb.global_counters()
    want = {"RX_FRAME": 4, "RX_QUEUE_DROP": 3 * EVENTS}
    for name, value in counters.items():
        if name.startswith("RX_") and value != want.get(name, 0):
            errors.append(f"counter {name}: {value}, expected {want.get(name, 0)}")
    errors += await port26_errors(tb, counters)
    errors += await idle_free_errors(tb)
    finish(tb, errors)
