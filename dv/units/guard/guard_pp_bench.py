import random

import cocotb

from guard_env import CLASS, EEP, EOP, EV_CLASS, EV_OVERRUN, EV_SLOT, EV_TOKEN, EV_UNCLASSIFIED, EV_UNSYNC, \
    MODE_DELAY, PASS, SLOT, TOKEN, UNCLASSIFIED, UNSYNC, VERDICT_NAMES, WIN_NONE, WINDOWS, Bench, Bucket, \
    PortEnv, class_window, released_verdict

ALL_CLASSES = 0b1111
OPEN_ROW = dict(synced=1, row_allow=1, row_class=ALL_CLASSES, synced_ahead=1, next_allow=1, next_class=ALL_CLASSES)
RULES_ON = dict(cfg_sched_en=1, cfg_guard_en=1, cfg_per_protocol=1)
NO_REFILL = 65535

# identifiers 64 to 191 map to class pid % 4, the rest are not mapped
GMAP = {pid: pid % 4 for pid in range(64, 192)}


def names(results):
    return [(VERDICT_NAMES[verdict], win) for verdict, win in results]


def passed_windows(results):
    """Results with the window select of discards, which is not used, as 0."""
    return [(verdict, win if verdict == PASS else 0) for verdict, win in results]


def check_results(env, bucket=None):
    want, pids = env.expected(bucket)
    got = passed_windows(env.results)
    assert env.looked_up == pids, f"identifiers looked up {env.looked_up}, expected {pids}"
    assert got == want, f"results {names(got)}\nexpected {names(want)}"
    return want


def count(results, verdict):
    return sum(1 for v, _ in results if v == verdict)


@cocotb.test()
async def identifier_positions(dut):
    """Identifiers after 0 to 7 path addresses and one logical address, and
    after 0 to 6 path addresses and two logical addresses. The identifier that
    would be character 8 leaves the packet unclassified."""
    b = Bench(dut)
    await b.start(**RULES_ON, **OPEN_ROW)
    env = PortEnv(b, GMAP)
    for la_two in (0, 1):
        b.cfg["cfg_la_two"] = la_two
        for paths in range(8 - la_two):
            pid = 100 + 8 * la_two + paths
            head = [(paths + i) % 32 for i in range(paths)] + [40 + paths] + ([200] if la_two else [])
            env.send(head + [pid, 3, 250, EOP], gap=2)
        await env.run()
    # a second logical address below 32 and an identifier below 32
    b.cfg["cfg_la_two"] = 1
    env.send([1, 32, 5, 70, EOP])
    await env.run()
    b.cfg["cfg_la_two"] = 0
    env.send([255, 20, 2, EOP])
    await env.run()
    want = check_results(env)
    assert count(want, UNCLASSIFIED) == 3 and count(want, PASS) == len(want) - 3, names(want)
    await b.settle()
    assert b.events[EV_UNCLASSIFIED] == 3, b.events
    dut._log.info("identifier positions: %d packets, results %s", len(want), names(want))


@cocotb.test()
async def la_two_taken_at_lead(dut):
    b = Bench(dut)
    await b.start(**RULES_ON, **OPEN_ROW)
    env = PortEnv(b, GMAP)
    for la_two in (1, 0):
        b.cfg["cfg_la_two"] = la_two
        env.send([40, 80, 81, 82, EOP])
        await env.step()
        b.cfg["cfg_la_two"] = 1 - la_two
        await env.run()
    assert env.looked_up == [81, 80], env.looked_up
    check_results(env)
    dut._log.info("LA_TWO is taken with the leading character: identifiers %s", env.looked_up)


@cocotb.test()
async def end_before_identifier(dut):
    b = Bench(dut)
    await b.start(**RULES_ON, **OPEN_ROW)
    env = PortEnv(b, GMAP)
    env.send([40, EOP], gap=1)
    env.send([40, EEP], gap=1)
    env.send([3, 4, EOP], gap=1)
    env.send([1, 2, 3, 4, 5, 6, EEP], gap=1)
    env.send([1, 2, 3, 4, 5, 6, 40, EOP], gap=1)
    env.send([40, 70, 1, EOP], close_after=1, gap=1)
    env.send([2, 40, 71, 1, EOP], close_after=2)
    # this packet rides on the close of the one before and is closed itself
    # after its identifier
    env.send([40, 72, 1, 1, EOP], close_after=3, gap=1)
    env.send([40, 12, EOP], gap=1)
    env.send([40, 250, EOP], gap=1)
    env.send([40, 73, EOP])
    await env.run()
    want = check_results(env)
    kinds = [v for v, _ in want]
    assert kinds == [UNCLASSIFIED] * 7 + [PASS] + [UNCLASSIFIED] * 2 + [PASS], names(want)
    await b.settle()
    assert b.events[EV_UNCLASSIFIED] == 9, b.events
    dut._log.info("end markers, closes and unmapped identifiers: %s", names(want))


@cocotb.test()
async def verdict_table(dut):
    """Every mode, with the published row and sync state drawn anew in every
    cycle, so that only the cycle of the leading character can explain each
    result."""
    rng = random.Random(21)
    totals = [0] * len(VERDICT_NAMES)
    for sched in (0, 1):
        for guard in (0, 1):
            for fail_open in (0, 1):
                for depth in (3, 12):
                    b = Bench(dut)
                    await b.start(cfg_sched_en=sched, cfg_guard_en=guard, cfg_fail_open=fail_open,
                                  cfg_per_protocol=1, cfg_bucket_depth=depth, cfg_bucket_interval=NO_REFILL)
                    b.drive = lambda n: dict(synced=int(rng.random() < 0.7), row_allow=rng.randint(0, 1),
                                             row_class=rng.randrange(16))
                    env = PortEnv(b, GMAP, ack_delay=lambda: rng.randint(1, 6))
                    for _ in range(16):
                        pid = rng.choice([70, 71, 72, 73, 30])
                        env.send([rng.randrange(32), 40, pid, 1, EOP], gap=rng.randint(0, 3))
                    await env.run()
                    want = check_results(env, Bucket(guard, depth))
                    await b.settle()
                    b.drive = None
                    for verdict, _ in want:
                        totals[verdict] += 1
                    assert b.events[EV_CLASS] == count(want, CLASS)
                    assert b.events[EV_UNCLASSIFIED] == count(want, UNCLASSIFIED)
                    assert b.events[EV_UNSYNC] == count(want, UNSYNC)
                    assert b.events[EV_TOKEN] == count(want, TOKEN)
    for verdict in (PASS, UNSYNC, TOKEN, CLASS, UNCLASSIFIED):
        assert totals[verdict] > 0, f"no {VERDICT_NAMES[verdict]} result"
    dut._log.info("verdict table: %s",
                  {VERDICT_NAMES[v]: totals[v] for v in range(len(VERDICT_NAMES)) if v != SLOT})


@cocotb.test()
async def bucket_with_class_discards(dut):
    """Depth 2: discards for the class, as unclassified and while
    unsynchronized take no token, and the third passing packet finds none."""
    b = Bench(dut)
    await b.start(**RULES_ON, **dict(OPEN_ROW, row_class=0b0011), cfg_bucket_depth=2,
                  cfg_bucket_interval=NO_REFILL)
    env = PortEnv(b, GMAP)
    for pid in (64, 66, 250, 65, 67, 30):
        env.send([40, pid, 9, EOP], gap=1)
    await env.run()
    b.cfg.update(synced=0)
    env.send([40, 64, EOP])
    await env.run()
    want = [(PASS, 0), (CLASS, 0), (UNCLASSIFIED, 0), (PASS, 1), (CLASS, 0), (UNCLASSIFIED, 0), (UNSYNC, 0)]
    assert passed_windows(env.results) == want, names(env.results)
    check_results(env, Bucket(True, 2))
    env.send([40, 64, EOP])
    b.cfg.update(synced=1)
    await env.run()
    assert env.results[-1][0] == TOKEN, names(env.results)
    await b.settle()
    assert b.events[EV_CLASS] == 2 and b.events[EV_UNCLASSIFIED] == 2 and b.events[EV_UNSYNC] == 1
    assert b.events[EV_TOKEN] == 1, b.events
    dut._log.info("bucket of depth 2 with class discards: %s", names(env.results))


@cocotb.test()
async def parked_result(dut):
    """A packet closed by a link error while the lookup ahead of it waits gets
    its result in the cycle after that lookup's result."""
    b = Bench(dut)
    await b.start(**RULES_ON, **OPEN_ROW)
    env = PortEnv(b, GMAP, ack_delay=None)
    env.send([40, 70, 1, EOP])
    env.send([40, 71, EOP], close_after=1)
    await env.run_until(lambda: not env.stream)
    for _ in range(3):
        await env.step()
    assert not env.results
    env.ack_go = True
    await env.run()
    assert passed_windows(env.results) == [(PASS, 2), (UNCLASSIFIED, 0)], names(env.results)
    check_results(env)
    # the result of the lookup is pushed in its ack cycle and the parked one
    # in the next, each counted from the cycle after its push
    ack = env.ack_cycles[0]
    assert env.result_cycles[0] == ack + 1, (env.result_cycles, ack)
    assert [n for n, bit in b.event_log if bit == EV_UNCLASSIFIED] == [ack + 2], b.event_log
    dut._log.info("parked result: lookup acknowledged in cycle %d, parked result counted in %d", ack, ack + 2)


@cocotb.test()
async def input_hold(dut):
    """A later per-protocol leading character holds the input while the lookup
    ahead of it is outstanding; a released-mode one does not."""
    b = Bench(dut)
    await b.start(**RULES_ON, **OPEN_ROW)
    env = PortEnv(b, GMAP, ack_delay=None)
    env.send([40, 70, 1, 2, EOP])
    env.send([40, 71, 3, EOP])
    await env.run_until(lambda: len(env.packets) == 2)
    lead = env.packets[1].lead
    for _ in range(4):
        await env.step()
    env.ack_go = True
    env.ack_delay = 1
    await env.run()
    ack = env.ack_cycles[0]
    assert env.hold_cycles == list(range(lead + 1, ack + 1)), (env.hold_cycles, lead, ack)
    check_results(env)
    held = len(env.hold_cycles)

    # the same with a released-mode packet behind the lookup
    env.hold_cycles = []
    env.ack_delay = None
    env.send([40, 72, 1, 2, EOP])
    await env.run_until(lambda: env.rise is not None)
    b.cfg["cfg_per_protocol"] = 0
    env.send([40, 73, 3, EOP])
    for _ in range(8):
        await env.step()
    env.ack_go = True
    await env.run()
    assert not env.hold_cycles, env.hold_cycles
    check_results(env)
    dut._log.info("input hold: %d cycles, from the cycle after the leading character to the ack", held)


@cocotb.test()
async def queue_of_four(dut):
    """Four results wait behind a full FIFO whose head does not take them."""
    b = Bench(dut)
    await b.start(cfg_per_protocol=1, **OPEN_ROW)
    env = PortEnv(b, GMAP, pop=lambda n: False)
    for _ in range(3):
        env.send([40, EOP])
    env.send([40, 64, 1, EOP])
    await env.run_until(lambda: len(env.fifo) == 8)
    for _ in range(6):
        await env.step()
    assert not env.results and env.stream
    env.pop = lambda n: True
    await env.run()
    want = check_results(env)
    assert want == [(PASS, WIN_NONE)] * 3 + [(PASS, 0)], names(want)
    dut._log.info("result queue: four results behind a full FIFO, then %s", names(env.results))


async def lead_at_ack(b, env, pp_chars, released_chars):
    """Send a per-protocol packet, switch the port to the released mode and
    send a released-mode packet whose leading character is accepted in the
    cycle of the lookup's acknowledge."""
    b.cfg["cfg_per_protocol"] = 1
    env.send(pp_chars)
    await env.run_until(lambda: not env.stream)
    b.cfg["cfg_per_protocol"] = 0
    await env.step()
    assert env.rise is not None
    env.ack_go = True
    env.send(released_chars)
    await env.step()
    assert env.ack_cycles[-1] == env.packets[-1].lead == b.n
    await env.run()


@cocotb.test()
async def token_shared_with_lead(dut):
    """A result and a released-mode leading character in one cycle: the
    result takes its token first, and discards of both count."""
    outcome = {}
    for depth in (2, 1):
        b = Bench(dut)
        await b.start(**RULES_ON, **OPEN_ROW, cfg_bucket_depth=depth, cfg_bucket_interval=NO_REFILL)
        env = PortEnv(b, GMAP, ack_delay=None)
        await lead_at_ack(b, env, [40, 64, EOP], [40, 1, EOP])
        await lead_at_ack(b, env, [40, 65, EOP], [40, 2, EOP])
        await b.settle()
        released = [v for packet, v in zip(env.packets, env.lead_verdicts) if not packet.pp]
        outcome[depth] = (names(env.results), [VERDICT_NAMES[v] for v in released])
        if depth == 2:
            assert passed_windows(env.results) == [(PASS, 0), (TOKEN, 0)], names(env.results)
            assert released == [PASS, TOKEN], released
            assert b.events[EV_TOKEN] == 2, b.events
        else:
            assert passed_windows(env.results) == [(PASS, 0), (TOKEN, 0)], names(env.results)
            assert released == [TOKEN, TOKEN], released
            assert b.events[EV_TOKEN] == 3, b.events
    dut._log.info("token shared with a released-mode lead: %s", outcome)


@cocotb.test()
async def unsync_shared_with_lead(dut):
    b = Bench(dut)
    await b.start(**RULES_ON, **OPEN_ROW)
    env = PortEnv(b, GMAP, ack_delay=None)
    b.cfg.update(synced=0, synced_ahead=0)
    await lead_at_ack(b, env, [40, 64, EOP], [40, 1, EOP])
    await lead_at_ack(b, env, [40, 64, EOP], [40, 1, EOP])
    await b.settle()
    released = [v for packet, v in zip(env.packets, env.lead_verdicts) if not packet.pp]
    assert passed_windows(env.results) == [(UNSYNC, 0)] * 2 and released == [UNSYNC] * 2
    assert b.events[EV_UNSYNC] == 4, b.events
    dut._log.info("two unsynchronized discards in one cycle, twice: %d counted", b.events[EV_UNSYNC])


@cocotb.test()
async def start_windows(dut):
    b = Bench(dut)
    await b.start()
    rng = random.Random(13)
    before = None
    for _ in range(600):
        v = [rng.randint(0, 1) for _ in range(6)] + [rng.randrange(16)]
        b.cfg.update(cfg_sched_en=v[0], cfg_guard_en=v[1], cfg_fail_open=v[2], synced=v[3], row_allow=v[4],
                     synced_ahead=v[4], next_allow=v[5], next_class=v[6])
        out = await b.cycle()
        if before is not None:
            for select in range(WINDOWS):
                want = class_window(*before[:3], before[4], before[5], before[6], select)
                assert out["window"] >> select & 1 == want, f"select {select}, inputs {before}"
        before = v
    dut._log.info("start windows: every select matches the rule one cycle later in 600 random cycles")


def published(allowed, classes):
    def drive(n):
        return dict(row_allow=allowed(n), next_allow=allowed(n + 2), row_class=classes(n),
                    next_class=classes(n + 2), synced=1, synced_ahead=1)
    return drive


async def overrun_by_select(b, select, sched_from=None, total=200):
    """Grant a packet of `select` and close class 2 four cycles later, or turn
    scheduling on in the cycle after the grant. Returns the cycles from the
    grant to the rise of cut, or None."""
    await b.cycle(pkt_grant=1, pkt_win=select)
    grant = b.n
    closed = b.n + 4
    drive = published(lambda n: 1, lambda n: ALL_CLASSES if n < closed else 0b1011)
    if sched_from is None:
        b.drive = drive
    else:
        b.drive = lambda n: dict(drive(n), cfg_sched_en=int(n >= grant + sched_from))
    rose = None
    while b.n < grant + total:
        if (await b.cycle())["cut"]:
            rose = b.n - grant
            break
    await b.cycle(pkt_cut=int(rose is not None), pkt_end=1)
    b.drive = None
    b.cfg.update(OPEN_ROW)
    await b.idle(3)
    return rose


@cocotb.test()
async def overrun_by_class(dut):
    """The overrun count follows the window of the flowing packet's select."""
    b = Bench(dut)
    await b.start(**RULES_ON, **OPEN_ROW, cfg_overrun=20)
    rose = {select: await overrun_by_select(b, select) for select in (2, 1, 4)}
    # class 2 closes 4 cycles after the grant, so its last open cycle is grant + 3
    assert rose == {2: 3 + 20, 1: None, 4: None}, rose

    # an unclassified packet granted with scheduling off: the rules are in
    # force from grant + 3, so grant + 2 is its last open cycle
    b.cfg["cfg_sched_en"] = 0
    await b.idle(MODE_DELAY + 1)
    rose[WIN_NONE] = await overrun_by_select(b, WIN_NONE, sched_from=1)
    assert rose[WIN_NONE] == 2 + 20, rose
    await b.settle()
    assert b.events[EV_OVERRUN] == 2, b.events
    dut._log.info("overrun 20 by select (cycles from the grant to the cut): %s", rose)


def random_packet(rng):
    """A packet's characters and the number accepted before a link error
    closes it, or None."""
    head = [rng.randrange(32) for _ in range(rng.choice([0, 0, 1, 2, 6, 7]))]
    head.append(rng.randrange(32, 256))
    if rng.random() < 0.5:
        head.append(rng.randrange(256))
    pid = rng.choice([rng.randrange(256), 64, 65, 66, 67, 200])
    body = [rng.randrange(256) for _ in range(rng.choice([0, 1, 3, 8]))]
    chars = head + [pid] + body + [rng.choice([EOP, EOP, EEP])]
    if rng.random() < 0.1:
        chars = chars[:rng.randint(1, len(chars) - 1)] + [rng.choice([EOP, EEP])]
    close_after = rng.randint(1, len(chars) - 1) if rng.random() < 0.15 else None
    return chars, close_after


@cocotb.test()
async def random_stream(dut):
    """Per-protocol and released-mode packets with random headers, ends,
    closes, mode changes, lookup delays and FIFO stalls, the row and sync
    state drawn in every cycle. The bucket is off, so every result and verdict
    follows from the cycle of its leading character."""
    rng = random.Random(33)
    b = Bench(dut)
    await b.start(cfg_sched_en=1, cfg_guard_en=1, cfg_per_protocol=1)
    mode = {"since": 0}

    def drive(n):
        values = dict(synced=int(rng.random() < 0.8), row_allow=int(rng.random() < 0.7),
                      row_class=rng.randrange(16))
        if n - mode["since"] > 40 and rng.random() < 0.05:
            mode["since"] = n
            values.update(cfg_sched_en=int(rng.random() < 0.8), cfg_guard_en=int(rng.random() < 0.8),
                          cfg_fail_open=rng.randint(0, 1), cfg_per_protocol=int(rng.random() < 0.7))
        if rng.random() < 0.1:
            values["cfg_la_two"] = rng.randint(0, 1)
        return values

    b.drive = drive
    stall = {"until": 0}

    def drain(n):
        if n < stall["until"]:
            return False
        if rng.random() < 0.02:
            stall["until"] = n + rng.randint(5, 40)
        return rng.random() < 0.7

    env = PortEnv(b, GMAP, ack_delay=lambda: rng.randint(1, 6), drain=drain, pop=lambda n: rng.random() < 0.8)
    for _ in range(600):
        chars, close_after = random_packet(rng)
        env.send(chars, close_after=close_after, gap=rng.choice([0, 0, 1, 4]))
    await env.run(limit=40000)
    b.drive = None
    await b.settle()
    want = check_results(env)
    released = [(packet.lead, verdict) for packet, verdict in zip(env.packets, env.lead_verdicts) if not packet.pp]
    off = Bucket(False, 0)
    for lead, verdict in released:
        assert verdict == released_verdict(b, lead, off), f"released lead in {lead}"
    released_verdicts = [verdict for _, verdict in released]
    assert b.events[EV_SLOT] == released_verdicts.count(SLOT)
    assert b.events[EV_UNSYNC] == released_verdicts.count(UNSYNC) + count(want, UNSYNC)
    assert b.events[EV_CLASS] == count(want, CLASS)
    assert b.events[EV_UNCLASSIFIED] == count(want, UNCLASSIFIED)
    assert b.events[EV_TOKEN] == 0
    kinds = {VERDICT_NAMES[v]: count(want, v) for v in (PASS, UNSYNC, CLASS, UNCLASSIFIED)}
    dut._log.info("random: %d packets, %d per-protocol %s, %d released, %d cycles of input hold",
                  len(env.packets), len(want), kinds, len(released), len(env.hold_cycles))
