import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[3] / "sw" / "syw_regs.h"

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

    def __getattr__(self, name):
        names = self.__dict__.get("_names", {})
        if "SYW_" + name in names:
            return names["SYW_" + name]
        raise AttributeError(name)

    def names(self):
        return [n[4:] for n in self._names if n.startswith("SYW_")]


REGS = RegisterMap()
