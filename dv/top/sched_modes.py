import cocotb

from sched_common import (
    WRITE_TO_EFFECT,
    WRITE_TO_GUARD_EFFECT,
    ApbWatch,
    SlotWatch,
    finish,
    report,
    setup,
)
from sched_guard import guards, mask, master_schedule, random_traffic, routes
from sywmodel import REGS

# leading characters this close to a mode change at the guards are not judged
MARGIN = 2


class Modes:
    """Mode bits in force by cycle, from the completion of each write. MASTER
    acts at the slot engine, the other bits at the guards."""

    def __init__(self, tb, apb, links):
        self.tb = tb
        self.apb = apb
        self.changes = []
        self.state = {"sched": True, "master": True}
        for port in links:
            self.state[("guard", port)] = True
            self.state[("open", port)] = port in (1, 2)
        self.history = [(0, dict(self.state))]

    async def ctrl(self, **fields):
        await self.tb.set_ctrl(**fields)
        for name, value in fields.items():
            delay = WRITE_TO_EFFECT if name == "master" else WRITE_TO_GUARD_EFFECT
            self._record(REGS.CTRL, {name: value}, delay)

    async def port(self, port, guard, fail_open):
        await self.tb.port_ctrl(port, guard=guard, fail_open=fail_open)
        self._record(REGS.PORT_CTRL(port), {("guard", port): guard, ("open", port): fail_open},
                     WRITE_TO_GUARD_EFFECT)

    def _record(self, address, fields, delay):
        effect = self.apb.last_write(address) + delay
        self.state.update(fields)
        self.history.append((effect, dict(self.state)))
        self.changes.append(effect)

    def at(self, cycle):
        current = self.history[0][1]
        for effect, state in self.history:
            if effect <= cycle:
                current = state
        return current

    def near_change(self, cycle):
        return any(abs(cycle - c) <= MARGIN for c in self.changes)


def expected_verdicts(tb, sb, watch, modes, links, start):
    """Expected verdict of every leading character from the modes in force
    and the published row and synced state of its cycle."""
    verdicts = {"pass": 0, "slot": 0, "unsync": 0, "unsure": 0}
    errors = []
    kept_missing = 0
    for entry in sb.expected.values():
        packet = entry.link_packet
        if entry.source not in links or packet is None or packet.lead_cycle is None:
            continue
        lead = packet.lead_cycle
        if lead < start:
            continue
        if modes.near_change(lead) or any(abs(lead - c) <= MARGIN for c, _ in watch.synced.changes()):
            verdicts["unsure"] += 1
            continue
        state = modes.at(lead)
        port = entry.source
        if not state[("guard", port)] or not state["sched"]:
            verdict = "pass"
        elif not watch.synced.at(lead):
            verdict = "pass" if state[("open", port)] else "unsync"
        else:
            verdict = "pass" if watch.allowed(port, lead) else "slot"
        verdicts[verdict] += 1
        if verdict != "pass" and entry.deliveries:
            errors.append(f"packet {entry.key}: lead in {lead} should be discarded ({verdict}), delivered")
        if verdict == "pass" and not entry.deliveries:
            kept_missing += 1
    return verdicts, kept_missing, errors


@cocotb.test()
async def test_mode_changes_in_traffic(dut):
    """Scheduling, master, guard and fail-open bits changed under random
    guarded traffic."""
    tb, sb, rng = await setup(dut, seed=111)
    watch = SlotWatch(dut)
    apb = ApbWatch(dut)
    errors = []
    links = list(range(1, tb.n + 1))
    await routes(tb)
    await guards(tb, links, fail_open=(1, 2))
    await master_schedule(tb, [mask(1, 2, 5), mask(3, 4), mask(1, 3, 5), mask(2, 4)])
    modes = Modes(tb, apb, links)
    await tb.clear_counters()
    start = tb.cycle
    traffic = cocotb.start_soon(random_traffic(tb, sb, rng, links, start + 70000))

    plan = [
        (6000, "ctrl", {"sched": False}),
        (6000, "ctrl", {"sched": True}),
        (6000, "port", (1, False, True)),
        (6000, "port", (1, True, True)),
        (6000, "ctrl", {"master": False}),
        (4000, "port", (3, True, True)),
        (4000, "port", (2, True, False)),
        (6000, "ctrl", {"master": True}),
        (6000, "port", (4, False, False)),
    ]
    master_effects = []
    for wait, kind, args in plan:
        await tb.clocks(wait)
        if kind == "ctrl":
            await modes.ctrl(**args)
            if "master" in args:
                master_effects.append((modes.changes[-1], args["master"]))
        else:
            await modes.port(*args)
    await traffic
    await tb.idle(timeout=100000)
    sb.check()
    errors += sb.errors

    verdicts, kept_missing, verdict_errors = expected_verdicts(tb, sb, watch, modes, links, start)
    errors += verdict_errors
    counters = await tb.global_counters()
    report(tb, "leading characters by expected verdict", verdicts)
    report(tb, "passed and not delivered", kept_missing)
    report(tb, "counters", {n: counters[n] for n in (
        "GUARD_SLOT", "GUARD_UNSYNC", "SPILL_WINDOW", "SPILL_TIMEOUT", "SLOT_SYNC_LOST",
        "SLOT_SYNC_GAINED")})
    unsure = verdicts["unsure"]
    for name, key in (("GUARD_SLOT", "slot"), ("GUARD_UNSYNC", "unsync")):
        if not verdicts[key] <= counters[name] <= verdicts[key] + unsure:
            errors.append(f"{name} {counters[name]}, expected {verdicts[key]} to {verdicts[key] + unsure}")
    spills = counters["SPILL_WINDOW"] + counters["SPILL_TIMEOUT"]
    if not kept_missing <= spills <= kept_missing + unsure:
        errors.append(f"{spills} window and timeout spills, {kept_missing} passed packets not delivered")
    if verdicts["unsync"] == 0 or verdicts["slot"] == 0:
        errors.append("the traffic did not reach both discard reasons")

    # master mode: synced falls when it is left and an epoch starts at once on entry
    for effect, on in master_effects:
        changes = [(c, v) for c, v in watch.synced.changes(effect - 2, effect + 80)]
        report(tb, f"synced after MASTER={int(on)} took effect in {effect}", changes)
        if not changes or changes[0][1] != int(on):
            errors.append(f"MASTER={int(on)} in {effect}: synced changes {changes}")
        if on:
            near = [c for c in watch.epoch_starts if effect <= c <= effect + 10]
            report(tb, "epoch start published after entering master mode", near)
            if not near:
                errors.append(f"no epoch start within 10 cycles of entering master mode in {effect}")
    finish(tb, errors)
