import random

import cocotb

from port_env import (
    EEP,
    EOP,
    EV_ADDR,
    EV_DENIED,
    EV_EEP,
    EV_NAMES,
    EV_NO_MEMBER,
    EV_TABLE,
    EV_TIMEOUT,
    EV_UNMAPPED,
    EV_W,
    EV_WINDOW,
    ALL_WINDOWS,
    N_PORTS,
    SLOTS,
    WIN_PORT,
    Entry,
    Env,
    packet_chars,
)

ALL = (1 << N_PORTS) - 1


def check_delivery(env, slot, sent):
    """Compare what left the port with the outcome of each sent packet."""
    expected_packets = []
    expected_events = [0] * EV_W
    for chars in sent:
        outcome = env.expect(slot, chars[0])
        if outcome[0] == "spill":
            expected_events[outcome[1]] += 1
            continue
        _, mask, multi, delete = outcome
        body = chars[1:] if delete else chars
        expected_packets.append((mask, multi, body))
    seen = [(p["mask"], p["multi"], p["chars"]) for p in env.packets[slot]]
    assert seen == expected_packets, f"slot {slot}: delivered {seen}, expected {expected_packets}"
    counts = env.event_counts(slot)
    spills = [e for e in range(EV_W) if e != EV_EEP]
    assert [counts[e] for e in spills] == [expected_events[e] for e in spills], \
        f"slot {slot}: spill events {counts}, expected {expected_events}"


async def standard_table(env):
    table = {
        32: Entry(0b000010),  # unicast to port 2, kept
        33: Entry(0b000100, delete=True),  # unicast to port 3, deleted
        40: Entry(0b000110),  # group of ports 2 and 3
        41: Entry(0b001100, multi=True),  # distribution to ports 3 and 4
        42: Entry(0b000000),  # valid with zero mask
        43: Entry(0b000100, valid=False),
        44: Entry(0b011000),  # group of ports 4 and 5
        45: Entry(0b110000),  # group of ports 5 and 6
        200: Entry(0b100000, delete=True),  # tunnel
        255: Entry(0b010001),  # group of ports 1 and 5
    }
    await env.write_table(table)


async def random_table(env, rng):
    """About 70 % of the logical addresses mapped, with random ports and flags."""
    table = {}
    for address in range(32, 256):
        if rng.random() < 0.7:
            table[address] = Entry(rng.randrange(0, 1 << N_PORTS), rng.random() < 0.5,
                                   rng.random() < 0.2, rng.random() < 0.9)
    await env.write_table(table)


@cocotb.test()
async def decode_and_spill(dut):
    """Every address class, each spill reason with its event, deletion."""
    env = Env(dut, seed=11)
    await env.start()
    await standard_table(env)
    env.allowed[0] = ALL & ~0b001000  # port 1 may not reach port 4
    env.running = ALL & ~0b111000  # ports 4 to 6 down
    rng = random.Random(3)
    addresses = [0, 1, 2, 3, 4, 5, 6, 7, 31, 32, 33, 40, 41, 42, 43, 44, 45, 200, 255, 100]
    sent = []
    for address in addresses:
        chars = packet_chars(address, rng.randrange(1, 6), rng.choice([EOP, EEP]), rng)
        sent.append(chars)
        env.send(0, chars)
        env.send(0, [EOP])  # empty packet, dropped uncounted
    await env.run_until_idle()
    check_delivery(env, 0, sent)
    counts = env.event_counts(0)
    dut._log.info("spill events by reason: %s", dict(zip(EV_NAMES, counts)))
    for reason in (EV_ADDR, EV_UNMAPPED, EV_DENIED, EV_NO_MEMBER):
        assert counts[reason] > 0, f"no {EV_NAMES[reason]} spill seen"
    assert len(env.lead_pulses[0]) == len(sent), "lead_valid count differs from packets"


@cocotb.test()
async def table_error_spill(dut):
    """A lookup answered with a table error spills its packet with the
    table-error event only; path addresses do not look up and are unaffected."""
    env = Env(dut, seed=12)
    await env.start()
    await standard_table(env)
    env.table_error = [1, 0, 1]
    rng = random.Random(4)
    addresses = [32, 33, 40, 41, 42, 43, 200, 255, 100, 2, 3, 0, 31]
    sent = {0: [], 1: [], 2: []}
    for slot in range(3):
        for address in addresses:
            chars = packet_chars(address, rng.randrange(1, 5), rng.choice([EOP, EEP]), rng)
            sent[slot].append(chars)
            env.send(slot, chars)
    await env.run_until_idle()
    for slot in range(3):
        check_delivery(env, slot, sent[slot])
    logical = len([a for a in addresses if a >= 32])
    assert env.event_counts(0)[EV_TABLE] == logical
    assert env.event_counts(2)[EV_TABLE] == logical
    assert env.event_counts(1)[EV_TABLE] == 0
    assert env.event_counts(0)[EV_UNMAPPED] == 0 and env.event_counts(1)[EV_UNMAPPED] > 0

    # the fault gone, the same addresses route again
    env.table_error = [0, 0, 0]
    env.packets = [[] for _ in range(3)]
    env.events = []
    for address in addresses:
        env.send(0, packet_chars(address, 2, EOP, rng))
    await env.run_until_idle()
    assert env.event_counts(0)[EV_TABLE] == 0


# released-mode pipeline in cycles after the address character is accepted
FIFO_CYCLES = 1  # at the fifo head in the next cycle
DECODE_CYCLES = 1  # decoded in the idle state
LOOKUP_CYCLES = 1  # lookup presented and taken at once
RESPONSE_CYCLES = 2  # response in the second cycle after the lookup is taken
GRANT_CYCLES = 1  # the bench grants the request of the previous cycle
LATENCY_CASES = (
    ("kept logical", 50, True, False),
    ("deleted path", 2, False, True),
    ("deleted logical", 51, True, True),
)


def released_latency(logical, deleted, wait=0):
    """(request, grant, first transfer) offsets from the address character,
    `wait` cycles added at the head before the decode."""
    request = FIFO_CYCLES + wait + DECODE_CYCLES + (LOOKUP_CYCLES + RESPONSE_CYCLES if logical else 0)
    grant = request + GRANT_CYCLES
    return request, grant, grant + int(deleted)


async def measure_latency(env, slot, address):
    start = len(env.packets[slot])
    env.send(slot, [address, 0x11, 0x22, EOP])
    await env.run_until_idle()
    accept_cycle = [c for c, ch in env.accepted[slot] if ch == address][-1]
    packet = env.packets[slot][start]
    return (packet["request_cycle"] - accept_cycle, packet["grant_cycle"] - accept_cycle,
            packet["first_cycle"] - accept_cycle)


@cocotb.test()
async def latency(dut):
    """First character transfer after the address character is accepted, in
    the released mode exactly the cycles of the pipeline."""
    env = Env(dut, seed=5)
    await env.start()
    await env.write_table({50: Entry(0b000010), 51: Entry(0b000010, delete=True)})
    for name, address, logical, deleted in LATENCY_CASES:
        seen = await measure_latency(env, 0, address)
        dut._log.info("%s: request in cycle %d, grant in cycle %d, first character transferred in cycle %d",
                      name, *seen)
        expected = released_latency(logical, deleted)
        assert seen == expected, f"{name}: {seen}, expected {expected}"
        # the crossbar adds two cycles to the output: the block target is 10
        dut._log.info("%s: output valid by cycle %d with a two-cycle crossbar", name, seen[2] + 2)


@cocotb.test()
async def head_of_line_timeout(dut):
    """Spill between (HOL-1)x64 and HOLx64 cycles after the first request."""
    env = Env(dut, seed=7)
    await env.start()
    env.grant_enable[0] = False
    for hol in (1, 2, 3, 5):
        env.hol[0] = hol
        first = len(env.events)
        env.send(0, [3, 1, 2, EOP])
        await env.run(hol * 64 + 20)
        timeouts = [e for e in env.events[first:] if e[2] == EV_TIMEOUT]
        assert len(timeouts) == 1, f"HOL {hol}: {len(timeouts)} timeouts"
        request = env.first_request[0] if env.first_request[0] is not None else None
        requests = [c for c in env.request_cycles[0] if c <= timeouts[0][0]]
        start = requests[0]
        env.request_cycles[0] = []
        env.first_request[0] = None
        waited = timeouts[0][0] - 1 - start  # the event is registered
        dut._log.info("HOL %d: spilled %d cycles after the first request", hol, waited)
        assert (hol - 1) * 64 <= waited <= hol * 64, f"HOL {hol}: waited {waited}"
        assert not env.queue[0]
    assert not env.packets[0]

    # zero disables the timer
    env.hol[0] = 0
    env.send(0, [3, 1, EOP])
    await env.run(600)
    assert not [e for e in env.events if e[2] == EV_TIMEOUT and e[0] > env.cycle - 600]
    env.grant_enable[0] = True
    await env.run_until_idle()
    assert len(env.packets[0]) == 1


@cocotb.test()
async def timeout_grant_race(dut):
    """A grant in the cycle of the timeout wins."""
    env = Env(dut, seed=8)
    await env.start()
    env.hol[0] = 2
    env.grant_enable[0] = False
    env.send(0, [3, 7, EOP])
    await env.run(200)
    spill = [e for e in env.events if e[2] == EV_TIMEOUT][0][0] - 1
    offset = spill - env.request_cycles[0][0]

    # same timing from a fresh reset, granted for the request of the cycle
    # before the spill, so the grant lands in the spill cycle
    env2 = Env(dut, seed=8)
    await env2.reset()
    env2.hol[0] = 2
    target = {}

    def policy(slot, cycle):
        if "start" not in target and env2.request_cycles[0]:
            target["start"] = env2.request_cycles[0][0]
        return "start" in target and cycle == target["start"] + offset

    env2.grant_policy = policy
    env2.send(0, [3, 7, EOP])
    await env2.run(200)
    dut._log.info("timeout %d cycles after the request, grant placed in that cycle", offset)
    assert [p["chars"] for p in env2.packets[0]] == [[7, EOP]], env2.packets[0]
    assert not [e for e in env2.events if e[2] == EV_TIMEOUT]


@cocotb.test()
async def window_spill(dut):
    """Link port: a request ready while its start window is closed is spilled."""
    env = Env(dut, seed=9)
    await env.start()
    env.windows[0] = ALL_WINDOWS & ~(1 << WIN_PORT)
    env.send(0, [3, 1, 2, EOP])
    await env.run(30)
    assert env.event_counts(0)[EV_WINDOW] == 1
    assert not env.request_cycles[0], "request presented while the port window was closed"
    env.windows[0] = ALL_WINDOWS

    # window closes while the request waits for a busy output
    env.grant_enable[0] = False
    env.send(0, [3, 4, EOP])
    await env.run(10)
    env.windows[0] = ALL_WINDOWS & ~(1 << WIN_PORT)
    await env.run(10)
    assert env.event_counts(0)[EV_WINDOW] == 2
    env.windows[0] = ALL_WINDOWS
    env.grant_enable[0] = True
    env.send(0, [3, 5, EOP])
    await env.run_until_idle()
    assert [p["chars"] for p in env.packets[0]] == [[5, EOP]]
    assert sum(env.event_counts(0)[:6]) == 2


@cocotb.test()
async def link_error_and_stop(dut):
    """EEP appended on a link error or stop inside a packet, counted once."""
    env = Env(dut, seed=10)
    await env.start()
    env.send(0, [3, 1, 2])
    await env.run(5)
    env.link_error[0] = 1
    await env.step()
    env.link_error[0] = 0
    env.send(0, [3, 9, EOP])  # a new packet after the error
    await env.run_until_idle()
    assert [p["chars"] for p in env.packets[0]] == [[1, 2, EEP], [9, EOP]], env.packets[0]
    assert env.event_counts(0)[EV_EEP] == 1

    # link stop inside a packet, with the output held so the fifo fills
    env.grant_enable[0] = False
    env.send(0, [3] + list(range(10, 20)))
    await env.run(20)
    env.link_running[0] = 0
    # the codec holds nothing back once its link stops
    env.queue[0].clear()
    taken = [ch for _, ch in env.accepted[0][-11:] if 10 <= ch < 20]
    await env.run(3)
    assert env.event_counts(0)[EV_EEP] == 1, "EEP counted before it had room"
    env.grant_enable[0] = True
    await env.run(40)
    env.link_running[0] = 1
    env.send(0, [4, 33, EOP])
    await env.run_until_idle()
    assert [p["chars"] for p in env.packets[0]][2:] == [taken + [EEP], [33, EOP]], env.packets[0]
    assert env.event_counts(0)[EV_EEP] == 2

    # error between packets does nothing
    env.link_error[0] = 1
    await env.step()
    env.link_error[0] = 0
    await env.run(10)
    assert env.event_counts(0)[EV_EEP] == 2


async def pulse_error_with(env, slot, chars):
    """Error pulse in the cycle in which `chars` are first offered. Returns
    the cycle of the pulse."""
    env.link_error[slot] = 1
    env.send(slot, chars)
    cycle = env.cycle
    await env.step()
    env.link_error[slot] = 0
    return cycle


@cocotb.test()
async def link_error_next_packet(dut):
    """A character accepted in the cycle of an error pulse starts the next packet."""
    env = Env(dut, seed=18)
    await env.start()

    # next leading character taken in the error cycle
    env.send(0, [3, 1, 2])
    await env.run(5)
    cycle = await pulse_error_with(env, 0, [3, 9, EOP])
    assert env.accepted[0][-1] == (cycle, 3), "leading character not taken in the error cycle"
    assert env.lead_pulses[0][-1] == cycle
    await env.run_until_idle()
    assert [p["chars"] for p in env.packets[0]] == [[1, 2, EEP], [9, EOP]], env.packets[0]
    assert env.event_counts(0)[EV_EEP] == 1

    # an end marker in the error cycle is an empty packet
    env.send(0, [4, 1, 2])
    await env.run(5)
    cycle = await pulse_error_with(env, 0, [EOP])
    assert env.accepted[0][-1] == (cycle, EOP)
    env.send(0, [4, 5, EOP])
    await env.run_until_idle()
    assert [p["chars"] for p in env.packets[0]][2:] == [[1, 2, EEP], [5, EOP]], env.packets[0]
    assert env.event_counts(0)[EV_EEP] == 2

    # a second pulse closes the packet that the first one started
    env.send(0, [3, 1, 2])
    await env.run(5)
    cycle = await pulse_error_with(env, 0, [2])
    assert env.accepted[0][-1] == (cycle, 2)
    await pulse_error_with(env, 0, [])
    env.send(0, [3, 7, EOP])
    await env.run_until_idle()
    assert [p["chars"] for p in env.packets[0]][4:] == [[1, 2, EEP], [EEP], [7, EOP]], env.packets[0]
    assert [p["mask"] for p in env.packets[0]][4:] == [0b100, 0b010, 0b100]
    assert env.event_counts(0)[EV_EEP] == 4

    # fifo full after the EEP, so the new leading character waits for room
    env.grant_enable[0] = False
    env.send(0, [3] + list(range(10, 16)))
    await env.run(20)
    assert not env.queue[0]
    cycle = await pulse_error_with(env, 0, [4, 9, EOP])
    assert env.accepted[0][-1] == (cycle, 4)
    await env.run(10)
    env.grant_enable[0] = True
    await env.run_until_idle()
    assert [p["chars"] for p in env.packets[0]][7:] == [list(range(10, 16)) + [EEP], [9, EOP]], env.packets[0]
    assert [p["mask"] for p in env.packets[0]][7:] == [0b100, 0b1000]
    assert env.event_counts(0)[EV_EEP] == 5

    # the same with the fifo full at the pulse: the EEP waits, then the packet
    env.grant_enable[0] = False
    env.send(0, [3] + list(range(20, 30)))
    await env.run(20)
    assert env.stalled[0]
    env.queue[0].clear()
    await pulse_error_with(env, 0, [])
    taken = [ch for _, ch in env.accepted[0] if 20 <= ch < 30]
    env.send(0, [4, 8, EOP])
    await env.run(5)
    env.grant_enable[0] = True
    await env.run_until_idle()
    assert [p["chars"] for p in env.packets[0]][9:] == [taken + [EEP], [8, EOP]], env.packets[0]
    assert env.event_counts(0)[EV_EEP] == 6
    assert sum(env.event_counts(0)[:6]) == 0


async def run_until_accepted(env, slot, count, limit=50):
    """Step until `slot` has accepted `count` characters in all."""
    for _ in range(limit):
        if len(env.accepted[slot]) >= count:
            return
        await env.step()
    raise AssertionError(f"slot {slot}: {len(env.accepted[slot])} characters accepted, expected {count}")


@cocotb.test()
async def packet_while_stopped(dut):
    """A packet started while the link does not run is kept whole, and only the stop closes the open one."""
    env = Env(dut, seed=19)
    await env.start()
    await env.write_table({40: Entry(0b000001)})
    slot = 1
    expected = []
    eeps = 0

    # the codec drops the rest of a packet at the stop and offers the next
    # packet's address while stopped, either in the stop cycle or two later
    for delay in (0, 2):
        env.send(slot, [40, 1, 2, 3, 4, EOP])
        await run_until_accepted(env, slot, len(env.accepted[slot]) + 2)
        env.queue[slot].clear()
        env.link_running[slot] = 0
        await env.run(delay)
        env.send(slot, [40])
        await env.run(6)
        assert not env.queue[slot], "address not accepted while the link was stopped"
        env.link_running[slot] = 1
        env.send(slot, [5, 6, 7, 8, EOP])
        await env.run_until_idle()
        expected += [[40, 1, EEP], [40, 5, 6, 7, 8, EOP]]
        eeps += 1
        assert [p["chars"] for p in env.packets[slot]] == expected, env.packets[slot]
        assert env.event_counts(slot)[EV_EEP] == eeps

    # a whole packet delivered while stopped, between packets
    env.link_running[slot] = 0
    await env.run(3)
    env.send(slot, [40, 5, 6, 7, 8, EOP])
    await env.run_until_idle()
    expected.append([40, 5, 6, 7, 8, EOP])
    assert [p["chars"] for p in env.packets[slot]] == expected, env.packets[slot]
    assert env.event_counts(slot)[EV_EEP] == eeps
    env.link_running[slot] = 1
    await env.run(10)

    assert all(p["mask"] == 0b000001 and not p["multi"] for p in env.packets[slot]), env.packets[slot]
    assert sum(env.event_counts(slot)) == eeps, env.event_counts(slot)
    assert env.event_counts(0) == [0] * EV_W


@cocotb.test()
async def reset_discard(dut):
    """A link running in the first cycle after reset drops up to its first end marker."""
    env = Env(dut, seed=12)
    await env.start(running_at_reset=True)
    env.send(0, [0x55, 0x66, EOP, 3, 1, EOP])
    env.send(1, [3, 2, EOP])
    await env.run_until_idle()
    assert [p["chars"] for p in env.packets[0]] == [[1, EOP]]
    assert env.packets[1] == [], "a packet starting on a running link after reset is discarded"
    assert all(c == [0] * EV_W for c in (env.event_counts(0), env.event_counts(1)))

    # a stopped link clears the discard
    env2 = Env(dut, seed=13)
    await env2.reset(running_at_reset=True)
    env2.link_running[0] = 0
    await env2.run(2)
    env2.link_running[0] = 1
    env2.send(0, [3, 1, EOP])
    await env2.run_until_idle()
    assert [p["chars"] for p in env2.packets[0]] == [[1, EOP]]

    # a link not running after reset keeps its first packet
    env3 = Env(dut, seed=14)
    await env3.reset(running_at_reset=False)
    env3.link_running = [1, 1, 1]
    env3.send(0, [3, 1, EOP])
    await env3.run_until_idle()
    assert [p["chars"] for p in env3.packets[0]] == [[1, EOP]]


@cocotb.test()
async def reset_discard_ended(dut):
    """An error pulse or the link stopping ends the reset discard, and the character accepted then starts a packet."""
    env = Env(dut)
    pulses = []

    def pulse_at(count, signal):
        # the link event falls in the cycle the tail's next character is offered
        def hook(e):
            due = len(e.accepted[0]) == count and not pulses
            if signal == "error":
                e.link_error[0] = int(due)
            elif due:
                e.link_running[0] = 0
            if due:
                pulses.append(e.cycle)
        return hook

    cases = [
        # event, characters after reset, expected packets at port 1
        ("error", [0x55, 0x66, 40, 1, 2, EOP, 40, 3, EOP], [[40, 1, 2, EOP], [40, 3, EOP]]),
        ("stop", [0x55, 0x66, 40, 5, 6, EOP, 40, 7, EOP], [[40, 5, 6, EOP], [40, 7, EOP]]),
        ("error", [0x55, 0x66, EOP, 40, 8, EOP], [[40, 8, EOP]]),
    ]
    for number, (signal, chars, expected) in enumerate(cases):
        if number == 0:
            await env.start(running_at_reset=True)
        else:
            env = Env(dut, seed=20 + number)
            await env.reset(running_at_reset=True)
        await env.write_table({40: Entry(0b000001)})
        pulses.clear()
        env.hooks.append(pulse_at(2, signal))
        env.send(0, chars)
        await env.run_until_idle()
        assert len(pulses) == 1, pulses
        assert env.accepted[0][2] == (pulses[0], chars[2]), (env.accepted[0][:3], pulses)
        assert [p["chars"] for p in env.packets[0]] == expected, (signal, env.packets[0])
        assert all(p["mask"] == 0b000001 for p in env.packets[0]), env.packets[0]
        assert env.event_counts(0) == [0] * EV_W, env.event_counts(0)


@cocotb.test()
async def guard_hooks(dut):
    """Verdict discard, cut, and the pkt_* pulses."""
    env = Env(dut, seed=15)
    await env.start()
    env.verdict[0] = 1
    env.send(0, [3, 1, 2, EOP])
    await env.run(15)
    env.verdict[0] = 0
    env.send(0, [3, 4, EOP])
    await env.run_until_idle()
    assert [p["chars"] for p in env.packets[0]] == [[4, EOP]]
    assert sum(env.event_counts(0)) == 0, "a guard discard must not count at the input"

    # cut after three data characters
    def cut_hook(e):
        e.cut[0] = int(e.pkt_counts[0]["char"] - base >= 3 and e.owned[0])

    counts = env.pkt_counts[0]
    base = counts["char"]
    env.hooks.append(cut_hook)
    env.ready_probability[0] = 0.5
    env.send(0, [3] + list(range(1, 9)) + [EOP])
    await env.run_until_idle()
    env.hooks.clear()
    env.cut[0] = 0
    await env.step()
    assert env.packets[0][-1]["chars"] == [1, 2, 3, EEP], env.packets[0][-1]
    assert counts["cut"] == 1

    # a cut with the end marker next passes it unchanged
    base = counts["char"]
    env.hooks.append(cut_hook)
    env.send(0, [3, 1, 2, 3, EOP])
    await env.run_until_idle()
    env.hooks.clear()
    env.cut[0] = 0
    assert env.packets[0][-1]["chars"] == [1, 2, 3, EOP]
    assert counts["cut"] == 1
    assert counts["grant"] == counts["end"] == len(env.packets[0])
    env.send(0, [3, 7, EOP])
    await env.run_until_idle()
    assert env.packets[0][-1]["chars"] == [7, EOP]


@cocotb.test()
async def offer_withdrawal(dut):
    """Port 25: withdrawn offers are abandoned at every stage."""
    env = Env(dut, seed=16)
    await env.start()
    await env.write_table({60: Entry(0b000010), 61: Entry(0b000100, delete=True)})
    local = 2

    for hold in range(0, 8):
        env.grant_enable[local] = False
        env.send(local, [60, 1, 2, EOP])
        await env.run(hold)
        env.offer_enable = False
        await env.step()
        # the node offers another packet instead
        del env.queue[local][:4]
        env.offer_enable = True
        env.grant_enable[local] = True
        env.send(local, [61, 5, EOP])
        await env.run_until_idle()
        assert env.packets[local][-1]["chars"] == [5, EOP], (hold, env.packets[local])
        assert env.packets[local][-1]["mask"] == 0b000100
    assert len(env.packets[local]) == 8
    assert all(ch != 60 for _, ch in env.accepted[local]), "a withdrawn offer was taken"
    assert sum(env.event_counts(local)) == 0

    # start_ok low holds the request back without a spill
    env.windows[local] = 0
    env.send(local, [60, 3, EOP])
    await env.run(50)
    assert not env.request_cycles[local] or env.request_cycles[local][-1] < env.cycle - 50
    env.windows[local] = ALL_WINDOWS
    await env.run_until_idle()
    assert env.packets[local][-1]["chars"] == [60, 3, EOP]
    assert sum(env.event_counts(local)) == 0

    # spills take the offer
    env.send(local, [7, 1, EOP, 60, 4, EOP])
    await env.run_until_idle()
    assert env.event_counts(local)[EV_ADDR] == 1
    assert env.packets[local][-1]["chars"] == [60, 4, EOP]


@cocotb.test()
async def random_traffic(dut):
    """Random packets on both links and the local node with random stalls."""
    env = Env(dut, seed=17)
    await env.start()
    rng = random.Random(99)
    await random_table(env, rng)
    env.allowed[0] = rng.randrange(1 << N_PORTS) | 0b000110
    env.allowed[1] = ALL
    env.allowed[4] = rng.randrange(1 << N_PORTS) | 0b000011
    env.running = rng.randrange(1 << N_PORTS)
    env.ready_probability = [0.6, 0.8, 0.7]
    env.source_gap = [0.3, 0.5, 0.2]
    env.grant_policy = lambda slot, cycle: rng.random() < 0.5
    sent = [[] for _ in range(SLOTS)]
    for _ in range(120):
        for slot in range(SLOTS):
            address = rng.choice([rng.randrange(0, 8), rng.randrange(8, 32), rng.randrange(32, 256),
                                  rng.randrange(32, 256)])
            chars = packet_chars(address, rng.randrange(1, 12), rng.choice([EOP, EOP, EEP]), rng)
            sent[slot].append(chars)
            env.send(slot, chars)
    await env.run_until_idle(limit=60000)
    for slot in range(SLOTS):
        check_delivery(env, slot, sent[slot])
        dut._log.info("slot %d: %d packets sent, %d delivered, events %s", slot, len(sent[slot]),
                      len(env.packets[slot]), env.event_counts(slot))
