from dataclasses import dataclass, field

from sywmodel import TunnelTxChecker
from sywmodel.routing import EEP, EOP, LOGICAL_FIRST


@dataclass
class Expected:
    source: int
    sequence: int
    chars: list
    result: object
    link_packet: object = None
    end: int = EOP
    deliveries: dict = field(default_factory=dict)

    @property
    def key(self):
        return (self.source, self.sequence)


@dataclass
class Observed:
    port: int
    chars: list
    end: int
    stopped: bool = False
    cycle: int = None


class Scoreboard:
    """Checks what leaves the block against the reference model.

    Every packet carries its source port and a sequence number right after
    its address, so an observed packet names the packet it came from. The
    checks are: the data and end marker equal the model's, no packet leaves
    one destination twice, packets of one source leave one output in order,
    and every packet that is missing is covered by a counter."""

    def __init__(self, tb):
        self.tb = tb
        self.expected = {}
        self.sequence = {}
        self.errors = []
        self.observed = []
        self.unknown = []
        self.reset_eeps = {}
        self.unnamed_partial = {}
        # optional filter from a test that models the guards: whether a
        # packet's leading character may pass its slot check
        self.may_leave = None
        self.tunnel_checker = TunnelTxChecker(tb.tunnel, tb.n)

    def payload(self, source, address, length, rng, delete_path=True):
        seq = self.sequence.get(source, 0)
        self.sequence[source] = seq + 1
        body = [source, seq >> 8 & 0xFF, seq & 0xFF]
        body += [rng.randrange(256) for _ in range(max(0, length - 3))]
        return seq, [address] + body

    def add(self, source, sequence, chars, end=EOP, link_packet=None, running=None):
        result = self.tb.router.route(source, chars[0], running)
        entry = Expected(source, sequence, list(chars), result, link_packet, end)
        self.expected[entry.key] = entry
        return entry

    def send_link(self, link, address, length, rng, end=EOP):
        seq, chars = self.payload(link, address, length, rng)
        packet = self.tb.links.send(link, chars + [end], tag=(link, seq))
        return self.add(link, seq, chars, end, packet)

    # observation
    def _identify(self, chars):
        offset = 1 if chars and chars[0] >= LOGICAL_FIRST else 0
        if len(chars) < offset + 3:
            return None
        return (chars[offset], chars[offset + 1] << 8 | chars[offset + 2])

    def observe(self, port, chars, end, stopped=False, cycle=None):
        if not chars and end == EEP and not stopped:
            self.reset_eeps[port] = self.reset_eeps.get(port, 0) + 1
            return
        if not chars and stopped:
            return
        key = self._identify(chars)
        entry = self.expected.get(key)
        if entry is None and end == EEP and not stopped:
            entry = self._cut_short(port, chars, cycle)
        if entry is None and stopped and key is None:
            # an output that stopped after fewer characters than the packet's
            # name carries: drained, and counted against DRAIN as partial
            self.unnamed_partial[port] = self.unnamed_partial.get(port, 0) + 1
            return
        if entry is None:
            self.unknown.append((port, chars, end, stopped))
            self.errors.append(
                f"output {port}: packet of {len(chars)} characters {chars[:6]} not sent by the test"
            )
            return
        if port in entry.deliveries:
            self.errors.append(f"output {port}: packet {key} delivered twice")
            return
        entry.deliveries[port] = Observed(port, list(chars), end, stopped, cycle)

    def _cut_short(self, port, chars, cycle=None):
        """A link error can end a packet before its sequence number has
        arrived, so the packet cannot name itself. It is matched by content
        against the packets cut at their source that may leave at this port.

        Another packet can leave with the same content, such as a second one
        cut after the same address or a looped packet cut by a lost frame. So
        a candidate whose leading character was accepted after the output
        packet began, or which the guard model discards, is passed over."""
        for entry in self.expected.values():
            packet = entry.link_packet
            if packet is None or packet.cut is None or port in entry.deliveries:
                continue
            data, _, exists = self.sent_form(entry)
            if not exists or entry.result.spilled or port not in entry.result.ports:
                continue
            if cycle is not None and packet.lead_cycle >= cycle:
                continue
            if self.may_leave is not None and not self.may_leave(entry):
                continue
            if self.tb.router.output_chars(data, entry.result) == chars:
                return entry
        return None

    def collect(self):
        tb = self.tb
        for sink in tb.links.sinks:
            for packet in sink.packets:
                self.observe(sink.link, packet.chars, packet.end, packet.stopped, packet.first_cycle)
            sink.packets.clear()
        for stream in range(len(tb.ln_rx)):
            for data, end, frame in tb.ln_received(stream):
                if len(data) == 1 and data[0] == 0 and end == EEP:
                    self.reset_eeps[(tb.local_port, stream)] = (
                        self.reset_eeps.get((tb.local_port, stream), 0) + 1
                    )
                    continue
                key = self._identify(list(data))
                self.observe(tb.local_port, list(data), end)
                entry = self.expected.get(key)
                if entry is not None and len(data) >= 2:
                    valid, want = tb.pid_map.entry(data[1])
                    if not valid or want != stream:
                        self.errors.append(
                            f"local node: packet {key} on stream {stream}, map gives {valid, want}"
                        )
        for data, user, _ in tb.mac_tx.frames():
            if user:
                if len(data) == 1 and data[0] == 0:
                    self.reset_eeps[tb.tunnel_port] = self.reset_eeps.get(tb.tunnel_port, 0) + 1
                    self.tunnel_checker.reset()
                else:
                    self.errors.append(f"MAC: frame of {len(data)} bytes with tuser set")
                continue
            self.tunnel_checker.frame(data)
        for source, chars, end, _ in self.tunnel_checker.packets:
            key = self._identify(chars)
            entry = self.expected.get(key)
            if entry is not None and entry.source != source:
                self.errors.append(f"tunnel: packet {key} carries source port {source}")
            self.observe(tb.tunnel_port, chars, end)
        self.tunnel_checker.packets.clear()
        self.errors += self.tunnel_checker.errors
        self.tunnel_checker.errors = []

    # expected values
    def sent_form(self, entry):
        """Data characters the router accepted, their end marker, and whether
        the packet exists at all from the router's point of view."""
        packet = entry.link_packet
        if packet is None or packet.cut is None:
            return entry.chars, entry.end, True
        accepted = [c for _, c in packet.accepted if c < 0x100]
        if not accepted:
            return [], None, False
        return accepted, EEP, True

    def check(self):
        """Compares deliveries with the model. Returns a summary of what is
        missing, for the counter checks."""
        self.collect()
        router = self.tb.router
        summary = {
            "static_spills": {},
            "whole_missing": {},
            "partial": {},
            "unnamed_partial": dict(self.unnamed_partial),
            "member_missing": {},
            "eep_link": {},
            "ln_discards": {},
            "delivered": 0,
            "reasons": {},
        }
        for port, count in self.unnamed_partial.items():
            summary["partial"][port] = summary["partial"].get(port, 0) + count
        self.unnamed_partial = {}
        order = {}
        for entry in sorted(self.expected.values(), key=lambda e: e.key):
            chars, end, exists = self.sent_form(entry)
            result = entry.result
            if not exists:
                if entry.deliveries:
                    self.errors.append(f"packet {entry.key}: abandoned before its address, seen")
                continue
            if entry.link_packet is not None and entry.link_packet.cut is not None:
                summary["eep_link"][entry.source] = summary["eep_link"].get(entry.source, 0) + 1
            if result.spilled:
                summary["static_spills"][entry.source] = (
                    summary["static_spills"].get(entry.source, 0) + 1
                )
                summary["reasons"][result.reason] = summary["reasons"].get(result.reason, 0) + 1
                for port in entry.deliveries:
                    self.errors.append(
                        f"packet {entry.key} to {chars[0]} should spill ({result.reason}), left at {port}"
                    )
                continue
            want = router.output_chars(chars, result)
            allowed = set(result.ports)
            silent = set()
            local = self.tb.local_port
            outcome = self.tb.pid_map.outcome(want) if local in allowed else "deliver"
            if outcome != "deliver":
                silent.add(local)
            if outcome == "discard" and (result.kind != "group" or not entry.deliveries):
                # a group packet that left at no member is taken to have gone
                # to the local node, and LN_PID_DROP must then account for it
                summary["ln_discards"][entry.source] = summary["ln_discards"].get(entry.source, 0) + 1
            if not want and not entry.deliveries:
                # cut right after a deleted address, so it leaves as a lone
                # EEP, which observe() books with the EEPs owed after reset
                lone = [port for port in sorted(allowed - silent) if self.reset_eeps.get(port, 0) > 0]
                for port in lone[:1] if result.kind == "group" else lone:
                    self.reset_eeps[port] -= 1
                    entry.deliveries[port] = Observed(port, [], EEP)
            for port, seen in entry.deliveries.items():
                if port not in allowed:
                    self.errors.append(f"packet {entry.key}: left at {port}, route {result}")
                    continue
                if port in silent:
                    self.errors.append(f"packet {entry.key}: left at {port}, the local node drops it ({outcome})")
                    continue
                if seen.stopped:
                    if seen.chars != want[: len(seen.chars)]:
                        self.errors.append(f"packet {entry.key}: partial data at {port} differs")
                    summary["partial"][port] = summary["partial"].get(port, 0) + 1
                    continue
                if seen.chars != want or seen.end != end:
                    self.errors.append(
                        f"packet {entry.key} at {port}: {len(seen.chars)} chars end {seen.end:#x}, "
                        f"expected {len(want)} chars end {end:#x}"
                        + (f", first difference at {first_difference(seen.chars, want)}")
                    )
                    continue
                summary["delivered"] += 1
                last = order.get((entry.source, port))
                if last is not None and entry.sequence < last and entry.source != self.tb.tunnel_port:
                    self.errors.append(f"packet {entry.key} at {port} after a later one")
                order[(entry.source, port)] = max(entry.sequence, last or 0)
            if result.kind == "group":
                if len(entry.deliveries) > 1:
                    self.errors.append(f"group packet {entry.key} left at {sorted(entry.deliveries)}")
            if not entry.deliveries and not silent:
                summary["whole_missing"][entry.source] = summary["whole_missing"].get(entry.source, 0) + 1
            elif result.kind == "distribution":
                for port in allowed - set(entry.deliveries) - silent:
                    summary["member_missing"][port] = summary["member_missing"].get(port, 0) + 1
        return summary

    def missing(self, summary):
        return (
            sum(summary["whole_missing"].values())
            + sum(summary["partial"].values())
            + sum(summary["member_missing"].values())
        )


def first_difference(a, b):
    for i, (x, y) in enumerate(zip(a, b)):
        if x != y:
            return i
    return min(len(a), len(b))


def guard_violations(entries, guarded, row_at, synced_at, scheduled=True):
    """Outside check of the guard invariant.

    From the ports, the testbench sees the cycle in which a leading character
    was accepted and the cycle in which the packet's first character became
    valid at an output. It cannot see the grant. So it checks that the
    published row allowed the port when the leading character was accepted
    (the slot check, exact) and that some cycle between acceptance and the
    first output character had an allowed row (the start window, a necessary
    condition only). A grant in a disallowed cycle inside an otherwise allowed
    interval is invisible here and is left to the bound checker at the
    crossbar entry. `row_at` and `synced_at` give the published row and sync
    state from the slot model."""
    errors = []
    if not scheduled:
        return errors
    for entry in entries:
        packet = entry.link_packet
        if entry.source not in guarded or packet is None or packet.lead_cycle is None:
            continue
        lead = packet.lead_cycle
        bit = 1 << (entry.source - 1)
        for port, seen in entry.deliveries.items():
            if not synced_at(lead):
                continue
            if not row_at(lead) & bit:
                errors.append(f"packet {entry.key}: leading character accepted at {lead} outside an allowed slot, left at {port}")
                continue
            end = seen.cycle if seen.cycle is not None else lead
            if not any(row_at(c) & bit for c in range(lead + 1, end + 1)):
                errors.append(f"packet {entry.key}: no allowed cycle between {lead} and {end}")
    return errors
