import os
import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

ROOT = Path(__file__).resolve().parents[3]
MASK32 = 0xFFFFFFFF


def load_header(path):
    """Every #define of the register header, function-like macros as lambdas."""
    names = {}
    for line in path.read_text().splitlines():
        m = re.match(r"#define\s+(\w+)(\(([^)]*)\))?\s+(.+?)\s*$", line)
        if not m:
            continue
        name, args, body = m.group(1), m.group(3), m.group(4)
        body = re.sub(r"\b(0[xX][0-9a-fA-F]+|\d+)[uU]\b", r"\1", body)
        if args is not None:
            names[name] = eval(f"lambda {args}: {body}", names)
        else:
            names[name] = eval(body, names)
    return names


def load_defs(path):
    """Numeric `define values of the shared include file."""
    names = {}
    for line in path.read_text().splitlines():
        m = re.match(r"`define\s+(SYW_\w+)\s+(\d+)\s*$", line)
        if m:
            names[m.group(1)] = int(m.group(2))
    return names


R = load_header(ROOT / "sw" / "syw_regs.h")
D = load_defs(ROOT / "rtl" / "include" / "syw_defs.vh")

N_LINKS = int(os.environ.get("SYW_N_LINKS", "24"))
NP = N_LINKS + 2
LN_PORT = N_LINKS + 1
TUN_PORT = N_LINKS + 2
ALL_PORTS = (1 << NP) - 1

# class mask words of a schedule row, six links each
LINKS_PER_WORD = D["SYW_CLASS_GROUP"]
GROUPS = (N_LINKS + LINKS_PER_WORD - 1) // LINKS_PER_WORD

EVENT_WIDTHS = {
    "evt_in": D["SYW_EV_IN_W"] * (N_LINKS + 1),
    "evt_guard": D["SYW_EV_GUARD_W"] * N_LINKS,
    "evt_out": D["SYW_EV_OUT_W"] * NP,
    "evt_tc": D["SYW_EV_TC_W"],
    "evt_slot": D["SYW_EV_SLOT_W"],
    "evt_ln": D["SYW_EV_LN_W"],
    "evt_tx": D["SYW_EV_TX_W"],
    "evt_rx": D["SYW_EV_RX_W"],
    "evt_sync": D["SYW_EV_SYNC_W"],
}

# error reports of the routing copies and schedule banks, one kind a cycle each
ECC_WIDTHS = {"rt": 4, "sch": 2}


def bit(value, n):
    return (value >> n) & 1


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def ev_bit(events, vector, unit, index, name):
    width = D[f"SYW_EV_{unit}_W"]
    return bit(field(events.get(vector, 0), index, width), D[f"SYW_EV_{unit}_{name}"])


# counters by the specification, names from the header
IN_SPILLS = ["SPILL_ADDR", "SPILL_UNMAPPED", "SPILL_DENIED", "SPILL_NO_MEMBER",
             "SPILL_TIMEOUT", "SPILL_WINDOW", "SPILL_TABLE"]
GUARD_EVENTS = ["SLOT", "UNSYNC", "TOKEN", "LENGTH", "OVERRUN", "CLASS", "UNCLASSIFIED"]
GUARD_DROPS = ["SLOT", "UNSYNC", "TOKEN", "CLASS", "UNCLASSIFIED"]
SLOT_EVENTS = ["IRRELEVANT", "SYNC_LOST", "SYNC_GAINED", "EARLY", "LATE", "RANGE"]
RX_EVENTS = ["FRAME", "BAD", "IGNORED", "GAP", "ORPHAN", "QUEUE_DROP", "NO_CELL",
             "EEP_END", "SPILL", "TIMEOUT", "SPILL_TABLE"]
SYNC_EVENTS = ["VALID", "REJECTED", "LATE", "DUPLICATE", "OVERLAP", "MODE_DROP"]
MARK_EVENTS = ["MARK_DUPLICATE", "MARK_OUT_OF_SEQ"]


def counter_increments(ev):
    """Map of counter address to the number it grows by for one cycle's events."""
    inc = {}

    def add(addr, amount):
        inc[addr] = inc.get(addr, 0) + amount

    for p in range(1, LN_PORT + 1):
        for name in IN_SPILLS:
            b = ev_bit(ev, "evt_in", "IN", p - 1, name)
            add(R["SYW_PCNT_SPILL"](p), b)
            add(R["SYW_GCNT"](R["SYW_GCNT_" + name]), b)
        b = ev_bit(ev, "evt_in", "IN", p - 1, "EEP_LINK")
        add(R["SYW_PCNT_EEP"](p), b)
        add(R["SYW_GCNT"](R["SYW_GCNT_EEP_LINK"]), b)
    for p in range(1, N_LINKS + 1):
        for name in GUARD_EVENTS:
            b = ev_bit(ev, "evt_guard", "GUARD", p - 1, name)
            add(R["SYW_PCNT_GUARD"](p), b)
            add(R["SYW_GCNT"](R["SYW_GCNT_GUARD_" + name]), b)
        add(R["SYW_PCNT_CLASS"](p), ev_bit(ev, "evt_guard", "GUARD", p - 1, "CLASS"))
        add(R["SYW_PCNT_UNCLASSIFIED"](p), ev_bit(ev, "evt_guard", "GUARD", p - 1, "UNCLASSIFIED"))
    for p in range(1, NP + 1):
        for name, gname in (("DRAIN", "DRAIN"), ("MCAST_REMOVED", "MCAST_REMOVED")):
            b = ev_bit(ev, "evt_out", "OUT", p - 1, name)
            add(R["SYW_PCNT_DRAIN"](p), b)
            add(R["SYW_GCNT"](R["SYW_GCNT_" + gname]), b)
    add(R["SYW_PCNT_SPILL"](TUN_PORT),
        ev_bit(ev, "evt_rx", "RX", 0, "SPILL") + ev_bit(ev, "evt_rx", "RX", 0, "TIMEOUT")
        + ev_bit(ev, "evt_tx", "TX", 0, "SPILL") + ev_bit(ev, "evt_rx", "RX", 0, "SPILL_TABLE"))
    add(R["SYW_PCNT_EEP"](TUN_PORT), ev_bit(ev, "evt_rx", "RX", 0, "EEP_END"))
    add(R["SYW_GCNT"](R["SYW_GCNT_TC_OUT_OF_SEQ"]), ev_bit(ev, "evt_tc", "TC", 0, "OUT_OF_SEQ"))
    add(R["SYW_GCNT"](R["SYW_GCNT_TC_MASTER_IGNORED"]),
        ev_bit(ev, "evt_tc", "TC", 0, "MASTER_IGNORED"))
    for name in MARK_EVENTS:
        add(R["SYW_GCNT"](R["SYW_GCNT_" + name]), ev_bit(ev, "evt_tc", "TC", 0, name))
    for name in SYNC_EVENTS:
        add(R["SYW_GCNT"](R["SYW_GCNT_SYNC_" + name]), ev_bit(ev, "evt_sync", "SYNC", 0, name))
    for name in SLOT_EVENTS:
        add(R["SYW_GCNT"](R["SYW_GCNT_SLOT_" + name]), ev_bit(ev, "evt_slot", "SLOT", 0, name))
    add(R["SYW_GCNT"](R["SYW_GCNT_LN_PID_DROP"]), ev_bit(ev, "evt_ln", "LN", 0, "PID_DROP"))
    add(R["SYW_GCNT"](R["SYW_GCNT_TX_FRAME"]), ev_bit(ev, "evt_tx", "TX", 0, "FRAME"))
    add(R["SYW_GCNT"](R["SYW_GCNT_TX_SPILL"]), ev_bit(ev, "evt_tx", "TX", 0, "SPILL"))
    for name in RX_EVENTS:
        add(R["SYW_GCNT"](R["SYW_GCNT_RX_" + name]), ev_bit(ev, "evt_rx", "RX", 0, name))
    for c in range(4):
        add(R["SYW_GCNT"](R["SYW_GCNT_ECC_ROUTE_CORRECTED"](c)), bit(ev.get("rt_corrected", 0), c))
        add(R["SYW_GCNT"](R["SYW_GCNT_ECC_ROUTE_UNCORRECTABLE"](c)),
            bit(ev.get("rt_uncorrectable", 0), c))
    for b in range(2):
        add(R["SYW_GCNT"](R["SYW_GCNT_ECC_SCHED_CORRECTED"](b)), bit(ev.get("sch_corrected", 0), b))
        add(R["SYW_GCNT"](R["SYW_GCNT_ECC_SCHED_UNCORRECTABLE"](b)),
            bit(ev.get("sch_uncorrectable", 0), b))
    return inc


# global counters rounded up to whole RAM words of two
GLOBAL_SLOTS = 2 * ((R["SYW_GCNT_COUNT"] + 1) // 2)
COUNT_WORDS = 2 * NP + GLOBAL_SLOTS // 2 + N_LINKS


def counter_word(addr):
    """RAM word of a counter address: port counters, then the global counters
    rounded up to a whole word, then the two per-protocol counters of each
    link."""
    if addr >= R["SYW_PCNT_CLASS"](1):
        number = 4 * NP + GLOBAL_SLOTS + (addr - R["SYW_PCNT_CLASS"](1)) // 4
    elif addr >= R["SYW_GCNT"](0):
        number = 4 * NP + (addr - R["SYW_GCNT"](0)) // 4
    else:
        number = (addr - R["SYW_PCNT_BASE"](1)) // 4
    return number // 2


def counter_addresses():
    addrs = []
    for p in range(1, NP + 1):
        addrs += [R["SYW_PCNT_SPILL"](p), R["SYW_PCNT_EEP"](p), R["SYW_PCNT_GUARD"](p),
                  R["SYW_PCNT_DRAIN"](p)]
    addrs += [R["SYW_GCNT"](n) for n in range(R["SYW_GCNT_COUNT"])]
    for link in range(1, N_LINKS + 1):
        addrs += [R["SYW_PCNT_CLASS"](link), R["SYW_PCNT_UNCLASSIFIED"](link)]
    return addrs


def irq_events(ev, swap_fell, epoch):
    """Interrupt status bits set by one cycle's events."""
    bits = 0
    spill = any(ev_bit(ev, "evt_in", "IN", p, n) for p in range(LN_PORT) for n in IN_SPILLS)
    spill |= bool(ev_bit(ev, "evt_tx", "TX", 0, "SPILL") or ev_bit(ev, "evt_rx", "RX", 0, "SPILL")
                  or ev_bit(ev, "evt_rx", "RX", 0, "TIMEOUT")
                  or ev_bit(ev, "evt_rx", "RX", 0, "SPILL_TABLE"))
    cases = [
        ("SYW_IRQ_SPILL", spill),
        ("SYW_IRQ_LINK_EEP", any(ev_bit(ev, "evt_in", "IN", p, "EEP_LINK") for p in range(LN_PORT))),
        ("SYW_IRQ_GUARD_DROP", any(ev_bit(ev, "evt_guard", "GUARD", p, n) for p in range(N_LINKS)
                                   for n in GUARD_DROPS)),
        ("SYW_IRQ_GUARD_CUT", any(ev_bit(ev, "evt_guard", "GUARD", p, n) for p in range(N_LINKS)
                                  for n in ("LENGTH", "OVERRUN"))),
        ("SYW_IRQ_DRAIN", any(ev_bit(ev, "evt_out", "OUT", p, n) for p in range(NP)
                              for n in ("DRAIN", "MCAST_REMOVED"))),
        ("SYW_IRQ_TC_OUT_OF_SEQ", ev_bit(ev, "evt_tc", "TC", 0, "OUT_OF_SEQ")
         or ev_bit(ev, "evt_tc", "TC", 0, "MARK_OUT_OF_SEQ")),
        ("SYW_IRQ_SYNC_LOST", ev_bit(ev, "evt_slot", "SLOT", 0, "SYNC_LOST")),
        ("SYW_IRQ_SYNC_GAINED", ev_bit(ev, "evt_slot", "SLOT", 0, "SYNC_GAINED")),
        ("SYW_IRQ_WATCHDOG", ev_bit(ev, "evt_slot", "SLOT", 0, "EARLY")
         or ev_bit(ev, "evt_slot", "SLOT", 0, "LATE")),
        ("SYW_IRQ_SLOT_RANGE", ev_bit(ev, "evt_slot", "SLOT", 0, "RANGE")),
        ("SYW_IRQ_PID_DROP", ev_bit(ev, "evt_ln", "LN", 0, "PID_DROP")),
        ("SYW_IRQ_TUN_RX_ERROR", ev_bit(ev, "evt_rx", "RX", 0, "BAD")
         or ev_bit(ev, "evt_rx", "RX", 0, "IGNORED")),
        ("SYW_IRQ_TUN_RX_GAP", ev_bit(ev, "evt_rx", "RX", 0, "GAP")),
        ("SYW_IRQ_TUN_RX_DROP", any(ev_bit(ev, "evt_rx", "RX", 0, n)
                                    for n in ("QUEUE_DROP", "NO_CELL", "ORPHAN", "EEP_END"))),
        ("SYW_IRQ_SWAP_DONE", swap_fell),
        ("SYW_IRQ_EPOCH", epoch),
        ("SYW_IRQ_ECC_CORRECTED", ev.get("rt_corrected", 0) or ev.get("sch_corrected", 0)),
        ("SYW_IRQ_ECC_UNCORRECTABLE", ev.get("rt_uncorrectable", 0) or ev.get("sch_uncorrectable", 0)),
        ("SYW_IRQ_MARK_LATE", ev_bit(ev, "evt_sync", "SYNC", 0, "LATE")),
        ("SYW_IRQ_SYNC_OVERLAP", ev_bit(ev, "evt_sync", "SYNC", 0, "OVERLAP")),
    ]
    for name, hit in cases:
        if hit:
            bits |= R[name]
    return bits


def random_ecc(rng, density):
    """Random error reports with at most one kind per copy or bank, and random
    index, row, word and finder fields."""
    ev = {}
    for store, width in ECC_WIDTHS.items():
        corrected = uncorrectable = 0
        for c in range(width):
            if rng.random() < density:
                if rng.random() < 0.5:
                    corrected |= 1 << c
                else:
                    uncorrectable |= 1 << c
        ev[store + "_corrected"] = corrected
        ev[store + "_uncorrectable"] = uncorrectable
        ev[store + "_found"] = sum(rng.randrange(3) << (2 * c) for c in range(width))
    ev["rt_index"] = sum(rng.randrange(32, 256) << (8 * c) for c in range(4))
    ev["sch_row"] = rng.randrange(64) | rng.randrange(64) << 6
    ev["sch_field"] = rng.randrange(2 + GROUPS) | rng.randrange(2 + GROUPS) << 3
    return ev


def random_events(rng, density):
    ev = {name: sum(1 << i for i in range(width) if rng.random() < density)
          for name, width in EVENT_WIDTHS.items()}
    ev.update(random_ecc(rng, density))
    return ev


class ScrubUnit:
    """A scrubbed store: busy from the cycle after a step for a given number of
    cycles, and a wrap pulse in the cycle busy falls after the last step of
    its part of a pass."""

    def __init__(self):
        self.steps_per_pass = 3
        self.duration = lambda: 1
        self.busy_until = -1
        self.wrap_at = None
        self.position = 0
        self.steps = []
        self.busy_cycles = set()
        self.wraps = []
        self.now = 0

    def busy(self):
        return int(self.now <= self.busy_until)

    def wrap(self):
        return int(self.wrap_at == self.now)

    def advance(self, cycle, step):
        """Sample cycle `cycle`, then move to the next cycle."""
        if self.busy():
            self.busy_cycles.add(cycle)
        if self.wrap():
            self.wraps.append(cycle)
        if step:
            self.steps.append(cycle)
            length = self.duration()
            self.busy_until = cycle + length
            self.position += 1
            if self.position == self.steps_per_pass:
                self.position = 0
                self.wrap_at = cycle + length + 1
        self.now = cycle + 1


class Bench:
    """Cycle-by-cycle driver: APB master, event inputs and a routing table responder."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle_no = 0
        self.apb = (0, 0, 0, 0, 0)
        self.event_queue = []
        self.event_fn = None
        self.epoch_queue = []
        self.status = {
            "link_running": 0, "synced": 0, "slot_index": 0, "dts_current": 0,
            "early_flag": 0, "late_flag": 0, "time_value": 0, "time_flags": 0,
            "tunnel_running": 0, "tun_free_cells": 0, "tun_tx_sequence": 0,
            "tun_rx_sequence": 0, "tun_tx_session": 0, "tun_rx_session": 0, "swap_pending": 0,
            "sync_last": 0,
        }
        self.rt_table = {}
        self.rt_delay = lambda: 0
        self.rt_ack_at = None
        self.rt_ack_cycles = []
        self.rt_req_cycles = 0
        self.pulses = {"sch_write": 0, "pid_write": 0, "swap_req": 0, "cfg_dts_write": 0, "tun_session_write": 0}
        self.hooks = []
        self.rng = random.Random(11)
        self.ready = {"rt_ready": 1, "sch_ready": 1}
        self.active_bank = 0
        self.rt_fault = set()
        self.sch_fault = 0
        self.taken = {"rt_inj_taken": 0, "sch_inj_taken": 0}
        self.scrub = {"rt": ScrubUnit(), "sch": ScrubUnit()}

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.dut.rst_n.value = 0
        self._drive({}, 0)
        readies = []
        for _ in range(4):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            readies.append(int(self.dut.s_apb_pready.value))
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self._drive({}, 0)
        await ReadOnly()
        assert readies == [0, 0, 0, 0], f"pready during reset: {readies}"
        assert int(self.dut.s_apb_pready.value) == 1, "pready low in the first cycle after reset"

    def _drive(self, events, epoch):
        d = self.dut
        psel, penable, pwrite, paddr, pwdata = self.apb
        d.s_apb_psel.value = psel
        d.s_apb_penable.value = penable
        d.s_apb_pwrite.value = pwrite
        d.s_apb_paddr.value = paddr
        d.s_apb_pwdata.value = pwdata
        d.s_apb_pstrb.value = self.rng.randrange(16)
        d.s_apb_pprot.value = self.rng.randrange(8)
        for name, value in self.status.items():
            getattr(d, name).value = value
        d.epoch_start.value = epoch
        for name in EVENT_WIDTHS:
            getattr(d, name).value = events.get(name, 0)
        for store in ECC_WIDTHS:
            for kind in ("corrected", "uncorrectable", "found"):
                getattr(d, f"{store}_ecc_{kind}").value = events.get(f"{store}_{kind}", 0)
        d.rt_ecc_index.value = events.get("rt_index", 0)
        d.sch_ecc_row.value = events.get("sch_row", 0)
        d.sch_ecc_field.value = events.get("sch_field", 0)
        for name, value in self.ready.items():
            getattr(d, name).value = value
        for name, value in self.taken.items():
            getattr(d, name).value = value
        d.active_bank.value = self.active_bank
        d.sch_fault.value = self.sch_fault
        for store, unit in self.scrub.items():
            getattr(d, f"{store}_scrub_busy").value = unit.busy()
            getattr(d, f"{store}_scrub_wrap").value = unit.wrap()
        if self.rt_ack_at == self.cycle_no:
            d.rt_ack.value = 1
            d.rt_rdata.value = self.rt_table.get(self.rt_addr_seen, 0)
            d.rt_err.value = int(self.rt_addr_seen in self.rt_fault)
        else:
            d.rt_ack.value = 0
            d.rt_rdata.value = self.rng.getrandbits(N_LINKS + 5)
            d.rt_err.value = self.rng.randrange(2)

    async def cycle(self):
        await RisingEdge(self.dut.clk)
        if self.event_queue:
            events = self.event_queue.pop(0)
        elif self.event_fn:
            events = self.event_fn()
        else:
            events = {}
        epoch = self.epoch_queue.pop(0) if self.epoch_queue else 0
        self._drive(events, epoch)
        await ReadOnly()
        d = self.dut
        s = {
            "psel": self.apb[0], "penable": self.apb[1], "pwrite": self.apb[2],
            "paddr": self.apb[3], "pwdata": self.apb[4],
            "pready": int(d.s_apb_pready.value), "prdata": int(d.s_apb_prdata.value),
            "pslverr": int(d.s_apb_pslverr.value), "irq": int(d.irq.value),
            "rt_req": int(d.rt_req.value), "cycle": self.cycle_no, "epoch": epoch,
        }
        s["complete"] = s["psel"] and s["penable"] and s["pready"]
        for name in self.pulses:
            self.pulses[name] += int(getattr(d, name).value)
        for store, unit in self.scrub.items():
            unit.advance(self.cycle_no, int(getattr(d, f"{store}_scrub_step").value))

        # routing table responder
        if self.rt_ack_at == self.cycle_no:
            self.rt_ack_cycles.append(self.cycle_no)
            if int(d.rt_write.value):
                self.rt_table[int(d.rt_addr.value)] = int(d.rt_wdata.value)
            self.rt_ack_at = None
        elif s["rt_req"] and self.rt_ack_at is None:
            self.rt_addr_seen = int(d.rt_addr.value)
            self.rt_ack_at = self.cycle_no + 1 + self.rt_delay()
        self.rt_req_cycles += s["rt_req"]

        for hook in self.hooks:
            hook(s, events)
        self.cycle_no += 1
        return s

    async def access(self, addr, write=False, data=0):
        """One APB transfer. Returns (prdata, pslverr, wait cycles, completion sample)."""
        self.apb = (1, 0, int(write), addr, data & MASK32)
        await self.cycle()
        self.apb = (1, 1, int(write), addr, data & MASK32)
        waits = 0
        while True:
            s = await self.cycle()
            if s["pready"]:
                break
            waits += 1
            assert waits < 50, f"no pready at {addr:#x}"
        self.apb = (0, 0, 0, 0, 0)
        return s["prdata"], s["pslverr"], waits, s

    async def read(self, addr):
        data, err, waits, _ = await self.access(addr)
        assert not err, f"pslverr reading {addr:#x}"
        return data

    async def write(self, addr, data):
        _, err, _, _ = await self.access(addr, True, data)
        assert not err, f"pslverr writing {addr:#x}"

    async def read_back(self, addr, want, label):
        """A read that must return `want`. Returns pslverr and the wait cycles."""
        data, err, waits, _ = await self.access(addr)
        assert data == want, f"{label} {data:#x} != {want:#x}"
        return err, waits

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    def cfg(self, name):
        return int(getattr(self.dut.u_csr, name).value)


# --------------------------------------------------------------------------
# register descriptions from the specification

IRQ_BITS = 0xFFFFF

GLOBAL_RW = {
    # name: (reset, writable bits)
    "SYW_CTRL": (0, 0x7F),
    "SYW_IRQ_ENABLE": (0, IRQ_BITS),
    "SYW_SCRUB": (0, 0xFFFF),
    "SYW_ECC_INJECT": (0, 0x3F3F37),
    "SYW_DTS_FRAC": (0, 0xFF),
    "SYW_TOL": (16, 0xFFFF),
    "SYW_LN_PRIO": (0, 0xFF),
    "SYW_MAC_LOCAL_LO": (0x00000001, MASK32),
    "SYW_MAC_LOCAL_HI": (0x0200, 0xFFFF),
    "SYW_MAC_REMOTE_LO": (0x00000002, MASK32),
    "SYW_MAC_REMOTE_HI": (0x0200, 0xFFFF),
    "SYW_VLAN": (0, 0x1FFFF),
    "SYW_ETHERTYPE": (0x88B5, 0xFFFF),
    "SYW_SYNC_ETHERTYPE": (0x88B6, 0xFFFF),
    "SYW_SYNC_GROUP_LO": (0x00000000, MASK32),
    "SYW_SYNC_GROUP_HI": (0x0300, 0xFFFF),
    "SYW_SYNC_DOMAIN": (0, 0xFF),
    "SYW_PERMANENCE": (0x27100000, MASK32),
    "SYW_CLOCK_RATE": (0x6CCCCD, 0x3FFFFFF),
}
GLOBAL_CLAMPED = {"SYW_DTS_INT": 4250, "SYW_CTS": 16, "SYW_K": 2, "SYW_MAX_FRAME": 1514,
                  "SYW_FLUSH": 1024}

PORT_FIELDS = ["SYW_PORT_CTRL", "SYW_PORT_ALLOWED", "SYW_PORT_HOL", "SYW_PORT_BUCKET",
               "SYW_PORT_MAX_LEN", "SYW_PORT_OVERRUN", "SYW_PORT_QUEUE_LIMIT"]


def port_masks(p):
    link = p <= N_LINKS
    ctrl = 0x3F if link else (0xC if p == TUN_PORT else 0)
    return {
        "SYW_PORT_CTRL": ctrl,
        "SYW_PORT_ALLOWED": ALL_PORTS,
        "SYW_PORT_HOL": 0xFFFF,
        "SYW_PORT_BUCKET": 0xFFFF00FF if link else 0,
        "SYW_PORT_MAX_LEN": 0xFFFF if link else 0,
        "SYW_PORT_OVERRUN": 0xFFFF if link else 0,
        "SYW_PORT_QUEUE_LIMIT": 0x7FF,
    }


def port_resets(p):
    link = p <= N_LINKS
    tc = R["SYW_PORT_CTRL_TC_RX_EN"] | R["SYW_PORT_CTRL_TC_TX_EN"]
    return {
        "SYW_PORT_CTRL": tc if (link or p == TUN_PORT) else 0,
        "SYW_PORT_ALLOWED": ALL_PORTS,
        "SYW_PORT_HOL": 1024,
        "SYW_PORT_BUCKET": 4 if link else 0,
        "SYW_PORT_MAX_LEN": 0,
        "SYW_PORT_OVERRUN": 0,
        "SYW_PORT_QUEUE_LIMIT": 256,
    }


def check_port_outputs(tb, p, values):
    """The per-port control outputs show the register fields of port p."""
    i = p - 1
    ctrl = values["SYW_PORT_CTRL"]
    assert field(tb.cfg("cfg_allowed"), i, NP) == values["SYW_PORT_ALLOWED"]
    assert field(tb.cfg("cfg_hol_timeout"), i, 16) == values["SYW_PORT_HOL"]
    assert field(tb.cfg("cfg_queue_limit"), i, 11) == values["SYW_PORT_QUEUE_LIMIT"]
    if p != LN_PORT:
        assert bit(tb.cfg("cfg_tc_rx_en"), i) == bool(ctrl & R["SYW_PORT_CTRL_TC_RX_EN"])
        assert bit(tb.cfg("cfg_tc_tx_en"), i) == bool(ctrl & R["SYW_PORT_CTRL_TC_TX_EN"])
    if p <= N_LINKS:
        assert bit(tb.cfg("cfg_guard_en"), i) == bool(ctrl & R["SYW_PORT_CTRL_GUARD_EN"])
        assert bit(tb.cfg("cfg_fail_open"), i) == bool(ctrl & R["SYW_PORT_CTRL_FAIL_OPEN"])
        assert bit(tb.cfg("cfg_per_protocol"), i) == bool(ctrl & R["SYW_PORT_CTRL_PER_PROTOCOL"])
        assert bit(tb.cfg("cfg_la_two"), i) == bool(ctrl & R["SYW_PORT_CTRL_LA_TWO"])
        assert field(tb.cfg("cfg_bucket_depth"), i, 8) == values["SYW_PORT_BUCKET"] & 0xFF
        assert field(tb.cfg("cfg_bucket_interval"), i, 16) == values["SYW_PORT_BUCKET"] >> 16
        assert field(tb.cfg("cfg_max_len"), i, 16) == values["SYW_PORT_MAX_LEN"]
        assert field(tb.cfg("cfg_overrun"), i, 16) == values["SYW_PORT_OVERRUN"]


def time_mode_outputs(ctrl):
    """(cfg_master, cfg_backbone) of a CTRL value: backbone with BACKBONE set,
    else master with MASTER set, else slave."""
    backbone = bool(ctrl & R["SYW_CTRL_BACKBONE"])
    master = bool(ctrl & R["SYW_CTRL_MASTER"]) and not backbone
    return int(master), int(backbone)


def check_global_outputs(tb, regs):
    ctrl = regs["SYW_CTRL"]
    assert tb.cfg("cfg_sched_en") == bool(ctrl & R["SYW_CTRL_SCHED_EN"])
    assert (tb.cfg("cfg_master"), tb.cfg("cfg_backbone")) == time_mode_outputs(ctrl)
    assert tb.cfg("cfg_share_prio") == bool(ctrl & R["SYW_CTRL_SHARE_PRIO"])
    assert tb.cfg("cfg_tunnel_en") == bool(ctrl & R["SYW_CTRL_TUNNEL_EN"])
    assert tb.cfg("cfg_tc_flags") == (ctrl >> R["SYW_CTRL_TC_FLAGS_SHIFT"]) & 3
    assert tb.cfg("cfg_tol") == regs["SYW_TOL"]
    assert tb.cfg("cfg_ln_prio") == regs["SYW_LN_PRIO"]
    assert tb.cfg("cfg_mac_local") == regs["SYW_MAC_LOCAL_HI"] << 32 | regs["SYW_MAC_LOCAL_LO"]
    assert tb.cfg("cfg_mac_remote") == regs["SYW_MAC_REMOTE_HI"] << 32 | regs["SYW_MAC_REMOTE_LO"]
    assert tb.cfg("cfg_vlan_tci") == regs["SYW_VLAN"] & 0xFFFF
    assert tb.cfg("cfg_vlan_en") == bool(regs["SYW_VLAN"] & R["SYW_VLAN_EN"])
    assert tb.cfg("cfg_ethertype") == regs["SYW_ETHERTYPE"]
    assert tb.cfg("cfg_sync_ethertype") == regs["SYW_SYNC_ETHERTYPE"]
    assert tb.cfg("cfg_sync_group") == regs["SYW_SYNC_GROUP_HI"] << 32 | regs["SYW_SYNC_GROUP_LO"]
    assert tb.cfg("cfg_sync_domain") == regs["SYW_SYNC_DOMAIN"]
    assert tb.cfg("cfg_permanence") == regs["SYW_PERMANENCE"]
    assert tb.cfg("cfg_clock_rate") == regs["SYW_CLOCK_RATE"]


def unmapped_addresses():
    addrs = [0x020, 0x024, 0x03C, 0x070, 0x07C, 0x0AC, 0x0B0, 0x0BC, 0x0DC, 0x0E0, 0x0FC,
             0x100, 0x3FC, R["SYW_SYNC_LAST"] + 1,
             R["SYW_PORT_BASE"](NP + 1), 0x7FC, R["SYW_PCNT_BASE"](NP + 1), 0x9FC,
             R["SYW_GCNT"](R["SYW_GCNT_COUNT"]), 0xAFC, 0xB00, 0xBFC,
             R["SYW_PCNT_CLASS"](N_LINKS + 1), R["SYW_PCNT_UNCLASSIFIED"](N_LINKS + 1), 0xCFC,
             0xD00, 0xFFC, R["SYW_ROUTE"](256), 0x1FFC, R["SYW_SCHED_MASK"](64), 0x2200,
             0x23FC, R["SYW_SCHED_CLASS"](64, 0), 0x2FFC, R["SYW_GMAP"](256), 0x3BFC, 0x4000,
             0x8000, 0xFFFC,
             0x001, 0x002, 0x003, R["SYW_PORT_HOL"](3) + 1, R["SYW_ROUTE"](40) + 2,
             R["SYW_SCHED_PROTO"](5) + 3, R["SYW_PIDMAP"](7) + 1, R["SYW_GCNT"](3) + 2,
             R["SYW_SCHED_CLASS"](2, 0) + 1, R["SYW_GMAP"](9) + 2, R["SYW_PCNT_CLASS"](1) + 3]
    addrs += [R["SYW_PORT_BASE"](p) + 0x1C for p in range(1, NP + 1)]
    addrs += [R["SYW_ROUTE"](a) for a in range(32)]
    # class mask words beyond the last group of six links
    addrs += [R["SYW_SCHED_CLASS"](r, g) for r in (0, 17, 63) for g in range(GROUPS, 4)]
    return addrs


def class_word_bits(g):
    """Register bits of class mask word g that hold a link at this size."""
    links = min(LINKS_PER_WORD, N_LINKS - LINKS_PER_WORD * g)
    return (1 << (4 * links)) - 1


def class_vector(words):
    """The class mask outputs of a row, link l in bits 4l-1 to 4l-4, from the
    register words of the row."""
    vector = 0
    for link in range(1, N_LINKS + 1):
        g, k = divmod(link - 1, LINKS_PER_WORD)
        vector |= ((words[g] >> (4 * k)) & 0xF) << (4 * (link - 1))
    return vector


def gmap_reset(i):
    """The bench's guard map starts from this pattern, see syw_csr_bench.v."""
    return i & 7


# --------------------------------------------------------------------------
# tests


@cocotb.test()
async def reset_values(dut):
    """Every register reads its reset value, status registers show their inputs."""
    tb = Bench(dut)
    await tb.start()
    assert await tb.read(R["SYW_ID"]) == R["SYW_ID_VALUE"]
    assert await tb.read(R["SYW_PARAMS"]) == N_LINKS | NP << 8
    for name, (reset, _) in GLOBAL_RW.items():
        assert await tb.read(R[name]) == reset, name
    for name, reset in GLOBAL_CLAMPED.items():
        assert await tb.read(R[name]) == reset, name
    assert await tb.read(R["SYW_IRQ_STATUS"]) == 0
    assert await tb.read(R["SYW_SWAP"]) == 0
    for p in range(1, NP + 1):
        resets = port_resets(p)
        for name in PORT_FIELDS:
            assert await tb.read(R[name](p)) == resets[name], f"{name}({p})"
        check_port_outputs(tb, p, resets)
    for addr in counter_addresses():
        assert await tb.read(addr) == 0, hex(addr)
    assert tb.cfg("cfg_dts") == 4250 << 8
    assert tb.cfg("cfg_cts") == 16 and tb.cfg("cfg_k") == 2
    assert tb.cfg("cfg_max_frame") == 1514 and tb.cfg("cfg_flush_timeout") == 1024
    assert tb.cfg("irq") == 0
    regs = {name: reset for name, (reset, _) in GLOBAL_RW.items()}
    check_global_outputs(tb, regs)


@cocotb.test()
async def status_inputs(dut):
    """Read-only registers show their inputs and ignore writes."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(3)
    for _ in range(20):
        st = {
            "link_running": rng.getrandbits(N_LINKS), "synced": rng.randrange(2),
            "slot_index": rng.randrange(64), "dts_current": rng.getrandbits(34),
            "early_flag": rng.randrange(2), "late_flag": rng.randrange(2),
            "time_value": rng.randrange(64), "time_flags": rng.randrange(4),
            "tunnel_running": rng.randrange(2), "tun_free_cells": rng.randrange(2048),
            "tun_tx_sequence": rng.getrandbits(16), "tun_rx_sequence": rng.getrandbits(16),
            "tun_tx_session": rng.getrandbits(16), "tun_rx_session": rng.getrandbits(16),
            "swap_pending": rng.randrange(2), "sync_last": rng.getrandbits(32),
        }
        tb.status.update(st)
        tb.active_bank = rng.randrange(2)
        tb.ready = {"rt_ready": rng.randrange(2), "sch_ready": rng.randrange(2)}
        status = (st["synced"] * R["SYW_STATUS_SYNCED"]
                  | st["tunnel_running"] * R["SYW_STATUS_TUNNEL_RUNNING"]
                  | st["swap_pending"] * R["SYW_STATUS_SWAP_PENDING"]
                  | st["early_flag"] * R["SYW_STATUS_EARLY"]
                  | st["late_flag"] * R["SYW_STATUS_LATE"]
                  | tb.active_bank * R["SYW_STATUS_ACTIVE_BANK"]
                  | (tb.ready["rt_ready"] and tb.ready["sch_ready"]) * R["SYW_STATUS_TABLES_READY"]
                  | st["slot_index"] << R["SYW_STATUS_SLOT_SHIFT"]
                  | st["time_value"] << R["SYW_STATUS_TIME_SHIFT"]
                  | st["time_flags"] << R["SYW_STATUS_TFLAGS_SHIFT"])
        expected = {
            "SYW_STATUS": status,
            "SYW_LINK_STATUS": st["link_running"],
            "SYW_SWAP": st["swap_pending"],
            "SYW_DTS_CUR_INT": st["dts_current"] >> 8,
            "SYW_DTS_CUR_FRAC": st["dts_current"] & 0xFF,
            "SYW_TUN_FREE": st["tun_free_cells"],
            "SYW_TUN_SEQ": st["tun_rx_sequence"] << 16 | st["tun_tx_sequence"],
            "SYW_TUN_SESSION": st["tun_rx_session"] << 16 | st["tun_tx_session"],
            "SYW_ID": R["SYW_ID_VALUE"],
            "SYW_PARAMS": N_LINKS | NP << 8,
            "SYW_SYNC_LAST": st["sync_last"],
        }
        for name, value in expected.items():
            if name not in ("SYW_SWAP", "SYW_TUN_SESSION"):
                await tb.write(R[name], rng.getrandbits(32))
            assert await tb.read(R[name]) == value, name
    assert tb.pulses["swap_req"] == 0


@cocotb.test()
async def read_write(dut):
    """Writable fields store what is written, unused bits read zero, zero wait states."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(4)
    regs = {name: reset for name, (reset, _) in GLOBAL_RW.items()}
    for _ in range(4):
        for name, (_, mask) in GLOBAL_RW.items():
            value = rng.getrandbits(32)
            _, err, waits, _ = await tb.access(R[name], True, value)
            assert not err and waits == 0
            regs[name] = value & mask
        for name in GLOBAL_RW:
            data, err, waits, _ = await tb.access(R[name])
            assert not err and waits == 0
            assert data == regs[name], f"{name}: {data:#x} != {regs[name]:#x}"
        check_global_outputs(tb, regs)

    ports = {p: port_resets(p) for p in range(1, NP + 1)}
    for _ in range(2):
        for p in range(1, NP + 1):
            masks = port_masks(p)
            for name in PORT_FIELDS:
                value = rng.getrandbits(32)
                await tb.write(R[name](p), value)
                ports[p][name] = (value & masks[name]) | (ports[p][name] & ~masks[name])
        for p in range(1, NP + 1):
            for name in PORT_FIELDS:
                data = await tb.read(R[name](p))
                assert data == ports[p][name], f"{name}({p}): {data:#x} != {ports[p][name]:#x}"
            check_port_outputs(tb, p, ports[p])
    assert tb.pulses["cfg_dts_write"] == 0 and tb.pulses["swap_req"] == 0


@cocotb.test()
async def unmapped(dut):
    """Unlisted addresses complete at once with pslverr, read zero and write nothing."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(5)
    pulses_before = dict(tb.pulses)
    for addr in unmapped_addresses():
        for write in (False, True):
            data, err, waits, _ = await tb.access(addr, write, rng.getrandbits(32) | 1)
            assert err == 1, f"no pslverr at {addr:#x}"
            assert waits == 0, f"wait states at {addr:#x}"
            if not write:
                assert data == 0, f"{addr:#x} reads {data:#x}"
    assert tb.rt_req_cycles == 0
    assert tb.pulses == pulses_before
    assert await tb.read(R["SYW_ID"]) == R["SYW_ID_VALUE"]
    for name, (reset, _) in GLOBAL_RW.items():
        assert await tb.read(R[name]) == reset, name
    for name, reset in GLOBAL_CLAMPED.items():
        assert await tb.read(R[name]) == reset, name
    for p in range(1, NP + 1):
        resets = port_resets(p)
        for name in PORT_FIELDS:
            assert await tb.read(R[name](p)) == resets[name], f"{name}({p})"
    for addr in counter_addresses():
        assert await tb.read(addr) == 0, hex(addr)
    for r in range(64):
        assert await tb.read(R["SYW_SCHED_MASK"](r)) == 0
        assert await tb.read(R["SYW_SCHED_PROTO"](r)) == 0
        for g in range(GROUPS):
            assert await tb.read(R["SYW_SCHED_CLASS"](r, g)) == 0
    for i in range(256):
        assert await tb.read(R["SYW_PIDMAP"](i)) == R["SYW_PIDMAP_VALID"]
        assert await tb.read(R["SYW_GMAP"](i)) == gmap_reset(i)


@cocotb.test()
async def clamping(dut):
    """Clamped fields store and read back the clamped value."""
    tb = Bench(dut)
    await tb.start()

    async def expect(name, written, value):
        await tb.write(R[name], written)
        seen = await tb.read(R[name])
        assert seen == value, f"{name} written {written:#x}: read {seen}, expected {value}"

    for written, value in [(0, 2), (1, 2), (2, 2), (3, 3), (17, 17), (64, 64), (65, 64),
                           (127, 64), (0x80, 2), (0x1C5, 64), (16, 16)]:
        await expect("SYW_CTS", written, value)
        assert tb.cfg("cfg_cts") == value
    for written, value in [(0, 2), (1, 2), (3, 2), (5, 4), (9, 8), (16, 16), (17, 16),
                           (18, 16), (100, 16), (0x86, 6)]:
        await expect("SYW_K", written, value)
        assert tb.cfg("cfg_k") == value
    await expect("SYW_CTS", 7, 7)
    await expect("SYW_K", 7, 6)
    await expect("SYW_K", 10, 6)
    # a lower slot count pulls the window down with it
    await expect("SYW_CTS", 64, 64)
    await expect("SYW_K", 64, 64)
    await expect("SYW_CTS", 6, 6)
    assert await tb.read(R["SYW_K"]) == 6
    await expect("SYW_CTS", 5, 5)
    assert await tb.read(R["SYW_K"]) == 4
    await expect("SYW_CTS", 64, 64)
    assert await tb.read(R["SYW_K"]) == 4 and tb.cfg("cfg_k") == 4

    for written, value in [(0, 64), (63, 64), (64, 64), (1000, 1000), (1518, 1518),
                           (1519, 1518), (2047, 1518), (0x800, 64), (0x805DA, 1498)]:
        await expect("SYW_MAX_FRAME", written, value)
        assert tb.cfg("cfg_max_frame") == value
    for written, value in [(0, 256), (255, 256), (256, 256), (2600, 2600), (2601, 2600),
                           (0xFFFF, 2600), (0x10000, 256), (0x7FF00400, 1024)]:
        await expect("SYW_FLUSH", written, value)
        assert tb.cfg("cfg_flush_timeout") == value

    # D_TS is loaded and clamped as a whole on the DTS_INT write
    lo, hi = 1024 << 8, 42_500_000 << 8
    cases = [(0x80, 100), (0x10, 1024), (0xFF, 1023), (0x01, 42_500_000), (0xFF, 42_499_999),
             (0x00, 0x3FFFFFF), (0x40, 0xFC000000 | 5000), (0x00, 0)]
    for frac, integer in cases:
        pulses = tb.pulses["cfg_dts_write"]
        await tb.write(R["SYW_DTS_FRAC"], frac)
        assert tb.pulses["cfg_dts_write"] == pulses
        await tb.write(R["SYW_DTS_INT"], integer)
        await tb.idle(1)
        want = min(max((integer & 0x3FFFFFF) << 8 | frac, lo), hi)
        assert tb.pulses["cfg_dts_write"] == pulses + 1
        assert tb.cfg("cfg_dts") == want, f"cfg_dts {tb.cfg('cfg_dts'):#x} != {want:#x}"
        assert await tb.read(R["SYW_DTS_INT"]) == want >> 8
        assert await tb.read(R["SYW_DTS_FRAC"]) == want & 0xFF

    # DTS_FRAC alone changes nothing that the slot engine sees
    before = tb.cfg("cfg_dts")
    await tb.write(R["SYW_DTS_FRAC"], 0x33)
    await tb.idle(2)
    assert tb.cfg("cfg_dts") == before
    assert await tb.read(R["SYW_DTS_FRAC"]) == 0x33


@cocotb.test()
async def pulses(dut):
    """swap_req follows a write of 1 to SWAP bit 0, cfg_dts_write a write to DTS_INT."""
    tb = Bench(dut)
    await tb.start()
    seen = []
    tb.hooks.append(lambda s, ev: seen.append(
        (s["cycle"], s["complete"] and s["pwrite"], int(tb.dut.swap_req.value),
         int(tb.dut.u_csr.cfg_dts_write.value))))
    await tb.write(R["SYW_SWAP"], 0xFFFFFFFE)
    await tb.write(R["SYW_SWAP"], 1)
    await tb.idle(2)
    await tb.write(R["SYW_DTS_INT"], 5000)
    await tb.idle(2)
    writes = [c for c, w, _, _ in seen if w]
    swaps = [c for c, _, sw, _ in seen if sw]
    dts = [c for c, _, _, dw in seen if dw]
    assert swaps == [writes[1] + 1], (writes, swaps)
    assert dts == [writes[2] + 1], (writes, dts)
    assert tb.cfg("cfg_dts") == 5000 << 8


@cocotb.test()
async def session_write(dut):
    """A write to TUN_SESSION gives one pulse with bits 15:0 in the cycle after it completes, and the
    read shows the session inputs."""
    tb = Bench(dut)
    await tb.start()
    seen = []
    tb.hooks.append(lambda s, ev: seen.append(
        (s["cycle"], s["complete"] and s["pwrite"], int(tb.dut.tun_session_write.value),
         int(tb.dut.tun_session_value.value))))
    tb.status.update({"tun_tx_session": 0x1357, "tun_rx_session": 0x2468})
    await tb.write(R["SYW_TUN_SESSION"], 0xABCD1234)
    await tb.idle(2)
    await tb.write(R["SYW_TUN_SEQ"], 0x5555)
    await tb.idle(2)
    writes = [c for c, w, _, _ in seen if w]
    pulses = [(c, value) for c, _, pulse, value in seen if pulse]
    assert pulses == [(writes[0] + 1, 0x1234)], (writes, pulses)
    assert await tb.read(R["SYW_TUN_SESSION"]) == 0x2468 << 16 | 0x1357
    assert tb.pulses["tun_session_write"] == 1


@cocotb.test()
async def counters_directed(dut):
    """Read and clear in the cycle of an increment, several events in one cycle, wrap."""
    tb = Bench(dut)
    await tb.start()
    spill = R["SYW_PCNT_SPILL"](3)

    def in_events(port, names):
        bits = sum(1 << D["SYW_EV_IN_" + n] for n in names)
        return {"evt_in": bits << (D["SYW_EV_IN_W"] * (port - 1))}

    # two spill reasons in one cycle
    tb.event_queue = [in_events(3, ["SPILL_ADDR", "SPILL_TIMEOUT"])]
    await tb.idle(1)
    assert await tb.read(spill) == 2
    assert await tb.read(R["SYW_GCNT"](R["SYW_GCNT_SPILL_ADDR"])) == 1
    assert await tb.read(R["SYW_GCNT"](R["SYW_GCNT_SPILL_TIMEOUT"])) == 1

    # read in the increment cycle returns the value before it
    tb.event_queue = [{}, in_events(3, ["SPILL_DENIED"])]
    assert await tb.read(spill) == 2
    assert await tb.read(spill) == 3

    # clear in the increment cycle counts the increment after the clear
    tb.event_queue = [{}, in_events(3, ["SPILL_WINDOW", "SPILL_UNMAPPED", "SPILL_NO_MEMBER"])]
    await tb.write(spill, 0x12345678)
    assert await tb.read(spill) == 3
    await tb.write(spill, 0)
    assert await tb.read(spill) == 0

    # a global counter sums one reason over every input
    tb.event_queue = [{"evt_in": sum(1 << (D["SYW_EV_IN_W"] * i + D["SYW_EV_IN_EEP_LINK"])
                                     for i in range(LN_PORT))}]
    await tb.idle(1)
    assert await tb.read(R["SYW_GCNT"](R["SYW_GCNT_EEP_LINK"])) == LN_PORT
    assert await tb.read(R["SYW_PCNT_EEP"](LN_PORT)) == 1
    assert await tb.read(R["SYW_PCNT_EEP"](3)) == 1

    # port 26 gathers the tunnel's spills and timeouts
    tb.event_queue = [{"evt_rx": 1 << D["SYW_EV_RX_SPILL"] | 1 << D["SYW_EV_RX_TIMEOUT"]
                       | 1 << D["SYW_EV_RX_EEP_END"], "evt_tx": 1 << D["SYW_EV_TX_SPILL"]}]
    await tb.idle(1)
    assert await tb.read(R["SYW_PCNT_SPILL"](TUN_PORT)) == 3
    assert await tb.read(R["SYW_PCNT_EEP"](TUN_PORT)) == 1
    assert await tb.read(R["SYW_GCNT"](R["SYW_GCNT_RX_SPILL"])) == 1
    assert await tb.read(R["SYW_GCNT"](R["SYW_GCNT_TX_SPILL"])) == 1

    # wrap, from a preloaded value because counting 2**32 events takes too long
    await preload_counter(tb, 4 * NP + R["SYW_GCNT_DRAIN"], MASK32 - 1)
    tb.event_queue = [{"evt_out": sum(1 << (D["SYW_EV_OUT_W"] * i + D["SYW_EV_OUT_DRAIN"])
                                      for i in range(5))}]
    await tb.idle(1)
    assert await tb.read(R["SYW_GCNT"](R["SYW_GCNT_DRAIN"])) == 3
    await preload_counter(tb, 4 * (NP - 1) + 3, MASK32)
    tb.event_queue = [{"evt_out": 1 << (D["SYW_EV_OUT_W"] * (NP - 1) + D["SYW_EV_OUT_MCAST_REMOVED"])}]
    await tb.idle(1)
    assert await tb.read(R["SYW_PCNT_DRAIN"](NP)) == 0


async def preload_counter(tb, number, value):
    """Write a counter's RAM half while the drain pointer is far from its word.

    Counter number n is port counter n below 4 x NP, global counter n - 4 x NP
    below 4 x NP + GLOBAL_SLOTS, and after that the CLASS and UNCLASSIFIED
    counters of each link in turn, in half n % 2 of word n // 2."""
    count = tb.dut.u_csr.u_count
    words = COUNT_WORDS
    word, half = divmod(number, 2)
    for _ in range(4 * words):
        far = (int(count.drain_word_reg.value) - word) % words in range(4, words - 4)
        if far and int(count.word_valid_reg.value) >> word & 1:
            break
        await tb.cycle()
    else:
        raise AssertionError(f"word {word} never valid and away from the drain pointer")
    assert not int(count.g_pending[number].g_count.pending_reg.value), "pending events"
    await FallingEdge(tb.dut.clk)
    cell = count.u_ram.g_model.storage_reg[word]
    old = int(cell.value)
    cell.value = old & ~(MASK32 << (32 * half)) | value << (32 * half)


@cocotb.test()
async def counters_random(dut):
    """Random events against a counter model, with reads and clears at random times."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(6)
    model = {a: 0 for a in counter_addresses()}
    stats = {"reads": 0, "clears": 0, "read_collisions": 0, "clear_collisions": 0, "errors": []}

    tb.hooks.append(counter_hook(tb, model, stats))
    addrs = list(model)
    by_word = {}
    for addr in addrs:
        by_word.setdefault(counter_word(addr), []).append(addr)
    count = dut.u_csr.u_count
    for density in (0.02, 0.3, 0.8):
        tb.event_fn = lambda d=density: random_events(rng, d)
        for _ in range(600):
            addr = rng.choice(addrs)
            # now and then the word that the drain takes in the cycle before
            # the access, which the forward path must handle
            if rng.random() < 0.05:
                addr = rng.choice(by_word[int(count.drain_word_next.value)])
            if rng.random() < 0.2:
                _, err, waits, _ = await tb.access(addr, True, rng.getrandbits(32))
                assert not err and waits == 0, f"write {addr:#x}: {waits} wait states"
            else:
                _, err, waits, _ = await tb.access(addr)
                assert not err and waits == 2, f"read {addr:#x}: {waits} wait states"
    await read_counters(tb, addrs, stats, "counter")
    assert stats["read_collisions"] > 100 and stats["clear_collisions"] > 30
    assert stats["drain_collisions"] > 20


def counter_hook(tb, model, stats):
    """Counter model: a read returns the count before its first access cycle,
    a write clears in that cycle, and that cycle's events count afterwards."""
    state = {"setup": False, "sample": None}
    for key in ("reads", "clears", "read_collisions", "clear_collisions", "drain_collisions"):
        stats.setdefault(key, 0)
    stats.setdefault("errors", [])
    count = tb.dut.u_csr.u_count

    def hook(s, ev):
        inc = counter_increments(ev)
        addr = s["paddr"]
        first = s["psel"] and s["penable"] and state["setup"]
        state["setup"] = s["psel"] and not s["penable"]
        if first and addr in model:
            # the drain of the same word in the cycle before takes the forward path
            if int(count.update_word_reg.value) == int(count.selected_word.value):
                stats["drain_collisions"] += 1
            if s["pwrite"]:
                model[addr] = 0
                stats["clears"] += 1
                stats["clear_collisions"] += bool(inc.get(addr))
            else:
                state["sample"] = model[addr]
                stats["read_collisions"] += bool(inc.get(addr))
        if s["complete"] and not s["pwrite"] and addr in model:
            stats["reads"] += 1
            if s["prdata"] != state["sample"]:
                stats["errors"].append((s["cycle"], hex(addr), s["prdata"], state["sample"]))
        for a, amount in inc.items():
            model[a] = (model[a] + amount) & MASK32

    return hook


async def read_counters(tb, addrs, stats, name):
    """Events stopped, then every counter read, and no read away from the model."""
    tb.event_fn = None
    await tb.idle(1)
    for addr in addrs:
        await tb.read(addr)
    tb.dut._log.info("%s cases: %s", name, {k: v for k, v in stats.items() if k != "errors"})
    assert not stats["errors"], stats["errors"][:10]


@cocotb.test()
async def counters_burst(dut):
    """Every event input high in every cycle while counter writes take the
    pipeline as often as APB allows, then every counter read exactly."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(12)
    model = {a: 0 for a in counter_addresses()}
    stats = {}
    tb.hooks.append(counter_hook(tb, model, stats))
    addrs = list(model)
    tb.event_fn = lambda: random_events(rng, 1.0)
    for _ in range(400):
        await tb.write(rng.choice(addrs), 0)
    for _ in range(300):
        await tb.read(rng.choice(addrs))
    await read_counters(tb, addrs, stats, "burst")
    big = max(model.values())
    assert big > 500 * NP, f"largest count {big} too small for a burst"


@cocotb.test()
async def interrupts(dut):
    """Status bits set by events, cleared by writing 1, kept by an event in the clear cycle."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(7)
    model = {"status": 0, "enable": 0, "swap": 0, "errors": [], "collisions": 0, "irq": 0}

    def hook(s, ev):
        swap_now = tb.status["swap_pending"]
        fell = model["swap"] and not swap_now
        model["swap"] = swap_now
        events = irq_events(ev, fell, s["epoch"])
        expected_irq = int(bool(model["status"] & model["enable"]))
        model["irq"] += expected_irq
        if s["irq"] != expected_irq:
            model["errors"].append((s["cycle"], "irq", s["irq"], expected_irq))
        if s["complete"] and s["paddr"] == R["SYW_IRQ_STATUS"]:
            if s["pwrite"]:
                model["collisions"] += bool(events & s["pwdata"] & model["status"])
                model["status"] &= ~s["pwdata"]
            elif s["prdata"] != model["status"]:
                model["errors"].append((s["cycle"], "status", s["prdata"], model["status"]))
        if s["complete"] and s["pwrite"] and s["paddr"] == R["SYW_IRQ_ENABLE"]:
            model["enable"] = s["pwdata"] & IRQ_BITS
        model["status"] |= events

    tb.hooks.append(hook)

    # each bit alone
    await tb.write(R["SYW_IRQ_ENABLE"], IRQ_BITS)
    singles = [
        ({"evt_in": 1 << (D["SYW_EV_IN_W"] * (LN_PORT - 1) + D["SYW_EV_IN_SPILL_WINDOW"])}, "SYW_IRQ_SPILL"),
        ({"evt_rx": 1 << D["SYW_EV_RX_TIMEOUT"]}, "SYW_IRQ_SPILL"),
        ({"evt_tx": 1 << D["SYW_EV_TX_SPILL"]}, "SYW_IRQ_SPILL"),
        ({"evt_in": 1 << D["SYW_EV_IN_EEP_LINK"]}, "SYW_IRQ_LINK_EEP"),
        ({"evt_guard": 1 << (D["SYW_EV_GUARD_W"] * (N_LINKS - 1) + D["SYW_EV_GUARD_TOKEN"])},
         "SYW_IRQ_GUARD_DROP"),
        ({"evt_guard": 1 << D["SYW_EV_GUARD_OVERRUN"]}, "SYW_IRQ_GUARD_CUT"),
        ({"evt_out": 1 << (D["SYW_EV_OUT_W"] * (NP - 1) + D["SYW_EV_OUT_MCAST_REMOVED"])},
         "SYW_IRQ_DRAIN"),
        ({"evt_tc": 1 << D["SYW_EV_TC_OUT_OF_SEQ"]}, "SYW_IRQ_TC_OUT_OF_SEQ"),
        ({"evt_slot": 1 << D["SYW_EV_SLOT_SYNC_LOST"]}, "SYW_IRQ_SYNC_LOST"),
        ({"evt_slot": 1 << D["SYW_EV_SLOT_SYNC_GAINED"]}, "SYW_IRQ_SYNC_GAINED"),
        ({"evt_slot": 1 << D["SYW_EV_SLOT_LATE"]}, "SYW_IRQ_WATCHDOG"),
        ({"evt_slot": 1 << D["SYW_EV_SLOT_RANGE"]}, "SYW_IRQ_SLOT_RANGE"),
        ({"evt_ln": 1 << D["SYW_EV_LN_PID_DROP"]}, "SYW_IRQ_PID_DROP"),
        ({"evt_rx": 1 << D["SYW_EV_RX_IGNORED"]}, "SYW_IRQ_TUN_RX_ERROR"),
        ({"evt_rx": 1 << D["SYW_EV_RX_GAP"]}, "SYW_IRQ_TUN_RX_GAP"),
        ({"evt_rx": 1 << D["SYW_EV_RX_ORPHAN"]}, "SYW_IRQ_TUN_RX_DROP"),
        ({"evt_in": 1 << (D["SYW_EV_IN_W"] * 4 + D["SYW_EV_IN_SPILL_TABLE"])}, "SYW_IRQ_SPILL"),
        ({"evt_rx": 1 << D["SYW_EV_RX_SPILL_TABLE"]}, "SYW_IRQ_SPILL"),
        ({"rt_corrected": 0b1000}, "SYW_IRQ_ECC_CORRECTED"),
        ({"sch_corrected": 0b01}, "SYW_IRQ_ECC_CORRECTED"),
        ({"rt_uncorrectable": 0b0001}, "SYW_IRQ_ECC_UNCORRECTABLE"),
        ({"sch_uncorrectable": 0b10}, "SYW_IRQ_ECC_UNCORRECTABLE"),
        ({"evt_tc": 1 << D["SYW_EV_TC_MARK_OUT_OF_SEQ"]}, "SYW_IRQ_TC_OUT_OF_SEQ"),
        ({"evt_sync": 1 << D["SYW_EV_SYNC_LATE"]}, "SYW_IRQ_MARK_LATE"),
        ({"evt_sync": 1 << D["SYW_EV_SYNC_OVERLAP"]}, "SYW_IRQ_SYNC_OVERLAP"),
    ]
    for events, name in singles:
        tb.event_queue = [events]
        await tb.idle(1)
        assert await tb.read(R["SYW_IRQ_STATUS"]) == R[name], name
        assert int(dut.irq.value) == 1
        await tb.write(R["SYW_IRQ_STATUS"], R[name])
        await tb.idle(1)
        assert int(dut.irq.value) == 0
    tb.status["swap_pending"] = 1
    await tb.idle(3)
    tb.status["swap_pending"] = 0
    await tb.idle(1)
    assert await tb.read(R["SYW_IRQ_STATUS"]) == R["SYW_IRQ_SWAP_DONE"]
    await tb.write(R["SYW_IRQ_STATUS"], MASK32)
    tb.epoch_queue = [1]
    await tb.idle(1)
    assert await tb.read(R["SYW_IRQ_STATUS"]) == R["SYW_IRQ_EPOCH"]

    # the clear cycle's event keeps the bit
    ev = {"evt_tc": 1 << D["SYW_EV_TC_OUT_OF_SEQ"]}
    tb.event_queue = [ev]
    await tb.idle(1)
    tb.event_queue = [{}, ev]
    await tb.write(R["SYW_IRQ_STATUS"], MASK32)
    assert await tb.read(R["SYW_IRQ_STATUS"]) == R["SYW_IRQ_TC_OUT_OF_SEQ"]

    # disabled bits hold irq low
    await tb.write(R["SYW_IRQ_ENABLE"], ~R["SYW_IRQ_TC_OUT_OF_SEQ"] & IRQ_BITS)
    await tb.idle(1)
    assert int(dut.irq.value) == 0
    await tb.write(R["SYW_IRQ_ENABLE"], R["SYW_IRQ_TC_OUT_OF_SEQ"])
    await tb.idle(1)
    assert int(dut.irq.value) == 1

    # random events, clears and enables
    tb.event_fn = lambda: random_events(rng, 0.002)
    for _ in range(1500):
        if rng.random() < 0.05:
            tb.status["swap_pending"] ^= 1
        if rng.random() < 0.05:
            tb.epoch_queue = [1]
        choice = rng.random()
        if choice < 0.4:
            await tb.write(R["SYW_IRQ_STATUS"], rng.getrandbits(20))
        elif choice < 0.5:
            await tb.write(R["SYW_IRQ_ENABLE"], rng.getrandbits(20))
        else:
            await tb.read(R["SYW_IRQ_STATUS"])
    dut._log.info("interrupt collisions %d, irq cycles %d", model["collisions"], model["irq"])
    assert not model["errors"], model["errors"][:10]
    assert model["collisions"] > 10


# --------------------------------------------------------------------------
# backbone time

# global counter numbers of the interface specification, Counters
BACKBONE_COUNTERS = [
    ("evt_sync", "SYNC", "VALID", 51),
    ("evt_sync", "SYNC", "REJECTED", 52),
    ("evt_sync", "SYNC", "LATE", 53),
    ("evt_sync", "SYNC", "DUPLICATE", 54),
    ("evt_sync", "SYNC", "OVERLAP", 55),
    ("evt_sync", "SYNC", "MODE_DROP", 56),
    ("evt_tc", "TC", "MARK_DUPLICATE", 57),
    ("evt_tc", "TC", "MARK_OUT_OF_SEQ", 58),
    ("evt_tc", "TC", "OUT_OF_SEQ", 14),
    ("evt_tc", "TC", "MASTER_IGNORED", 15),
]

# interrupt bits of the interface specification, Interrupts
BACKBONE_IRQ = {"LATE": 1 << 18, "OVERLAP": 1 << 19, "MARK_OUT_OF_SEQ": 1 << 5, "OUT_OF_SEQ": 1 << 5}

BACKBONE_RW = ["SYW_SYNC_ETHERTYPE", "SYW_SYNC_GROUP_LO", "SYW_SYNC_GROUP_HI", "SYW_SYNC_DOMAIN",
               "SYW_PERMANENCE", "SYW_CLOCK_RATE"]


def backbone_event(vector, unit, name):
    return {vector: 1 << D[f"SYW_EV_{unit}_{name}"]}


@cocotb.test()
async def time_mode(dut):
    """CTRL.MASTER and CTRL.BACKBONE in every order of the four combinations:
    cfg_master is MASTER without BACKBONE, cfg_backbone is BACKBONE, both
    change in the cycle after the write completes, and CTRL reads back."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(21)
    seen = []
    tb.hooks.append(lambda s, ev: seen.append(
        (s["complete"] and s["pwrite"] and s["paddr"] == R["SYW_CTRL"],
         tb.cfg("cfg_master"), tb.cfg("cfg_backbone"))))
    modes = {
        (0, 0): (0, 0),
        (1, 0): (1, 0),
        (0, 1): (0, 1),
        (1, 1): (0, 1),
    }
    assert (tb.cfg("cfg_master"), tb.cfg("cfg_backbone")) == (0, 0)
    ctrl = 0
    transitions = 0
    for first in modes:
        for second in modes:
            for master, backbone in (first, second):
                value = rng.getrandbits(32) & ~(R["SYW_CTRL_MASTER"] | R["SYW_CTRL_BACKBONE"])
                value |= master * R["SYW_CTRL_MASTER"] | backbone * R["SYW_CTRL_BACKBONE"]
                before = time_mode_outputs(ctrl)
                seen.clear()
                await tb.write(R["SYW_CTRL"], value)
                await tb.idle(1)
                done = [i for i, (w, _, _) in enumerate(seen) if w]
                assert len(done) == 1
                at, after = seen[done[0]][1:], seen[done[0] + 1][1:]
                assert at == before, f"CTRL {value:#x}: outputs {at} in the write cycle, expected {before}"
                assert after == modes[(master, backbone)], \
                    f"CTRL {value:#x}: outputs {after}, expected {modes[(master, backbone)]}"
                ctrl = value & 0x7F
                assert await tb.read(R["SYW_CTRL"]) == ctrl
                assert tb.cfg("cfg_tc_flags") == (value >> R["SYW_CTRL_TC_FLAGS_SHIFT"]) & 3
                transitions += 1
    assert transitions == 32


@cocotb.test()
async def backbone_registers(dut):
    """The backbone time registers drive their outputs from the cycle after
    the write completes, and SYNC_LAST shows sync_last at every read."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(22)
    outputs = {
        "SYW_SYNC_ETHERTYPE": ("cfg_sync_ethertype", 0, 0xFFFF),
        "SYW_SYNC_GROUP_LO": ("cfg_sync_group", 0, MASK32),
        "SYW_SYNC_GROUP_HI": ("cfg_sync_group", 32, 0xFFFF),
        "SYW_SYNC_DOMAIN": ("cfg_sync_domain", 0, 0xFF),
        "SYW_PERMANENCE": ("cfg_permanence", 0, MASK32),
        "SYW_CLOCK_RATE": ("cfg_clock_rate", 0, 0x3FFFFFF),
    }
    seen = []
    for _ in range(3):
        for name in BACKBONE_RW:
            signal, shift, mask = outputs[name]
            value = rng.getrandbits(32)
            before = tb.cfg(signal)
            seen.clear()
            tb.hooks[:] = [lambda s, ev, sig=signal: seen.append(
                (s["complete"] and s["pwrite"], tb.cfg(sig)))]
            await tb.write(R[name], value)
            await tb.idle(1)
            done = [i for i, (w, _) in enumerate(seen) if w]
            assert len(done) == 1
            want = before & ~(mask << shift) | (value & mask) << shift
            assert seen[done[0]][1] == before, name
            assert seen[done[0] + 1][1] == want, f"{name}: {seen[done[0] + 1][1]:#x} != {want:#x}"
            assert await tb.read(R[name]) == value & mask, name

    # SYNC_LAST follows its input in the access cycle and ignores writes
    tb.hooks.clear()
    for _ in range(8):
        number = rng.getrandbits(32)
        tb.status["sync_last"] = number
        _, err, waits, _ = await tb.access(R["SYW_SYNC_LAST"], True, ~number)
        assert not err and waits == 0
        data, err, waits, _ = await tb.access(R["SYW_SYNC_LAST"])
        assert not err and waits == 0 and data == number, f"SYNC_LAST {data:#x} != {number:#x}"


@cocotb.test()
async def backbone_counters(dut):
    """Sync frame and mark events each count in their own global counter and
    in no other, a read in the cycle of an increment returns the count before
    it after two wait states, a clear in that cycle counts it after, and only
    the late, overlap and out-of-sequence events set interrupt bits."""
    tb = Bench(dut)
    await tb.start()
    for vector, unit, name, number in BACKBONE_COUNTERS:
        if number >= 51:
            assert R["SYW_GCNT_" + (name if unit == "TC" else "SYNC_" + name)] == number, name
    assert R["SYW_GCNT_COUNT"] == 59

    # every event alone, counter n seeing n % 7 + 1 events on separate cycles
    want = {number: number % 7 + 1 for _, _, _, number in BACKBONE_COUNTERS}
    queue = []
    for vector, unit, name, number in BACKBONE_COUNTERS:
        for _ in range(want[number]):
            queue += [backbone_event(vector, unit, name), {}]
    tb.event_queue = queue
    await tb.idle(len(queue))
    for addr in counter_addresses():
        number = (addr - R["SYW_GCNT"](0)) // 4 if R["SYW_GCNT"](0) <= addr < R["SYW_PCNT_CLASS"](1) else None
        data = await tb.read(addr)
        assert data == want.get(number, 0), f"counter at {addr:#x}: {data}, expected {want.get(number, 0)}"
    irq = 0
    for _, _, name, _ in BACKBONE_COUNTERS:
        irq |= BACKBONE_IRQ.get(name, 0)
    assert await tb.read(R["SYW_IRQ_STATUS"]) == irq

    # all eight in one cycle
    tb.event_queue = [{"evt_sync": (1 << D["SYW_EV_SYNC_W"]) - 1, "evt_tc": (1 << D["SYW_EV_TC_W"]) - 1}]
    await tb.idle(1)
    for number in want:
        want[number] += 1
        assert await tb.read(R["SYW_GCNT"](number)) == want[number], number

    # read and clear in the cycle of an increment
    for vector, unit, name, number in BACKBONE_COUNTERS:
        addr = R["SYW_GCNT"](number)
        tb.event_queue = [{}, backbone_event(vector, unit, name)]
        data, err, waits, _ = await tb.access(addr)
        assert not err and waits == 2 and data == want[number], (number, data, waits)
        assert await tb.read(addr) == want[number] + 1, number
        tb.event_queue = [{}, backbone_event(vector, unit, name)]
        _, err, waits, _ = await tb.access(addr, True, MASK32)
        assert not err and waits == 0
        assert await tb.read(addr) == 1, number


@cocotb.test()
async def routing_window(dut):
    """Routing entries wait for the table's acknowledge and keep their field layout."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(8)
    tb.rt_delay = lambda: rng.randrange(4)
    entries = {}
    field_bits = ALL_PORTS | R["SYW_ROUTE_DELETE"] | R["SYW_ROUTE_DISTRIBUTION"] | R["SYW_ROUTE_VALID"]
    for _ in range(300):
        a = rng.randrange(32, 256)
        acks = len(tb.rt_ack_cycles)
        if rng.random() < 0.5:
            value = rng.getrandbits(32)
            _, err, waits, s = await tb.access(R["SYW_ROUTE"](a), True, value)
            entries[a] = value & field_bits
            stored = tb.rt_table[a]
            assert stored & ALL_PORTS == value & ALL_PORTS
            assert bit(stored, NP) == bit(value, 28)
            assert bit(stored, NP + 1) == bit(value, 29)
            assert bit(stored, NP + 2) == bit(value, 31)
        else:
            data, err, waits, s = await tb.access(R["SYW_ROUTE"](a))
            assert data == entries.get(a, 0), f"entry {a}: {data:#x}"
        assert not err
        assert len(tb.rt_ack_cycles) == acks + 1
        assert s["cycle"] == tb.rt_ack_cycles[-1] + 1, "completion is not the cycle after the ack"
        assert waits >= 1
    # an entry reads back whole through the table's own layout
    mask = 0x2A5A5A5 & ALL_PORTS
    tb.rt_table[77] = (1 << (NP + 2)) | (1 << NP) | mask
    assert await tb.read(R["SYW_ROUTE"](77)) == R["SYW_ROUTE_VALID"] | R["SYW_ROUTE_DELETE"] | mask


@cocotb.test()
async def schedule_and_map_windows(dut):
    """Schedule rows keep both fields across field writes, the map is written whole."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(9)
    masks = [0] * 64
    protos = [0] * 64
    pid = [R["SYW_PIDMAP_VALID"]] * 256
    writes = {"sch": 0, "pid": 0}
    for _ in range(400):
        r = rng.randrange(64)
        choice = rng.random()
        if choice < 0.25:
            value = rng.getrandbits(32)
            _, err, waits, _ = await tb.access(R["SYW_SCHED_MASK"](r), True, value)
            masks[r] = value & ((1 << (N_LINKS + 1)) - 1)
            writes["sch"] += 1
        elif choice < 0.5:
            value = rng.getrandbits(32)
            _, err, waits, _ = await tb.access(R["SYW_SCHED_PROTO"](r), True, value)
            protos[r] = value & 7
            writes["sch"] += 1
        elif choice < 0.6:
            i = rng.randrange(256)
            value = rng.getrandbits(32)
            _, err, waits, _ = await tb.access(R["SYW_PIDMAP"](i), True, value)
            pid[i] = value & 7
            writes["pid"] += 1
        elif choice < 0.7:
            i = rng.randrange(256)
            data, err, waits, _ = await tb.access(R["SYW_PIDMAP"](i))
            assert data == pid[i]
        elif choice < 0.85:
            err, waits = await tb.read_back(R["SYW_SCHED_MASK"](r), masks[r], f"row {r} mask")
        else:
            err, waits = await tb.read_back(R["SYW_SCHED_PROTO"](r), protos[r], f"row {r} protocol")
        assert not err and waits == 1
    for r in range(64):
        assert await tb.read(R["SYW_SCHED_MASK"](r)) == masks[r]
        assert await tb.read(R["SYW_SCHED_PROTO"](r)) == protos[r]
    assert tb.pulses["sch_write"] == writes["sch"] and tb.pulses["pid_write"] == writes["pid"]


@cocotb.test()
async def class_window(dut):
    """Class mask words share the row with the allowed mask and the protocol
    field, and each word holds its six links in the class mask layout."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(31)
    masks = [0] * 64
    protos = [0] * 64
    classes = [[0] * GROUPS for _ in range(64)]
    writes = 0
    for _ in range(500):
        r = rng.randrange(64)
        g = rng.randrange(GROUPS)
        choice = rng.random()
        if choice < 0.15:
            value = rng.getrandbits(32)
            _, err, waits, _ = await tb.access(R["SYW_SCHED_MASK"](r), True, value)
            masks[r] = value & ((1 << (N_LINKS + 1)) - 1)
            writes += 1
        elif choice < 0.25:
            value = rng.getrandbits(32)
            _, err, waits, _ = await tb.access(R["SYW_SCHED_PROTO"](r), True, value)
            protos[r] = value & 7
            writes += 1
        elif choice < 0.55:
            value = rng.getrandbits(32)
            _, err, waits, _ = await tb.access(R["SYW_SCHED_CLASS"](r, g), True, value)
            classes[r][g] = value & class_word_bits(g)
            writes += 1
        elif choice < 0.85:
            err, waits = await tb.read_back(R["SYW_SCHED_CLASS"](r, g), classes[r][g], f"row {r} class word {g}:")
        elif choice < 0.93:
            err, waits = await tb.read_back(R["SYW_SCHED_MASK"](r), masks[r], f"row {r} mask")
        else:
            err, waits = await tb.read_back(R["SYW_SCHED_PROTO"](r), protos[r], f"row {r} protocol")
        assert not err and waits == 1
    await tb.idle(1)
    assert tb.pulses["sch_write"] == writes

    # the words land in the class mask layout of the slot unit's store
    for r in range(64):
        stored = int(dut.class_rows[r].value)
        assert stored == class_vector(classes[r]), f"row {r}: {stored:#x}"
        for g in range(GROUPS):
            assert await tb.read(R["SYW_SCHED_CLASS"](r, g)) == classes[r][g]
        assert await tb.read(R["SYW_SCHED_MASK"](r)) == masks[r]
        assert await tb.read(R["SYW_SCHED_PROTO"](r)) == protos[r]

    # and read back from it: a pattern per link, links 6g+1 to 6g+6 in word g
    await FallingEdge(dut.clk)
    pattern = {r: [rng.getrandbits(24) & class_word_bits(g) for g in range(GROUPS)]
               for r in (0, 1, 33, 63)}
    for r, words in pattern.items():
        dut.class_rows[r].value = class_vector(words)
    for r, words in pattern.items():
        for g in range(GROUPS):
            data = await tb.read(R["SYW_SCHED_CLASS"](r, g))
            assert data == words[g], f"row {r} word {g}: {data:#x} != {words[g]:#x}"
        link = N_LINKS
        g, k = divmod(link - 1, R["SYW_SCHED_CLASS_LINKS"])
        want = (class_vector(words) >> (4 * (link - 1))) & 0xF
        data = await tb.read(R["SYW_SCHED_CLASS"](r, g))
        assert (data >> R["SYW_SCHED_CLASS_SHIFT"](k)) & 0xF == want, f"row {r} link {link}"


@cocotb.test()
async def guard_map_window(dut):
    """The guard protocol map is read and written whole with one wait state,
    apart from the local node's map."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(32)
    gmap = [gmap_reset(i) for i in range(256)]
    pid = [R["SYW_PIDMAP_VALID"]] * 256
    seen = []
    tb.hooks.append(lambda s, ev: seen.append(
        (s["cycle"], s["complete"] and s["pwrite"], int(dut.gmap_write.value))))
    writes = 0
    for _ in range(400):
        i = rng.randrange(256)
        choice = rng.random()
        if choice < 0.35:
            value = rng.getrandbits(32)
            _, err, waits, _ = await tb.access(R["SYW_GMAP"](i), True, value)
            gmap[i] = value & (R["SYW_GMAP_VALID"] | R["SYW_GMAP_CLASS"](3))
            writes += 1
        elif choice < 0.45:
            value = rng.getrandbits(32)
            _, err, waits, _ = await tb.access(R["SYW_PIDMAP"](i), True, value)
            pid[i] = value & 7
        elif choice < 0.9:
            err, waits = await tb.read_back(R["SYW_GMAP"](i), gmap[i], f"entry {i}:")
        else:
            data, err, waits, _ = await tb.access(R["SYW_PIDMAP"](i))
            assert data == pid[i]
        assert not err and waits == 1
    for i in range(256):
        assert await tb.read(R["SYW_GMAP"](i)) == gmap[i]
        assert await tb.read(R["SYW_PIDMAP"](i)) == pid[i]
    # one pulse per write, in the cycle the write completes
    completes = [c for c, w, _ in seen if w]
    pulses = [c for c, _, pulse in seen if pulse]
    assert len(pulses) == writes and set(pulses) <= set(completes)
    assert tb.pulses["sch_write"] == 0


@cocotb.test()
async def protocol_counters(dut):
    """CLASS and UNCLASSIFIED discards of several links in one cycle: their own
    counters, the GUARD counters, global counters 49 and 50 and interrupt 2."""
    tb = Bench(dut)
    await tb.start()
    width = D["SYW_EV_GUARD_W"]
    class_bit = D["SYW_EV_GUARD_CLASS"]
    unclassified_bit = D["SYW_EV_GUARD_UNCLASSIFIED"]
    slot_bit = D["SYW_EV_GUARD_SLOT"]

    def guard_events(pairs):
        return {"evt_guard": sum(1 << (width * (link - 1) + b) for link, b in pairs)}

    last = N_LINKS
    cycles = [
        {(1, class_bit), (3, class_bit), (last, class_bit),
         (2, unclassified_bit), (3, unclassified_bit), (last - 1, unclassified_bit),
         (3, slot_bit)},
        {(link, class_bit) for link in range(1, N_LINKS + 1)},
        {(link, unclassified_bit) for link in range(1, N_LINKS + 1, 2)},
        {(last, class_bit), (last, unclassified_bit)},
    ]
    want = {"class": [0] * (N_LINKS + 1), "unclassified": [0] * (N_LINKS + 1),
            "guard": [0] * (N_LINKS + 1), "slot": 0}
    for pairs in cycles:
        for link, b in pairs:
            want["guard"][link] += 1
            if b == class_bit:
                want["class"][link] += 1
            elif b == unclassified_bit:
                want["unclassified"][link] += 1
            else:
                want["slot"] += 1
    tb.event_queue = [guard_events(pairs) for pairs in cycles]
    await tb.idle(len(cycles))

    for link in range(1, N_LINKS + 1):
        assert await tb.read(R["SYW_PCNT_CLASS"](link)) == want["class"][link], f"CLASS({link})"
        assert await tb.read(R["SYW_PCNT_UNCLASSIFIED"](link)) == want["unclassified"][link], \
            f"UNCLASSIFIED({link})"
        assert await tb.read(R["SYW_PCNT_GUARD"](link)) == want["guard"][link], f"GUARD({link})"
    assert await tb.read(R["SYW_GCNT"](R["SYW_GCNT_GUARD_CLASS"])) == sum(want["class"])
    unclassified = await tb.read(R["SYW_GCNT"](R["SYW_GCNT_GUARD_UNCLASSIFIED"]))
    assert unclassified == sum(want["unclassified"])
    assert await tb.read(R["SYW_GCNT"](R["SYW_GCNT_GUARD_SLOT"])) == want["slot"]
    for name in ("UNSYNC", "TOKEN", "LENGTH", "OVERRUN"):
        assert await tb.read(R["SYW_GCNT"](R["SYW_GCNT_GUARD_" + name])) == 0, name
    assert await tb.read(R["SYW_PCNT_GUARD"](LN_PORT)) == 0
    assert await tb.read(R["SYW_PCNT_GUARD"](TUN_PORT)) == 0

    # each discard alone raises the guard discard interrupt, not the cut
    await tb.write(R["SYW_IRQ_STATUS"], MASK32)
    for b in (class_bit, unclassified_bit):
        tb.event_queue = [guard_events([(last, b)])]
        await tb.idle(1)
        assert await tb.read(R["SYW_IRQ_STATUS"]) == R["SYW_IRQ_GUARD_DROP"]
        await tb.write(R["SYW_IRQ_STATUS"], MASK32)

    # a clear of one half leaves the other half of the word
    before = await tb.read(R["SYW_PCNT_UNCLASSIFIED"](last))
    await tb.write(R["SYW_PCNT_CLASS"](last), 0)
    assert await tb.read(R["SYW_PCNT_CLASS"](last)) == 0
    assert await tb.read(R["SYW_PCNT_UNCLASSIFIED"](last)) == before
    assert before == want["unclassified"][last] + 1


# --------------------------------------------------------------------------
# table protection


def inject_fields(value):
    """Injection outputs for an ECC_INJECT value, by the register's field layout."""
    arm = bit(value, 0)
    store = bit(value, 2)
    return {
        "rt_inj_arm": arm and not store,
        "sch_inj_arm": arm and store,
        "inj_double": bit(value, 1),
        "inj_copy": (value >> 4) & 3,
        "inj_bit_a": (value >> 8) & 0x3F,
        "inj_bit_b": (value >> 16) & 0x3F,
    }


def check_inject_outputs(tb, value):
    for name, want in inject_fields(value).items():
        assert int(getattr(tb.dut, name).value) == want, f"{name} for ECC_INJECT {value:#x}"


@cocotb.test()
async def ecc_registers(dut):
    """SCRUB, SCRUB_PASS, ECC_LOG and ECC_INJECT reset, store and ignore as specified."""
    tb = Bench(dut)
    await tb.start()
    for name in ("SYW_SCRUB", "SYW_SCRUB_PASS", "SYW_ECC_LOG", "SYW_ECC_INJECT"):
        assert await tb.read(R[name]) == 0, name
    check_inject_outputs(tb, 0)

    # read-only pass count, ECC_LOG keeps its zero when bit 0 is not written
    await tb.write(R["SYW_SCRUB_PASS"], MASK32)
    assert await tb.read(R["SYW_SCRUB_PASS"]) == 0
    await tb.write(R["SYW_ECC_LOG"], 0xFFFFFFFE)
    assert await tb.read(R["SYW_ECC_LOG"]) == 0

    rng = random.Random(21)
    mask = R["SYW_ECC_INJECT_ARM"] | R["SYW_ECC_INJECT_DOUBLE"] | R["SYW_ECC_INJECT_SCHEDULE"] \
        | R["SYW_ECC_INJECT_COPY"](3) | R["SYW_ECC_INJECT_BIT_A"](63) | R["SYW_ECC_INJECT_BIT_B"](63)
    for _ in range(40):
        value = rng.getrandbits(32)
        await tb.write(R["SYW_ECC_INJECT"], value)
        assert await tb.read(R["SYW_ECC_INJECT"]) == value & mask
        check_inject_outputs(tb, value & mask)
        interval = rng.getrandbits(32)
        await tb.write(R["SYW_SCRUB"], interval)
        assert await tb.read(R["SYW_SCRUB"]) == interval & 0xFFFF
    await tb.write(R["SYW_SCRUB"], 0)


async def pulse(tb, name):
    tb.taken[name] = 1
    await tb.cycle()
    tb.taken[name] = 0


@cocotb.test()
async def inject_arm(dut):
    """ARM stays set until the armed store reports the error planted, and only then clears."""
    tb = Bench(dut)
    await tb.start()
    cases = [
        (R["SYW_ECC_INJECT_COPY"](2) | R["SYW_ECC_INJECT_BIT_A"](35), "rt_inj_taken", "sch_inj_taken"),
        (R["SYW_ECC_INJECT_SCHEDULE"] | R["SYW_ECC_INJECT_DOUBLE"] | R["SYW_ECC_INJECT_BIT_A"](3)
         | R["SYW_ECC_INJECT_BIT_B"](30), "sch_inj_taken", "rt_inj_taken"),
    ]
    for fields, own, other in cases:
        armed = fields | R["SYW_ECC_INJECT_ARM"]
        await tb.write(R["SYW_ECC_INJECT"], armed)
        await tb.cycle()
        check_inject_outputs(tb, armed)
        await tb.idle(5)
        await pulse(tb, other)
        await tb.idle(1)
        assert await tb.read(R["SYW_ECC_INJECT"]) == armed, "ARM cleared by the other store"
        check_inject_outputs(tb, armed)
        await pulse(tb, own)
        await tb.cycle()
        check_inject_outputs(tb, fields)
        assert await tb.read(R["SYW_ECC_INJECT"]) == fields, "ARM not cleared by its store"
        # a taken pulse without ARM changes nothing
        await pulse(tb, own)
        await tb.idle(1)
        assert await tb.read(R["SYW_ECC_INJECT"]) == fields


def log_entries(ev):
    """ECC_LOG values for one cycle's error reports, in log priority order."""
    entries = []
    for c in range(4):
        corrected = bit(ev.get("rt_corrected", 0), c)
        bad = bit(ev.get("rt_uncorrectable", 0), c)
        if corrected or bad:
            found = (ev.get("rt_found", 0) >> (2 * c)) & 3
            index = (ev.get("rt_index", 0) >> (8 * c)) & 0xFF
            entries.append(1 | bad << 1 | c << 3 | found << 6 | index << 8)
    for b in range(2):
        corrected = bit(ev.get("sch_corrected", 0), b)
        bad = bit(ev.get("sch_uncorrectable", 0), b)
        if corrected or bad:
            found = (ev.get("sch_found", 0) >> (2 * b)) & 3
            row = (ev.get("sch_row", 0) >> (6 * b)) & 0x3F
            word = (ev.get("sch_field", 0) >> (3 * b)) & 7
            field_bit = int(word == R["SYW_ECC_WORD_PROTO"])
            entries.append(1 | bad << 1 | 1 << 2 | b << 3 | field_bit << 5 | found << 6 | row << 8
                           | word << 16)
    return entries


def log_hook(tb, model):
    """ECC_LOG model: the first error after a clear is kept, an uncorrectable one
    replaces a kept corrected one, errors of a cycle are taken in priority order,
    and an error in the cycle of a clear is logged after it."""

    def hook(s, ev):
        if s["complete"] and s["paddr"] == R["SYW_ECC_LOG"]:
            if s["pwrite"]:
                if s["pwdata"] & 1:
                    model["log"] = 0
                    model["clears"] += 1
            else:
                model["reads"] += 1
                if s["prdata"] != model["log"]:
                    model["errors"].append((s["cycle"], s["prdata"], model["log"]))
        for entry in log_entries(ev):
            if not model["log"] & 1:
                model["log"] = entry
            elif not model["log"] & 2 and entry & 2:
                model["log"] = entry
                model["replaced"] += 1

    return hook


@cocotb.test()
async def ecc_log_directed(dut):
    """Priority, replacement by an uncorrectable error, and the clear."""
    tb = Bench(dut)
    await tb.start()
    log = R["SYW_ECC_LOG"]

    # the first error is kept, a later corrected one does not replace it
    tb.event_queue = [{"sch_corrected": 0b10, "sch_row": 17 << 6,
                       "sch_field": R["SYW_ECC_WORD_PROTO"] << 3,
                       "sch_found": R["SYW_ECC_FOUND_SCRUB"] << 2}]
    await tb.idle(1)
    first = (R["SYW_ECC_LOG_VALID"] | R["SYW_ECC_LOG_SCHEDULE"] | 1 << 3 | R["SYW_ECC_LOG_PROTOCOL"]
             | R["SYW_ECC_FOUND_SCRUB"] << 6 | 17 << 8 | R["SYW_ECC_WORD_PROTO"] << 16)
    assert await tb.read(log) == first
    tb.event_queue = [{"rt_corrected": 0b0001, "rt_index": 40}]
    await tb.idle(1)
    assert await tb.read(log) == first

    # an uncorrectable error replaces it, and is then kept
    tb.event_queue = [{"rt_uncorrectable": 0b0100, "rt_index": 200 << 16,
                       "rt_found": R["SYW_ECC_FOUND_WINDOW"] << 4}]
    await tb.idle(1)
    bad = (R["SYW_ECC_LOG_VALID"] | R["SYW_ECC_LOG_UNCORRECTABLE"] | 2 << 3
           | R["SYW_ECC_FOUND_WINDOW"] << 6 | 200 << 8)
    assert await tb.read(log) == bad
    tb.event_queue = [{"rt_uncorrectable": 0b0001, "rt_index": 33}]
    await tb.idle(1)
    assert await tb.read(log) == bad

    # writing 0 to bit 0 keeps it, writing 1 clears it
    await tb.write(log, 0xFFFFFFFE)
    assert await tb.read(log) == bad
    await tb.write(log, 1)
    assert await tb.read(log) == 0

    # several in one cycle: routing before schedule, lower copy first
    tb.event_queue = [{"rt_corrected": 0b1010, "rt_index": 50 << 8 | 99 << 24,
                       "sch_corrected": 0b01}]
    await tb.idle(1)
    assert await tb.read(log) == R["SYW_ECC_LOG_VALID"] | 1 << 3 | 50 << 8
    await tb.write(log, 1)

    # an uncorrectable error found with a corrected one of higher priority wins
    tb.event_queue = [{"rt_corrected": 0b0001, "rt_index": 60 | 70 << 8,
                       "sch_uncorrectable": 0b10, "sch_row": 5 << 6}]
    await tb.idle(1)
    want = (R["SYW_ECC_LOG_VALID"] | R["SYW_ECC_LOG_UNCORRECTABLE"] | R["SYW_ECC_LOG_SCHEDULE"]
            | 1 << 3 | 5 << 8)
    assert await tb.read(log) == want
    await tb.write(log, 1)
    tb.event_queue = [{"rt_uncorrectable": 0b1100, "rt_index": 61 << 16 | 62 << 24}]
    await tb.idle(1)
    assert await tb.read(log) == R["SYW_ECC_LOG_VALID"] | R["SYW_ECC_LOG_UNCORRECTABLE"] | 2 << 3 | 61 << 8


@cocotb.test()
async def ecc_log_word(dut):
    """WORD names the schedule word, FIELD is set for the protocol field only,
    and a routing entry logs no word."""
    tb = Bench(dut)
    await tb.start()
    log = R["SYW_ECC_LOG"]
    words = [R["SYW_ECC_WORD_ALLOWED"], R["SYW_ECC_WORD_PROTO"]] \
        + [R["SYW_ECC_WORD_CLASS"](g) for g in range(GROUPS)]
    for bank in range(2):
        for word in words:
            tb.event_queue = [{"sch_uncorrectable": 1 << bank, "sch_row": 42 << (6 * bank),
                               "sch_field": word << (3 * bank) | (7 - word) << (3 * (1 - bank)),
                               "sch_found": R["SYW_ECC_FOUND_WINDOW"] << (2 * bank)}]
            await tb.idle(1)
            data = await tb.read(log)
            assert R["SYW_ECC_LOG_WORD"](data) == word, (bank, word, hex(data))
            assert bool(data & R["SYW_ECC_LOG_PROTOCOL"]) == (word == R["SYW_ECC_WORD_PROTO"])
            assert data == (R["SYW_ECC_LOG_VALID"] | R["SYW_ECC_LOG_UNCORRECTABLE"]
                            | R["SYW_ECC_LOG_SCHEDULE"] | bank << 3
                            | (word == R["SYW_ECC_WORD_PROTO"]) << 5
                            | R["SYW_ECC_FOUND_WINDOW"] << 6 | 42 << 8 | word << 16), hex(data)
            await tb.write(log, 1)

    # an uncorrectable class word replaces a logged corrected mask
    last_word = R["SYW_ECC_WORD_CLASS"](GROUPS - 1)
    tb.event_queue = [{"sch_corrected": 0b01, "sch_row": 3}, {},
                      {"sch_uncorrectable": 0b10, "sch_row": 9 << 6, "sch_field": last_word << 3}]
    await tb.idle(3)
    data = await tb.read(log)
    assert R["SYW_ECC_LOG_WORD"](data) == last_word and not data & R["SYW_ECC_LOG_PROTOCOL"]
    assert R["SYW_ECC_LOG_INDEX"](data) == 9
    await tb.write(log, 1)

    # the routing table comes first and names no word
    tb.event_queue = [{"rt_corrected": 0b0010, "rt_index": 77 << 8, "sch_corrected": 0b01,
                       "sch_field": R["SYW_ECC_WORD_PROTO"]}]
    await tb.idle(1)
    assert await tb.read(log) == R["SYW_ECC_LOG_VALID"] | 1 << 3 | 77 << 8


@cocotb.test()
async def ecc_log_random(dut):
    """Random error reports, clears and reads against the log model."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(22)
    model = {"log": 0, "errors": [], "reads": 0, "clears": 0, "replaced": 0}
    tb.hooks.append(log_hook(tb, model))
    for density in (0.01, 0.05, 0.3):
        tb.event_fn = lambda d=density: random_ecc(rng, d)
        for _ in range(300):
            if rng.random() < 0.3:
                await tb.write(R["SYW_ECC_LOG"], rng.getrandbits(32))
            else:
                await tb.read(R["SYW_ECC_LOG"])
    tb.event_fn = None
    dut._log.info("log cases: %s", {k: v for k, v in model.items() if k != "errors"})
    assert not model["errors"], model["errors"][:10]
    assert model["replaced"] > 10 and model["clears"] > 50


@cocotb.test()
async def ecc_counters(dut):
    """Counters 35 to 48, the SPILL counters' table-error share and interrupts 16 and 17."""
    tb = Bench(dut)
    await tb.start()
    gcnt = lambda n: R["SYW_GCNT"](n)  # noqa: E731
    in_w = D["SYW_EV_IN_W"]
    table = D["SYW_EV_IN_SPILL_TABLE"]
    tb.event_queue = [{"evt_in": 1 << table | 1 << (in_w * (LN_PORT - 1) + table)},
                      {"evt_in": 1 << (in_w * 2 + table)},
                      {"evt_rx": 1 << D["SYW_EV_RX_SPILL_TABLE"]}]
    await tb.idle(3)
    assert await tb.read(gcnt(R["SYW_GCNT_SPILL_TABLE"])) == 3
    assert await tb.read(R["SYW_PCNT_SPILL"](1)) == 1
    assert await tb.read(R["SYW_PCNT_SPILL"](3)) == 1
    assert await tb.read(R["SYW_PCNT_SPILL"](LN_PORT)) == 1
    assert await tb.read(R["SYW_PCNT_SPILL"](TUN_PORT)) == 1
    assert await tb.read(gcnt(R["SYW_GCNT_RX_SPILL_TABLE"])) == 1
    assert await tb.read(gcnt(R["SYW_GCNT_RX_SPILL"])) == 0
    assert await tb.read(gcnt(R["SYW_GCNT_SPILL_UNMAPPED"])) == 0
    assert await tb.read(R["SYW_IRQ_STATUS"]) == R["SYW_IRQ_SPILL"]
    await tb.write(R["SYW_IRQ_STATUS"], MASK32)

    # each copy and bank on its own counter, one event a cycle each
    reports = [{"rt_corrected": 1 << c} for c in range(4)] \
        + [{"rt_uncorrectable": 1 << c} for c in range(4)] \
        + [{"sch_corrected": 1 << b} for b in range(2)] \
        + [{"sch_uncorrectable": 1 << b} for b in range(2)]
    counters = [R["SYW_GCNT_ECC_ROUTE_CORRECTED"](c) for c in range(4)] \
        + [R["SYW_GCNT_ECC_ROUTE_UNCORRECTABLE"](c) for c in range(4)] \
        + [R["SYW_GCNT_ECC_SCHED_CORRECTED"](b) for b in range(2)] \
        + [R["SYW_GCNT_ECC_SCHED_UNCORRECTABLE"](b) for b in range(2)]
    for k, (report, number) in enumerate(zip(reports, counters)):
        tb.event_queue = [report] * (k + 1)
        await tb.idle(k + 1)
        for other in counters:
            want = k + 1 if other == number else 0
            assert await tb.read(gcnt(other)) == want, f"counter {other} after report {report}"
        irq = R["SYW_IRQ_ECC_UNCORRECTABLE"] if "uncorrectable" in next(iter(report)) \
            else R["SYW_IRQ_ECC_CORRECTED"]
        assert await tb.read(R["SYW_IRQ_STATUS"]) == irq
        await tb.write(R["SYW_IRQ_STATUS"], MASK32)
        await tb.write(gcnt(number), 0)

    # every copy and bank in every cycle
    tb.event_queue = [{"rt_corrected": 0b0101, "rt_uncorrectable": 0b1010,
                       "sch_corrected": 0b10, "sch_uncorrectable": 0b01}] * 7
    await tb.idle(7)
    want = {37: 7, 38: 0, 39: 7, 40: 0, 41: 0, 42: 7, 43: 0, 44: 7, 45: 0, 46: 7, 47: 7, 48: 0}
    for number, count in want.items():
        assert await tb.read(gcnt(number)) == count, f"counter {number}"
    assert await tb.read(R["SYW_IRQ_STATUS"]) == R["SYW_IRQ_ECC_CORRECTED"] | R["SYW_IRQ_ECC_UNCORRECTABLE"]


@cocotb.test()
async def table_window_errors(dut):
    """A routing or schedule window read of a bad word completes with pslverr and
    reads zero; writes and other windows do not report errors."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(23)
    tb.rt_delay = lambda: rng.randrange(3)
    value = R["SYW_ROUTE_VALID"] | 0x5
    await tb.write(R["SYW_ROUTE"](90), value)
    await tb.write(R["SYW_ROUTE"](91), value)
    await tb.write(R["SYW_SCHED_MASK"](9), 0x1F)
    await tb.write(R["SYW_SCHED_PROTO"](9), 0x5)
    tb.rt_fault = {90}
    for _ in range(3):
        data, err, _, _ = await tb.access(R["SYW_ROUTE"](90))
        assert err == 1 and data == 0, (err, hex(data))
        data, err, _, _ = await tb.access(R["SYW_ROUTE"](91))
        assert err == 0 and data == value
        _, err, _, _ = await tb.access(R["SYW_ROUTE"](90), True, value)
        assert err == 0
    tb.rt_fault = set()
    assert await tb.read(R["SYW_ROUTE"](90)) == value

    last = GROUPS - 1
    await tb.write(R["SYW_SCHED_CLASS"](9, last), 0x123456)
    tb.sch_fault = 1
    for addr in (R["SYW_SCHED_MASK"](9), R["SYW_SCHED_PROTO"](9), R["SYW_SCHED_CLASS"](9, 0),
                 R["SYW_SCHED_CLASS"](9, last)):
        data, err, waits, _ = await tb.access(addr)
        assert err == 1 and data == 0 and waits == 1, (hex(addr), err, hex(data), waits)
    _, err, _, _ = await tb.access(R["SYW_SCHED_MASK"](9), True, 0x3)
    assert err == 0
    _, err, _, _ = await tb.access(R["SYW_SCHED_CLASS"](9, 0), True, 0x21)
    assert err == 0
    _, err, _, _ = await tb.access(R["SYW_PIDMAP"](9))
    assert err == 0
    _, err, _, _ = await tb.access(R["SYW_GMAP"](9))
    assert err == 0
    tb.sch_fault = 0
    assert await tb.read(R["SYW_SCHED_MASK"](9)) == 0x3
    assert await tb.read(R["SYW_SCHED_PROTO"](9)) == 0x5
    assert await tb.read(R["SYW_SCHED_CLASS"](9, 0)) == 0x21
    if last:
        assert await tb.read(R["SYW_SCHED_CLASS"](9, last)) == 0x123456 & class_word_bits(last)


async def start_access(tb, addr, write=False, data=0):
    tb.apb = (1, 0, int(write), addr, data)
    await tb.cycle()
    tb.apb = (1, 1, int(write), addr, data)


async def finish_access(tb, limit=50):
    for waits in range(limit):
        s = await tb.cycle()
        if s["pready"]:
            tb.apb = (0, 0, 0, 0, 0)
            return s, waits
    raise AssertionError("no pready")


@cocotb.test()
async def window_wait_ready(dut):
    """Routing and schedule window accesses wait for both initialization sweeps;
    other accesses do not."""
    tb = Bench(dut)
    await tb.start()
    sch_reads = []
    tb.hooks.append(lambda s, ev: sch_reads.append(s["cycle"]) if int(tb.dut.sch_read.value) else None)
    await tb.write(R["SYW_ROUTE"](100), R["SYW_ROUTE_VALID"] | 3)
    await tb.write(R["SYW_SCHED_MASK"](2), 0x7)
    for not_ready in ("rt_ready", "sch_ready"):
        tb.ready[not_ready] = 0
        assert not (await tb.read(R["SYW_STATUS"])) & R["SYW_STATUS_TABLES_READY"]
        data, err, waits, _ = await tb.access(R["SYW_PIDMAP"](1))
        assert waits == 1 and not err
        data, err, waits, _ = await tb.access(R["SYW_GMAP"](1))
        assert waits == 1 and not err and data == gmap_reset(1)
        _, err, waits, _ = await tb.access(R["SYW_GMAP"](1), True, 0)
        assert waits == 1 and not err
        await tb.write(R["SYW_GMAP"](1), gmap_reset(1))
        for addr, write, want in ((R["SYW_ROUTE"](100), False, R["SYW_ROUTE_VALID"] | 3),
                                  (R["SYW_ROUTE"](101), True, None),
                                  (R["SYW_SCHED_MASK"](2), False, 0x7),
                                  (R["SYW_SCHED_PROTO"](2), True, None),
                                  (R["SYW_SCHED_CLASS"](2, 0), True, None),
                                  (R["SYW_SCHED_CLASS"](2, GROUPS - 1), True, None),
                                  (R["SYW_SCHED_CLASS"](2, 0), False, 0x1)):
            requests = tb.rt_req_cycles
            reads = len(sch_reads)
            await start_access(tb, addr, write, 0x1)
            for _ in range(20):
                s = await tb.cycle()
                assert not s["pready"], f"{addr:#x} completed before the tables were ready"
            assert tb.rt_req_cycles == requests and len(sch_reads) == reads
            tb.ready[not_ready] = 1
            s, waits = await finish_access(tb)
            assert not s["pslverr"]
            if want is not None:
                assert s["prdata"] == want
            if addr >= R["SYW_SCHED_MASK"](0) and not write:
                assert len(sch_reads) == reads + 1 and sch_reads[-1] == s["cycle"] - 1
            tb.ready[not_ready] = 0
        tb.ready[not_ready] = 1
        assert (await tb.read(R["SYW_STATUS"])) & R["SYW_STATUS_TABLES_READY"]


def step_log(tb):
    """Every scrub step in cycle order, with its store."""
    steps = [(c, "rt") for c in tb.scrub["rt"].steps] + [(c, "sch") for c in tb.scrub["sch"].steps]
    return sorted(steps)


def check_pacer(tb, steps, interval, since=0):
    """Spacing, busy and phase rules for the steps at or after cycle `since`.

    A step starts INTERVAL cycles after the previous one, or later while its
    unit is busy; a waiting step starts in the cycle after the first cycle
    with the unit idle, and the first step of a phase in the second cycle after
    the wrap of the previous phase."""
    rt, sch = tb.scrub["rt"], tb.scrub["sch"]
    for (cycle, store) in steps:
        unit = tb.scrub[store]
        assert cycle not in unit.busy_cycles, f"{store} step at {cycle} while busy"
    for (prev, prev_store), (cycle, store) in zip(steps, steps[1:]):
        if prev < since:
            continue
        assert cycle - prev >= interval, f"steps at {prev} and {cycle}, interval {interval}"
        if store == prev_store:
            unit = tb.scrub[store]
            idle = prev + 1
            while idle in unit.busy_cycles:
                idle += 1
            earliest = max(prev + interval, idle + 1)
        else:
            wrap = [w for w in tb.scrub[prev_store].wraps if w > prev][0]
            earliest = max(prev + interval, wrap + 2)
        assert cycle == earliest, f"{store} step at {cycle} after {prev}, expected {earliest}"
    del rt, sch


def check_phases(tb, steps):
    """Routing steps until the routing wrap, then schedule steps until the
    schedule wrap, from the start of a pass."""
    order = [store for _, store in steps]
    rt_n, sch_n = tb.scrub["rt"].steps_per_pass, tb.scrub["sch"].steps_per_pass
    pattern = (["rt"] * rt_n + ["sch"] * sch_n) * (len(order) // (rt_n + sch_n) + 1)
    assert order == pattern[:len(order)], order[:40]


@cocotb.test()
async def scrub_pacer(dut):
    """Step spacing, busy units, phase order and pass count."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(24)
    tb.scrub["rt"].steps_per_pass = 7
    tb.scrub["sch"].steps_per_pass = 4

    # nothing while INTERVAL is 0
    await tb.idle(50)
    assert step_log(tb) == []

    for interval, duration in ((12, lambda: 1), (1, lambda: rng.randrange(1, 5)),
                               (5, lambda: rng.randrange(1, 9)), (3, lambda: 1)):
        tb.scrub["rt"].duration = duration
        tb.scrub["sch"].duration = duration
        await tb.write(R["SYW_SCRUB"], interval)
        start = tb.cycle_no
        await tb.idle(interval * 60 + 200)
        steps = step_log(tb)
        check_pacer(tb, steps, interval, since=start + 2)
        check_phases(tb, steps)
        assert len([c for c, _ in steps if c > start]) > 40
        await check_pass_count(tb)
    assert len(tb.scrub["sch"].wraps) > 20

    # INTERVAL 0 stops the steps; a busy unit finishes its own step
    _, _, _, s = await tb.access(R["SYW_SCRUB"], True, 0)
    await tb.idle(100)
    late = [c for c, _ in step_log(tb) if c > s["cycle"] + 1]
    assert late == [], late
    await check_pass_count(tb)


async def check_pass_count(tb):
    """SCRUB_PASS counts the schedule wraps before the read's access cycle."""
    data, _, _, s = await tb.access(R["SYW_SCRUB_PASS"])
    passes = len([w for w in tb.scrub["sch"].wraps if w < s["cycle"]])
    assert data == passes, (data, passes)


@cocotb.test()
async def scrub_interval_change(dut):
    """A new INTERVAL times the next step from the start of the previous one."""
    tb = Bench(dut)
    await tb.start()
    tb.scrub["rt"].steps_per_pass = 10000
    await tb.write(R["SYW_SCRUB"], 40)
    await tb.idle(100)
    for new in (9, 60, 4, 40):
        prev = tb.scrub["rt"].steps[-1]
        _, _, _, s = await tb.access(R["SYW_SCRUB"], True, new)
        await tb.idle(new * 4 + 50)
        after = [c for c in tb.scrub["rt"].steps if c > s["cycle"] + 1]
        last = max(c for c in tb.scrub["rt"].steps if c <= s["cycle"] + 1)
        assert last >= prev
        assert after[0] == max(last + new, s["cycle"] + 2), (last, s["cycle"], after[:3])
        assert all(b - a == new for a, b in zip(after, after[1:])), after[:6]


@cocotb.test()
async def scrub_waits_for_sweep(dut):
    """No step goes to a unit before its initialization sweep is done."""
    tb = Bench(dut)
    await tb.start()
    tb.ready = {"rt_ready": 0, "sch_ready": 0}
    tb.scrub["rt"].steps_per_pass = 2
    await tb.write(R["SYW_SCRUB"], 2)
    await tb.idle(60)
    assert step_log(tb) == []
    tb.ready["rt_ready"] = 1
    await tb.idle(60)
    assert [store for _, store in step_log(tb)] == ["rt", "rt"]
    tb.ready["sch_ready"] = 1
    await tb.idle(60)
    assert "sch" in [store for _, store in step_log(tb)]
