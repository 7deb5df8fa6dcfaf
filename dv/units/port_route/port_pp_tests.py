import random

import cocotb

from port_env import (
    ALL_WINDOWS,
    EOP,
    EEP,
    EV_EEP,
    EV_TIMEOUT,
    EV_W,
    EV_WINDOW,
    N_PORTS,
    VERDICT_CLASS,
    VERDICT_PASS,
    VERDICT_SLOT,
    VERDICT_TOKEN,
    VERDICT_UNCLASSIFIED,
    VERDICT_UNSYNC,
    WIN_NONE,
    WIN_PORT,
    Entry,
    Env,
    packet_chars,
)
from port_tests import LATENCY_CASES, measure_latency, random_table, released_latency, standard_table

DISCARDS = (VERDICT_SLOT, VERDICT_UNSYNC, VERDICT_TOKEN, VERDICT_CLASS, VERDICT_UNCLASSIFIED)
PASS_SELECTS = (0, 1, 2, 3, WIN_NONE)


def plan_rule(plan, default=(VERDICT_PASS, 0, 1)):
    """Result rule that hands out (verdict, select, delay) in packet order."""

    def rule(packet):
        return plan.pop(0) if plan else default

    return rule


def check_pp_delivery(env, slot, sent):
    """Delivered packets, window selects, spill events and result pops of one
    link slot against the packets the stand-in framed and the results it gave."""
    framed = env.guard[slot].packets
    assert [p["chars"] for p in framed] == [c for c in sent if c[0] & 0x100 == 0], \
        f"slot {slot}: framed packets differ from the sent ones"
    expected = []
    events = [0] * EV_W
    for packet in framed:
        if packet["stamped"]:
            assert packet["pop_cycle"] is not None, f"slot {slot}: packet {packet['number']} took no result"
            verdict, select, _ = packet["result"]
            if verdict != VERDICT_PASS:
                continue
        else:
            assert packet["pop_cycle"] is None
            select = WIN_PORT
        outcome = env.expect(slot, packet["chars"][0])
        if outcome[0] == "spill":
            events[outcome[1]] += 1
            continue
        _, mask, multi, delete = outcome
        body = packet["chars"][1:] if delete else packet["chars"]
        expected.append((mask, multi, body, select, packet))
    seen = [(p["mask"], p["multi"], p["chars"], p["window"]) for p in env.packets[slot]]
    assert seen == [e[:4] for e in expected], f"slot {slot}: delivered {seen}, expected {[e[:4] for e in expected]}"
    for delivered, (*_, packet) in zip(env.packets[slot], expected):
        if packet["stamped"]:
            assert delivered["request_cycle"] > packet["pop_cycle"], \
                f"slot {slot}: packet {packet['number']} requested before its result"
    counts = env.event_counts(slot)
    spills = [e for e in range(EV_W) if e != EV_EEP]
    assert [counts[e] for e in spills] == [events[e] for e in spills], \
        f"slot {slot}: spill events {counts}, expected {events}"
    stamped = sum(p["stamped"] for p in framed)
    taken = len(env.guard[slot].pops)
    assert taken == stamped, f"slot {slot}: {taken} results taken, {stamped} due"
    assert not env.guard[slot].queue


@cocotb.test()
async def pp_pass_and_discard(dut):
    """Stamped packets passed with each select or discarded for each reason,
    beside released traffic on the other link."""
    env = Env(dut, seed=21)
    await env.start()
    await standard_table(env)
    rng = random.Random(21)
    plan = []
    sent = [[], []]
    results = [(v, rng.randrange(4), 1) for v in DISCARDS] + [(VERDICT_PASS, s, 1) for s in PASS_SELECTS]
    results += [(VERDICT_PASS, s, rng.randrange(1, 12)) for s in PASS_SELECTS]
    results += [(rng.choice(DISCARDS), 0, rng.randrange(1, 12)) for _ in range(4)]
    rng.shuffle(results)
    env.guard[0].per_protocol = True
    env.guard[0].rule = plan_rule(plan)
    for result in results:
        plan.append(result)
        chars = packet_chars(rng.choice([2, 3, 4, 32, 33, 40, 41, 200, 7, 100]), rng.randrange(2, 6),
                             rng.choice([EOP, EEP]), rng)
        sent[0].append(chars)
        env.send(0, chars)
        other = packet_chars(rng.choice([2, 3, 32, 40]), rng.randrange(1, 5), EOP, rng)
        sent[1].append(other)
        env.send(1, other)
    await env.run_until_idle()
    check_pp_delivery(env, 0, sent[0])
    check_pp_delivery(env, 1, sent[1])
    dut._log.info("slot 0: %d stamped packets, %d delivered, events %s", len(sent[0]), len(env.packets[0]),
                  env.event_counts(0))


@cocotb.test()
async def pp_late_result(dut):
    """A stamped head waits for a late result without a lookup or request,
    and the packet behind it waits too."""
    env = Env(dut, seed=22)
    await env.start()
    await standard_table(env)
    env.guard[0].per_protocol = True
    plan = [(VERDICT_PASS, 2, 40), (VERDICT_PASS, 1, 1), (VERDICT_CLASS, 0, 30), (VERDICT_PASS, 3, 1)]
    env.guard[0].rule = plan_rule(plan)
    sent = [packet_chars(32, 4, EOP), packet_chars(3, 3, EOP), packet_chars(33, 3, EOP), packet_chars(40, 2, EOP)]
    for chars in sent:
        env.send(0, chars)
    await env.run(45)
    first = env.guard[0].packets[0]
    assert first["pop_cycle"] == first["lead_cycle"] + 40, \
        f"result of the head taken in cycle {first['pop_cycle']}, visible from {first['lead_cycle'] + 40}"
    waiting = range(first["lead_cycle"], first["pop_cycle"] + 1)
    assert not [c for c in env.lookup_cycles[0] if c in waiting], "lookup presented before the result"
    assert not [c for c in env.request_cycles[0] if c in waiting], "request presented before the result"
    assert not env.packets[0], "a packet left ahead of the waiting head"
    await env.run_until_idle()
    check_pp_delivery(env, 0, sent)
    assert [p["window"] for p in env.packets[0]] == [2, 1, 3]

    # latency of a late result: the pipeline starts when the result is there
    env2 = Env(dut, seed=23)
    await env2.reset()
    await env2.write_table({50: Entry(0b000010), 51: Entry(0b000010, delete=True)})
    env2.guard[0].per_protocol = True
    for delay in (0, 1, 2, 9):
        env2.guard[0].delay = delay
        for name, address, logical, deleted in LATENCY_CASES:
            seen = await measure_latency(env2, 0, address)
            expected = released_latency(logical, deleted, wait=max(0, delay - 1))
            assert seen == expected, f"{name}, result {delay} cycles after the lead: {seen}, expected {expected}"


@cocotb.test()
async def pp_mode_switch(dut):
    """The stamp switched between packets while they wait in the fifo: each
    stamped packet takes one result and its select, the others take none."""
    env = Env(dut, seed=24)
    await env.start()
    await standard_table(env)
    rng = random.Random(24)
    guard = env.guard[0]
    modes = [True, False, True, True, False, False, True, False, True, False] * 3
    guard.mode_plan = list(modes)
    results = [(rng.choice((VERDICT_PASS, VERDICT_PASS, VERDICT_CLASS)), rng.choice(PASS_SELECTS), rng.randrange(1, 8))
               for _ in range(sum(modes))]
    guard.rule = plan_rule(list(results))
    env.grant_enable[0] = False
    sent = []
    for _ in modes:
        chars = packet_chars(rng.choice([2, 3, 32, 40]), rng.randrange(1, 3), EOP, rng)
        sent.append(chars)
        env.send(0, chars)
    await env.run(60)
    assert env.stalled[0], "fifo not full while the grant is held"
    held = env.guard[0].packets
    assert any(p["stamped"] for p in held[1:]) and any(not p["stamped"] for p in held[1:])
    env.grant_enable[0] = True
    await env.run_until_idle()
    check_pp_delivery(env, 0, sent)
    assert [p["stamped"] for p in guard.packets] == [int(m) for m in modes]


@cocotb.test()
async def pp_window_select(dut):
    """The request waits on the start window of its own select only."""
    env = Env(dut, seed=25)
    await env.start()
    guard = env.guard[0]
    cases = [(True, s) for s in PASS_SELECTS] + [(False, WIN_PORT)]
    spills = 0
    for stamped, select in cases:
        guard.per_protocol = stamped
        guard.rule = plan_rule([(VERDICT_PASS, select, 1)])

        # only the own window open: granted with that select
        env.windows[0] = 1 << select
        start = len(env.packets[0])
        env.send(0, [3, 0x40 + select, EOP])
        await env.run_until_idle()
        assert [(p["chars"], p["window"]) for p in env.packets[0][start:]] == [([0x40 + select, EOP], select)], \
            f"select {select}: {env.packets[0][start:]}"

        # every window open but its own: spilled without a request
        guard.rule = plan_rule([(VERDICT_PASS, select, 1)])
        env.windows[0] = ALL_WINDOWS & ~(1 << select)
        requests = len(env.request_cycles[0])
        env.send(0, [3, 0x50 + select, EOP])
        await env.run_until_idle()
        spills += 1
        assert env.event_counts(0)[EV_WINDOW] == spills, f"select {select}: no window spill"
        assert len(env.request_cycles[0]) == requests, f"select {select}: request with its window closed"
        assert len(env.packets[0]) == start + 1
    env.windows[0] = ALL_WINDOWS
    assert sum(env.event_counts(0)[:EV_WINDOW]) == 0


@cocotb.test()
async def input_hold_backpressure(dut):
    """No character is taken while input_hold is high, and nothing is lost."""
    env = Env(dut, seed=26)
    await env.start()
    await standard_table(env)
    rng = random.Random(26)
    guard = env.guard[0]
    guard.per_protocol = True
    guard.hold_rule = lambda cycle: (cycle // 3) % 2 or rng.random() < 0.2
    sent = []
    for _ in range(30):
        chars = packet_chars(rng.choice([2, 3, 32, 33, 40]), rng.randrange(1, 8), EOP, rng)
        sent.append(chars)
        env.send(0, chars)
    await env.run_until_idle()
    check_pp_delivery(env, 0, sent)

    # a long hold with a packet offered: nothing taken, then the packet flows
    guard.hold_rule = None
    guard.input_hold = 1
    taken = len(env.accepted[0])
    env.send(0, [2, 5, 6, EOP])
    sent.append([2, 5, 6, EOP])
    await env.run(50)
    assert len(env.accepted[0]) == taken and env.stalled[0]
    guard.input_hold = 0
    await env.run_until_idle()

    # an error pulse under the hold still closes the open packet
    sent.append([3, 7, 8, EEP])
    env.send(0, [3, 7, 8])
    await env.run(10)
    guard.input_hold = 1
    env.link_error[0] = 1
    await env.step()
    env.link_error[0] = 0
    await env.run(5)
    guard.input_hold = 0
    await env.run_until_idle()

    # an error pulse between packets and an empty packet reach neither the fifo nor the guard
    env.link_error[0] = 1
    await env.step()
    env.link_error[0] = 0
    env.send(0, [EOP, 2, 9, EOP])
    sent.append([2, 9, EOP])
    await env.run_until_idle()
    check_pp_delivery(env, 0, sent)


@cocotb.test()
async def pp_random_traffic(dut):
    """Random modes, results, delays, holds, stalls and grants on both links."""
    env = Env(dut, seed=27)
    await env.start()
    rng = random.Random(27)
    await random_table(env, rng)
    env.running = rng.randrange(1 << N_PORTS) | 0b000110
    env.ready_probability = [0.6, 0.8, 1.0]
    env.source_gap = [0.3, 0.4, 0.0]
    env.grant_policy = lambda slot, cycle: rng.random() < 0.5

    def random_result(packet):
        if rng.random() < 0.3:
            return rng.choice(DISCARDS), rng.randrange(6), rng.randrange(1, 25)
        return VERDICT_PASS, rng.choice(PASS_SELECTS), rng.randrange(0, 25)

    sent = [[], []]
    for slot in range(2):
        guard = env.guard[slot]
        guard.mode_plan = [rng.random() < 0.6 for _ in range(150)]
        guard.rule = random_result
        guard.hold_rule = lambda cycle: rng.random() < 0.15
        for _ in range(150):
            address = rng.choice([rng.randrange(0, 8), rng.randrange(8, 32), rng.randrange(32, 256),
                                  rng.randrange(32, 256)])
            chars = packet_chars(address, rng.randrange(1, 12), rng.choice([EOP, EOP, EEP]), rng)
            sent[slot].append(chars)
            env.send(slot, chars)
    await env.run_until_idle(limit=80000)
    for slot in range(2):
        check_pp_delivery(env, slot, sent[slot])
        assert env.event_counts(slot)[EV_TIMEOUT] == 0
        guard = env.guard[slot]
        dut._log.info("slot %d: %d packets, %d stamped, %d delivered, events %s", slot, len(sent[slot]),
                      sum(p["stamped"] for p in guard.packets), len(env.packets[slot]), env.event_counts(slot))
