from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge

from common import finish, setup
from sywmodel import LinkInput
from sywtb import EEP, EOP
from tunnel_common import link_packets

SOURCE = 2
ADDRESS = 40
TARGET = 1
GAP = 150


@dataclass
class Step:
    char: int = None
    running: bool = True
    error: bool = False


def run(*chars):
    return [Step(c) for c in chars]


def down(*chars):
    return [Step(c, running=False) for c in chars]


def pulse(char=None, running=True):
    return [Step(char, running, error=True)]


def gap():
    """Idle cycles that let the output drain at the link rate, so that the
    input has room for the next character planned in a given cycle."""
    return run(*[None] * GAP)


class ScriptedCodec:
    """Codec of one link that goes on offering characters while its link does
    not run, as the Codec interface section allows.

    Each step gives the link state of one cycle and a character to offer. A
    step with a character lasts until the character is accepted, and its
    error pulse is given in the first cycle only. The codec bank drives the
    vectors, so the codec hooks into its per-cycle work and overlays its own
    bits."""

    def __init__(self, tb, link):
        self.bank = tb.links
        self.dut = tb.dut
        self.link = link
        self.bit = 1 << (link - 1)
        self.steps = deque()
        self.step = None
        self.driven = None
        self.log = []
        sample = self.bank._sample
        prepare = self.bank._prepare

        def sampled(cycle):
            self._sample(cycle)
            sample(cycle)

        def prepared(cycle):
            self._choose()
            prepare(cycle)
            self._drive()

        self.bank._sample = sampled
        self.bank._prepare = prepared
        self.bank.stay_awake()

    def play(self, steps):
        self.steps.extend(steps)

    @property
    def busy(self):
        return self.step is not None or bool(self.steps)

    def _sample(self, cycle):
        if self.driven is None:
            return
        running, error, char = self.driven
        taken = char is not None and bool(int(self.dut.s_link_ready.value) & self.bit)
        self.log.append((cycle, running, error, char if taken else None))
        if self.step is not None and (taken or self.step.char is None):
            self.step = None

    def _choose(self):
        bank = self.bank
        if self.step is None and self.steps:
            self.step = self.steps.popleft()
            if self.step.error:
                bank.error_pulse |= self.bit
        if self.step is not None:
            bank.running = bank.running | self.bit if self.step.running else bank.running & ~self.bit

    def _drive(self):
        bank = self.bank
        char = self.step.char if self.step is not None else None
        if char is not None:
            shift = 9 * (self.link - 1)
            bank._s_valid |= self.bit
            bank._s_data = bank._s_data & ~(0x1FF << shift) | char << shift
            bank._write("s_link_valid", bank._s_valid)
            bank._write("s_link_data", bank._s_data)
        running = bool(bank._written["link_running"] & self.bit)
        error = bool(bank._written["link_error"] & self.bit)
        self.driven = (running, error, char)

    async def finished(self, limit=5000):
        for _ in range(limit):
            if not self.busy:
                return []
            await RisingEdge(self.dut.clk)
        return [f"link {self.link}: {self.step.char if self.step else None} not accepted within "
                f"{limit} cycles, {len(self.steps)} steps behind it"]


def expected_outputs(tb, log):
    """Packets at every output and the EEPs counted at the source, from the
    model's input rule applied to what was accepted in each cycle."""
    port = LinkInput()
    for _, running, error, char in log:
        port.cycle(char, running, error)
    outputs = {}
    for chars, end in port.packets:
        result = tb.router.route(SOURCE, chars[0])
        for target in result.ports:
            outputs.setdefault(target, []).append((tb.router.output_chars(chars, result), end))
    return outputs, port.eeps, port.packets


async def check_outputs(tb, log, want_packets, want_eeps):
    errors = []
    outputs, eeps, packets = expected_outputs(tb, log)
    if packets != want_packets or eeps != want_eeps:
        errors.append(f"testbench: the model forms {packets} with {eeps} EEPs, the case expects "
                      f"{want_packets} with {want_eeps}")

    # every link output, in order
    for link in range(1, tb.n + 1):
        seen = [(chars, end) for chars, end, _ in link_packets(tb, link)]
        want = [(list(chars), end) for chars, end in outputs.get(link, [])]
        if seen != want:
            errors.append(f"output {link}: {fmt(seen)}, expected {fmt(want)}")

    # nothing at the local node beyond the beat owed after reset
    for stream in range(len(tb.ln_rx)):
        for data, end, _ in tb.ln_received(stream):
            if data == b"\x00" and end == EEP:
                continue
            errors.append(f"local node stream {stream}: packet {list(data)} end {end:#x}")
    for data, user, _ in tb.mac_tx.frames():
        if not (user and data == b"\x00"):
            errors.append(f"MAC: frame of {len(data)} bytes")

    counter_errors, _ = await tb.expect_counters({"EEP_LINK": eeps})
    errors += counter_errors
    for number in range(1, tb.local_port + 1):
        counters = await tb.port_counters(number)
        want = {"SPILL": 0, "EEP": eeps if number == SOURCE else 0, "GUARD": 0, "DRAIN": 0}
        for name, value in want.items():
            if counters[name] != value:
                errors.append(f"port {number} {name}: {counters[name]}, expected {value}")
    return errors


def fmt(packets):
    return " ".join(f"[{' '.join(str(c) for c in chars)} {'EOP' if end == EOP else 'EEP'}]"
                    for chars, end in packets) or "nothing"


def accepted_in(log, char, state):
    """Whether `char` was accepted in a cycle of the given kind: the first
    cycle in which the link does not run ("fall"), a later one ("down") or
    the cycle of an error pulse ("pulse")."""
    previous = True
    for _, running, error, accepted in log:
        kind = "pulse" if error else "fall" if previous and not running else None if running else "down"
        previous = running
        if accepted == char and kind == state:
            return True
    return False


async def play_case(dut, seed, steps, want_packets, want_eeps, probes=()):
    tb, _, _ = await setup(dut, seed=seed)
    await tb.set_route(ADDRESS, [TARGET])
    codec = ScriptedCodec(tb, SOURCE)
    codec.play(steps)
    errors = await codec.finished()
    await tb.clocks(100)
    await tb.idle(timeout=20000, quiet=200)
    tb.log.info("accepted: " + " ".join(
        f"{c}@{cycle}{'' if r else ' down'}{' error' if e else ''}" for cycle, r, e, c in codec.log
        if c is not None or e or not r))
    for text, char, state in probes:
        if not accepted_in(codec.log, char, state):
            errors.append(f"testbench: {text} was not accepted as planned")
    errors += await check_outputs(tb, codec.log, want_packets, want_eeps)
    finish(tb, errors)


@cocotb.test()
async def test_stop_open_packet(dut):
    """Link 2 stops after 40 and 1 and drops the rest of that packet. While it
    is stopped its codec offers the next packet, whose 40 is accepted, and
    the rest follows once the link runs again."""
    steps = run(40, 1) + down(None, None, 40, None, None) + run(5, 6, 7, 8, EOP)
    want = [([40, 1], EEP), ([40, 5, 6, 7, 8], EOP)]
    await play_case(dut, 151, steps, want, 1, [("the 40 while stopped", 40, "down")])


@cocotb.test()
async def test_stop_between_packets(dut):
    """Link 2 stops between packets and delivers a whole packet while stopped."""
    steps = run(40, 1, 2, 3, 4, EOP) + down(None, None, 40, 5, 6, 7, 8, EOP, None) + run(None)
    want = [([40, 1, 2, 3, 4], EOP), ([40, 5, 6, 7, 8], EOP)]
    await play_case(dut, 152, steps, want, 0, [("the end marker while stopped", EOP, "down")])


@cocotb.test()
async def test_stop_character_at_fall(dut):
    """A character accepted in the first cycle in which the link does not run
    starts the new packet, and an end marker accepted there is an empty
    packet."""
    steps = run(40, 1) + down(40, 5, 6) + run(7, 8, EOP)
    steps += gap() + run(40, 2) + down(EOP, None, None) + run(None, 40, 3, EOP)
    want = [([40, 1], EEP), ([40, 5, 6, 7, 8], EOP), ([40, 2], EEP), ([40, 3], EOP)]
    await play_case(dut, 153, steps, want, 2, [
        ("the 40 in the cycle of the fall", 40, "fall"),
        ("the end marker in the cycle of the fall", EOP, "fall"),
    ])


@cocotb.test()
async def test_error_mid_packet(dut):
    """Error pulses: in mid packet with the rest withdrawn, with a character
    accepted in the cycle of the pulse, in the cycle of a stop, inside a
    packet started while the link does not run, and between packets."""
    steps = run(40, 1, 2) + pulse() + run(None, 40, 5, EOP)
    steps += gap() + run(40, 3) + pulse(40) + run(6, 7, EOP)
    steps += gap() + run(40, 4) + pulse(running=False) + down(None) + run(None, 40, 8, EOP)
    steps += gap() + down(None, 40, 9) + pulse(running=False) + down(None) + run(None, 40, 10, EOP)
    steps += gap() + run(40, 11, EOP) + pulse() + run(40, 12, EOP)
    want = [
        ([40, 1, 2], EEP), ([40, 5], EOP),
        ([40, 3], EEP), ([40, 6, 7], EOP),
        ([40, 4], EEP), ([40, 8], EOP),
        ([40, 9], EEP), ([40, 10], EOP),
        ([40, 11], EOP), ([40, 12], EOP),
    ]
    await play_case(dut, 154, steps, want, 4, [
        ("the 40 in the cycle of a pulse", 40, "pulse"),
        ("the 9 while stopped", 9, "down"),
    ])
