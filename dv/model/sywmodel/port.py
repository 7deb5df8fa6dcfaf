from .routing import EEP


class LinkInput:
    """Packets that a link input forms from the characters it accepts, with
    the EEPs it appends on a link error or stop.

    `cycle` is called once for every clock cycle in order, with the link's
    state in that cycle and the character accepted in it, if any. The EEP is
    owed at the error pulse or in the first cycle in which the link does not
    run, and only for a packet open at that moment. A character accepted in
    that cycle, or while the link does not run, comes after the EEP."""

    def __init__(self, running=True):
        self.running = running
        self.chars = []
        self.packets = []
        self.eeps = 0

    def cycle(self, char=None, running=True, error=False):
        stopped = self.running and not running
        self.running = running
        if (error or stopped) and self.chars:
            self.packets.append((self.chars, EEP))
            self.eeps += 1
            self.chars = []
        if char is None:
            return
        if char < 0x100:
            self.chars.append(char)
            return
        # an end marker with no data before it is an empty packet
        if self.chars:
            self.packets.append((self.chars, char))
        self.chars = []
