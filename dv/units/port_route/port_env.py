"""Cycle-stepped environment around syw_port_route_tb: codec and local node
sources, a crossbar that grants in the cycle after a request, and a guard
whose released hooks the test sets directly. The per-protocol hooks of the
link slots come from a stand-in for the guard that frames the accepted
character stream itself and gives each stamped packet the result the test
chooses, in packet order."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

N_LINKS = 4
N_PORTS = N_LINKS + 2
CW = 9
EOP = 0x100
EEP = 0x101
SLOTS = 3
SOURCE = [0, 1, N_LINKS]  # route source index of each test slot
EV_ADDR, EV_UNMAPPED, EV_DENIED, EV_NO_MEMBER, EV_TIMEOUT, EV_WINDOW, EV_EEP, EV_TABLE = range(8)
EV_NAMES = ["address", "unmapped", "denied", "no member", "timeout", "window", "eep", "table"]
EV_W = len(EV_NAMES)
LK_OK, LK_UNMAPPED, LK_DENIED, LK_NO_MEMBER, LK_TABLE = range(5)
VW = 3
VERDICT_PASS, VERDICT_SLOT, VERDICT_UNSYNC, VERDICT_TOKEN, VERDICT_CLASS, VERDICT_UNCLASSIFIED = range(6)
WW = 3
WINDOWS = 6
WIN_PORT = 4
WIN_NONE = 5
ALL_WINDOWS = (1 << WINDOWS) - 1
LINK_SLOTS = 2

# table window, scrub and injection inputs
TABLE_INPUTS = ("tbl_req", "tbl_write", "tbl_addr", "tbl_wdata", "scrub_step", "inj_arm", "inj_double", "inj_copy",
                "inj_bit_a", "inj_bit_b")


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (width * index)
    return word


def field(word, index, width):
    return (word >> (width * index)) & ((1 << width) - 1)


class Entry:
    def __init__(self, mask, delete=False, multi=False, valid=True):
        self.mask = mask
        self.delete = delete
        self.multi = multi
        self.valid = valid

    def word(self):
        return (
            self.mask
            | (int(self.delete) << N_PORTS)
            | (int(self.multi) << (N_PORTS + 1))
            | (int(self.valid) << (N_PORTS + 2))
        )


def expected_route(address, table, allowed, running, table_error=False):
    """Outcome of a leading character: ('spill', reason) or
    ('route', mask, multi, delete), from the routing rules. With table_error
    every logical address reads an uncorrectable entry."""
    if address == 0 or (N_PORTS < address < 32):
        return ("spill", EV_ADDR)
    if 1 <= address <= N_PORTS:
        mask = 1 << (address - 1)
        if mask & ~allowed:
            return ("spill", EV_DENIED)
        return ("route", mask, False, True)
    if table_error:
        return ("spill", EV_TABLE)
    entry = table.get(address)
    if entry is None or not entry.valid or entry.mask == 0:
        return ("spill", EV_UNMAPPED)
    if entry.mask & ~allowed:
        return ("spill", EV_DENIED)
    if entry.multi or bin(entry.mask).count("1") == 1:
        return ("route", entry.mask, entry.multi, entry.delete)
    members = entry.mask & running
    if members == 0:
        return ("spill", EV_NO_MEMBER)
    return ("route", members, False, entry.delete)


class GuardStandIn:
    """Per-protocol side of the guard of one link slot. It frames the
    accepted characters as the interface specification does, checks the
    port's char_* outputs against that framing, stamps leading characters
    from the mode plan and queues one result per stamped packet. A result
    becomes visible `delay` cycles after its leading character is accepted,
    and never ahead of an older one."""

    def __init__(self, slot):
        self.slot = slot
        self.per_protocol = False
        self.mode_plan = []  # stamp of each next leading character, then per_protocol
        self.rule = None  # callable(packet) -> (verdict, select, delay)
        self.delay = 1
        self.input_hold = 0
        self.hold_rule = None  # optional callable(cycle) -> 0 or 1
        self.packets = []  # dicts: number, stamped, chars, lead_cycle, result, pop_cycle
        self.queue = []  # stamped packets without a used result, in order
        self.pops = []  # cycles of res_pop
        self.reset(False)

    def reset(self, running_at_reset):
        # the port discards up to the first end marker when its link ran in
        # the first cycle out of reset, which the environment does not step.
        # an error pulse or the stop ends the discard
        self.discarding = bool(running_at_reset)
        self.was_running = False
        self.open = None
        self.queue = []

    def stamp(self):
        return int(self.mode_plan[0] if self.mode_plan else self.per_protocol)

    def hold(self, cycle):
        return int(self.hold_rule(cycle)) if self.hold_rule else int(self.input_hold)

    def result(self, cycle):
        """(res_valid, verdict, select) driven in `cycle`."""
        if self.queue:
            packet = self.queue[0]
            verdict, select, delay = packet["result"]
            if cycle >= packet["lead_cycle"] + delay:
                return 1, verdict, select
        return 0, VERDICT_PASS, 0

    def observe(self, cycle, accepted, char, running, error, stamp, outputs):
        """Frame one cycle and compare with the port's outputs, a dict of
        char_valid, char_data, char_close, lead_valid, res_pop, res_valid."""
        stopping = self.was_running and not running
        close = self.open is not None and (error or stopping)
        open_now = self.open is not None and not close
        marker = bool(char & 0x100)
        discard = self.discarding and running and not error
        keep = accepted and not discard and (open_now or not marker)
        lead = keep and not open_now
        where = f"slot {self.slot}, cycle {cycle}"
        assert outputs["char_close"] == int(close), f"{where}: char_close {outputs['char_close']}, expected {int(close)}"
        assert outputs["char_valid"] == int(keep), f"{where}: char_valid {outputs['char_valid']}, expected {int(keep)}"
        assert outputs["lead_valid"] == int(lead), f"{where}: lead_valid {outputs['lead_valid']}, expected {int(lead)}"
        if keep:
            assert outputs["char_data"] == char, f"{where}: char_data {outputs['char_data']:#x}, expected {char:#x}"

        if outputs["res_pop"]:
            assert outputs["res_valid"], f"{where}: res_pop without res_valid"
            packet = self.queue.pop(0)
            packet["pop_cycle"] = cycle
            self.pops.append(cycle)

        if close:
            self.open["chars"].append(0x101)
            self.open = None
        if lead:
            packet = dict(number=len(self.packets), stamped=stamp, chars=[char], lead_cycle=cycle, result=None,
                          pop_cycle=None)
            self.packets.append(packet)
            if self.mode_plan:
                self.mode_plan.pop(0)
            if stamp:
                packet["result"] = self.rule(packet) if self.rule else (VERDICT_PASS, 0, self.delay)
                self.queue.append(packet)
            self.open = packet
        elif keep:
            self.open["chars"].append(char)
        if keep and marker:
            self.open = None
        self.discarding = discard and not (accepted and marker)
        self.was_running = bool(running)


class Env:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        # sources: list of characters for each slot
        self.queue = [[] for _ in range(SLOTS)]
        self.accepted = [[] for _ in range(SLOTS)]  # (cycle, char)
        self.source_gap = [0.0] * SLOTS
        self.offer_enable = True
        self.stalled = [False] * SLOTS
        # crossbar
        self.grant_enable = [True] * SLOTS
        self.grant_policy = None  # optional callable (slot, cycle) -> bool
        self.ready_probability = [1.0] * SLOTS
        self.last_request = [False] * SLOTS
        self.owned = [False] * SLOTS
        self.grant_now = [0] * SLOTS
        self.current = [None] * SLOTS
        self.packets = [[] for _ in range(SLOTS)]  # dicts: mask, multi, chars, grant_cycle
        self.first_request = [None] * SLOTS
        self.request_mask = [0] * SLOTS
        self.request_multi = [False] * SLOTS
        self.request_cycles = [[] for _ in range(SLOTS)]
        # guard
        self.windows = [ALL_WINDOWS] * SLOTS  # start_window bits; the local node slot uses WIN_PORT
        self.verdict = [VERDICT_PASS] * SLOTS
        self.guard = [GuardStandIn(slot) for slot in range(LINK_SLOTS)]
        self.lookup_cycles = [[] for _ in range(SLOTS)]
        self.cut = [0] * SLOTS
        self.lead_pulses = [[] for _ in range(SLOTS)]
        self.pkt_counts = [dict(grant=0, char=0, cut=0, end=0) for _ in range(SLOTS)]
        # links and configuration
        self.link_running = [1, 1, 1]
        self.link_error = [0, 0, 0]
        self.allowed = [(1 << N_PORTS) - 1] * N_PORTS
        self.hol = [0] * SLOTS
        self.running = (1 << N_PORTS) - 1
        self.table_error = [0] * SLOTS
        self.table = {}
        self.events = []  # (cycle, slot, bit)
        self.taken_offers = []
        self.hooks = []

    # setup

    async def start(self, running_at_reset=False):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        await self.reset(running_at_reset)

    async def reset(self, running_at_reset=False, cycles=4):
        dut = self.dut
        dut.rst_n.value = 0
        self.link_running = [int(running_at_reset)] * 2 + [1]
        self._drive_static()
        dut.s_valid.value = 0
        dut.s_data.value = 0
        dut.grant.value = 0
        dut.m_ready.value = 0
        dut.ext_lookup_valid.value = 0
        dut.ext_lookup_addr.value = 0
        for name in TABLE_INPUTS:
            getattr(dut, name).value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        self.last_request = [False] * SLOTS
        self.owned = [False] * SLOTS
        self.current = [None] * SLOTS
        for guard in self.guard:
            guard.reset(running_at_reset)
        dut.rst_n.value = 1
        if not running_at_reset:
            # links come up after the first cycle out of reset
            await self.step()
            self.link_running = [1, 1, 1]
        while not int(dut.tbl_ready.value):
            await self.step()

    def _drive_static(self):
        dut = self.dut
        dut.link_running.value = pack(self.link_running, 1)
        dut.link_error.value = pack(self.link_error, 1)
        dut.lead_verdict.value = pack(self.verdict, VW)
        dut.start_window.value = pack(self.windows, WINDOWS)
        dut.cut.value = pack(self.cut, 1)
        dut.cfg_allowed.value = pack(self.allowed, N_PORTS)
        dut.cfg_hol_timeout.value = pack(self.hol, 16)
        dut.port_running.value = self.running
        dut.table_error.value = pack(self.table_error, 1)

    async def write_table(self, table):
        """Load entries through the table window, one write at a time."""
        dut = self.dut
        for address, entry in table.items():
            await FallingEdge(dut.clk)
            dut.tbl_req.value = 1
            dut.tbl_write.value = 1
            dut.tbl_addr.value = address
            dut.tbl_wdata.value = entry.word()
            await Timer(1, unit="ns")
            assert int(dut.tbl_ack.value) == 1, "table write not acknowledged in its cycle"
            self.table[address] = entry
        await FallingEdge(dut.clk)
        dut.tbl_req.value = 0
        dut.tbl_write.value = 0

    # traffic

    def send(self, slot, chars):
        self.queue[slot].extend(chars)

    def expect(self, slot, address):
        return expected_route(address, self.table, self.allowed[SOURCE[slot]], self.running,
                              bool(self.table_error[slot]))

    # one clock cycle

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        for hook in self.hooks:
            hook(self)
        self._drive_static()

        # sources
        valid = [0] * SLOTS
        data = [0] * SLOTS
        for slot in range(SLOTS):
            if self.queue[slot]:
                if slot == 2 and not self.offer_enable and self.current_offer_untaken():
                    continue
                if self.source_gap[slot] and not self.stalled[slot] and self.rng.random() < self.source_gap[slot]:
                    if slot != 2 or not self.current_offer_untaken():
                        continue
                valid[slot] = 1
                data[slot] = self.queue[slot][0]
        dut.s_valid.value = pack(valid, 1)
        dut.s_data.value = pack(data, CW)

        # guard stand-in
        stamp = [guard.stamp() for guard in self.guard] + [0]
        hold = [guard.hold(self.cycle) for guard in self.guard] + [0]
        results = [guard.result(self.cycle) for guard in self.guard] + [(0, VERDICT_PASS, 0)]
        dut.lead_pp.value = pack(stamp, 1)
        dut.input_hold.value = pack(hold, 1)
        dut.res_valid.value = pack([r[0] for r in results], 1)
        dut.res_verdict.value = pack([r[1] for r in results], VW)
        dut.res_win.value = pack([r[2] for r in results], WW)

        # crossbar grants for requests seen in the previous cycle
        grant = [0] * SLOTS
        for slot in range(SLOTS):
            if self.last_request[slot] and not self.owned[slot] and self.grant_enable[slot]:
                if self.grant_policy is None or self.grant_policy(slot, self.cycle):
                    grant[slot] = 1
        dut.grant.value = pack(grant, 1)
        ready = [int(self.rng.random() < p) for p in self.ready_probability]
        dut.m_ready.value = pack(ready, 1)

        await Timer(1, unit="ns")

        s_ready = int(dut.s_ready.value)
        req_valid = int(dut.req_valid.value)
        req_mask = int(dut.req_mask.value)
        req_multi = int(dut.req_multi.value)
        m_valid = int(dut.m_valid.value)
        m_data = int(dut.m_data.value)
        evt = int(dut.evt.value)
        lead_valid = int(dut.lead_valid.value)
        pkt = {name: int(getattr(dut, "pkt_" + name).value) for name in ("grant", "char", "cut", "end")}
        char_valid = int(dut.char_valid.value)
        char_data = int(dut.char_data.value)
        char_close = int(dut.char_close.value)
        res_pop = int(dut.res_pop.value)
        pkt_win = int(dut.pkt_win.value)
        lookup_valid = int(dut.lookup_valid.value)

        for slot in range(SLOTS):
            accepted = bool(valid[slot] and (s_ready >> slot) & 1)
            if slot < LINK_SLOTS:
                assert not (accepted and hold[slot]), f"slot {slot}: character accepted under input_hold"
                self.guard[slot].observe(
                    self.cycle, accepted, data[slot], self.link_running[slot], self.link_error[slot], stamp[slot],
                    dict(char_valid=(char_valid >> slot) & 1, char_data=field(char_data, slot, CW),
                         char_close=(char_close >> slot) & 1, lead_valid=(lead_valid >> slot) & 1,
                         res_pop=(res_pop >> slot) & 1, res_valid=results[slot][0]))
            else:
                assert not (char_valid >> slot) & 1 and not (char_close >> slot) & 1 and not (res_pop >> slot) & 1, \
                    "local node slot: per-protocol outputs active"
            if (lookup_valid >> SOURCE[slot]) & 1:
                self.lookup_cycles[slot].append(self.cycle)
            self.stalled[slot] = bool(valid[slot] and not (s_ready >> slot) & 1)
            if accepted:
                char = self.queue[slot].pop(0)
                self.accepted[slot].append((self.cycle, char))
            if slot < 2 and (lead_valid >> slot) & 1:
                self.lead_pulses[slot].append(self.cycle)
            for name in pkt:
                self.pkt_counts[slot][name] += (pkt[name] >> slot) & 1
            if grant[slot]:
                self.owned[slot] = True
                self.current[slot] = dict(
                    mask=field(self.request_mask[slot], 0, N_PORTS),
                    multi=self.request_multi[slot],
                    chars=[],
                    grant_cycle=self.cycle,
                    request_cycle=self.first_request[slot],
                    first_cycle=None,
                    window=field(pkt_win, slot, WW),
                )
                self.first_request[slot] = None
            if (m_valid >> slot) & 1:
                assert self.owned[slot], f"slot {slot}: character without a grant"
                if (ready[slot]):
                    char = field(m_data, slot, CW)
                    packet = self.current[slot]
                    if packet["first_cycle"] is None:
                        packet["first_cycle"] = self.cycle
                    packet["chars"].append(char)
                    if char & 0x100:
                        self.packets[slot].append(packet)
                        self.current[slot] = None
                        self.owned[slot] = False
            requesting = bool((req_valid >> slot) & 1) and not grant[slot]
            if requesting:
                self.request_cycles[slot].append(self.cycle)
                if self.first_request[slot] is None:
                    self.first_request[slot] = self.cycle
            self.last_request[slot] = requesting
            for bit in range(EV_W):
                if (evt >> (EV_W * slot + bit)) & 1:
                    self.events.append((self.cycle, slot, bit))
        self.request_mask = [field(req_mask, s, N_PORTS) for s in range(SLOTS)]
        self.request_multi = [bool((req_multi >> s) & 1) for s in range(SLOTS)]
        self.cycle += 1

    def current_offer_untaken(self):
        # the local node offer is untaken until its first character is accepted
        return not self.accepted[2] or (self.accepted[2][-1][1] & 0x100) != 0

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until_idle(self, limit=2000, settle=20):
        quiet = 0
        for _ in range(limit):
            await self.step()
            waiting = any(guard.queue for guard in self.guard)
            busy = any(self.queue) or any(self.owned) or any(self.last_request) or waiting
            quiet = 0 if busy else quiet + 1
            if quiet >= settle:
                return
        raise AssertionError("traffic did not drain")

    def event_counts(self, slot):
        counts = [0] * EV_W
        for _, event_slot, bit in self.events:
            if event_slot == slot:
                counts[bit] += 1
        return counts


def packet_chars(address, length, end=EOP, rng=None):
    rng = rng or random.Random(0)
    return [address] + [rng.randrange(256) for _ in range(length - 1)] + [end]
