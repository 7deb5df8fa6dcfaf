import cocotb
from cocotb.triggers import ClockCycles

from common import finish, setup, spill_checks
from sywtb.mac import CLOCK_HZ, FRAME_OVERHEAD, LINE_RATE
from tunnel_common import (
    DATA_CYCLES,
    END_CYCLES,
    WINDOW,
    busy_fraction,
    port26_errors,
    take_frames,
    tunnel_on,
)

PACKET_CHARS = 64
PACKET_CYCLES = PACKET_CHARS * DATA_CYCLES + END_CYCLES
PACKETS_PER_LINK = int((WINDOW + 2 * PACKET_CYCLES) // PACKET_CYCLES)
RATE_LIMIT = 0.99


async def transmit_target(dut, count):
    tb, sb, rng = await setup(dut, seed=60 + count)
    errors = []
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set")
    links = list(range(1, count + 1))

    # back-to-back 64-character packets, path address 26 first
    entries = {link: [] for link in links}
    for _ in range(PACKETS_PER_LINK):
        for link in links:
            entries[link].append(sb.send_link(link, tb.tunnel_port, PACKET_CHARS - 1, rng))
    start = tb.cycle
    await ClockCycles(tb.dut.clk, WINDOW + 2000)

    # accepted rate over 100 us from each link's first character
    rates = {}
    for link in links:
        accepted = [a for entry in entries[link] for a in entry.link_packet.accepted]
        first = accepted[0][0]
        rates[link] = busy_fraction(accepted, first, first + WINDOW)
    low = min(rates, key=rates.get)
    tb.log.info(
        f"{count} links: accepted rate min {rates[low]:.4f} (link {low}), "
        f"max {max(rates.values()):.4f}, mean {sum(rates.values()) / count:.4f} of line rate"
    )
    for link, rate in rates.items():
        if rate < RATE_LIMIT:
            errors.append(f"link {link}: accepted {rate:.4f} of line rate over 100 us")

    await tb.idle(timeout=4 * WINDOW, quiet=1500)
    frames = take_frames(tb, sb.tunnel_checker)

    # frame figures
    in_window = [(c, d) for c, d in frames if start <= c < start + WINDOW]
    wire = sum(len(d) + FRAME_OVERHEAD for _, d in in_window)
    mac_bytes_per_cycle = LINE_RATE / 8 / CLOCK_HZ
    sizes = [len(d) for _, d in frames]
    tb.log.info(
        f"{len(frames)} frames, {len(in_window)} in the first 100 us, size min {min(sizes)} "
        f"mean {sum(sizes) / len(sizes):.1f} max {max(sizes)} bytes, MAC busy "
        f"{wire / (WINDOW * mac_bytes_per_cycle):.4f} in the first 100 us "
        f"(frame, FCS, preamble and gap)"
    )

    total = count * PACKETS_PER_LINK
    summary = sb.check()
    errors += sb.errors
    tb.log.info(f"{summary['delivered']} of {total} packets decoded from the frames")
    if summary["delivered"] != total:
        errors.append(f"{summary['delivered']} packets decoded from the frames, {total} sent")
    counter_errors, counters = await tb.expect_counters({"TX_FRAME": len(frames)})
    errors += counter_errors
    tb.log.info(f"TX_FRAME {counters['TX_FRAME']}, TX_SPILL {counters['TX_SPILL']}")
    errors += await spill_checks(tb, summary)
    errors += await port26_errors(tb, counters)
    finish(tb, errors)


@cocotb.test()
async def test_transmit_24_links(dut):
    await transmit_target(dut, 24)


@cocotb.test()
async def test_transmit_4_links(dut):
    await transmit_target(dut, 4)


@cocotb.test()
async def test_transmit_1_link(dut):
    await transmit_target(dut, 1)
