from dataclasses import dataclass, field

from .routing import LOGICAL_FIRST

CLASSES = 4
SEARCH = 8
GROUP = 6
MAP_ENTRIES = 256

# registers of per-protocol guarding, by the interface specification
PORT_CTRL_PER_PROTOCOL = 1 << 4
PORT_CTRL_LA_TWO = 1 << 5
GUARD_MAP_VALID = 1 << 2
GCNT_GUARD_CLASS = 49
GCNT_GUARD_UNCLASSIFIED = 50


def guard_map_address(identifier):
    return 0x3400 + 4 * identifier


def class_word_address(row, word):
    return 0x2400 + 0x10 * row + 4 * word


def class_counter_address(link):
    return 0xC00 + 8 * (link - 1)


def unclassified_counter_address(link):
    return 0xC04 + 8 * (link - 1)


def class_words(n_links):
    return (n_links + GROUP - 1) // GROUP


def group_of(link):
    return (link - 1) // GROUP


def pack_class_words(masks, n_links):
    """Class mask words of one row from {link: 4-bit mask}. Links above
    `n_links` are not stored."""
    words = [0] * class_words(n_links)
    for link, value in masks.items():
        if 1 <= link <= n_links:
            words[group_of(link)] |= (value & 0xF) << (4 * ((link - 1) % GROUP))
    return words


def unpack_class_words(words, n_links):
    return {
        link: words[group_of(link)] >> (4 * ((link - 1) % GROUP)) & 0xF
        for link in range(1, n_links + 1)
        if group_of(link) < len(words)
    }


@dataclass
class GuardProtocolMap:
    """Guard protocol map: 256 entries of {valid, class}, not valid after
    reset. A write takes effect for the next lookup."""

    entries: dict = field(default_factory=dict)

    def write(self, identifier, word):
        self.entries[identifier & 0xFF] = word & 7

    def set(self, identifier, cls, valid=True):
        self.write(identifier, self.word(cls, valid))

    @staticmethod
    def word(cls, valid=True):
        return cls & 3 | valid << 2

    def read(self, identifier):
        return self.entries.get(identifier & 0xFF, 0)

    def lookup(self, identifier):
        """Class of an identifier, or None when its entry is not valid."""
        word = self.read(identifier)
        return word & 3 if word & GUARD_MAP_VALID else None

    def reset(self):
        self.entries.clear()


@dataclass
class Header:
    """Where the header rule found the protocol identifier.

    `index` is the position of the identifier, or of the character that
    settled the packet as unclassified. `reason` is "end" for an end marker
    before the identifier, "bound" when character 7 is not the identifier,
    and "open" while more characters are needed."""

    identifier: int = None
    index: int = None
    reason: str = None

    @property
    def found(self):
        return self.identifier is not None

    @property
    def settled(self):
        return self.found or self.reason in ("end", "bound")


def find_identifier(chars, la_two=False):
    """Header rule on the characters of a per-protocol packet as accepted,
    the leading one first, an inserted EEP included."""
    stage = "path"
    for index, char in enumerate(chars[:SEARCH]):
        if char >= 0x100:
            return Header(index=index, reason="end")
        if stage == "path" and char >= LOGICAL_FIRST:
            stage = "second" if la_two else "identifier"
        elif stage == "second":
            stage = "identifier"
        elif stage == "identifier":
            return Header(identifier=char, index=index)
        if index == SEARCH - 1:
            return Header(index=index, reason="bound")
    return Header(reason="open")


@dataclass
class Classification:
    cls: int = None
    reason: str = None
    identifier: int = None
    index: int = None

    @property
    def classified(self):
        return self.cls is not None


def classify(chars, la_two, guard_map):
    """Class of a per-protocol packet, or why it is unclassified: "end",
    "bound" or "unmapped". Returns None while the header is still open."""
    header = find_identifier(chars, la_two)
    if not header.settled:
        return None
    if not header.found:
        return Classification(reason=header.reason, index=header.index)
    cls = guard_map.lookup(header.identifier)
    if cls is None:
        return Classification(reason="unmapped", identifier=header.identifier, index=header.index)
    return Classification(cls=cls, identifier=header.identifier, index=header.index)
