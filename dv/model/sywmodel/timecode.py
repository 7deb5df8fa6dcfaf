from dataclasses import dataclass, field

from .backbone import mark_kind


@dataclass
class TimeCodeAction:
    kind: str
    ports: tuple = ()
    value: int = 0
    flags: int = 0


@dataclass
class TimeCodeUnit:
    """Time counter, forwarding rule and master generation.

    Ports are links 1 to n_links and the tunnel (n_links + 2)."""

    n_links: int
    counter: int = 0
    flags: int = 0
    master: bool = False
    backbone: bool = False
    last: int = 0
    tunnel_on: bool = False
    rx_enable: dict = field(default_factory=dict)
    tx_enable: dict = field(default_factory=dict)

    @property
    def tunnel_port(self):
        return self.n_links + 2

    def code_ports(self):
        return list(range(1, self.n_links + 1)) + [self.tunnel_port]

    def _tx_ports(self, exclude=None):
        ports = []
        for p in self.code_ports():
            if p == exclude or not self.tx_enable.get(p, True):
                continue
            if p == self.tunnel_port and not self.tunnel_on:
                continue
            ports.append(p)
        return tuple(ports)

    def receive(self, port, value, flags):
        if not self.rx_enable.get(port, True):
            return TimeCodeAction("disabled")
        if self.master or self.backbone:
            return TimeCodeAction("master_ignored")
        if value == (self.counter + 1) % 64:
            self.counter, self.flags = value, flags
            return TimeCodeAction("forward", self._tx_ports(port), value, flags)
        if value == self.counter:
            return TimeCodeAction("ignore")
        self.counter, self.flags = value, flags
        return TimeCodeAction("jump", (), value, flags)

    def receive_many(self, codes):
        """Codes of one cycle as (port, value, flags), in increasing port order
        with the tunnel last, one a cycle."""
        order = sorted(codes, key=lambda c: c[0])
        return [(offset, c[0], self.receive(*c)) for offset, c in enumerate(order)]

    def master_epoch(self, flags):
        self.counter = (self.counter + 1) % 64
        self.flags = flags
        return TimeCodeAction("send", self._tx_ports(), self.counter, flags)

    def set_backbone(self, on):
        if on and not self.backbone:
            self.last = 0
        self.backbone = on

    def mark(self, number, flags):
        """A mark in its due cycle. An epoch mark is sent one cycle later on
        every port with its transmit enable set."""
        number &= 0xFFFFFFFF
        kind = mark_kind(self.last, number)
        if kind == "duplicate":
            return TimeCodeAction("duplicate_mark")
        self.last = number
        self.counter, self.flags = number & 0x3F, flags & 3
        if kind == "epoch":
            return TimeCodeAction("send", self._tx_ports(), self.counter, self.flags)
        return TimeCodeAction("jump", (), self.counter, self.flags)
