import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[3] / "sw" / "syw_regs.h"

# Backbone time names are added where the header lacks them. A header value
# that differs from these raises.
BACKBONE = {
    "SYW_CTRL_BACKBONE": 1 << 6,
    "SYW_SYNC_ETHERTYPE": 0x0C0,
    "SYW_SYNC_GROUP_LO": 0x0C4,
    "SYW_SYNC_GROUP_HI": 0x0C8,
    "SYW_SYNC_DOMAIN": 0x0CC,
    "SYW_PERMANENCE": 0x0D0,
    "SYW_CLOCK_RATE": 0x0D4,
    "SYW_SYNC_LAST": 0x0D8,
    "SYW_GCNT_SYNC_VALID": 51,
    "SYW_GCNT_SYNC_REJECTED": 52,
    "SYW_GCNT_SYNC_LATE": 53,
    "SYW_GCNT_SYNC_DUPLICATE": 54,
    "SYW_GCNT_SYNC_OVERLAP": 55,
    "SYW_GCNT_SYNC_MODE_DROP": 56,
    "SYW_GCNT_MARK_DUPLICATE": 57,
    "SYW_GCNT_MARK_OUT_OF_SEQ": 58,
    "SYW_IRQ_MARK_LATE": 1 << 18,
    "SYW_IRQ_SYNC_OVERLAP": 1 << 19,
}
GLOBAL_COUNTERS = 59

# name: (access, writable bits, reset value)
FIELDS = {
    "CTRL": ("RW", 0x7F, 0),
    "MAC_LOCAL_LO": ("RW", 0xFFFFFFFF, 0x00000001),
    "MAC_LOCAL_HI": ("RW", 0xFFFF, 0x0200),
    "VLAN": ("RW", 0x1FFFF, 0),
    "SYNC_ETHERTYPE": ("RW", 0xFFFF, 0x88B6),
    "SYNC_GROUP_LO": ("RW", 0xFFFFFFFF, 0x00000000),
    "SYNC_GROUP_HI": ("RW", 0xFFFF, 0x0300),
    "SYNC_DOMAIN": ("RW", 0xFF, 0),
    "PERMANENCE": ("RW", 0xFFFFFFFF, 0x27100000),
    "CLOCK_RATE": ("RW", 0x3FFFFFF, 0x6CCCCD),
    "SYNC_LAST": ("RO", 0, 0),
}
RESET = {name: reset for name, (_, _, reset) in FIELDS.items()}

_DEFINE = re.compile(r"#define\s+(\w+)(\(([\w\s,]*)\))?\s*(.*)$")
_NUMBER = re.compile(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b")


class RegisterMap:
    """Every macro of the register header, with the SYW_ prefix dropped.

    Function-like macros become Python functions. Any line that is not a
    comment, a guard or a define raises, so a header change is never half read.
    """

    def __init__(self, path=HEADER):
        self.path = Path(path)
        self._names = {}
        in_comment = False
        for number, raw in enumerate(self.path.read_text().splitlines(), 1):
            line = raw.strip()
            if in_comment:
                in_comment = "*/" not in line
                continue
            if not line:
                continue
            if line.startswith("/*"):
                in_comment = "*/" not in line
                continue
            if line.startswith(("#ifndef", "#endif")):
                continue
            match = _DEFINE.match(line)
            if not match:
                raise ValueError(f"{self.path}:{number}: cannot parse '{raw}'")
            name, _, args, body = match.groups()
            body = re.sub(r"/\*.*?\*/", "", body).strip()
            if not body:
                continue
            expr = _NUMBER.sub(r"\1", body)
            if args is not None:
                params = ", ".join(a.strip() for a in args.split(",") if a.strip())
                value = eval(f"lambda {params}: {expr}", self._names)
            else:
                value = eval(expr, self._names)
            self._names[name] = value
        self._add_backbone()

    def _add_backbone(self):
        for name, value in BACKBONE.items():
            if name in self._names and self._names[name] != value:
                raise ValueError(f"{self.path}: {name} is {self._names[name]:#x}, "
                                 f"the specification gives {value:#x}")
            self._names.setdefault(name, value)
        # a header without counters 51 to 58 still gets its count raised
        count = self._names.get("SYW_GCNT_COUNT")
        if count is not None and count < GLOBAL_COUNTERS:
            self._names["SYW_GCNT_COUNT"] = GLOBAL_COUNTERS

    def __getattr__(self, name):
        names = self.__dict__.get("_names", {})
        if "SYW_" + name in names:
            return names["SYW_" + name]
        raise AttributeError(name)

    def names(self):
        return [n[4:] for n in self._names if n.startswith("SYW_")]


REGS = RegisterMap()
