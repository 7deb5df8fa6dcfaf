#!/usr/bin/env python3
import argparse
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

from operators import OPERATORS, sites, tokenize

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
COLUMNS = ("id", "draw", "unit", "file", "line", "class", "operator", "old", "new", "test", "ci", "status")
HEADING = (
    "# Deliberate test bugs, drawn by dv/mutants/draw.py. Every row is a one-line fault that"
    " run.py plants in a copy of rtl/ under build/mutants/<id>/, never in rtl/ itself."
)

# unit of each file and the test that must catch its faults
UNITS = (
    (
        "syw_port_in",
        "port_in",
        "dv/units/port_route/test_port_route.py::test_port_in"
        " dv/units/port_route/test_port_route.py::test_port_in_per_protocol",
    ),
    ("syw_route", "route", "dv/units/port_route/test_port_route.py::test_route"),
    ("syw_fifo", "fifo", "dv/units/port_route/test_port_route.py::test_fifo"),
    ("syw_ram_", "ram", "dv/units/port_route/test_port_route.py::test_ram"),
    ("syw_rr_arb", "rr_arb", "dv/units/xbar/test_xbar.py"),
    ("syw_guard", "guard", "dv/units/guard/test_guard.py"),
    ("syw_classifier", "classifier", "dv/units/classifier/test_classifier.py"),
    ("syw_slot", "slot", "dv/units/slot/test_slot.py::test_slot dv/units/slot/test_slot_ecc.py"),
    ("syw_xbar", "xbar", "dv/units/xbar/test_xbar.py"),
    ("syw_tcode", "tcode", "dv/units/tcode/test_tcode.py"),
    ("syw_lnode", "lnode", "dv/units/lnode/test_lnode.py"),
    ("syw_tun_sync", "tun_sync", "dv/units/tun_sync/test_tun_sync.py"),
    ("syw_tun_tx", "tun_tx", "dv/units/tun_tx/test_tun_tx.py"),
    ("syw_tun_rx", "tun_rx", "dv/units/tun_rx/test_tun_rx.py"),
    ("syw_csr", "csr", "dv/units/csr/test_csr.py"),
)

LHS = r"(?P<lhs>[A-Za-z_][\w$]*(?:\s*\[[^\]]*\])*|\{[^=]*\})"
ASSIGN = re.compile(r"assign\s+" + LHS + r"\s*=\s*(?P<rhs>.+);$")
WIRE = re.compile(r"wire\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?(?P<lhs>[A-Za-z_][\w$]*)\s*=\s*(?P<rhs>.+);$")
PROCEDURAL = re.compile(LHS + r"\s*(?:<=|=)\s*(?P<rhs>.+);$")
CASE_ITEM = re.compile(r"(?P<labels>[^=?()\[\]]+?)\s*:\s*(?=\S)")
DECLARATION = re.compile(
    r"^\s*(?:input|output|inout)?\s*(?:wire|reg)\s+(?:signed\s+)?(?P<range>\[[^\]]*\]\s*)?"
    r"(?P<name>[A-Za-z_][\w$]*)\s*(?P<array>\[)?"
)
SKIP = re.compile(
    r"(module|endmodule|input|output|inout|parameter|localparam|reg|integer|genvar|function|endfunction"
    r"|task|endtask|generate|endgenerate|always|initial|begin|end|endcase|case|casez|casex|for|while)\b"
    r"|[.`#)]"
)
RESET = re.compile(r"(end\s+else\s+)?if\s*\(\s*!\s*rst_n\s*\)")
COMPARE = {"==", "!=", "<", "<=", ">", ">=", "===", "!=="}


def unit_of(name):
    for prefix, unit, test in UNITS:
        if name.startswith(prefix):
            return unit, test
    raise SystemExit(f"draw.py: no unit for {name}")


def unit_files(root):
    files = []
    for line in (root / "rtl" / "syw.f").read_text().splitlines():
        line = line.strip()
        if line.startswith("rtl/syw_") and line.endswith(".v") and line != "rtl/syw_top.v":
            files.append(line)
    return files


def balanced(text):
    depth = 0
    for character in text:
        depth += character in "([{"
        depth -= character in ")]}"
        if depth < 0:
            return False
    return depth == 0


def statement(line, start):
    """Spans and left-hand side of the statement that begins at `start`."""
    rest = line[start:]
    if rest in ("", "begin"):
        return [], None
    if re.match(r"else\b", rest):
        return statement(line, start + len(rest) - len(rest[4:].lstrip()))
    if re.match(r"if\s*\(", rest):
        open_at = start + rest.index("(")
        depth = 0
        for position in range(open_at, len(line)):
            depth += line[position] == "("
            depth -= line[position] == ")"
            if depth == 0:
                break
        else:
            return None, None
        after = position + 1 + len(line[position + 1 :]) - len(line[position + 1 :].lstrip())
        spans, lhs = statement(line, after)
        if spans is None:
            return None, None
        return [(open_at + 1, position, "cond")] + spans, lhs
    if SKIP.match(rest):
        return None, None
    for pattern in (ASSIGN, WIRE, PROCEDURAL):
        match = pattern.fullmatch(rest)
        if match and ";" not in match.group("rhs") and balanced(match.group("rhs")):
            return [(start + match.start("rhs"), start + match.end("rhs"), "expr")], match.group("lhs")
    return None, None


def parse_line(text):
    """Mutable spans of one source line and its left-hand side, or None."""
    code = text.split("//", 1)[0].rstrip()
    stripped = code.lstrip()
    start = len(code) - len(stripped)
    closing = re.match(r"end\s+(?=else\b)", stripped)
    if closing:
        start += closing.end()
        stripped = stripped[closing.end() :]
    elif not stripped or SKIP.match(stripped):
        return None, None
    item = CASE_ITEM.match(stripped)
    if item and not re.match(r"(if|else|assign|wire)\b", stripped):
        start += item.end()
    spans, lhs = statement(code, start)
    if not spans:
        return None, None
    return spans, lhs


def widths(lines):
    """Declared names: True when a single bit, "array" for memories."""
    declared = {}
    for text in lines:
        match = DECLARATION.match(text)
        if match:
            declared[match.group("name")] = "array" if match.group("array") else match.group("range") is None
    return declared


def classify(spans, lhs, text, declared):
    if any(kind == "cond" for _, _, kind in spans):
        return "control"
    base = re.match(r"[A-Za-z_][\w$]*", lhs or "")
    name = base.group() if base else ""
    select = (lhs or "")[len(name) :].strip()
    if "state" in name:
        return "control"
    if declared.get(name) is True and not select:
        return "control"
    if select and ":" not in select and declared.get(name) is False:
        return "control"
    for start, end, _ in spans:
        if any(token.text in COMPARE and not token.in_index for token in tokenize(text[start:end])):
            return "control"
    return "datapath"


def candidates(root, files):
    found = []
    for name in files:
        lines = (root / name).read_text().splitlines()
        declared = widths(lines)
        conditional = 0
        reset_depth = 0
        constant_function = False
        for number, text in enumerate(lines, 1):
            directive = text.strip()
            if directive.startswith(("`ifdef", "`ifndef")):
                conditional += 1
            elif directive.startswith("`endif"):
                conditional -= 1
            if re.match(r"function\s+integer\b", directive):
                constant_function = True
            elif directive.startswith("endfunction"):
                constant_function = False
            in_reset = reset_depth > 0
            if RESET.match(directive):
                in_reset = True
                reset_depth = 1 if directive.endswith("begin") else 0
            elif reset_depth:
                reset_depth -= len(re.findall(r"\bend\b", directive))
                if reset_depth > 0:
                    reset_depth += len(re.findall(r"\bbegin\b", directive))
                else:
                    reset_depth = 0
                    in_reset = False
            # constant functions only pick a RAM tiling at elaboration
            if conditional or constant_function or RESET.match(directive):
                continue
            try:
                spans, lhs = parse_line(text)
                if spans is None or not sites(text, spans, lambda width: 0):
                    continue
            except ValueError:
                continue
            kind = classify(spans, lhs, text, declared)
            # datapath reset values are not relied on
            if in_reset and kind == "datapath":
                continue
            found.append((name, number, kind))
    return found


def changed_lines(root, name, revision):
    """Line numbers of name that differ from revision, new files whole."""
    result = subprocess.run(
        ["git", "-C", str(root), "diff", "-U0", revision, "--", name], capture_output=True, text=True
    )
    if result.returncode != 0:
        raise SystemExit(f"draw.py: git diff against {revision} failed: {result.stderr.strip()}")
    listed = subprocess.run(["git", "-C", str(root), "cat-file", "-e", f"{revision}:{name}"], capture_output=True)
    if listed.returncode != 0:
        return None
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        start, count = int(match[1]), int(match[2] or 1)
        numbers.update(range(start, start + count))
    return numbers


def random_source(seed, label, directory):
    path = Path(directory) / f"random_{label}"
    with path.open("wb") as stream:
        for block in range(1 << 14):
            stream.write(hashlib.sha256(f"{seed}:{label}:{block}".encode()).digest())
    return path


def shuffle(keys, count, seed, label, directory):
    source = random_source(seed, label, directory)
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(keys) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


def mutate(root, name, number, seed):
    text = (root / name).read_text().splitlines()[number - 1]
    spans, _ = parse_line(text)
    pick = random.Random(f"{seed}:{name}:{number}")
    found = sites(text, spans, lambda width: pick.randrange(width))
    operator = pick.choice([op for op in OPERATORS if any(site[0] == op for site in found)])
    _, start, end, replacement = pick.choice([site for site in found if site[0] == operator])
    new = text[:start] + replacement + text[end:]
    return operator, text.strip(), new.strip()


def read_table(path):
    rows = []
    if path.exists():
        for text in path.read_text().splitlines():
            if text.startswith("#") or not text.strip():
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                raise SystemExit(f"{path}: cannot read row {text!r}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows):
    lines = [HEADING, "\t".join(COLUMNS)]
    lines += ["\t".join(str(row[column]) for column in COLUMNS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines and add them to the table.")
    parser.add_argument("--seed", type=int, default=1, help="draw number, new for every draw")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--root", type=Path, default=ROOT, help="repository to read the RTL from")
    parser.add_argument("--exclude", nargs="*", default=[], help="RTL files left out of this draw")
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    parser.add_argument("--since", help="draw only lines added or changed since this git revision")
    args = parser.parse_args()

    rows = read_table(args.table)
    if any(row["draw"] == str(args.seed) for row in rows):
        raise SystemExit(f"draw.py: draw {args.seed} is already in {args.table}; later draws need a new seed")

    files = [name for name in unit_files(args.root) if name not in args.exclude]
    taken = {(row["file"], int(row["line"])) for row in rows}
    pool = [entry for entry in candidates(args.root, files) if entry[:2] not in taken]
    if args.since:
        changed = {name: changed_lines(args.root, name, args.since) for name in files}
        pool = [entry for entry in pool if changed[entry[0]] is None or entry[1] in changed[entry[0]]]
    if args.list:
        for name, number, kind in pool:
            print(f"{kind}\t{name}:{number}\t{(args.root / name).read_text().splitlines()[number - 1].strip()}")
        return

    drawn = []
    with tempfile.TemporaryDirectory() as directory:
        for kind, count in (("control", args.control), ("datapath", args.datapath)):
            keys = [f"{name}:{number}" for name, number, entry_kind in pool if entry_kind == kind]
            if len(keys) < count:
                raise SystemExit(f"draw.py: only {len(keys)} {kind} lines for {count} mutants")
            drawn += [(key, kind) for key in shuffle(keys, count, args.seed, kind, directory)]

    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1
    for key, kind in drawn:
        name, number = key.rsplit(":", 1)
        operator, old, new = mutate(args.root, name, int(number), args.seed)
        unit, test = unit_of(Path(name).name)
        if not (args.root / test.split("::")[0]).exists():
            raise SystemExit(f"draw.py: {test} of {name} does not exist")
        rows.append(
            {
                "id": f"M{next_id:03d}",
                "draw": args.seed,
                "unit": unit,
                "file": name,
                "line": number,
                "class": kind,
                "operator": operator,
                "old": old,
                "new": new,
                "test": test,
                "ci": "no",
                "status": "not run",
            }
        )
        next_id += 1
    write_table(args.table, rows)
    print(f"{len(drawn)} rows added to {args.table}")


if __name__ == "__main__":
    sys.exit(main())
