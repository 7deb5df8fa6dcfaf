import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

VALUE_W = 6
FLAGS_W = 2
EV_OUT_OF_SEQ = 1 << 0
EV_MASTER_IGNORED = 1 << 1


class Bench:
    """Drives one cycle at a time and samples the settled outputs of that cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.n = int(dut.N_LINKS.value)
        self.tunnel = self.n + 2
        self.master = 0
        self.flags = 0
        self.rx_en = (1 << (self.n + 2)) - 1
        self.tx_en = (1 << (self.n + 2)) - 1
        self.cycle_count = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.dut.rst_n.value = 0
        self._drive({}, False)
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def _drive(self, codes, epoch):
        tick = value = flags = 0
        tun = None
        for port, (v, f) in codes.items():
            if port == self.tunnel:
                tun = (v, f)
                continue
            tick |= 1 << (port - 1)
            value |= v << (VALUE_W * (port - 1))
            flags |= f << (FLAGS_W * (port - 1))
        d = self.dut
        d.cfg_master.value = self.master
        d.cfg_flags.value = self.flags
        d.cfg_rx_en.value = self.rx_en
        d.cfg_tx_en.value = self.tx_en
        d.tc_rx_tick.value = tick
        d.tc_rx_value.value = value
        d.tc_rx_flags.value = flags
        d.tun_rx_valid.value = 1 if tun else 0
        d.tun_rx_value.value = tun[0] if tun else 0
        d.tun_rx_flags.value = tun[1] if tun else 0
        d.epoch_start.value = 1 if epoch else 0

    async def cycle(self, codes=None, epoch=False):
        """One clock cycle with `codes` ({port: (value, flags)}) arriving in it."""
        await RisingEdge(self.dut.clk)
        self._drive(codes or {}, epoch)
        await ReadOnly()
        self.cycle_count += 1
        return self.sample()

    def sample(self):
        d = self.dut
        ticks = int(d.tc_tx_tick.value)
        values = int(d.tc_tx_value.value)
        flags = int(d.tc_tx_flags.value)
        sent = {}
        for port in range(1, self.n + 1):
            if ticks >> (port - 1) & 1:
                v = values >> (VALUE_W * (port - 1)) & 0x3F
                f = flags >> (FLAGS_W * (port - 1)) & 0x3
                sent[port] = (v, f)
        if int(d.tun_tx_valid.value):
            sent[self.tunnel] = (int(d.tun_tx_value.value), int(d.tun_tx_flags.value))
        return {
            "sent": sent,
            "seq": int(d.slot_tc_seq.value),
            "jump": int(d.slot_tc_jump.value),
            "evt": int(d.evt.value),
            "time": int(d.time_value.value),
            "tflags": int(d.time_flags.value),
        }

    async def idle(self, cycles):
        out = []
        for _ in range(cycles):
            out.append(await self.cycle())
        return out

    def link_ports(self):
        return list(range(1, self.n + 1))

    def forward_ports(self, source):
        """Ports a code from `source` is forwarded to, from the enables."""
        ports = [p for p in self.link_ports() + [self.tunnel] if p != source]
        return [p for p in ports if self.tx_en >> (p - 1) & 1]


class Model:
    """Cycle model of the time-code unit written from the specification.

    A code accepted in cycle t is pending from t + 1. Each cycle the lowest
    pending port (tunnel last) is handled, and its results show one cycle
    later, so a lone code is forwarded and reaches the slot engine at t + 2."""

    def __init__(self, n):
        self.n = n
        self.tunnel = n + 2
        self.time = 0
        self.tflags = 0
        self.pending = {}
        self.sent = {}
        self.seq = 0
        self.jump = 0
        self.evt = 0

    def step(self, codes, epoch, master, cfg_flags, rx_en, tx_en):
        master_send = master and epoch
        if master_send:
            nxt = (self.time + 1) % 64
            ports = list(range(1, self.n + 1)) + [self.tunnel]
            sent = {p: (nxt, cfg_flags) for p in ports if tx_en >> (p - 1) & 1}
        else:
            sent = dict(self.sent)
        out = {
            "sent": sent,
            "seq": self.seq,
            "jump": self.jump,
            "evt": self.evt,
            "time": self.time,
            "tflags": self.tflags,
        }

        self.sent, self.seq, self.jump, self.evt = {}, 0, 0, 0
        pick = min(self.pending) if self.pending else None
        if pick is not None:
            value, flags = self.pending.pop(pick)
            if master:
                self.evt = EV_MASTER_IGNORED
            elif value == (self.time + 1) % 64:
                self.time, self.tflags = value, flags
                ports = list(range(1, self.n + 1)) + [self.tunnel]
                self.sent = {
                    p: (value, flags) for p in ports if p != pick and tx_en >> (p - 1) & 1
                }
                self.seq = 1
            elif value != self.time:
                self.time, self.tflags = value, flags
                self.jump = 1
                self.evt = EV_OUT_OF_SEQ
        if master_send:
            self.time, self.tflags = (self.time + 1) % 64, cfg_flags
        for port, code in codes.items():
            if rx_en >> (port - 1) & 1:
                self.pending[port] = code
        return out


def check(sample, expected, cycle):
    assert sample == expected, f"cycle {cycle}: seen {sample}, expected {expected}"


@cocotb.test()
async def forwarding_rule(dut):
    """Plus one is forwarded at t + 2, an equal value is ignored, another value jumps."""
    tb = Bench(dut)
    await tb.start()
    await tb.idle(2)

    out = [await tb.cycle({3: (1, 2)})] + await tb.idle(3)
    assert out[0]["sent"] == {} and out[1]["sent"] == {}
    assert out[1]["seq"] == 0
    assert out[2]["sent"] == {p: (1, 2) for p in tb.forward_ports(3)}
    assert 3 not in out[2]["sent"]
    assert out[2]["seq"] == 1 and out[2]["jump"] == 0 and out[2]["evt"] == 0
    assert (out[2]["time"], out[2]["tflags"]) == (1, 2)
    assert out[3]["sent"] == {} and out[3]["seq"] == 0

    out = [await tb.cycle({5: (1, 0)})] + await tb.idle(3)
    assert all(o["sent"] == {} and o["seq"] == 0 and o["jump"] == 0 and o["evt"] == 0 for o in out)
    assert all((o["time"], o["tflags"]) == (1, 2) for o in out)

    out = [await tb.cycle({7: (40, 1)})] + await tb.idle(3)
    assert all(o["sent"] == {} and o["seq"] == 0 for o in out)
    assert [o["jump"] for o in out] == [0, 0, 1, 0]
    assert [o["evt"] for o in out] == [0, 0, EV_OUT_OF_SEQ, 0]
    assert (out[2]["time"], out[2]["tflags"]) == (40, 1)

    out = [await tb.cycle({7: (41, 0)})] + await tb.idle(3)
    assert out[2]["sent"] == {p: (41, 0) for p in tb.forward_ports(7)}

    # wrap from 63 to 0
    await tb.cycle({2: (63, 0)})
    await tb.idle(3)
    out = [await tb.cycle({2: (0, 3)})] + await tb.idle(3)
    assert out[2]["seq"] == 1 and out[2]["time"] == 0
    assert out[2]["sent"] == {p: (0, 3) for p in tb.forward_ports(2)}


@cocotb.test()
async def loop_same_value(dut):
    """The same code on two ports in one cycle is forwarded once, from the lower port."""
    tb = Bench(dut)
    await tb.start()
    out = [await tb.cycle({9: (1, 0), 4: (1, 0), tb.tunnel: (1, 0)})] + await tb.idle(5)
    assert out[2]["sent"] == {p: (1, 0) for p in tb.forward_ports(4)}
    assert out[2]["seq"] == 1
    for o in out[3:]:
        assert o["sent"] == {} and o["seq"] == 0 and o["jump"] == 0 and o["evt"] == 0
    assert out[-1]["time"] == 1


@cocotb.test()
async def order_of_ports(dut):
    """Codes of one cycle are handled one a cycle in increasing port order, tunnel last."""
    tb = Bench(dut)
    await tb.start()
    out = [await tb.cycle({tb.tunnel: (3, 0), 20: (2, 0), 6: (1, 0)})] + await tb.idle(5)
    assert out[2]["sent"] == {p: (1, 0) for p in tb.forward_ports(6)}
    assert out[3]["sent"] == {p: (2, 0) for p in tb.forward_ports(20)}
    assert out[4]["sent"] == {p: (3, 0) for p in tb.forward_ports(tb.tunnel)}
    assert tb.tunnel not in out[4]["sent"]
    assert [o["seq"] for o in out] == [0, 0, 1, 1, 1, 0]


@cocotb.test()
async def newer_code_replaces(dut):
    """A port holds one pending code, and a newer code replaces it."""
    tb = Bench(dut)
    await tb.start()
    # port 1 occupies the first two handling slots, so port 8 waits
    out = [await tb.cycle({1: (1, 0), 8: (30, 0)})]
    out.append(await tb.cycle({1: (2, 0), 8: (3, 0)}))
    out += await tb.idle(5)
    # cycle 0 codes: port 1 handled in cycle 1, port 8 replaced before its turn
    assert out[2]["seq"] == 1 and out[2]["sent"][2] == (1, 0)
    assert out[3]["seq"] == 1 and out[3]["sent"][2] == (2, 0)
    assert out[4]["seq"] == 1 and out[4]["sent"][1] == (3, 0)
    assert all(o["jump"] == 0 for o in out)
    assert out[-1]["time"] == 3


@cocotb.test()
async def enables(dut):
    """A disabled receiver ignores its codes uncounted, a disabled transmitter is skipped."""
    tb = Bench(dut)
    await tb.start()
    tb.rx_en &= ~(1 << 4)  # port 5
    out = [await tb.cycle({5: (1, 0)})] + await tb.idle(3)
    out += [await tb.cycle({5: (20, 0)})] + await tb.idle(3)
    assert all(o["sent"] == {} and o["seq"] == 0 and o["jump"] == 0 and o["evt"] == 0 for o in out)
    assert out[-1]["time"] == 0

    tb.tx_en &= ~(1 << 1)  # port 2
    tb.tx_en &= ~(1 << (tb.tunnel - 1))
    out = [await tb.cycle({6: (1, 1)})] + await tb.idle(3)
    assert out[2]["sent"] == {p: (1, 1) for p in tb.link_ports() if p not in (2, 6)}

    tb.tx_en |= 1 << (tb.tunnel - 1)
    tb.rx_en &= ~(1 << (tb.tunnel - 1))
    out = [await tb.cycle({tb.tunnel: (2, 0)})] + await tb.idle(3)
    assert all(o["sent"] == {} and o["seq"] == 0 for o in out)
    tb.rx_en |= 1 << (tb.tunnel - 1)
    out = [await tb.cycle({tb.tunnel: (2, 0)})] + await tb.idle(3)
    assert out[2]["sent"] == {p: (2, 0) for p in tb.link_ports() if p != 2}

    # the local node's enable bits never add a port
    tb.tx_en = (1 << (tb.n + 2)) - 1
    out = [await tb.cycle({1: (3, 0)})] + await tb.idle(3)
    assert sorted(out[2]["sent"]) == list(range(2, tb.n + 1)) + [tb.tunnel]


@cocotb.test()
async def master_mode(dut):
    """The master sends counter + 1 with its flags in the epoch start cycle."""
    tb = Bench(dut)
    await tb.start()
    tb.master = 1
    tb.flags = 2
    await tb.idle(2)
    o = await tb.cycle(epoch=True)
    assert o["sent"] == {p: (1, 2) for p in tb.link_ports() + [tb.tunnel]}
    assert o["time"] == 0
    o = await tb.cycle()
    assert o["sent"] == {} and (o["time"], o["tflags"]) == (1, 2)

    tb.tx_en &= ~(1 << 9)
    tb.tx_en &= ~(1 << (tb.tunnel - 1))
    tb.flags = 1
    o = await tb.cycle(epoch=True)
    assert o["sent"] == {p: (2, 1) for p in tb.link_ports() if p != 10}

    # received codes are counted one a cycle and ignored
    out = [await tb.cycle({1: (3, 0), 2: (9, 0), tb.tunnel: (3, 0)})] + await tb.idle(5)
    assert [o["evt"] for o in out] == [0, 0, EV_MASTER_IGNORED] * 1 + [EV_MASTER_IGNORED] * 2 + [0]
    assert all(o["sent"] == {} and o["seq"] == 0 and o["jump"] == 0 for o in out)
    assert out[-1]["time"] == 2

    # back in slave mode the counter continues from the master's value
    tb.master = 0
    out = [await tb.cycle({4: (3, 0)})] + await tb.idle(3)
    assert out[2]["seq"] == 1 and out[2]["time"] == 3
    o = await tb.cycle(epoch=True)
    assert o["sent"] == {}


@cocotb.test()
async def random_against_model(dut):
    """Random codes, enables, modes and epoch starts against the cycle model."""
    tb = Bench(dut)
    await tb.start()
    model = Model(tb.n)
    rng = random.Random(5)
    all_ports = tb.link_ports() + [tb.tunnel]
    seen = {"seq": 0, "jump": 0, "ignored": 0, "master": 0}
    for cycle in range(6000):
        if rng.random() < 0.01:
            tb.master = rng.random() < 0.3
        if rng.random() < 0.02:
            tb.rx_en = rng.getrandbits(tb.n + 2) | rng.getrandbits(tb.n + 2)
        if rng.random() < 0.02:
            tb.tx_en = rng.getrandbits(tb.n + 2)
        tb.flags = rng.randrange(4)
        codes = {}
        burst = rng.random()
        count = 0 if burst < 0.6 else 1 if burst < 0.85 else rng.randrange(2, min(6, len(all_ports)) + 1)
        for port in rng.sample(all_ports, count):
            choice = rng.random()
            if choice < 0.6:
                value = (model.time + 1) % 64
            elif choice < 0.8:
                value = model.time
            else:
                value = rng.randrange(64)
            codes[port] = (value, rng.randrange(4))
        epoch = rng.random() < 0.05
        expected = model.step(codes, epoch, tb.master, tb.flags, tb.rx_en, tb.tx_en)
        check(await tb.cycle(codes, epoch), expected, cycle)
        seen["seq"] += expected["seq"]
        seen["jump"] += expected["jump"]
        seen["ignored"] += expected["evt"] == EV_MASTER_IGNORED
        seen["master"] += bool(tb.master and epoch and expected["sent"])
    dut._log.info("random cases: %s", seen)
    assert min(seen.values()) >= 20, seen
