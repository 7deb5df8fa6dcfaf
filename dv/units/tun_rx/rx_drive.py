import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles

from tunrx_model import MAC_LOCAL, Route

N_LINKS = int(os.environ.get("SYW_N_LINKS", "4"))
N_Q = N_LINKS + 2
LOCAL = N_LINKS + 1
ROUTED = N_LINKS + 2
CHAR_W = 9
RUNNING = (1 << (N_LINKS + 1)) - 1

# 400 Mbit/s link at 425 MHz, ten bits a data character and four an end marker
CLOCK_MHZ = 425.0
LINK_MBPS = 400.0
DATA_CYCLES = CLOCK_MHZ * 10 / LINK_MBPS
END_CYCLES = CLOCK_MHZ * 4 / LINK_MBPS

# at most 8 + n / 2.72 MAC beats in any n cycles
MAC_BEAT_CYCLES = 2.72
MAC_BURST = 8

# logical addresses
KEPT_BASE = 32
DELETED_BASE = 64
GROUP_KEPT, GROUP_DELETED = 120, 121


def route_table():
    table = {}
    for port in range(1, LOCAL + 1):
        table[KEPT_BASE + port - 1] = Route(1 << (port - 1))
        table[DELETED_BASE + port - 1] = Route(1 << (port - 1), delete=True)
    table[GROUP_KEPT] = Route(0b11)
    table[GROUP_DELETED] = Route(0b1100, delete=True)
    return table


# reset
async def reset(dut, limits, hol, allowed, lookup_ready, clock=True):
    if clock:
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    idle_beat(dut)
    dut.s_mac_tdata.value = 0
    dut.s_mac_tkeep.value = 0
    dut.cfg_tunnel_en.value = 1
    dut.cfg_mac_local.value = MAC_LOCAL
    dut.cfg_vlan_en.value = 0
    dut.cfg_vlan_vid.value = 0
    dut.cfg_ethertype.value = 0x88B5
    dut.cfg_sync_ethertype.value = 0x88B6
    packed = 0
    for q, value in enumerate(limits):
        packed |= value << (11 * q)
    dut.cfg_queue_limit.value = packed
    dut.cfg_hol_timeout.value = hol
    dut.cfg_allowed.value = allowed
    dut.lookup_ready.value = lookup_ready
    dut.resp_valid.value = 0
    dut.resp_mask.value = 0
    dut.resp_delete.value = 0
    dut.resp_multi.value = 0
    dut.resp_status.value = 0
    dut.dir_grant.value = 0
    dut.m_dir_ready.value = 0
    dut.out_running.value = RUNNING
    dut.grant.value = 0
    dut.m_in_ready.value = 0
    await ClockCycles(dut.clk, 5)
    dut.rst_n.value = 1


# MAC stream
def beats_of(raw, bad=False):
    chunks = [raw[i : i + 8] for i in range(0, len(raw), 8)]
    return [(chunk, i == len(chunks) - 1, bad) for i, chunk in enumerate(chunks)]


def refill(tokens):
    return min(float(MAC_BURST), tokens + 1 / MAC_BEAT_CYCLES)


def drive_beat(dut, chunk, last, bad):
    dut.s_mac_tdata.value = int.from_bytes(chunk.ljust(8, b"\0"), "little")
    dut.s_mac_tkeep.value = (1 << len(chunk)) - 1
    dut.s_mac_tlast.value = int(last)
    dut.s_mac_tuser.value = int(last and bad)
    dut.s_mac_tvalid.value = 1


def idle_beat(dut):
    dut.s_mac_tvalid.value = 0
    dut.s_mac_tlast.value = 0
    dut.s_mac_tuser.value = 0


# route lookups
class Lookups:
    """Answers each accepted lookup two cycles later from the route table."""

    def __init__(self, dut, table, allowed=(1 << N_Q) - 1):
        self.dut = dut
        self.table = table
        self.allowed = allowed
        self.pending = []

    def response(self, address):
        entry = self.table.get(address)
        if entry is not None and getattr(entry, "table_error", False):
            return 4, 0, 0, 0
        if entry is None or not entry.valid or entry.mask == 0:
            return 1, 0, 0, 0
        if entry.mask & ~self.allowed:
            return 2, 0, int(entry.delete), int(entry.multi)
        mask = entry.mask
        if not entry.multi and bin(mask).count("1") > 1:
            mask &= RUNNING | (1 << (N_Q - 1))
            if mask == 0:
                return 3, 0, int(entry.delete), 0
        return 0, mask, int(entry.delete), int(entry.multi)

    def drive(self, cycle):
        dut = self.dut
        if self.pending and self.pending[0][0] <= cycle:
            _, address = self.pending.pop(0)
            status, mask, delete, multi = self.response(address)
            dut.resp_valid.value = 1
            dut.resp_status.value = status
            dut.resp_mask.value = mask
            dut.resp_delete.value = delete
            dut.resp_multi.value = multi
        else:
            dut.resp_valid.value = 0

    def sample(self, cycle):
        if int(self.dut.lookup_valid.value) and int(self.dut.lookup_ready.value):
            self.pending.append((cycle + 2, int(self.dut.lookup_addr.value)))


def count_events(dut, events):
    evt = int(dut.evt.value)
    for i in range(len(events)):
        if evt >> i & 1:
            events[i] += 1
    return evt


# lanes
def lane_outputs(dut):
    """Request, valid, character and route of every lane, queue by queue."""
    req = int(dut.dir_req_valid.value)
    valid = int(dut.m_dir_valid.value)
    data = int(dut.m_dir_data.value)
    for q in range(1, N_Q):
        yield q, req >> (q - 1) & 1, valid >> (q - 1) & 1, data >> (CHAR_W * (q - 1)) & 0x1FF, None
    route = (int(dut.req_mask.value), int(dut.req_multi.value))
    yield ROUTED, int(dut.req_valid.value), int(dut.m_in_valid.value), int(dut.m_in_data.value), route


class Lane:
    """One output lane with a crossbar that offers, keeps and grants two cycles after the request."""

    def __init__(self, queue, paced=False):
        self.queue = queue
        self.paced = paced
        self.next_time = 0.0
        self.ready = 0
        self.owned = False
        self.offer = None
        self.grant_at = None
        self.free_from = 0
        self.chars = []
        self.packets = []

    def arbitrate(self, cycle, req, route, blocked=False):
        """Returns the route of input 26 when it is granted."""
        if blocked or self.grant_at is not None or cycle < self.free_from:
            self.offer = None
            return None
        if self.offer == cycle - 1:
            self.offer = None
            if req:
                self.grant_at = cycle + 1
                return route
        elif req:
            # a multicast route is granted without the offer cycle
            if route is not None and route[1]:
                self.grant_at = cycle + 1
                return route
            self.offer = cycle
        return None

    def pace(self, cycle, char):
        base = self.next_time if cycle - self.next_time < 1 else float(cycle)
        self.next_time = base + (END_CYCLES if char & 0x100 else DATA_CYCLES)


def drive_lanes(dut, lanes, cycle, sink_ready):
    grants = 0
    ready = 0
    for q in range(1, N_Q):
        lane = lanes[q]
        lane.ready = sink_ready(lane)
        ready |= lane.ready << (q - 1)
        if lane.grant_at == cycle:
            grants |= 1 << (q - 1)
    dut.dir_grant.value = grants
    dut.m_dir_ready.value = ready
    lane = lanes[ROUTED]
    lane.ready = sink_ready(lane)
    dut.m_in_ready.value = lane.ready
    dut.grant.value = int(lane.grant_at == cycle)


# checks
def check_delivered(model, seen_of, queues=None):
    for q in queues or range(1, N_Q + 1):
        expected = model.delivered(q)
        seen = seen_of(q)
        for i, (got, want) in enumerate(zip(seen, expected)):
            assert got == want, (
                f"queue {q} packet {i}: seen {len(got[0])} bytes end {got[1]:#x} {got[0][:12].hex()}, "
                f"expected {len(want[0])} bytes end {want[1]:#x} {want[0][:12].hex()}"
            )
        assert len(seen) == len(expected), f"queue {q}: {len(seen)} of {len(expected)} packets delivered"


def check_routes(model, masks):
    routed = [(p["mask"], int(p["multi"])) for p in model.queues[ROUTED] if p["end"] is not None]
    assert masks == routed, "input 26 request masks differ from the model's routes"

