from collections import deque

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
CLASS = 4
UNCLASSIFIED = 5
VERDICT_NAMES = ["pass", "slot", "unsync", "token", "class", "unclassified"]

EV_SLOT = 0
EV_UNSYNC = 1
EV_TOKEN = 2
EV_LENGTH = 3
EV_OVERRUN = 4
EV_CLASS = 5
EV_UNCLASSIFIED = 6
EV_NAMES = ["slot", "unsync", "token", "length", "overrun", "class", "unclassified"]
EVENTS = len(EV_NAMES)

CLASSES = 4
WIN_PORT = 4
WIN_NONE = 5
WINDOWS = 6

EOP = 0x100
EEP = 0x101
PID_SEARCH = 8

CONFIG = [
    "cfg_sched_en",
    "cfg_guard_en",
    "cfg_fail_open",
    "cfg_per_protocol",
    "cfg_la_two",
    "cfg_bucket_depth",
    "cfg_bucket_interval",
    "cfg_max_len",
    "cfg_overrun",
    "synced",
    "row_allow",
    "row_class",
    "synced_ahead",
    "next_allow",
    "next_class",
]
# inputs that fall back to their idle value in every cycle
PULSES = {
    "lead_valid": 0,
    "pkt_grant": 0,
    "pkt_win": WIN_PORT,
    "pkt_char": 0,
    "pkt_cut": 0,
    "pkt_end": 0,
    "char_valid": 0,
    "char_data": 0,
    "char_close": 0,
    "res_pop": 0,
    "lk_ack": 0,
    "lk_result": 0,
}

# the csr mode bits are in force at the guard two cycles after they change
MODE_DELAY = 2


def window(sched, guard, fail_open, synced, allow):
    """Start window of a grant cycle from the mode in force, the published
    sync state and the published row of that cycle."""
    if not (sched and guard):
        return 1
    if not synced:
        return fail_open
    return int(allow)


def class_window(sched, guard, fail_open, synced, allow, classes, select):
    """Start window of a window select under the per-protocol rule."""
    if select == WIN_PORT:
        return window(sched, guard, fail_open, synced, allow)
    if not (sched and guard):
        return 1
    if select == WIN_NONE:
        return 0
    if not synced:
        return fail_open
    return int(allow and classes >> select & 1)


def identifier(chars, la_two):
    """Position of the protocol identifier among a packet's characters as
    accepted, or None when the packet is unclassified by its header."""
    state = "path"
    for position, char in enumerate(chars[:PID_SEARCH]):
        if char >= EOP:
            return None
        if state == "pid":
            return position
        if state == "second":
            state = "pid"
        elif char >= 32:
            state = "second" if la_two else "pid"
    return None


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cfg = dict.fromkeys(CONFIG, 0)
        self.events = [0] * EVENTS
        self.verdicts = [0] * len(VERDICT_NAMES)
        self.rst = 0
        self.n = 0
        self.drive = None
        self.history = {}
        self.event_log = []

    async def start(self, **cfg):
        d = self.dut
        now = int(get_sim_time(unit="step"))
        await Timer(STEPS - now % STEPS + STEPS, unit="step")
        cocotb.start_soon(Clock(d.clk, PERIOD, unit="ns", impl="gpi").start())
        self.n = int(get_sim_time(unit="step")) // STEPS
        self.cfg = dict.fromkeys(CONFIG, 0)
        self.cfg.update(cfg)
        self.history = {}
        self.event_log = []
        self.rst = 0
        for _ in range(3):
            await self.cycle()
        self.rst = 1
        self.events = [0] * EVENTS
        self.verdicts = [0] * len(VERDICT_NAMES)
        # let the mode reach the guard
        await self.idle(MODE_DELAY)
        self.events = [0] * EVENTS

    async def begin(self):
        """Advance to the drive point of the next cycle, where the flop
        outputs of that cycle can be read."""
        self.n += 1
        now = int(get_sim_time(unit="step"))
        await Timer(self.n * STEPS + STEPS // 5 - now, unit="step")
        evt = int(self.dut.evt.value)
        for bit in range(EVENTS):
            self.events[bit] += evt >> bit & 1
            if evt >> bit & 1:
                self.event_log.append((self.n, bit))
        if self.drive is not None:
            self.cfg.update(self.drive(self.n))

    async def finish(self, **pulses):
        """Drive the cycle begun last and return its settled outputs."""
        d = self.dut
        if pulses.get("lead_valid") and "char_valid" not in pulses:
            pulses.update(char_valid=1, char_data=40)
        d.rst_n.value = self.rst
        for name in CONFIG:
            getattr(d, name).value = self.cfg[name]
        for name, idle in PULSES.items():
            getattr(d, name).value = pulses.get(name, idle)
        self.history[self.n] = dict(self.cfg)
        await ReadOnly()
        if pulses.get("lead_valid") and self.rst:
            self.verdicts[int(d.lead_verdict.value)] += 1
        start_window = int(d.start_window.value)
        return {
            "verdict": int(d.lead_verdict.value),
            "lead_pp": int(d.lead_pp.value),
            "start_ok": start_window >> WIN_PORT & 1,
            "window": start_window,
            "cut": int(d.cut.value),
        }

    async def cycle(self, **pulses):
        """Advance to the next cycle, drive it and return its settled outputs."""
        await self.begin()
        return await self.finish(**pulses)

    async def idle(self, count):
        for _ in range(count):
            await self.cycle()

    async def settle(self):
        await self.idle(2)

    def mode(self, n):
        """Mode bits in force at the guard in cycle n."""
        cfg = self.history.get(n - MODE_DELAY, {})
        return cfg.get("cfg_sched_en", 0), cfg.get("cfg_guard_en", 0), cfg.get("cfg_fail_open", 0)

    def snapshot(self, n):
        """State of cycle n that decides a per-protocol packet led in it."""
        sched, guard, fail_open = self.mode(n)
        cfg = self.history[n]
        return {
            "rules": int(sched and guard),
            "synced": cfg["synced"],
            "fail_open": fail_open,
            "allow": cfg["row_allow"],
            "classes": cfg["row_class"],
            "la_two": cfg["cfg_la_two"],
        }


class Bucket:
    """Leaky bucket without refills, for runs shorter than INTERVAL."""

    def __init__(self, active, depth):
        self.active = active
        self.tokens = depth

    def passes(self):
        if not self.active:
            return True
        if self.tokens == 0:
            return False
        self.tokens -= 1
        return True


def pp_result(snap, cls, bucket):
    """Result of a per-protocol packet: (verdict, window select)."""
    if snap["rules"] and not snap["synced"] and not snap["fail_open"]:
        return UNSYNC, 0
    if snap["rules"] and snap["synced"]:
        if cls is None:
            return UNCLASSIFIED, 0
        if not (snap["allow"] and snap["classes"] >> cls & 1):
            return CLASS, 0
    if not bucket.passes():
        return TOKEN, 0
    return PASS, WIN_NONE if cls is None else cls


def released_verdict(bench, n, bucket):
    sched, guard, fail_open = bench.mode(n)
    cfg = bench.history[n]
    if sched and guard and cfg["synced"] and not cfg["row_allow"]:
        return SLOT
    if sched and guard and not cfg["synced"] and not fail_open:
        return UNSYNC
    if not bucket.passes():
        return TOKEN
    return PASS


class Packet:
    def __init__(self, lead, pp, chars):
        self.lead = lead
        self.pp = pp
        self.chars = chars


class PortEnv:
    """The guard's neighbours in the port: the codec stream as the input port
    accepts it into an 8-entry FIFO, the FIFO head that waits for results,
    and the classifier read port, answering from `gmap`."""

    FIFO_DEPTH = 8

    def __init__(self, bench, gmap, ack_delay=1, drain=lambda n: True, pop=lambda n: True):
        self.b = bench
        self.gmap = gmap
        self.ack_delay = ack_delay
        self.drain = drain
        self.pop = pop
        self.stream = deque()
        self.fifo = deque()
        self.in_packet = False
        self.packets = []
        self.current = None
        self.looked_up = []
        self.rise = None
        self.delay = None
        self.ack_go = False
        self.results = []
        self.result_cycles = []
        self.lead_verdicts = []
        self.hold_cycles = []
        self.ack_cycles = []

    def send(self, chars, close_after=None, gap=0):
        """Queue a packet; `close_after` characters are accepted before a link
        error closes it, and the next packet may ride on the close."""
        for position, char in enumerate(chars):
            if close_after is not None and position == close_after:
                break
            self.stream.append(("char", char))
        if close_after is not None:
            self.stream.append(("close", None))
        for _ in range(gap):
            self.stream.append(("idle", None))

    def idle(self, count):
        for _ in range(count):
            self.stream.append(("idle", None))

    def busy(self):
        return bool(self.stream) or bool(self.fifo) or self.rise is not None

    def _classifier(self, lk_req, lk_pid):
        if not lk_req:
            assert self.rise is None or self.rise == "done", "request dropped before its ack"
            self.rise = None
            return 0, 0
        if self.rise == "done":
            raise AssertionError("request still high the cycle after its ack")
        if self.rise is None:
            self.rise = self.b.n
            self.looked_up.append(lk_pid)
            self.delay = self.ack_delay() if callable(self.ack_delay) else self.ack_delay
        # the read port takes a request in its rise cycle at the earliest
        waited = self.b.n - self.rise
        due = waited >= 1 and (self.ack_go if self.delay is None else waited >= self.delay)
        if not due:
            return 0, 0
        self.rise = "done"
        self.ack_go = False
        self.ack_cycles.append(self.b.n)
        entry = self.gmap.get(lk_pid)
        return 1, 0 if entry is None else 4 | entry

    def _stream(self, hold):
        pulses = {}
        while self.stream and self.stream[0][0] == "close" and not self.in_packet:
            self.stream.popleft()
        if not self.stream:
            return pulses
        kind, char = self.stream[0]
        if kind == "idle":
            self.stream.popleft()
            return pulses
        room = self.FIFO_DEPTH - len(self.fifo)
        if kind == "close":
            if room < 1:
                return pulses
            self.stream.popleft()
            pulses["char_close"] = 1
            self.fifo.append(("eep", False))
            self.in_packet = False
            room -= 1
            if not self.stream or self.stream[0][0] != "char":
                return pulses
            kind, char = self.stream[0]
        if hold or room < 1:
            return pulses
        self.stream.popleft()
        pulses.update(char_valid=1, char_data=char)
        if not self.in_packet:
            pp = self.b.cfg["cfg_per_protocol"]
            pulses["lead_valid"] = 1
            self.current = Packet(self.b.n, pp, [])
            self.packets.append(self.current)
            self.fifo.append(("lead", pp))
        else:
            self.fifo.append(("char", False))
        self.current.chars.append(char)
        self.in_packet = char < EOP
        return pulses

    async def step(self, **extra):
        b = self.b
        d = b.dut
        await b.begin()
        hold = int(d.input_hold.value)
        if hold:
            self.hold_cycles.append(b.n)
        ack, result = self._classifier(int(d.lk_req.value), int(d.lk_pid.value))
        pulses = {"lk_ack": ack, "lk_result": result}
        if self.fifo:
            kind, pp = self.fifo[0]
            if kind == "lead" and pp:
                if int(d.res_valid.value) and self.pop(b.n):
                    pulses["res_pop"] = 1
                    self.results.append((int(d.res_verdict.value), int(d.res_win.value)))
                    self.result_cycles.append(b.n)
                    self.fifo.popleft()
            elif self.drain(b.n):
                self.fifo.popleft()
        pulses.update(self._stream(hold))
        pulses.update(extra)
        out = await b.finish(**pulses)
        if pulses.get("lead_valid"):
            assert out["lead_pp"] == self.current.pp
            if self.current.pp:
                assert out["verdict"] == PASS, "a stamped lead passes at the lead"
            self.lead_verdicts.append(out["verdict"])
        return out

    async def run_until(self, done, limit=500):
        start = self.b.n
        while not done():
            await self.step()
            assert self.b.n - start < limit, "condition not reached"

    async def run(self, limit=2000):
        start = self.b.n
        while self.busy():
            await self.step()
            assert self.b.n - start < limit, "stream did not drain"
        for _ in range(4):
            await self.step()

    def expected(self, bucket=None):
        """Results of the per-protocol packets in packet order, and the pids
        they look up, from the bench's own reading of each header."""
        bucket = bucket or Bucket(False, 0)
        results = []
        pids = []
        for packet in self.packets:
            if not packet.pp:
                continue
            snap = self.b.snapshot(packet.lead)
            position = identifier(packet.chars, snap["la_two"])
            cls = None
            if position is not None:
                pid = packet.chars[position]
                pids.append(pid)
                cls = self.gmap.get(pid)
            results.append(pp_result(snap, cls, bucket))
        return results, pids
