import random
import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
for path in (DV / "model", DV / "tb"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from sywmodel import REGS  # noqa: E402
from sywtb import Scoreboard, Testbench  # noqa: E402


async def setup(dut, seed=1, rate=400.0):
    tb = Testbench(dut, seed=seed, rate=rate)
    await tb.start()
    await tb.flush_links()
    return tb, Scoreboard(tb), random.Random(seed)


def finish(tb, errors):
    for error in errors:
        tb.log.error(error)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


async def spill_checks(tb, summary, exact_dynamic=True):
    """Per-port SPILL counters against the model's static spills and the
    packets that vanished whole."""
    errors = []
    for port in range(1, tb.local_port + 1):
        counters = await tb.port_counters(port)
        static = summary["static_spills"].get(port, 0)
        dynamic = summary["whole_missing"].get(port, 0)
        if exact_dynamic and counters["SPILL"] != static + dynamic:
            errors.append(
                f"port {port}: SPILL {counters['SPILL']}, expected {static} from the model"
                f" and {dynamic} packets that never left"
            )
        # a packet the local node would drop may be spilled before it gets there
        high = static + dynamic + summary["ln_discards"].get(port, 0)
        if not exact_dynamic and not static <= counters["SPILL"] <= high:
            errors.append(f"port {port}: SPILL {counters['SPILL']} outside {static} to {high}")
        eep = summary["eep_link"].get(port, 0)
        if port <= tb.n and counters["EEP"] != eep:
            errors.append(f"port {port}: EEP {counters['EEP']}, expected {eep}")
    return errors


async def irq_watch(tb, bit):
    await tb.write(REGS.IRQ_STATUS, 0xFFFFFFFF)
    await tb.write(REGS.IRQ_ENABLE, bit)
