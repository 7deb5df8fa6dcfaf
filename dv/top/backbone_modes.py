import cocotb
from cocotb.triggers import RisingEdge

from backbone_common import (
    BEAT_BYTES,
    MARK_TO_PUBLISHED,
    WRITE_TO_EFFECT,
    backbone_bench,
    check_backbone,
    line_pacing,
    nanoseconds,
)
from ecc_common import apb_access
from sched_common import SLOT_LEAD, configure_slots, finish, report
from sched_guard import guards, mask, probe, routes
from sched_races import apb_latency
from sched_timing import to_cycle
from sywmodel import REGS, due_offset
from sywmodel.backbone import CODE_DELAY, KNOWN_DELAY
from sywmodel.guard import Guard, GuardConfig

DTS = 1024
CTS = 4
EPOCH = DTS * CTS
PERMANENCE_NS = 1000.0
SYNC_BEATS = 8
FRAME_SPAN = line_pacing(SYNC_BEATS)[-1]

# schedule of the guarded runs: every link in slot 0, links 2 and 3 in slot
# 1, links 1 and 4 in slot 2, none in slot 3
ROWS = [mask(1, 2, 3, 4), mask(2, 3), mask(1, 4), 0]
FAIL_OPEN = (1, 4)

# leads around a change in mid slot 1: two links lead in the cycles just
# before and at the guards' view of it, the other two carry long packets from
# slot 0 across it, and every link also leads well before and after
PATTERNS = (({1: 2, 2: 3}, (3, 4)), ({3: 2, 4: 3}, (1, 2)))
SPREAD = (-1500, -900, 400, 1100, 2000)
FLIGHT_LEAD = -700
FLIGHT_LENGTH = 90
PROBE_LENGTH = 8

# the first character of a packet is valid at the output at most 10 cycles
# after its address character is accepted, so its grant falls in that span
GRANT_SPAN = 10


def published_synced(engine, cycle):
    state = False
    for changed, value in engine.sync_changes:
        if changed + SLOT_LEAD <= cycle:
            state = value
    return state


def published_row(engine, cycle):
    slot = engine.slot_at(cycle)
    return 0 if slot is None else ROWS[slot]


class GuardedTraffic:
    """Short packets on every guarded link around each planned change, from
    each link to the next so that every output has one source, and their
    fates against the model's published timeline."""

    def __init__(self, bench):
        self.bench = bench
        self.tb = bench.tb
        self.probes = []
        self.count = 0

    async def setup(self):
        tb = self.tb
        await routes(tb)
        await guards(tb, range(1, tb.n + 1), fail_open=FAIL_OPEN)
        await tb.set_ctrl(sched=True)

    def around(self, effect):
        tb = self.tb
        edge, flight = PATTERNS[self.count % len(PATTERNS)]
        self.count += 1
        for link in range(1, tb.n + 1):
            leads = [(effect + offset, PROBE_LENGTH, "spread") for offset in SPREAD]
            if link in edge:
                leads.append((effect + edge[link], PROBE_LENGTH, "edge"))
            if link in flight:
                leads.append((effect + FLIGHT_LEAD, FLIGHT_LENGTH, "flight"))
            for lead, length, kind in sorted(leads):
                task = cocotb.start_soon(probe(tb, link, link % tb.n + 1, lead, self.bench.sb,
                                               self.bench.rng, length))
                self.probes.append((task, link, lead, kind, effect))

    def fates(self, engine, watch):
        """Errors, outcome counts by reason, and per-port discards and spills."""
        tb = self.tb
        errors = []
        counts = {"GUARD_SLOT": 0, "GUARD_UNSYNC": 0, "SPILL_WINDOW": 0}
        ports = {link: {"GUARD": 0, "SPILL": 0} for link in range(1, tb.n + 1)}
        table = {}
        low = (1 << tb.n) - 1
        for task, link, planned, kind, effect in self.probes:
            entry = task.result()
            lead = entry.link_packet.lead_cycle
            if lead is None:
                errors.append(f"link {link}: packet planned for {planned} never accepted")
                continue
            if kind == "edge" and lead != planned:
                errors.append(f"link {link}: leading character accepted in {lead}, "
                              f"planned {planned}")
            guard = Guard(link, GuardConfig(enabled=True, fail_open=link in FAIL_OPEN))
            synced = published_synced(engine, lead)
            row = published_row(engine, lead)
            if synced and row & low != watch.row_cur.at(lead) & low:
                errors.append(f"link {link}: published row {watch.row_cur.at(lead):#x} in {lead}, "
                              f"model {row:#x}")
            verdict = guard.verdict(lead, True, synced, row)
            if verdict == "pass":
                grants = range(lead + 1, lead + GRANT_SPAN + 1)
                window = [guard.window_open(True, published_synced(engine, c),
                                            published_row(engine, c)) for c in grants]
                verdict = "deliver" if all(window) else "spill" if not any(window) else "either"
            delivered = bool(entry.deliveries)
            if verdict in ("slot", "unsync", "spill") and delivered:
                errors.append(f"link {link}: lead in {lead} should be {verdict}, delivered")
            if verdict == "deliver" and not delivered:
                errors.append(f"link {link}: lead in {lead} passed with the window open, "
                              f"not delivered")
            if verdict == "slot":
                counts["GUARD_SLOT"] += 1
            elif verdict == "unsync":
                counts["GUARD_UNSYNC"] += 1
            elif not delivered:
                counts["SPILL_WINDOW"] += 1
                ports[link]["SPILL"] += 1
            if verdict in ("slot", "unsync"):
                ports[link]["GUARD"] += 1
            if kind == "flight" and verdict == "deliver":
                end = entry.link_packet.accepted[-1][0]
                if end <= effect:
                    errors.append(f"link {link}: long packet ended in {end}, not in flight at "
                                  f"the change in {effect}")
                verdict = "deliver across the change"
            key = (verdict, "delivered" if delivered else "not delivered")
            table[key] = table.get(key, 0) + 1
        return errors, counts, ports, table


class ModeRun:
    """A run of mode changes at planned cycles, with its sync frames, codes
    and intended outcomes, and the checks that close it."""

    def __init__(self, bench, latency, traffic=None):
        self.bench = bench
        self.tb = bench.tb
        self.latency = latency
        self.traffic = traffic
        self.errors = []
        self.sender = None
        config = bench.config_at(self.tb.cycle)
        self.offset = due_offset(config.permanence, 0, config.clock_rate)
        self.changes = []
        self.marks_handled = []
        self.outcomes = []
        self.dropped = []
        self.sent_only = set()

    # stimulus
    def frames(self, items):
        """Sync frames of correction 0 as (number, first beat cycle, intended
        outcome), sent in order behind any frames already planned."""
        bench = self.bench
        previous = self.sender

        async def send():
            if previous is not None:
                await previous
            for number, first, _ in items:
                await bench.send_sync(number, first)

        self.outcomes += [outcome for _, _, outcome in items]
        self.sender = cocotb.start_soon(send())

    def marks(self, number, dues, kinds=None):
        """Frames whose marks fall due in `dues`, numbered from `number`, each
        handled as its entry in `kinds` (None: dropped at a mode change)."""
        kinds = kinds or ["epoch"] * len(dues)
        self.frames([(number + n, due - self.offset, "waiting") for n, due in enumerate(dues)])
        for n, (due, kind) in enumerate(zip(dues, kinds)):
            if kind is None:
                self.dropped.append(due)
            else:
                self.marks_handled.append((due, number + n, kind))

    def known_at(self, cycle):
        """First beat of a frame whose due is known in `cycle`."""
        return cycle - KNOWN_DELAY - FRAME_SPAN

    def plan(self, effect):
        if self.traffic is not None:
            self.traffic.around(effect)

    async def change(self, mode, effect=None, tc_flags=None, synced=None):
        """Mode write taking effect in `effect` (at once when None). `synced`
        is the published state wanted before and from the third cycle after."""
        tb = self.tb
        old = self.bench.modes.at(tb.cycle)
        if effect is not None:
            await to_cycle(tb, effect - WRITE_TO_EFFECT - self.latency)
        seen = await self.bench.set_mode(mode, tc_flags)
        if effect is not None and seen != effect:
            self.errors.append(f"{old} to {mode}: took effect in {seen}, planned {effect}")
        self.changes.append((seen, old, mode, synced))
        return seen

    async def code(self, link, cycle, value=None, flags=0):
        """A time-code sampled on `link` in `cycle`. Its value is the model's
        counter plus one unless given."""
        tb = self.tb
        if value is None:
            _, _, rule, _ = self.bench.expected(tb.cycle)
            value = (rule.counter + 1) & 0x3F
        await to_cycle(tb, cycle - 2)
        before = len(tb.links.tc_sent)
        tb.links.time_code(link, value, flags)
        while len(tb.links.tc_sent) == before:
            await RisingEdge(tb.dut.clk)
        sampled = tb.links.tc_sent[-1][0]
        if sampled != cycle:
            self.errors.append(f"time-code on link {link} sampled in {sampled}, planned {cycle}")
        return value

    # planning from the model
    def epoch_now(self):
        _, engine, _, _ = self.bench.expected(self.tb.cycle)
        return engine.epoch

    def slot_cycle(self, after, slot=1, into=500):
        """`into` cycles into slot `slot` of the running epoch or a later one
        of the same length, not before `after`."""
        epoch = self.epoch_now()
        cycle = epoch.boundary(slot) + into
        while cycle < after:
            cycle += epoch.end - epoch.start
        return cycle

    async def expect_register(self, address, want, label):
        seen = await self.tb.read(address)
        if seen != want:
            self.errors.append(f"{label}: read {seen:#x}, expected {want:#x}")

    # checks
    def check_intended(self, name, model, log):
        """Each frame's verdict, the marks handled, the epoch each made, and
        none from a dropped mark."""
        tb = self.tb
        outcomes = [f.outcome for f in model.frames]
        if outcomes != self.outcomes:
            self.errors.append(f"{name}: frame outcomes {outcomes}, intended {self.outcomes}")
        handled = [(due, number, kind) for due, number, _, kind in log]
        if handled != sorted(self.marks_handled):
            self.errors.append(f"{name}: marks handled {handled}, "
                               f"intended {sorted(self.marks_handled)}")
        if model.counters["mode_drop"] != len(self.dropped):
            self.errors.append(f"{name}: {model.counters['mode_drop']} marks dropped in the model, "
                               f"intended {len(self.dropped)}")
        starts = set(self.bench.watch.epoch_starts)
        for due, number, kind in self.marks_handled:
            if kind != "epoch" or due in self.sent_only:
                continue
            if due + MARK_TO_PUBLISHED not in starts:
                self.errors.append(f"{name}: mark {number} due {due}, no epoch start published "
                                   f"in {due + MARK_TO_PUBLISHED}")
        codes = {c for c, *_ in tb.links.tc_received}
        for due in self.dropped:
            if due + 1 in codes or due + MARK_TO_PUBLISHED in starts:
                self.errors.append(f"{name}: mark due {due} dropped at a change, yet a code or an "
                                   f"epoch start followed it")

    async def finish(self, name):
        tb = self.tb
        bench = self.bench
        await tb.clocks(EPOCH)
        if self.sender is not None:
            await self.sender
        extra = None
        if self.traffic is not None:
            await tb.idle(timeout=40000)
            summary = bench.sb.check()
            self.errors += bench.sb.errors
            _, engine, _, _ = bench.expected(tb.cycle)
            fate_errors, extra, ports, table = self.traffic.fates(engine, bench.watch)
            report(tb, f"{name}: packets by expected fate and outcome", table)
            self.errors += fate_errors
            for port, want in ports.items():
                for label, address in (("GUARD", REGS.PCNT_GUARD(port)),
                                       ("SPILL", REGS.PCNT_SPILL(port))):
                    seen = await tb.read(address)
                    if seen != want[label]:
                        self.errors.append(f"{name}: port {port} {label} {seen}, "
                                           f"expected {want[label]}")
            missing = sum(summary["whole_missing"].values())
            if missing != sum(extra.values()):
                self.errors.append(f"{name}: {missing} packets missing, {sum(extra.values())} "
                                   f"discarded or spilled")
        errors, (model, _, _, log) = await check_backbone(bench, name, extra_counters=extra)
        self.errors += errors
        self.check_intended(name, model, log)

        # published sync state across each change
        starts = set(bench.watch.epoch_starts)
        for effect, old, new, synced in self.changes:
            if synced is None:
                continue
            before, after = synced
            synced_at = bench.watch.synced.at
            seen = (synced_at(effect + SLOT_LEAD - 1), synced_at(effect + SLOT_LEAD))
            report(tb, f"{name}: {old} to {new} in {effect}, published synced before and after",
                   seen)
            if seen != (int(before), int(after)):
                self.errors.append(f"{name}: {old} to {new} in {effect}: published synced {seen}, "
                                   f"expected {(int(before), int(after))}")
            if new == "master" and effect + SLOT_LEAD not in starts:
                self.errors.append(f"{name}: no epoch start published in {effect + SLOT_LEAD} on "
                                   f"entering master mode")
        finish(tb, self.errors)


async def mode_run(dut, seed, guarded):
    rows = ROWS if guarded else None
    bench = await backbone_bench(dut, seed, dts=DTS, cts=CTS, k=2, tol=16,
                                 permanence_ns=PERMANENCE_NS, rows=rows, mode=None)
    traffic = None
    if guarded:
        traffic = GuardedTraffic(bench)
        await traffic.setup()
    latency = await apb_latency(bench.tb, bench.apb)
    await bench.clear_irq()
    return ModeRun(bench, latency, traffic)


# scenarios

async def last_mark_before(run, mode):
    """Back to backbone, then to `mode` in the cycle after the due of mark 3,
    in mid-epoch. Backbone mode handles and sends the mark, and the engine
    takes it in the new mode."""
    back = run.slot_cycle(run.tb.cycle + 4000)
    run.plan(back)
    await run.change("backbone", back, synced=(True, False))
    due = back + 800
    change = due + 1 + EPOCH + DTS + 500
    run.plan(change)
    run.marks(1, [due, due + EPOCH, change - 1])
    run.sent_only.add(change - 1)
    await run.change(mode, change, synced=(True, True))


async def reenter_and_leave(run, back, mode):
    """Back to backbone mode in `back`, numbering from 1 again, then to `mode`
    in the due cycle of mark 3."""
    run.plan(back)
    await run.change("backbone", back, synced=(True, False))
    await run.expect_register(REGS.SYNC_LAST, 0, "SYNC_LAST after entering backbone mode")
    due = back + 800
    again = due + 1 + EPOCH + DTS + 500
    run.plan(again)
    run.marks(1, [due, due + EPOCH])

    # mark 3 falls due in the cycle the change takes effect
    run.marks(3, [again], [None])
    await run.change(mode, again, synced=(True, True))
    await last_mark_before(run, mode)


async def backbone_to_slave(run):
    """Backbone to slave with mark 4 waiting and a frame whose due is known
    in the cycle of the change, the next code judged by its window, back to
    backbone with the last number cleared, to slave again in the due cycle of
    a mark, and once more in the cycle after one."""
    tb = run.tb
    entry = await run.change("backbone")
    due = entry + 600
    run.marks(1, [due, due + EPOCH, due + 2 * EPOCH])

    # mark 4 waits at the change, frame 5 is judged by the new mode
    leave = due + 1 + 2 * EPOCH + DTS + 500
    run.plan(leave)
    run.marks(4, [leave + 200], [None])
    run.frames([(5, run.known_at(leave), "valid")])
    await run.change("slave", leave, synced=(True, True))
    run.frames([(6, leave + 1000, "valid")])

    # the next code arrives 40 cycles late at the engine, the one after it 20 early
    end = due + 1 + 3 * EPOCH
    await run.code(3, end + 40 - CODE_DELAY)
    epoch = run.epoch_now()
    await run.code(3, epoch.end - 20 - CODE_DELAY)

    # back to backbone, numbering from 1 again
    back = run.slot_cycle(tb.cycle + 2000)
    await reenter_and_leave(run, back, "slave")


async def backbone_to_master(run):
    """Backbone to master with mark 4 waiting and a frame whose due is known
    in the cycle of the change, master codes from the mark's counter, back to
    backbone, to master again in the due cycle of a mark, and once more in
    the cycle after one. MASTER is set with mark 2 waiting, which leaves the
    mode as it is, and the first change clears BACKBONE alone."""
    entry = await run.change("backbone")
    due = entry + 600
    run.marks(1, [due, due + EPOCH, due + 2 * EPOCH])
    await run.change("backbone_master", due + EPOCH - 200, synced=(True, True))

    # mark 4 waits at the change, frame 5 is judged by the new mode
    leave = due + 1 + 2 * EPOCH + DTS + 500
    run.plan(leave)
    run.marks(4, [leave + 200], [None])
    run.frames([(5, run.known_at(leave), "valid")])
    await run.change("master", leave, tc_flags=2, synced=(True, True))
    run.frames([(6, leave + 1000, "valid")])
    await run.code(2, leave + 2500, value=40)

    # back to backbone in mid-epoch of the master
    back = leave + 2 * EPOCH + DTS + 500
    await reenter_and_leave(run, back, "master")


async def slave_to_backbone(run):
    """Slave to backbone with a frame whose due is known in the cycle the
    change takes effect: it forms mark 1, an epoch mark because entry cleared
    the last number 2."""
    tb = run.tb
    entry = await run.change("backbone")
    due = entry + 600
    run.marks(1, [due, due + EPOCH])
    leave = due + 1 + EPOCH + DTS + 500
    run.plan(leave)
    await run.change("slave", leave, synced=(True, True))
    epoch = run.epoch_now()
    await run.code(3, epoch.end - 30 - CODE_DELAY)

    # the frame's due is known in the cycle of the change
    back = run.slot_cycle(tb.cycle + 2000)
    run.plan(back)
    first = run.known_at(back)
    run.frames([(1, first, "waiting")])
    run.marks_handled.append((first + run.offset, 1, "epoch"))
    await run.change("backbone", back, synced=(True, False))
    await run.expect_register(REGS.SYNC_LAST, 0, "SYNC_LAST after entering backbone mode")
    run.marks(2, [first + run.offset + EPOCH])
    await run.code(3, back + 1500, value=5)


async def master_to_backbone(run):
    """Master to backbone with a frame whose due is known in the cycle
    before the change: counted, no mark. MASTER stays set in backbone mode.
    The first marks after entry are 3, out of sequence, and 4."""
    entry = await run.change("backbone")
    due = entry + 600
    run.marks(1, [due, due + EPOCH])
    leave = due + 1 + EPOCH + DTS + 500
    run.plan(leave)
    await run.change("master", leave, tc_flags=1, synced=(True, True))

    # the frame's due is known in the cycle before the change
    back = leave + 2 * EPOCH + DTS + 500
    run.plan(back)
    run.frames([(9, run.known_at(back - 1), "valid")])
    await run.change("backbone_master", back, synced=(True, False))
    await run.expect_register(REGS.SYNC_LAST, 0, "SYNC_LAST after entering backbone mode")
    due = back + 1000
    run.marks(3, [due, due + EPOCH, due + 2 * EPOCH], ["out_of_sequence", "epoch", "epoch"])


async def slave_to_master(run):
    """Slave synchronized by codes to master in mid-epoch, with a sync frame
    known in the cycle of the change and a code received in master mode."""
    tb = run.tb
    first = tb.cycle + 300
    await run.code(3, first)
    await run.code(3, first + EPOCH)
    await run.code(3, first + 2 * EPOCH + 30)
    run.frames([(1, tb.cycle + 500, "valid")])

    change = run.slot_cycle(tb.cycle + 2000)
    run.plan(change)
    run.frames([(2, run.known_at(change), "valid")])
    await run.change("master", change, tc_flags=3, synced=(True, True))
    await run.code(1, change + 2000, value=9)
    run.frames([(3, change + 3000, "valid")])


async def master_to_slave(run):
    """Master to slave in mid-epoch: unsynchronized until the first code,
    which starts an epoch of the configured D_TS."""
    tb = run.tb
    entry = await run.change("master", tc_flags=1)
    run.frames([(1, entry + 1500, "valid")])
    change = entry + EPOCH + DTS + 500
    run.plan(change)
    await run.change("slave", change, synced=(True, False))
    await run.code(2, change + 1500)
    epoch = run.epoch_now()
    await run.code(2, epoch.end - 25 - CODE_DELAY)
    run.frames([(2, tb.cycle + 500, "valid")])


SCENARIOS = {
    "backbone_to_slave": (backbone_to_slave, 201),
    "backbone_to_master": (backbone_to_master, 202),
    "slave_to_backbone": (slave_to_backbone, 203),
    "master_to_backbone": (master_to_backbone, 204),
    "slave_to_master": (slave_to_master, 205),
    "master_to_slave": (master_to_slave, 206),
}


async def run_scenario(dut, name, guarded):
    scenario, seed = SCENARIOS[name]
    run = await mode_run(dut, seed + 10 * guarded, guarded)
    await scenario(run)
    await run.finish(name.replace("_", " ") + (" with guarded packets" if guarded else ""))


@cocotb.test()
async def test_backbone_to_slave(dut):
    await run_scenario(dut, "backbone_to_slave", guarded=False)


@cocotb.test()
async def test_backbone_to_master(dut):
    await run_scenario(dut, "backbone_to_master", guarded=False)


@cocotb.test()
async def test_slave_to_backbone(dut):
    await run_scenario(dut, "slave_to_backbone", guarded=False)


@cocotb.test()
async def test_master_to_backbone(dut):
    await run_scenario(dut, "master_to_backbone", guarded=False)


@cocotb.test()
async def test_slave_to_master(dut):
    await run_scenario(dut, "slave_to_master", guarded=False)


@cocotb.test()
async def test_master_to_slave(dut):
    await run_scenario(dut, "master_to_slave", guarded=False)


@cocotb.test()
async def test_guarded_backbone_to_slave(dut):
    await run_scenario(dut, "backbone_to_slave", guarded=True)


@cocotb.test()
async def test_guarded_backbone_to_master(dut):
    await run_scenario(dut, "backbone_to_master", guarded=True)


@cocotb.test()
async def test_guarded_slave_to_backbone(dut):
    await run_scenario(dut, "slave_to_backbone", guarded=True)


@cocotb.test()
async def test_guarded_master_to_backbone(dut):
    await run_scenario(dut, "master_to_backbone", guarded=True)


@cocotb.test()
async def test_guarded_slave_to_master(dut):
    await run_scenario(dut, "slave_to_master", guarded=True)


@cocotb.test()
async def test_guarded_master_to_slave(dut):
    await run_scenario(dut, "master_to_slave", guarded=True)


# reset in mid sync frame

# a reset shorter than the conversion, so that a frame in conversion at the
# reset would still be due to come out after it
RESET_EDGES = 2
HEAD_BEATS = 2
STALE_DUE = 150


async def reset_at(tb, cycle):
    """rst_n low from just after the edge of `cycle` for RESET_EDGES edges.
    Returns right after the release edge, so that a stimulus driven now is
    sampled in the first cycle after the reset, which is returned."""
    await to_cycle(tb, cycle)
    cocotb.start_soon(tb.reset(RESET_EDGES, wait_tables=False))
    await RisingEdge(tb.dut.rst_n)
    await RisingEdge(tb.dut.clk)
    return tb.cycle + 1


class ResetRun(ModeRun):
    """Resets that cut a sync frame, with a mark waiting and the frame before
    it still in conversion."""

    def __init__(self, bench, latency):
        super().__init__(bench, latency)
        self.slots = bench.slots

    def cut_by_reset(self, number, reset, tail):
        """Mark `number` waiting at a reset asserted after `reset`, frame
        `number` + 1 in conversion, and frame `number` + 2 cut after two
        beats, of which the MAC delivers the bytes `tail` from the first
        cycle after the reset. Returns the first cycle after the reset."""
        first = reset + RESET_EDGES + 2
        bench = self.bench
        self.frames([(number, first + STALE_DUE - self.offset, "waiting")])

        # frame in conversion, and the head of the cut frame behind it
        conversion = bench.frame(number + 1)
        head = bench.frame(number + 2)[:HEAD_BEATS * BEAT_BYTES]
        start = reset - 3 - FRAME_SPAN
        self.planned_reset = (reset, start, first + STALE_DUE, start + self.offset)
        offsets = line_pacing(SYNC_BEATS)
        offsets += [reset - 1 - start, reset - start]
        offsets += [first - start + o for o in line_pacing(len(tail) // BEAT_BYTES)]
        previous = self.sender

        async def send():
            await previous
            await bench.driver.send_burst([(conversion, False), (head + tail, False)], start,
                                          offsets)

        self.sender = cocotb.start_soon(send())
        return first

    async def first_access(self, first, write_first, permanence):
        """A write of PERMANENCE and a read of SYNC_LAST, the one named first
        set up in the first cycle after the reset, then a read of PERMANENCE."""
        tb = self.tb
        bench = self.bench
        value = nanoseconds(permanence)
        accesses = [(REGS.PERMANENCE, value), (REGS.SYNC_LAST, None)]
        if not write_first:
            accesses.reverse()
        accesses.append((REGS.PERMANENCE, None))
        done = []
        for address, data in accesses:
            read, error, cycle = await apb_access(tb, address, data)
            done.append(cycle)
            if error:
                self.errors.append(f"access to {address:#x} after the reset: pslverr")
            if address == REGS.SYNC_LAST and read != 0:
                self.errors.append(f"SYNC_LAST after the reset: {read:#x}, expected 0")
            if address == REGS.PERMANENCE and data is None and read != value:
                self.errors.append(f"PERMANENCE read after the write: {read:#x}, "
                                   f"expected {value:#x}")
        if done[0] != first + 1:
            self.errors.append(f"first access after the reset completed in {done[0]}, set up in "
                               f"{first}, expected {first + 1}")
        effect = bench.apb.last_write(REGS.PERMANENCE) + WRITE_TO_EFFECT
        bench.config_writes.append((effect, {"permanence": value}))
        self.offset = due_offset(value, 0, bench.config_at(effect).clock_rate)

    async def after_reset(self, first, write_first, permanence):
        """The accesses of the first cycles, then backbone mode and the slot
        settings again."""
        tb = self.tb
        bench = self.bench
        self.check_cut(first)
        bench.after_reset(first)
        self.marks_handled = []
        self.outcomes = []
        self.dropped = []
        await self.first_access(first, write_first, permanence)
        entry = await bench.set_mode("backbone")
        await configure_slots(tb, DTS, CTS, k=2, tol=16)
        bench.slots = self.slots
        _, _, stale, _ = self.planned_reset
        if entry >= stale:
            self.errors.append(f"backbone mode entered in {entry}, after the due {stale} of the "
                               f"mark cleared by the reset")
        if tb.links.release_cycle != first - 1:
            self.errors.append(f"reset released in {tb.links.release_cycle}, expected {first - 1}")

    def check_cut(self, first):
        """The stimulus as taken: the waiting frame known before the reset,
        the conversion frame's last beat three cycles before it, and two
        beats of the cut frame."""
        reset, start, stale, conversion = self.planned_reset
        frames = [f for f in self.bench.mac.frames if reset - 1000 <= f.first <= reset]
        cut = self.bench.mac.cut[-1] if self.bench.mac.cut else None
        lasts = [f.last for f in frames]
        if len(frames) != 2 or frames[0].last + KNOWN_DELAY >= reset or lasts[1] != reset - 3:
            self.errors.append(f"frames before the reset end in {lasts}, expected one known "
                               f"before {reset} and one ending in {reset - 3}")
        if cut is None or cut.cycles != [reset - 1, reset]:
            self.errors.append(f"cut frame beats {cut.cycles if cut else None}, expected "
                               f"{[reset - 1, reset]}")
        report(self.tb, "dues of the waiting mark and the frame in conversion, first cycle after "
               "the reset", (stale, conversion, first))

    async def check_segment(self, name, first, extra=None):
        """check_backbone, the intended outcomes, and no mark from the reset
        until the first mark of a frame begun after it."""
        tb = self.tb
        bench = self.bench
        await tb.clocks(EPOCH)
        await self.sender
        errors, (model, _, _, log) = await check_backbone(bench, name, extra_counters=extra)
        self.errors += errors
        self.check_intended(name, model, log)
        frames = bench.mac.since(first)
        if not frames or frames[0].first != first:
            self.errors.append(f"{name}: first beat after the reset taken in "
                               f"{frames[0].first if frames else None}, expected {first}")
        due = self.marks_handled[0][0]
        codes = sorted(c for c, *_ in tb.links.tc_received if c >= first)
        starts = [c for c in bench.watch.epoch_starts if c >= first]
        report(tb, f"{name}: first time-code and epoch start after the reset",
               (codes[:1], starts[:1]))
        if codes[:1] != [due + 1] or starts[:1] != [due + MARK_TO_PUBLISHED]:
            self.errors.append(f"{name}: first code {codes[:1]} and epoch start {starts[:1]} after "
                               f"the reset, expected {due + 1} and {due + MARK_TO_PUBLISHED}")


@cocotb.test()
async def test_reset_mid_sync_frame(dut):
    """Two resets, each with mark 3 waiting, frame 4 in conversion and frame
    5 cut after two beats. After the first the MAC delivers the cut frame's
    remaining 64 bytes, which form a valid sync frame of number 1, and after
    the second 64 bytes that are no sync frame. PERMANENCE is written and
    SYNC_LAST read in the first cycle after each reset."""
    bench = await backbone_bench(dut, 207, dts=DTS, cts=CTS, k=2, tol=16,
                                 permanence_ns=PERMANENCE_NS, mode=None)
    tb = bench.tb
    run = ResetRun(bench, await apb_latency(tb, bench.apb))
    await bench.clear_irq()
    entry = await run.change("backbone")
    due = entry + 600
    run.marks(1, [due, due + EPOCH])
    await tb.clocks(due + EPOCH - tb.cycle + 100)
    errors, _ = await check_backbone(bench, "before the first reset")
    run.errors += errors

    # the tail is a valid sync frame of its own
    reset = tb.cycle + 1000
    first = run.cut_by_reset(3, reset, bench.frame(1, length=64))
    await reset_at(tb, reset)
    await run.after_reset(first, write_first=False, permanence=2000.0)
    due = first + run.offset
    run.outcomes.append("waiting")
    run.marks_handled.append((due, 1, "epoch"))
    run.marks(2, [due + EPOCH])
    await run.check_segment("after a reset with a sync frame tail", first)

    # the tail is no sync frame
    reset = tb.cycle + 1000
    first = run.cut_by_reset(3, reset, bench.frame(1, ethertype=0x0800, length=64))
    await reset_at(tb, reset)
    await run.after_reset(first, write_first=True, permanence=3000.0)
    run.outcomes.append("not_sync")
    due = first + 200 + run.offset
    run.marks(1, [due, due + EPOCH])
    await run.check_segment("after a reset with a tail of another EtherType", first,
                          extra={"RX_IGNORED": 1})
    finish(tb, run.errors)
