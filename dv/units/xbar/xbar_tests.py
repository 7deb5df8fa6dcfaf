import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from xbar_model import EEP, EOP, Packet, XbarModel, is_end, make_chars

CW = 9


def env_int(name, default):
    return int(os.environ.get(name, default))


def bits(value, width, index):
    return (value >> (width * index)) & ((1 << width) - 1)


class Source:
    """A regular input (tag = port number) or a tunnel direct lane (tag 0x80 + output)."""

    def __init__(self, bench, index, tag, direct):
        self.bench = bench
        self.index = index
        self.tag = tag
        self.direct = direct
        self.state = "gap"
        self.gap = bench.rng.randrange(8)
        self.pkt = None
        self.next_pkt = None
        self.pos = 0
        self.wait = 0
        self.hol = 0
        self.valid = False
        self.sloppy = 0
        self.early = False
        self.req = False
        self.req_open = False
        self.seq = 0
        self.script = None
        self.stopped = False
        self.waits = []

    def new_packet(self):
        if self.script is not None:
            if not self.script:
                return None
            mask, multi, length = self.script.pop(0)
        else:
            if self.stopped:
                return None
            mask, multi, length = self.bench.random_route(self)
        end = EOP if self.bench.rng.random() < 0.8 else EEP
        chars = make_chars(self.tag, self.seq, length, end, self.bench.rng)
        pkt = Packet(self.index, self.tag, self.seq, frozenset(mask), multi, chars)
        self.seq += 1
        self.bench.model.add(pkt)
        return pkt

    def on_grant(self, cycle):
        if not self.req_open or self.state != "req":
            self.bench.model.error(f"cycle {cycle}: source {self.tag:#x} granted without an open request")
            return frozenset()
        removed = self.bench.model.grant(self.pkt, self.bench.running_prev, cycle)
        self.waits.append(self.wait)
        self.state = "send"
        self.pos = 0
        cfg = self.bench.cfg
        self.sloppy = self.bench.rng.randrange(4) if self.bench.rng.random() < cfg["sloppy"] else 0
        return removed

    def step(self):
        rng = self.bench.rng
        cfg = self.bench.cfg
        if self.state == "gap":
            if self.gap > 0:
                self.gap -= 1
            else:
                self.pkt = self.next_pkt or self.new_packet()
                self.next_pkt = None
                if self.pkt is not None:
                    self.state = "req"
                    self.wait = 0
                    self.hol = rng.randrange(cfg["hol_min"], cfg["hol_max"])
        if self.state == "req":
            self.wait += 1
            if self.wait > self.hol:
                self.pkt.spilled = True
                self.state = "gap"
                self.gap = rng.randrange(4)
        self.req = False
        self.req_open = False
        self.early = False
        req_pkt = None
        if self.state == "req":
            if rng.random() >= cfg["flicker"]:
                self.req = True
                self.req_open = True
                req_pkt = self.pkt
        elif self.state == "send":
            if self.sloppy > 0:
                self.sloppy -= 1
                self.req = True
                req_pkt = self.pkt
            elif len(self.pkt.chars) - self.pos <= 2 and rng.random() < cfg["early"]:
                if self.next_pkt is None:
                    self.next_pkt = self.new_packet()
                if self.next_pkt is not None:
                    self.req = True
                    self.early = True
                    req_pkt = self.next_pkt
            if not self.valid and rng.random() < cfg["p_valid"]:
                self.valid = True
        self.req_pkt = req_pkt
        return req_pkt

    def transferred(self):
        char = self.pkt.chars[self.pos]
        self.pos += 1
        self.valid = False
        if is_end(char):
            self.state = "gap"
            self.gap = 0 if self.next_pkt is not None else self.bench.rng.randrange(6)

    @property
    def busy(self):
        return self.state != "gap" or self.next_pkt is not None


class Bench:
    def __init__(self, dut, seed, cfg):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cfg = cfg
        self.n = env_int("XBAR_N_LINKS", 4)
        self.ni = self.n + 2
        self.no = self.n + 1
        self.nm = self.n + 2
        self.lane = self.n + 1
        self.model = XbarModel(self.n)
        self.inputs = [Source(self, i, i + 1, False) for i in range(self.ni)]
        self.directs = [Source(self, o, 0x80 + o, True) for o in range(self.no)]
        self.running = [True] * self.no
        self.stop_left = [0] * self.no
        self.tunnel = True
        self.tunnel_left = 0
        self.running_prev = set()
        self.ready_p = [cfg["p_ready"]] * self.no
        self.lane_p = [cfg["p_lane"]] * self.no
        self.pieces = [[] for _ in range(self.no + 1)]
        self.piece_start = [0] * (self.no + 1)
        self.lane_pieces = [[] for _ in range(self.no)]
        self.expect_eep = [False] * self.no
        self.drains = [0] * (self.nm)
        self.removed = [0] * (self.nm)
        self.cycle = 0
        self.quiet = False
        self.out_chars = [0] * self.no
        self.ready_drv = [False] * self.no
        self.lane_ready_drv = [False] * self.no

    def random_route(self, src):
        rng = self.rng
        outputs = list(range(self.no))
        has_lane = not src.direct and src.index < self.no
        if src.direct:
            return {src.index}, False, rng.randrange(3, self.cfg["max_len"])
        kind = rng.choices(["u", "g", "d"], weights=self.cfg["mix"])[0]
        length = rng.randrange(3, self.cfg["max_len"])
        if kind == "u":
            if has_lane and rng.random() < self.cfg["p_lane_dest"]:
                return {self.lane}, False, length
            return {rng.choice(outputs)}, False, length
        members = set(rng.sample(outputs, rng.randrange(2, min(4, self.no) + 1)))
        if has_lane and rng.random() < self.cfg["p_lane_dest"]:
            members.add(self.lane)
        return members, kind == "d", length

    async def reset(self, all_running=False):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        # first cycle after reset: some links down, so they owe no EEP
        for o in range(self.n):
            self.running[o] = all_running or self.rng.random() < 0.8
            self.expect_eep[o] = self.running[o]
        self.write_running()

    async def reset_quiet(self):
        """Reset with every output running, then ten cycles with no
        scripted traffic."""
        await self.reset(all_running=True)
        for src in self.inputs + self.directs:
            src.script = []
        for _ in range(10):
            await self.cycle_step()

    def drive_idle(self):
        dut = self.dut
        for name in ["in_req_valid", "in_req_mask", "in_req_multi", "s_in_valid", "s_in_data", "dir_req_valid",
                     "s_dir_valid", "s_dir_data", "m_out_ready", "m_lane_ready"]:
            getattr(dut, name).value = 0
        dut.out_running.value = (1 << self.no) - 1
        dut.tunnel_running.value = 1

    def write_running(self):
        value = 0
        for o in range(self.no):
            if self.running[o]:
                value |= 1 << o
        self.dut.out_running.value = value
        self.dut.tunnel_running.value = int(self.tunnel)

    def update_links(self):
        rng = self.rng
        for o in range(self.n):
            was = self.running[o]
            if self.quiet:
                self.running[o] = True
            elif self.stop_left[o] > 0:
                self.stop_left[o] -= 1
                self.running[o] = self.stop_left[o] == 0
            elif rng.random() < self.cfg["p_stop"]:
                self.stop_left[o] = rng.randrange(1, 60)
                self.running[o] = False
            if was and not self.running[o]:
                self.link_stopped(o)
        if self.quiet:
            self.tunnel = True
        elif self.tunnel_left > 0:
            self.tunnel_left -= 1
            self.tunnel = self.tunnel_left == 0
        elif self.rng.random() < self.cfg["p_tunnel_stop"]:
            self.tunnel_left = self.rng.randrange(1, 100)
            self.tunnel = False

    def link_stopped(self, o):
        self.expect_eep[o] = False
        piece = self.pieces[o]
        if piece:
            self.model.deliver(o, piece, False, self.cycle, self.piece_start[o])
            self.pieces[o] = []

    def output_char(self, o, char):
        if self.expect_eep[o]:
            self.expect_eep[o] = False
            if char != EEP:
                self.model.error(f"cycle {self.cycle}: port {o + 1} sent {char:#x} before its reset EEP")
            return
        self.out_chars[o] += 1
        if not self.pieces[o]:
            self.piece_start[o] = self.cycle
        self.pieces[o].append(char)
        if is_end(char):
            self.model.deliver(o, self.pieces[o], True, self.cycle)
            self.pieces[o] = []

    def lane_char(self, i, char):
        piece = self.lane_pieces[i]
        piece.append(char)
        if piece[0] != i + 1:
            self.model.error(f"cycle {self.cycle}: lane {i + 1} carries tag {piece[0]:#x}")
        if is_end(char):
            self.model.deliver(self.lane, piece, True, self.cycle)
            self.lane_pieces[i] = []

    async def cycle_step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        grant = dut.in_grant.value.to_unsigned()
        dgrant = dut.dir_grant.value.to_unsigned()
        evt = dut.evt.value.to_unsigned()

        # grants seen this cycle, decided in the previous one
        self.running_prev = {o for o in range(self.no) if self.running[o]}
        if self.tunnel:
            self.running_prev.add(self.lane)
        expect_removed = set()
        for i, src in enumerate(self.inputs):
            if (grant >> i) & 1:
                expect_removed |= src.on_grant(self.cycle)
        for o, src in enumerate(self.directs):
            if (dgrant >> o) & 1:
                src.on_grant(self.cycle)
        seen_removed = set()
        for p in range(self.nm):
            if (evt >> (2 * p)) & 1:
                self.drains[p] += 1
            if (evt >> (2 * p + 1)) & 1:
                self.removed[p] += 1
                seen_removed.add(p)
        if seen_removed != expect_removed:
            self.model.error(f"cycle {self.cycle}: removed members {sorted(seen_removed)}, expected {sorted(expect_removed)}")

        # ports for this cycle
        self.update_links()
        self.write_running()

        req_valid = req_mask = req_multi = in_valid = in_data = 0
        for i, src in enumerate(self.inputs):
            pkt = src.step()
            if pkt is not None:
                req_valid |= 1 << i
                req_multi |= int(pkt.multi) << i
                for p in pkt.mask:
                    req_mask |= 1 << (self.nm * i + p)
            if src.valid:
                in_valid |= 1 << i
                in_data |= src.pkt.chars[src.pos] << (CW * i)
        dir_req = dir_valid = dir_data = 0
        for o, src in enumerate(self.directs):
            pkt = src.step()
            if pkt is not None:
                dir_req |= 1 << o
            if src.valid:
                dir_valid |= 1 << o
                dir_data |= src.pkt.chars[src.pos] << (CW * o)
        dut.in_req_valid.value = req_valid
        dut.in_req_mask.value = req_mask
        dut.in_req_multi.value = req_multi
        dut.s_in_valid.value = in_valid
        dut.s_in_data.value = in_data
        dut.dir_req_valid.value = dir_req
        dut.s_dir_valid.value = dir_valid
        dut.s_dir_data.value = dir_data

        out_ready = lane_ready = 0
        for o in range(self.no):
            self.ready_drv[o] = self.running[o] and (self.quiet or self.rng.random() < self.ready_p[o])
            self.lane_ready_drv[o] = self.quiet or self.rng.random() < self.lane_p[o]
            out_ready |= int(self.ready_drv[o]) << o
            lane_ready |= int(self.lane_ready_drv[o]) << o
        dut.m_out_ready.value = out_ready
        dut.m_lane_ready.value = lane_ready

        await ReadOnly()
        in_ready = dut.s_in_ready.value.to_unsigned()
        dir_ready = dut.s_dir_ready.value.to_unsigned()
        out_valid = dut.m_out_valid.value.to_unsigned()
        out_data = dut.m_out_data.value.to_unsigned()
        lane_valid = dut.m_lane_valid.value.to_unsigned()
        lane_data = dut.m_lane_data.value.to_unsigned()
        for i, src in enumerate(self.inputs):
            if src.valid and (in_ready >> i) & 1:
                src.transferred()
        for o, src in enumerate(self.directs):
            if src.valid and (dir_ready >> o) & 1:
                src.transferred()
        for o in range(self.no):
            if (out_valid >> o) & 1 and self.ready_drv[o]:
                self.output_char(o, bits(out_data, CW, o))
            if (lane_valid >> o) & 1 and self.lane_ready_drv[o]:
                self.lane_char(o, bits(lane_data, CW, o))
        return out_valid, lane_valid

    async def run(self, cycles, drain_limit=20000):
        for _ in range(cycles):
            await self.cycle_step()
        self.quiet = True
        for src in self.inputs + self.directs:
            src.stopped = True
        idle = 0
        for _ in range(drain_limit):
            out_valid, lane_valid = await self.cycle_step()
            busy = any(s.busy for s in self.inputs + self.directs) or out_valid or lane_valid
            idle = 0 if busy else idle + 1
            if idle > 20:
                break
        else:
            self.model.error(f"traffic did not finish within {drain_limit} cycles after the sources stopped")

    def report(self, log):
        result = self.model.finish(self.drains, self.removed)
        spilled = sum(1 for p in self.model.packets.values() if p.spilled)
        log.info("cycles %d, packets %d, granted unicast %d, group %d, distribution %d, spilled at source %d",
                 self.cycle, len(self.model.packets), self.model.stats["unicast"], self.model.stats["group"],
                 self.model.stats["distribution"], spilled)
        log.info("whole deliveries %d, drain events %d (cut pieces %d, lost whole %d, ambiguous %d), "
                 "members removed %d, distribution sunk %d",
                 self.model.whole, sum(self.drains), sum(self.model.cut_pieces),
                 result["known_drains"] - sum(self.model.cut_pieces), result["ambiguous_drains"],
                 sum(self.removed), self.model.stats["sunk"])
        waits = [w for s in self.inputs for w in s.waits]
        if waits:
            log.info("grant wait over inputs: mean %.1f, max %d cycles", sum(waits) / len(waits), max(waits))
        for text in self.model.errors:
            log.error(text)
        assert not self.model.errors, f"{len(self.model.errors)} scoreboard errors"


RANDOM_CFG = {
    "mix": [55, 25, 20],
    "max_len": 20,
    "p_lane_dest": 0.1,
    "p_valid": 0.8,
    "p_ready": 0.7,
    "p_lane": 0.6,
    "p_stop": 1 / 700,
    "p_tunnel_stop": 1 / 1500,
    "hol_min": 150,
    "hol_max": 900,
    "flicker": 0.01,
    "sloppy": 0.3,
    "early": 0.3,
}


@cocotb.test()
async def test_random(dut):
    """Random unicast, group-adaptive and distribution traffic with backpressure and link stops."""
    seed = env_int("XBAR_SEED", 1)
    cfg = dict(RANDOM_CFG)
    rng = random.Random(seed * 7919)
    cfg["p_ready"] = rng.choice([0.3, 0.7, 1.0])
    cfg["p_valid"] = rng.choice([0.5, 0.9, 1.0])
    bench = Bench(dut, seed, cfg)
    await bench.reset()
    await bench.run(env_int("XBAR_CYCLES", 20000))
    dut._log.info("seed %d, N_LINKS %d, output ready %.1f, input valid %.1f", seed, bench.n, cfg["p_ready"], cfg["p_valid"])
    bench.report(dut._log)


@cocotb.test()
async def test_latency(dut):
    """Grant and data latency on an idle crossbar."""
    cfg = dict(RANDOM_CFG, p_stop=0, p_tunnel_stop=0, p_ready=1.0, p_lane=1.0, p_valid=1.0,
               flicker=0, sloppy=0, early=0, hol_min=10000, hol_max=10001)
    bench = Bench(dut, 5, cfg)
    await bench.reset_quiet()

    async def measure(src, route):
        src.script = [route]
        start = bench.cycle
        first_valid = None
        granted = None
        while bench.cycle < start + 60:
            await bench.cycle_step()
            if granted is None and src.state == "send":
                granted = bench.cycle
            if first_valid is None and sum(bench.out_chars[p] for p in route[0]) > 0:
                first_valid = bench.cycle
        return granted, first_valid

    results = []
    for name, src, route in [
        ("unicast", bench.inputs[0], ({1}, False, 8)),
        ("group-adaptive", bench.inputs[2], ({2, 3}, False, 8)),
        ("distribution", bench.inputs[1], ({0, 3}, True, 8)),
        ("direct lane", bench.directs[2], ({2}, False, 8)),
    ]:
        for o in range(bench.no):
            bench.out_chars[o] = 0
        before = bench.cycle
        granted, first = await measure(src, route)
        request = before + 1
        grant_latency = granted - request
        data_latency = first - granted
        results.append((name, grant_latency, data_latency))
        dut._log.info("%s: request in cycle %d, grant pulse %d cycles later, first character valid at the output "
                      "%d cycles after the grant pulse", name, request, grant_latency, data_latency)
    bench.report(dut._log)
    for name, grant_latency, data_latency in results:
        assert data_latency == 2, f"{name}: character valid {data_latency} cycles after its transfer"
        # offer stage, then keep stage or reservation, then the grant pulse
        assert grant_latency == 2, f"{name}: grant {grant_latency} cycles after the request"


@cocotb.test()
async def test_group_starvation(dut):
    """Inputs 1 and 2 stream to output 3, inputs 7 and 8 to output 4, input 5 holds group-adaptive packets for {3, 4}."""
    length = 16
    cfg = dict(RANDOM_CFG, p_stop=0, p_tunnel_stop=0, p_ready=1.0, p_lane=1.0, p_valid=1.0,
               flicker=0, sloppy=0, early=0.5, hol_min=100000, hol_max=100001)
    bench = Bench(dut, 11, cfg)
    assert bench.n >= 8, "the case needs links 1 to 8"
    await bench.reset_quiet()
    rounds = 40
    for port, dest in [(1, 3), (2, 3), (7, 4), (8, 4)]:
        bench.inputs[port - 1].script = [({dest - 1}, False, length)] * (rounds * 3)
    for _ in range(200):
        await bench.cycle_step()
    group = bench.inputs[4]
    group.script = [({2, 3}, False, length)] * rounds
    await bench.run(rounds * 3 * (length + 4) * 2 + 2000)
    waits = group.waits
    packet_time = length + 1
    bound = 2 * (packet_time + 3) + 4
    dut._log.info("group-adaptive input 5: %d packets granted, wait mean %.1f, max %d cycles (bound %d, "
                  "packet time %d cycles)", len(waits), sum(waits) / max(1, len(waits)), max(waits, default=-1),
                  bound, packet_time)
    others = [len(bench.inputs[p - 1].waits) for p in (1, 2, 7, 8)]
    dut._log.info("unicast packets granted to inputs 1, 2, 7, 8: %s", others)
    bench.report(dut._log)
    assert len(waits) == rounds, f"input 5 granted {len(waits)} of {rounds} packets"
    assert max(waits) <= bound, f"input 5 waited {max(waits)} cycles, bound {bound}"


async def alternation_case(dut, waiter_kind, dist_length, other_length=None, waiter_length=None):
    """Inputs 1 and 2 hold distribution packets for outputs 1 and 2 whenever they are not sending, and a third
    source holds packets for output 1: input 3 unicast, input 3 group-adaptive over outputs 1 and 2, or the
    direct lane of output 1. In the mixed case input 3 holds group-adaptive packets for outputs 1 to 3 and input
    4 shorter unicast packets for output 2. The group-adaptive packets are one character shorter than the
    distribution packets, so that input 3 is free again in the first free cycle of outputs 1 and 2. Every port
    runs and is ready."""
    cfg = dict(RANDOM_CFG, p_stop=0, p_tunnel_stop=0, p_ready=1.0, p_lane=1.0, p_valid=1.0,
               flicker=0, sloppy=0, early=1.0, hol_min=100000, hol_max=100001)
    other_length = other_length or dist_length
    waiter_length = waiter_length or other_length
    bench = Bench(dut, 13, cfg)
    await bench.reset_quiet()

    rounds = 60
    for port in (1, 2):
        bench.inputs[port - 1].script = [({0, 1}, True, dist_length)] * (rounds * 2)
    for _ in range(20):
        await bench.cycle_step()
    group = None
    if waiter_kind == "direct":
        waiter = bench.directs[0]
        waiter.script = [({0}, False, waiter_length)] * rounds
    elif waiter_kind == "mixed":
        group = bench.inputs[2]
        group.script = [({0, 1, 2}, False, other_length)] * (rounds * 4)
        waiter = bench.inputs[3]
        waiter.script = [({1}, False, waiter_length)] * rounds
    else:
        waiter = bench.inputs[2]
        members = {0} if waiter_kind == "unicast" else {0, 1}
        waiter.script = [(members, False, waiter_length)] * rounds
    await bench.run(rounds * 4 * (dist_length + other_length + 8))

    # bounds from the progress rule, with packets of D (distribution) and P (other) characters: outputs 1 and 2
    # have their turn together after each distribution packet, two distribution grants are at most D + P + 3
    # cycles apart, each turn moves the output's priority past the requester it was offered to, and a request
    # offered in a turn is granted two cycles later; so a source with k other requesters at its output waits at
    # most k + 1 spacings and two cycles, and a distribution input, with one other distribution input ahead, at
    # most two spacings and one cycle
    dist_chars = dist_length + 1
    other_chars = max(other_length, waiter_length) + 1
    spacing = dist_chars + other_chars + 3
    rivals = 1 if waiter_kind == "mixed" else 0
    waiter_bound = (rivals + 1) * spacing + 2 if rivals else other_chars + 3
    dist_bound = 2 * spacing + 1
    dist_waits = [w for port in (1, 2) for w in bench.inputs[port - 1].waits]
    dut._log.info("%s source: %d packets granted, wait max %d cycles (bound %d)", waiter_kind, len(waiter.waits),
                  max(waiter.waits, default=-1), waiter_bound)
    dut._log.info("distribution inputs 1 and 2: %d packets granted, wait max %d cycles (bound %d)", len(dist_waits),
                  max(dist_waits, default=-1), dist_bound)
    if group is not None:
        dut._log.info("group-adaptive input 3: %d packets granted, wait max %d cycles", len(group.waits),
                      max(group.waits, default=-1))
    bench.report(dut._log)
    assert len(waiter.waits) == rounds, f"{waiter_kind} source granted {len(waiter.waits)} of {rounds} packets"
    assert max(waiter.waits) <= waiter_bound, f"{waiter_kind} source waited {max(waiter.waits)} cycles"
    assert len(dist_waits) == rounds * 4, f"distribution inputs granted {len(dist_waits)} of {rounds * 4} packets"
    assert max(dist_waits) <= dist_bound, f"a distribution input waited {max(dist_waits)} cycles"


@cocotb.test()
async def test_dist_alternation(dut):
    """A unicast request for output 1 behind back-to-back distribution packets on outputs 1 and 2."""
    await alternation_case(dut, "unicast", 3)


@cocotb.test()
async def test_dist_alternation_direct(dut):
    """The direct lane of output 1 behind back-to-back distribution packets."""
    await alternation_case(dut, "direct", 3)


@cocotb.test()
async def test_dist_alternation_group(dut):
    """A group-adaptive request whose members are both reserved by the distribution packets."""
    await alternation_case(dut, "group", 6)


@cocotb.test()
async def test_dist_alternation_mixed(dut):
    """A unicast request for output 2 behind a group-adaptive input that is offered output 2 in every turn and
    keeps another output."""
    await alternation_case(dut, "mixed", 5, 4, 3)
