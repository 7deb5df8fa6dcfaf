import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, Timer
from cocotb.utils import get_sim_time

PERIOD = 10
STEPS = PERIOD * 1000

PASS = 0
SLOT = 1
UNSYNC = 2
TOKEN = 3

EV_SLOT = 0
EV_UNSYNC = 1
EV_TOKEN = 2
EV_LENGTH = 3
EV_OVERRUN = 4
EV_NAMES = ["slot", "unsync", "token", "length", "overrun"]

CONFIG = [
    "cfg_sched_en",
    "cfg_guard_en",
    "cfg_fail_open",
    "cfg_bucket_depth",
    "cfg_bucket_interval",
    "cfg_max_len",
    "cfg_overrun",
    "synced",
    "row_allow",
    "next_allow",
    "closing",
]
PULSES = ["lead_valid", "pkt_grant", "pkt_char", "pkt_cut", "pkt_end"]


def window(sched, guard, fail_open, synced, allow, nxt, closing):
    """Start window as the guard rules define it."""
    if not (sched and guard):
        return 1
    if not synced:
        return fail_open
    return int(allow and (not closing or nxt))


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cfg = dict.fromkeys(CONFIG, 0)
        self.events = [0] * 5
        self.verdicts = [0] * 4
        self.rst = 0
        self.n = 0

    async def start(self, **cfg):
        d = self.dut
        now = int(get_sim_time(unit="step"))
        await Timer(STEPS - now % STEPS + STEPS, unit="step")
        cocotb.start_soon(Clock(d.clk, PERIOD, unit="ns", impl="gpi").start())
        self.n = int(get_sim_time(unit="step")) // STEPS
        self.cfg.update(cfg)
        self.rst = 0
        for _ in range(3):
            await self.cycle()
        self.rst = 1
        self.events = [0] * 5
        self.verdicts = [0] * 4

    async def cycle(self, **pulses):
        """Advance to the next cycle, drive it and return its settled outputs."""
        self.n += 1
        now = int(get_sim_time(unit="step"))
        await Timer(self.n * STEPS + STEPS // 5 - now, unit="step")
        d = self.dut
        evt = int(d.evt.value)
        for bit in range(5):
            self.events[bit] += evt >> bit & 1
        d.rst_n.value = self.rst
        for name in CONFIG:
            getattr(d, name).value = self.cfg[name]
        for name in PULSES:
            getattr(d, name).value = pulses.get(name, 0)
        await ReadOnly()
        if pulses.get("lead_valid") and self.rst:
            self.verdicts[int(d.lead_verdict.value)] += 1
        return {
            "verdict": int(d.lead_verdict.value),
            "start_ok": int(d.start_ok.value),
            "cut": int(d.cut.value),
        }

    async def idle(self, count):
        for _ in range(count):
            await self.cycle()

    async def settle(self):
        await self.idle(2)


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
    expected_events = [0] * 5
    for sched, guard, fail_open, synced, allow in cases:
        b.cfg.update(cfg_sched_en=sched, cfg_guard_en=guard, cfg_fail_open=fail_open, synced=synced,
                     row_allow=allow, next_allow=allow)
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
    for _ in range(400):
        v = [rng.randint(0, 1) for _ in range(7)]
        b.cfg.update(cfg_sched_en=v[0], cfg_guard_en=v[1], cfg_fail_open=v[2], synced=v[3], row_allow=v[4],
                     next_allow=v[5], closing=v[6])
        out = await b.cycle()
        assert out["start_ok"] == window(*v), f"inputs {v}"
    dut._log.info("start window: 400 random input sets match the rule")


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
    sent, cut = await send_packet(b, 10)
    assert (sent, cut) == (10, False), "guard off"
    await b.settle()
    assert b.events == [0, 0, 0, 1, 0], b.events
    dut._log.info("maximum length 5: 8-character packet cut after 5, length cuts counted %d", b.events[EV_LENGTH])


async def overrun_run(b, closed_cycles, reopen_after=None, total=300):
    """Grant a packet in an allowed slot, close the window, and return the number
    of closed cycles after which cut rose (None if it never did)."""
    await b.cycle(pkt_grant=1)
    b.cfg.update(row_allow=0, next_allow=0)
    rose = None
    for i in range(total):
        if reopen_after is not None and i == reopen_after:
            b.cfg.update(row_allow=1, next_allow=1)
        if reopen_after is not None and i == reopen_after + 3:
            b.cfg.update(row_allow=0, next_allow=0)
        out = await b.cycle()
        if out["cut"]:
            rose = i
            break
    if rose is not None:
        await b.cycle(pkt_cut=1, pkt_end=1)
    else:
        await b.cycle(pkt_end=1)
    b.cfg.update(row_allow=1, next_allow=1, synced=1)
    return rose


@cocotb.test()
async def slot_overrun(dut):
    b = Bench(dut)
    await b.start(cfg_sched_en=1, cfg_guard_en=1, cfg_overrun=20, synced=1, row_allow=1, next_allow=1)
    rose = await overrun_run(b, 20)
    assert rose == 20, f"cut after {rose} closed cycles"
    rose2 = await overrun_run(b, 20, reopen_after=10)
    assert rose2 == 10 + 3 + 20, f"restart: cut after {rose2}"
    b.cfg["cfg_overrun"] = 0
    assert await overrun_run(b, 0, total=200) is None, "OVERRUN 0 disables the rule"
    await b.settle()
    assert b.events == [0, 0, 0, 0, 2], b.events
    dut._log.info("overrun 20: cut %d cycles after the window closed, %d after a 3-cycle reopening", rose, rose2)


@cocotb.test()
async def sync_loss_mid_packet(dut):
    b = Bench(dut)
    results = {}
    for fail_open in (0, 1):
        await b.start(cfg_sched_en=1, cfg_guard_en=1, cfg_fail_open=fail_open, cfg_overrun=20, synced=1,
                      row_allow=1, next_allow=1)
        await b.cycle(pkt_grant=1)
        for _ in range(5):
            await b.cycle(pkt_char=1)
        b.cfg["synced"] = 0
        rose = None
        for i in range(200):
            out = await b.cycle(pkt_char=i % 2)
            if out["cut"]:
                rose = i
                break
        results[fail_open] = rose
        await b.cycle(pkt_cut=int(rose is not None), pkt_end=1)
        await b.settle()
        assert b.events[EV_OVERRUN] == int(rose is not None)
    assert results[0] == 20, f"fail-closed: cut after {results[0]}"
    assert results[1] is None, "fail-open: packet in flight must continue"
    dut._log.info("sync loss mid-packet: fail-closed cut after %s cycles, fail-open not cut in 200", results[0])


@cocotb.test()
async def lead_in_last_cycles(dut):
    """Slot boundary at published cycle B: the port is allowed before it and not
    after. A leading character is accepted in each of the last 5 cycles, becomes
    ready to request in the next cycle and is granted one cycle after a request."""
    b = Bench(dut)
    await b.start(cfg_sched_en=1, cfg_guard_en=1, synced=1)
    for k in range(1, 6):
        await b.idle(5)
        base = b.n + 20
        boundary = base + 10

        def allow(n):
            return 1 if n < boundary else 0

        lead = boundary - k
        verdict = None
        grant_at = None
        spilled = False
        ready = lead + 1
        while b.n < boundary + 10:
            n = b.n + 1
            b.cfg.update(row_allow=allow(n), next_allow=allow(n + 2),
                         closing=int(n + 1 == boundary or n + 2 == boundary))
            pulses = {}
            if n == lead:
                pulses["lead_valid"] = 1
            if grant_at is not None and n == grant_at:
                pulses["pkt_grant"] = 1
            out = await b.cycle(**pulses)
            if n == lead:
                verdict = out["verdict"]
            if n == ready and verdict == PASS:
                if out["start_ok"]:
                    grant_at = n + 1
                else:
                    spilled = True
            if grant_at is not None and n == grant_at:
                assert allow(n) == 1, f"grant at {n} outside the allowed slot"
                await b.cycle(pkt_end=1)
        assert verdict == PASS
        assert (grant_at is not None) != spilled
        if grant_at is not None:
            assert grant_at < boundary
        dut._log.info("lead %d cycles before the boundary: verdict %d, %s", k, verdict,
                      f"granted {boundary - grant_at} cycles before it" if grant_at else "spilled, window closed")
