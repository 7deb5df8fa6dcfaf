import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

VALUE_W = 6
FLAGS_W = 2
EV_OUT_OF_SEQ = 1 << 0
EV_MASTER_IGNORED = 1 << 1
EV_MARK_DUPLICATE = 1 << 2
EV_MARK_OUT_OF_SEQ = 1 << 3
NUMBER_MASK = (1 << 32) - 1


class Bench:
    """Drives one cycle at a time and samples the settled outputs of that cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.n = int(dut.N_LINKS.value)
        self.tunnel = self.n + 2
        self.master = 0
        self.backbone = 0
        self.flags = 0
        self.rx_en = (1 << (self.n + 2)) - 1
        self.tx_en = (1 << (self.n + 2)) - 1
        self.cycle_count = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.dut.rst_n.value = 0
        self._drive({}, False, None)
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def _drive(self, codes, epoch, mark):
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
        d.cfg_backbone.value = self.backbone
        d.mark_valid.value = 1 if mark else 0
        d.mark_number.value = mark[0] if mark else 0
        d.mark_flags.value = mark[1] if mark else 0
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

    async def cycle(self, codes=None, epoch=False, mark=None):
        """One clock cycle with `codes` ({port: (value, flags)}) arriving in it,
        and `mark` ((number, flags)) due in it."""
        await RisingEdge(self.dut.clk)
        self._drive(codes or {}, epoch, mark)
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
            "last": int(d.sync_last.value),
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

    def mark_ports(self):
        """Ports an epoch mark is sent on, from the enables, none excluded."""
        return [p for p in self.link_ports() + [self.tunnel] if self.tx_en >> (p - 1) & 1]


class Model:
    """Cycle model of the time-code unit written from the specification.

    A code accepted in cycle t is pending from t + 1. Each cycle the lowest
    pending port (tunnel last) is handled, and its results show one cycle
    later, so a lone code is forwarded and reaches the slot engine at t + 2.
    A mark is handled in the cycle it is due, in place of that cycle's pick,
    with the rule on the 32-bit last cycle number."""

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
        self.last = 0
        self.backbone = False

    def step(self, codes, epoch, master, cfg_flags, rx_en, tx_en, backbone=False, mark=None):
        master = master and not backbone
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
            "last": self.last,
        }

        self.sent, self.seq, self.jump, self.evt = {}, 0, 0, 0
        if backbone and not self.backbone:
            self.last = 0
        self.backbone = backbone
        mark = mark if backbone else None
        pick = min(self.pending) if self.pending and mark is None else None
        if mark is not None:
            number, flags = mark
            if number == (self.last + 1) & NUMBER_MASK:
                self.time, self.tflags, self.last = number % 64, flags, number
                ports = list(range(1, self.n + 1)) + [self.tunnel]
                self.sent = {p: (number % 64, flags) for p in ports if tx_en >> (p - 1) & 1}
                self.seq = 1
            elif number == self.last:
                self.evt = EV_MARK_DUPLICATE
            else:
                self.time, self.tflags, self.last = number % 64, flags, number
                self.jump = 1
                self.evt = EV_MARK_OUT_OF_SEQ
        if pick is not None:
            value, flags = self.pending.pop(pick)
            if master or backbone:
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


def quiet(o):
    return o["sent"] == {} and o["seq"] == 0 and o["jump"] == 0 and o["evt"] == 0


@cocotb.test()
async def backbone_marks(dut):
    """Epoch, duplicate and out-of-sequence marks, each handled in its due cycle."""
    tb = Bench(dut)
    await tb.start()
    tb.backbone = 1
    await tb.idle(2)

    # epoch mark: sent on every enabled port a cycle later, the tunnel included
    out = [await tb.cycle(mark=(1, 2))] + await tb.idle(2)
    assert quiet(out[0]) and out[0]["last"] == 0
    assert out[1]["sent"] == {p: (1, 2) for p in tb.mark_ports()}
    assert tb.tunnel in out[1]["sent"]
    assert (out[1]["seq"], out[1]["jump"], out[1]["evt"]) == (1, 0, 0)
    assert (out[1]["time"], out[1]["tflags"], out[1]["last"]) == (1, 2, 1)
    assert quiet(out[2])

    # duplicate: counted, nothing else
    out = [await tb.cycle(mark=(1, 3))] + await tb.idle(2)
    assert [o["evt"] for o in out] == [0, EV_MARK_DUPLICATE, 0]
    assert all(o["sent"] == {} and o["seq"] == 0 and o["jump"] == 0 for o in out)
    assert all((o["time"], o["tflags"], o["last"]) == (1, 2, 1) for o in out)

    # out of sequence: taken, not sent, counted as a mark
    out = [await tb.cycle(mark=(0x1234_5678, 1))] + await tb.idle(2)
    assert [o["evt"] for o in out] == [0, EV_MARK_OUT_OF_SEQ, 0]
    assert [o["jump"] for o in out] == [0, 1, 0]
    assert all(o["sent"] == {} and o["seq"] == 0 for o in out)
    assert (out[1]["time"], out[1]["tflags"], out[1]["last"]) == (0x78 % 64, 1, 0x1234_5678)

    # a number one below the last is out of sequence too
    out = [await tb.cycle(mark=(0x1234_5677, 0))] + await tb.idle(1)
    assert out[1]["evt"] == EV_MARK_OUT_OF_SEQ and out[1]["last"] == 0x1234_5677

    out = [await tb.cycle(mark=(0x1234_5678, 0))] + await tb.idle(1)
    assert out[1]["seq"] == 1 and out[1]["sent"] == {p: (0x38, 0) for p in tb.mark_ports()}

    # marks on consecutive cycles
    out = [await tb.cycle(mark=(0x1234_5679, 0)), await tb.cycle(mark=(0x1234_567A, 1))]
    out += await tb.idle(2)
    assert [o["seq"] for o in out] == [0, 1, 1, 0]
    assert out[2]["sent"] == {p: (0x3A, 1) for p in tb.mark_ports()}
    assert out[3]["last"] == 0x1234_567A


@cocotb.test()
async def backbone_first_mark(dut):
    """After entering backbone mode the last number is zero: 1 is an epoch mark,
    0 a duplicate and anything else out of sequence."""
    tb = Bench(dut)
    await tb.start()
    tb.backbone = 1
    out = [await tb.cycle(mark=(0, 1))] + await tb.idle(1)
    assert out[1]["evt"] == EV_MARK_DUPLICATE and out[1]["time"] == 0 and out[1]["tflags"] == 0

    out = [await tb.cycle(mark=(9, 1))] + await tb.idle(1)
    assert out[1]["evt"] == EV_MARK_OUT_OF_SEQ and out[1]["last"] == 9

    # leave and enter again: last reads its old value until entry, zero after
    tb.backbone = 0
    out = await tb.idle(3)
    assert all(o["last"] == 9 for o in out)
    tb.backbone = 1
    o = await tb.cycle()
    assert o["last"] == 9
    o = await tb.cycle()
    assert o["last"] == 0

    # a mark due in the cycle of entry is judged against zero
    tb.backbone = 0
    await tb.idle(2)
    tb.backbone = 1
    out = [await tb.cycle(mark=(1, 0))] + await tb.idle(1)
    assert out[1]["seq"] == 1 and out[1]["last"] == 1
    assert out[1]["sent"] == {p: (1, 0) for p in tb.mark_ports()}


@cocotb.test()
async def backbone_mark_ahead_of_codes(dut):
    """A mark is handled ahead of waiting codes, which are counted one a cycle after it."""
    tb = Bench(dut)
    await tb.start()
    tb.backbone = 1
    ports = [2, 3, tb.tunnel]
    # codes pending on three ports when the mark is due
    out = [await tb.cycle({p: (1, 0) for p in ports})]
    out.append(await tb.cycle(mark=(1, 1)))
    out += await tb.idle(6)
    assert [o["evt"] for o in out] == [0, 0, 0, EV_MASTER_IGNORED, EV_MASTER_IGNORED, EV_MASTER_IGNORED, 0, 0]
    assert [o["seq"] for o in out] == [0, 0, 1, 0, 0, 0, 0, 0]
    assert out[2]["sent"] == {p: (1, 1) for p in tb.mark_ports()}
    assert all(o["sent"] == {} for o in out[3:])
    assert out[-1]["time"] == 1 and out[-1]["last"] == 1

    # codes arriving in the mark's own cycle, and a mark again in their first pending cycle
    out = [await tb.cycle({1: (5, 0), 4: (6, 0)}, mark=(2, 0))]
    out.append(await tb.cycle(mark=(3, 0)))
    out += await tb.idle(5)
    assert [o["seq"] for o in out] == [0, 1, 1, 0, 0, 0, 0]
    assert [o["evt"] for o in out] == [0, 0, 0, EV_MASTER_IGNORED, EV_MASTER_IGNORED, 0, 0]
    assert out[-1]["time"] == 3 and out[-1]["last"] == 3

    # a pending code replaced while the mark holds the pick is counted once
    out = [await tb.cycle({4: (9, 0)})]
    out.append(await tb.cycle({4: (10, 0)}, mark=(4, 0)))
    out += await tb.idle(4)
    assert [o["evt"] for o in out] == [0, 0, 0, EV_MASTER_IGNORED, 0, 0]


@cocotb.test()
async def backbone_enables_and_timer(dut):
    """Marks follow the transmit enables, and a timer epoch start sends nothing."""
    tb = Bench(dut)
    await tb.start()
    tb.backbone = 1
    tb.tx_en &= ~(1 << 1)
    out = [await tb.cycle(mark=(1, 0))] + await tb.idle(1)
    assert out[1]["sent"] == {p: (1, 0) for p in tb.link_ports() if p != 2} | {tb.tunnel: (1, 0)}

    tb.tx_en &= ~(1 << (tb.tunnel - 1))
    out = [await tb.cycle(mark=(2, 0))] + await tb.idle(1)
    assert out[1]["sent"] == {p: (2, 0) for p in tb.link_ports() if p != 2}

    tb.tx_en = 1 << (tb.tunnel - 1)
    out = [await tb.cycle(mark=(3, 0))] + await tb.idle(1)
    assert out[1]["sent"] == {tb.tunnel: (3, 0)} and out[1]["seq"] == 1

    tb.tx_en = (1 << (tb.n + 2)) - 1
    out = [await tb.cycle(epoch=True)] + await tb.idle(2)
    assert all(quiet(o) and o["time"] == 3 for o in out)
    # CTRL.MASTER set beside BACKBONE is still backbone mode
    tb.master = 1
    tb.flags = 2
    out = [await tb.cycle(epoch=True)] + await tb.idle(2)
    assert all(quiet(o) and o["time"] == 3 for o in out)
    out = [await tb.cycle({1: (4, 0)})] + await tb.idle(3)
    assert [o["evt"] for o in out] == [0, 0, EV_MASTER_IGNORED, 0]
    assert all(o["seq"] == 0 and o["sent"] == {} for o in out)


@cocotb.test()
async def backbone_number_wrap(dut):
    """The cycle number wraps modulo 2^32."""
    tb = Bench(dut)
    await tb.start()
    tb.backbone = 1
    await tb.cycle(mark=(0xFFFF_FFFE, 0))
    out = [await tb.cycle(mark=(0xFFFF_FFFF, 1))] + await tb.idle(1)
    assert out[1]["seq"] == 1 and out[1]["time"] == 63 and out[1]["last"] == 0xFFFF_FFFF
    out = [await tb.cycle(mark=(0, 2))] + await tb.idle(1)
    assert out[1]["seq"] == 1 and out[1]["sent"] == {p: (0, 2) for p in tb.mark_ports()}
    assert out[1]["last"] == 0
    out = [await tb.cycle(mark=(0, 2))] + await tb.idle(1)
    assert out[1]["evt"] == EV_MARK_DUPLICATE


@cocotb.test()
async def backbone_mode_changes(dut):
    """Leaving backbone mode hands the counter to slave or master mode."""
    tb = Bench(dut)
    await tb.start()
    tb.backbone = 1
    await tb.cycle(mark=(0x41, 1))
    await tb.idle(1)

    # to slave: codes are forwarded from the mark's counter on
    tb.backbone = 0
    out = [await tb.cycle({3: (2, 0)})] + await tb.idle(3)
    assert out[2]["seq"] == 1 and out[2]["sent"] == {p: (2, 0) for p in tb.forward_ports(3)}
    assert out[-1]["last"] == 0x41

    # a code pending at entry is handled by backbone mode
    out = [await tb.cycle({3: (3, 0)})]
    tb.backbone = 1
    out += await tb.idle(3)
    assert [o["evt"] for o in out] == [0, 0, EV_MASTER_IGNORED, 0]
    assert all(o["seq"] == 0 for o in out)

    # to master: the next epoch start sends counter + 1
    tb.backbone = 0
    tb.master = 1
    tb.flags = 3
    o = await tb.cycle(epoch=True)
    assert o["sent"] == {p: (3, 3) for p in tb.link_ports() + [tb.tunnel]}


@cocotb.test()
async def random_backbone_against_model(dut):
    """Random marks, codes, enables and all three time modes against the cycle model."""
    tb = Bench(dut)
    await tb.start()
    model = Model(tb.n)
    rng = random.Random(11)
    all_ports = tb.link_ports() + [tb.tunnel]
    seen = {"epoch": 0, "dup": 0, "oos": 0, "ignored": 0, "with_pending": 0, "entry": 0}
    for cycle in range(8000):
        if rng.random() < 0.01:
            mode = rng.random()
            tb.backbone = mode < 0.6
            tb.master = rng.random() < 0.5 if tb.backbone else mode > 0.85
            seen["entry"] += tb.backbone and not model.backbone
        if rng.random() < 0.02:
            tb.rx_en = rng.getrandbits(tb.n + 2) | rng.getrandbits(tb.n + 2)
        if rng.random() < 0.02:
            tb.tx_en = rng.getrandbits(tb.n + 2)
        tb.flags = rng.randrange(4)
        codes = {}
        if rng.random() < 0.3:
            for port in rng.sample(all_ports, rng.randrange(1, min(4, len(all_ports)) + 1)):
                codes[port] = (rng.randrange(64), rng.randrange(4))
        mark = None
        if tb.backbone and rng.random() < 0.15:
            choice = rng.random()
            base = model.last if model.backbone else 0
            if choice < 0.6:
                number = (base + 1) & NUMBER_MASK
            elif choice < 0.75:
                number = base
            elif choice < 0.8:
                number = NUMBER_MASK - rng.randrange(2)
            else:
                number = rng.getrandbits(32)
            mark = (number, rng.randrange(4))
            seen["epoch"] += number == (base + 1) & NUMBER_MASK
            seen["with_pending"] += len(model.pending) >= 2
        epoch = rng.random() < 0.05
        expected = model.step(codes, epoch, tb.master, tb.flags, tb.rx_en, tb.tx_en, bool(tb.backbone), mark)
        check(await tb.cycle(codes, epoch, mark), expected, cycle)
        seen["dup"] += expected["evt"] == EV_MARK_DUPLICATE
        seen["oos"] += expected["evt"] == EV_MARK_OUT_OF_SEQ
        seen["ignored"] += expected["evt"] == EV_MASTER_IGNORED
    dut._log.info("random backbone cases: %s", seen)
    assert min(seen.values()) >= 10, seen
