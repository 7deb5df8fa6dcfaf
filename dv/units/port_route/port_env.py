"""Cycle-stepped environment around syw_port_route_tb: codec and local node
sources, a crossbar that grants in the cycle after a request, and a guard
whose hooks the test sets directly."""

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
VERDICT_PASS = 0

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
        self.start_ok = [1] * SLOTS
        self.verdict = [VERDICT_PASS] * SLOTS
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
        dut.lead_verdict.value = pack(self.verdict, 2)
        dut.start_ok.value = pack(self.start_ok, 1)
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

        for slot in range(SLOTS):
            self.stalled[slot] = bool(valid[slot] and not (s_ready >> slot) & 1)
            if valid[slot] and (s_ready >> slot) & 1:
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
            busy = any(self.queue) or any(self.owned) or any(self.last_request)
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
