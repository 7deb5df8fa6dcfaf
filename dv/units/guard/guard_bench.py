import random

import cocotb

from guard_env import EV_LENGTH, EV_OVERRUN, EV_SLOT, EV_TOKEN, EV_UNSYNC, EVENTS, MODE_DELAY, PASS, SLOT, TOKEN, \
    UNSYNC, Bench, window


@cocotb.test()
async def slot_check_and_discards(dut):
    b = Bench(dut)
    await b.start(cfg_sched_en=1, cfg_guard_en=1, synced=1, row_allow=1)
    cases = []
    for sched in (0, 1):
        for guard in (0, 1):
            for fail_open in (0, 1):
                for synced in (0, 1):
                    for allow in (0, 1):
                        cases.append((sched, guard, fail_open, synced, allow))
    expected_events = [0] * EVENTS
    for sched, guard, fail_open, synced, allow in cases:
        b.cfg.update(cfg_sched_en=sched, cfg_guard_en=guard, cfg_fail_open=fail_open, synced=synced,
                     row_allow=allow, synced_ahead=synced, next_allow=allow)
        await b.idle(MODE_DELAY)
        out = await b.cycle(lead_valid=1)
        if sched and guard and synced and not allow:
            want = SLOT
        elif sched and guard and not synced and not fail_open:
            want = UNSYNC
        else:
            want = PASS
        assert out["verdict"] == want, f"sched {sched} guard {guard} open {fail_open} synced {synced} allow {allow}"
        if want == SLOT:
            expected_events[EV_SLOT] += 1
        if want == UNSYNC:
            expected_events[EV_UNSYNC] += 1
        await b.cycle()
    await b.settle()
    assert b.events == expected_events, f"events {b.events} expected {expected_events}"
    dut._log.info("slot check: %d cases, discards counted %s", len(cases), b.events)


@cocotb.test()
async def start_window_table(dut):
    b = Bench(dut)
    await b.start()
    rng = random.Random(3)
    before = None
    for _ in range(400):
        v = [rng.randint(0, 1) for _ in range(7)]
        b.cfg.update(cfg_sched_en=v[0], cfg_guard_en=v[1], cfg_fail_open=v[2], synced=v[3], row_allow=v[4],
                     synced_ahead=v[5], next_allow=v[6])
        out = await b.cycle()
        # registered: the window of the next cycle, from the csr mode and the
        # published state two cycles ahead as seen in the cycle before
        if before is not None:
            assert out["start_ok"] == window(*before[:3], before[5], before[6]), f"inputs {before}"
        before = v
    dut._log.info("start window: 400 random input sets match the rule one cycle later")


@cocotb.test()
async def leaky_bucket(dut):
    b = Bench(dut)
    await b.start(cfg_guard_en=1, cfg_bucket_depth=3, cfg_bucket_interval=50)

    # full after reset: three pass, the fourth finds no token
    verdicts = []
    for _ in range(4):
        verdicts.append((await b.cycle(lead_valid=1))["verdict"])
    assert verdicts == [PASS, PASS, PASS, TOKEN], verdicts
    first = b.n

    # one token every 50 cycles, counted from the turn-on after reset
    while b.n < first + 40:
        assert (await b.cycle(lead_valid=1))["verdict"] == TOKEN
    seen = None
    while b.n < first + 60:
        if (await b.cycle(lead_valid=1))["verdict"] == PASS:
            seen = b.n
            break
    assert seen is not None, "no token within 60 cycles"
    assert (await b.cycle(lead_valid=1))["verdict"] == TOKEN
    dut._log.info("bucket: depth 3 spent, next token %d cycles after the first lead", seen - first + 3)

    # long idle: never more than the depth
    await b.idle(1000)
    verdicts = [(await b.cycle(lead_valid=1))["verdict"] for _ in range(4)]
    assert verdicts == [PASS, PASS, PASS, TOKEN], verdicts

    # depth lowered to 1 while full
    await b.idle(200)
    b.cfg["cfg_bucket_depth"] = 1
    verdicts = [(await b.cycle(lead_valid=1))["verdict"] for _ in range(2)]
    assert verdicts == [PASS, TOKEN], verdicts

    # turned off and on: full again
    b.cfg["cfg_bucket_depth"] = 3
    b.cfg["cfg_guard_en"] = 0
    await b.idle(3)
    b.cfg["cfg_guard_en"] = 1
    await b.idle(MODE_DELAY)
    verdicts = [(await b.cycle(lead_valid=1))["verdict"] for _ in range(4)]
    assert verdicts == [PASS, PASS, PASS, TOKEN], verdicts

    # interval 0 disables the bucket
    b.cfg["cfg_bucket_interval"] = 0
    verdicts = [(await b.cycle(lead_valid=1))["verdict"] for _ in range(20)]
    assert verdicts == [PASS] * 20
    await b.settle()
    assert b.events[EV_TOKEN] == b.verdicts[TOKEN] and b.verdicts[TOKEN] > 40
    dut._log.info("bucket: %d token discards, %d counted", b.verdicts[TOKEN], b.events[EV_TOKEN])


async def send_packet(b, chars, end="end", grant=True):
    """Grant a packet and move `chars` data characters, one a cycle. Returns the
    cycle in which cut was first seen and whether the packet was cut."""
    cut_at = None
    if grant:
        out = await b.cycle(pkt_grant=1)
    sent = 0
    while sent < chars:
        out = await b.cycle()
        if out["cut"]:
            cut_at = sent
            break
        await b.cycle(pkt_char=1)
        sent += 1
    if cut_at is None:
        out = await b.cycle()
        if out["cut"]:
            cut_at = sent
    if cut_at is not None and sent < chars:
        await b.cycle(pkt_cut=1, pkt_end=1)
        return sent, True
    await b.cycle(pkt_end=1)
    return sent, False


@cocotb.test()
async def maximum_length(dut):
    b = Bench(dut)
    await b.start(cfg_guard_en=1, cfg_max_len=5)
    sent, cut = await send_packet(b, 8)
    assert (sent, cut) == (5, True), (sent, cut)
    sent, cut = await send_packet(b, 5)
    assert (sent, cut) == (5, False), "a packet of exactly MAX_LEN passes"
    sent, cut = await send_packet(b, 4)
    assert (sent, cut) == (4, False)
    b.cfg["cfg_max_len"] = 0
    sent, cut = await send_packet(b, 300)
    assert (sent, cut) == (300, False), "MAX_LEN 0 disables the rule"
    b.cfg["cfg_max_len"] = 2
    b.cfg["cfg_guard_en"] = 0
    await b.idle(MODE_DELAY)
    sent, cut = await send_packet(b, 10)
    assert (sent, cut) == (10, False), "guard off"
    await b.settle()
    assert b.events == [0, 0, 0, 1, 0, 0, 0], b.events
    dut._log.info("maximum length 5: 8-character packet cut after 5, length cuts counted %d", b.events[EV_LENGTH])


def published(allowed, synced=lambda n: 1):
    """Inputs of cycle n from the published row and sync state by cycle."""
    def drive(n):
        return dict(row_allow=allowed(n), next_allow=allowed(n + 2), synced=synced(n),
                    synced_ahead=synced(n + 2))
    return drive


async def overrun_run(b, reopen_after=None, total=300):
    """Grant a packet in an allowed slot, end the slot, and return the number of
    cycles from the last allowed cycle to the one in which cut rose (None if it
    never did)."""
    await b.cycle(pkt_grant=1)
    closed = b.n + 4

    def allowed(n):
        if reopen_after is not None and closed + reopen_after <= n < closed + reopen_after + 3:
            return 1
        return int(n < closed)

    b.drive = published(allowed)
    rose = None
    while b.n < closed + total:
        out = await b.cycle()
        if out["cut"]:
            rose = b.n - (closed - 1)
            break
    if rose is not None:
        await b.cycle(pkt_cut=1, pkt_end=1)
    else:
        await b.cycle(pkt_end=1)
    b.drive = None
    b.cfg.update(row_allow=1, next_allow=1, synced=1, synced_ahead=1)
    await b.idle(3)
    return rose


@cocotb.test()
async def slot_overrun(dut):
    """The count starts in the last cycle whose published row allows the port,
    and the cut rises OVERRUN cycles later."""
    b = Bench(dut)
    await b.start(cfg_sched_en=1, cfg_guard_en=1, cfg_overrun=20, synced=1, row_allow=1, synced_ahead=1,
                  next_allow=1)
    rose = await overrun_run(b)
    assert rose == 20, f"cut {rose} cycles after the last allowed cycle"
    # the row allows again for 3 cycles from 10 cycles after the end: the count
    # restarts in the last of them
    rose2 = await overrun_run(b, reopen_after=10)
    assert rose2 == 10 + 3 + 20, f"restart: cut {rose2} cycles after the first end"
    b.cfg["cfg_overrun"] = 0
    await b.idle(MODE_DELAY)
    assert await overrun_run(b, total=200) is None, "OVERRUN 0 disables the rule"
    await b.settle()
    assert b.events == [0, 0, 0, 0, 2, 0, 0], b.events
    dut._log.info("overrun 20: cut %d cycles after the last allowed cycle, %d after a 3-cycle reopening",
                  rose, rose2)


@cocotb.test()
async def sync_loss_mid_packet(dut):
    b = Bench(dut)
    results = {}
    for fail_open in (0, 1):
        await b.start(cfg_sched_en=1, cfg_guard_en=1, cfg_fail_open=fail_open, cfg_overrun=20, synced=1,
                      row_allow=1, synced_ahead=1, next_allow=1)
        await b.cycle(pkt_grant=1)
        for _ in range(5):
            await b.cycle(pkt_char=1)
        lost = b.n + 4
        b.drive = published(lambda n: 1, lambda n: int(n < lost))
        rose = None
        for i in range(200):
            out = await b.cycle(pkt_char=i % 2)
            if out["cut"]:
                rose = b.n - (lost - 1)
                break
        b.drive = None
        results[fail_open] = rose
        await b.cycle(pkt_cut=int(rose is not None), pkt_end=1)
        await b.settle()
        assert b.events[EV_OVERRUN] == int(rose is not None)
    assert results[0] == 20, f"fail-closed: cut {results[0]} cycles after the last synchronized cycle"
    assert results[1] is None, "fail-open: packet in flight must continue"
    dut._log.info("sync loss mid-packet: fail-closed cut after %s cycles, fail-open not cut in 200", results[0])


async def request_once(b, ready, horizon, lead=None):
    """Port model: a packet becomes ready to request in cycle `ready`. The port
    requests while start_ok is high, the crossbar decides in that cycle and the
    grant takes effect in the next one. A ready request with start_ok low is
    spilled. Returns (verdict, grant cycle or None)."""
    verdict = None
    grant_at = None
    spilled = False
    while b.n < horizon:
        n = b.n + 1
        pulses = {}
        if lead is not None and n == lead:
            pulses["lead_valid"] = 1
        if grant_at is not None and n == grant_at:
            pulses["pkt_grant"] = 1
        out = await b.cycle(**pulses)
        if lead is not None and n == lead:
            verdict = out["verdict"]
            if verdict != PASS:
                spilled = True
        if n == ready and not spilled and grant_at is None:
            if out["start_ok"]:
                grant_at = n + 1
            else:
                spilled = True
        if grant_at is not None and n == grant_at:
            await b.cycle(pkt_end=1)
    return verdict, grant_at


@cocotb.test()
async def lead_in_last_cycles(dut):
    """Slot boundary at published cycle B: the port is allowed before it and not
    after. A leading character is accepted in each of the last 5 cycles and is
    ready to request 1 to 4 cycles later. A grant may take effect up to the last
    allowed cycle B-1 and never later."""
    b = Bench(dut)
    await b.start(cfg_sched_en=1, cfg_guard_en=1, synced=1, synced_ahead=1)
    table = {}
    for k in range(1, 6):
        for wait in range(1, 5):
            await b.idle(5)
            boundary = b.n + 30
            b.drive = published(lambda n, boundary=boundary: int(n < boundary))
            lead = boundary - k
            ready = lead + wait
            verdict, grant_at = await request_once(b, ready, boundary + 10, lead=lead)
            b.drive = None
            assert verdict == PASS
            if grant_at is not None:
                assert grant_at < boundary, f"grant at {grant_at - boundary} from the boundary"
            # exact: a grant that would land inside the slot is not refused
            assert (grant_at is not None) == (ready + 1 < boundary), (k, wait, grant_at)
            table[(k, wait)] = None if grant_at is None else grant_at - boundary
    dut._log.info("grant cycle relative to the boundary by (lead before it, wait): %s", table)


async def race(b, name, drive, allowed_at, offsets, change):
    """Request so that the grant would take effect at change + offset, for every
    offset. `drive(n)` gives the inputs of cycle n relative to `change` = 0 and
    `allowed_at(n)` whether the rules in force allow a grant taking effect in n."""
    outcome = {}
    for offset in offsets:
        await b.idle(6)
        base = b.n + 12
        b.drive = lambda n, base=base: drive(n - base)
        ready = base + change + offset - 1
        _, grant_at = await request_once(b, ready, ready + 6)
        b.drive = None
        grant = None if grant_at is None else grant_at - base
        want = allowed_at(change + offset)
        assert (grant is not None) == bool(want), f"{name}, offset {offset}: grant {grant}, allowed {want}"
        if grant is not None:
            assert allowed_at(grant), f"{name}, offset {offset}: grant in {grant} not allowed"
        outcome[offset] = "granted" if grant is not None else "spilled"
        await b.idle(4)
    return outcome


@cocotb.test()
async def races_at_mode_and_sync_changes(dut):
    """Grants taking effect around the first synchronized cycle of a fail-open
    port, and around SCHED_EN, GUARD_EN and FAIL_OPEN changes. The published row
    never allows the port, so a grant is allowed exactly when the rules in force
    in its cycle let an unscheduled or unsynchronized port pass."""
    b = Bench(dut)
    offsets = range(-4, 5)
    logs = {}

    # sync rises at cycle 0 on a fail-open port
    await b.start(cfg_sched_en=1, cfg_guard_en=1, cfg_fail_open=1)

    def sync_drive(n):
        return published(lambda m: 0, lambda m: int(m >= 0))(n)

    logs["sync rise, fail-open"] = await race(b, "sync rise", sync_drive, lambda n: n < 0, offsets, 0)

    # sync falls on a fail-closed port and rises again, row allows throughout
    await b.start(cfg_sched_en=1, cfg_guard_en=1, cfg_fail_open=0)
    logs["sync fall, fail-closed"] = await race(
        b, "sync fall", lambda n: published(lambda m: 1, lambda m: int(m < 0))(n), lambda n: n < 0, offsets, 0)

    # the csr value changes in cycle 0 and is in force from cycle 2
    for name, before, after in [
        ("scheduling on", dict(cfg_sched_en=0, cfg_guard_en=1), dict(cfg_sched_en=1, cfg_guard_en=1)),
        ("guard on", dict(cfg_sched_en=1, cfg_guard_en=0), dict(cfg_sched_en=1, cfg_guard_en=1)),
        ("fail-open cleared", dict(cfg_sched_en=1, cfg_guard_en=1, cfg_fail_open=1),
         dict(cfg_sched_en=1, cfg_guard_en=1, cfg_fail_open=0)),
    ]:
        synced = 0 if name == "fail-open cleared" else 1
        await b.start(**dict(dict(cfg_fail_open=0), **before))
        b.cfg.update(synced=synced, synced_ahead=synced, row_allow=0, next_allow=0)

        def drive(n, before=before, after=after, synced=synced):
            values = dict(before if n < 0 else after)
            values.update(published(lambda m: 0, lambda m: synced)(n))
            return values

        logs[name] = await race(b, name, drive, lambda n: n < MODE_DELAY, offsets, 0)
    for name, outcome in logs.items():
        dut._log.info("%s: grant cycle offset -> %s", name, outcome)
