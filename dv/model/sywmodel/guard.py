from dataclasses import dataclass

from .routing import EEP


@dataclass
class GuardConfig:
    enabled: bool = False
    fail_open: bool = False
    depth: int = 4
    interval: int = 0
    max_len: int = 0
    overrun: int = 0

    @classmethod
    def from_registers(cls, ctrl, bucket, max_len, overrun):
        return cls(
            enabled=bool(ctrl & 1),
            fail_open=bool(ctrl >> 1 & 1),
            depth=bucket & 0xFF,
            interval=bucket >> 16 & 0xFFFF,
            max_len=max_len & 0xFFFF,
            overrun=overrun & 0xFFFF,
        )


class Guard:
    """Guard of one link port.

    Slot rules need the published row and synced state of the cycle in which
    the leading character is accepted or the packet is granted. The bucket
    refill phase is taken from the cycle in which the guard was turned on."""

    def __init__(self, port, config=None, enabled_cycle=0):
        self.port = port
        self.config = config or GuardConfig()
        self.tokens = self.config.depth
        self.refill_from = enabled_cycle

    def turn_on(self, cycle, config):
        self.config = config
        self.tokens = config.depth
        self.refill_from = cycle

    def _refill(self, cycle):
        interval = self.config.interval
        if interval == 0:
            return
        gained = (cycle - self.refill_from) // interval
        if gained:
            self.tokens = min(self.config.depth, self.tokens + gained)
            self.refill_from += gained * interval

    def allows(self, row):
        return bool(row >> (self.port - 1) & 1)

    def verdict(self, cycle, scheduled, synced, row):
        """Verdict on a leading character accepted in `cycle`: pass, slot,
        unsync or token."""
        if not self.config.enabled:
            return "pass"
        if scheduled:
            if not synced and not self.config.fail_open:
                return "unsync"
            if synced and not self.allows(row):
                return "slot"
        self._refill(cycle)
        if self.config.interval:
            if self.tokens == 0:
                return "token"
            self.tokens -= 1
        return "pass"

    def window_open(self, scheduled, synced, row):
        """Start window of a grant, from the mode, the published sync state
        and the published row of the cycle in which the grant takes effect."""
        if not self.config.enabled or not scheduled:
            return True
        if not synced:
            return self.config.fail_open
        return self.allows(row)

    def cut_length(self, chars):
        """Data characters and end marker of a packet after the length rule."""
        limit = self.config.max_len
        if self.config.enabled and limit and len(chars) > limit:
            return list(chars[:limit]), EEP, True
        return list(chars), None, False


GUARD_COUNTERS = {
    "slot": "GUARD_SLOT",
    "unsync": "GUARD_UNSYNC",
    "token": "GUARD_TOKEN",
    "length": "GUARD_LENGTH",
    "overrun": "GUARD_OVERRUN",
}
