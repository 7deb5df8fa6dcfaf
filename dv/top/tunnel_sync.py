import cocotb
from cocotb.triggers import ClockCycles

from common import finish, setup
from sched_common import CODE_TO_ENGINE
from sywmodel import REGS
from sywmodel.slot import FRACTION, SlotConfig, run as slot_run

SLOTS = 16
WINDOW_K = 2
TRUE_SLOT = 2000
CONFIGURED_SLOT = 2500
EPOCH = SLOTS * TRUE_SLOT

SLOT_COUNTERS = {
    "SLOT_IRRELEVANT": "irrelevant",
    "SLOT_SYNC_LOST": "sync_lost",
    "SLOT_SYNC_GAINED": "sync_gained",
    "SLOT_RANGE": "range",
    "SLOT_EARLY": "early",
    "SLOT_LATE": "late",
}


async def synced(tb):
    return bool(await tb.read(REGS.STATUS) & REGS.STATUS_SYNCED)


async def running_dts(tb):
    whole = await tb.read(REGS.DTS_CUR_INT)
    fraction = await tb.read(REGS.DTS_CUR_FRAC)
    return whole * FRACTION + fraction


@cocotb.test()
async def test_resync_after_lost_code(dut):
    """A master with 2,000-cycle slots against a slave configured for 2,500.
    The true slot is 2,000 cycles rather than 10,000 to keep the run short,
    with C_TS, K and one code per epoch unchanged. The slave's epochs
    drift off the codes, three irrelevant codes end its synchronization, the
    code after the third is lost, and the next one is out of sequence.
    Equation 5 must then measure dt from that code, which gives the true
    slot, and not from the third irrelevant code, which gives three slots."""
    tb, sb, rng = await setup(dut, seed=91)
    errors = []
    await tb.write(REGS.DTS_FRAC, 0)
    await tb.write(REGS.DTS_INT, CONFIGURED_SLOT)
    await tb.write(REGS.CTS, SLOTS)
    await tb.write(REGS.K, WINDOW_K)
    await tb.clear_counters()

    # codes 1 to 7 every epoch, code 5 lost
    plan = [(value, value - 1) for value in range(1, 8) if value != 5]
    start = tb.cycle + 200
    checkpoints = {4: "after the third irrelevant code", 6: "after the out-of-sequence code"}
    for value, epochs in plan:
        target = start + epochs * EPOCH
        await ClockCycles(tb.dut.clk, target - tb.cycle)
        tb.links.time_code(1, value, 0)
        await ClockCycles(tb.dut.clk, 2)
        if value == 1:
            await ClockCycles(tb.dut.clk, 100)
            if not await synced(tb):
                errors.append("not synchronized after the first code")
        if value in checkpoints:
            await ClockCycles(tb.dut.clk, 100)
            state = await synced(tb)
            dts = await running_dts(tb)
            tb.log.info(f"{checkpoints[value]}: SYNCED {int(state)}, running D_TS {dts / FRACTION}")
            if state:
                errors.append(f"STATUS.SYNCED set {checkpoints[value]}")
    await ClockCycles(tb.dut.clk, 100)

    # expected values from the slot model, fed with the arrival cycles
    arrivals = [(cycle, value) for cycle, link, value, _ in tb.links.tc_sent if link == 1]
    tb.log.info(f"codes arrived at {[(c - arrivals[0][0], v) for c, v in arrivals]}")
    codes = []
    previous = 0
    for cycle, value in arrivals:
        kind = "seq" if value == (previous + 1) % 64 else "jump"
        codes.append((cycle + CODE_TO_ENGINE, kind))
        previous = value
    config = SlotConfig(dts=CONFIGURED_SLOT * FRACTION, cts=SLOTS, k=WINDOW_K)
    engine = slot_run(codes, tb.cycle, config)
    model_counts = engine.counts()
    tb.log.info(f"model: D_TS {engine.dts / FRACTION}, synced {engine.synced}, events {model_counts}")
    if engine.dts != TRUE_SLOT * FRACTION or not engine.synced:
        errors.append(f"model gives D_TS {engine.dts / FRACTION}, synced {engine.synced}")

    state = await synced(tb)
    dts = await running_dts(tb)
    whole = await tb.read(REGS.DTS_CUR_INT)
    fraction = await tb.read(REGS.DTS_CUR_FRAC)
    tb.log.info(f"after the resynchronizing code: SYNCED {int(state)}, DTS_CUR_INT {whole}, "
                f"DTS_CUR_FRAC {fraction}")
    if not state:
        errors.append("STATUS.SYNCED clear after the code that follows the out-of-sequence code")
    if dts != engine.dts:
        errors.append(
            f"running D_TS {dts / FRACTION} cycles, expected {engine.dts / FRACTION}"
            f" (three slots would give {3 * TRUE_SLOT}, two {2 * TRUE_SLOT})"
        )
    counters = await tb.global_counters()
    for name, key in SLOT_COUNTERS.items():
        tb.log.info(f"{name} {counters[name]}, model {model_counts.get(key, 0)}")
        if counters[name] != model_counts.get(key, 0):
            errors.append(f"{name} {counters[name]}, model {model_counts.get(key, 0)}")
    jumps = sum(kind == "jump" for _, kind in codes)
    tb.log.info(f"TC_OUT_OF_SEQ {counters['TC_OUT_OF_SEQ']}, expected {jumps}")
    if counters["TC_OUT_OF_SEQ"] != jumps:
        errors.append(f"TC_OUT_OF_SEQ {counters['TC_OUT_OF_SEQ']}, expected {jumps}")
    finish(tb, errors)
