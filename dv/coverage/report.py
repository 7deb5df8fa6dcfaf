#!/usr/bin/env python3
import argparse
import fnmatch
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
LIMIT = 90.0

# units whose name has two words; every other file belongs to the unit named
# by the first word after syw_
TWO_WORD_UNITS = ("tun_rx", "tun_tx", "tun_sync", "port_in", "rr_arb")

# Verilator 5.052 names each arm of an if, case or conditional operator
# either as a branch point or as a line point with the arm's kind
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
BLOCKS = {"block"}
SUB_LINE = {"cond_then", "cond_else"}


class Unreadable(Exception):
    pass


def unit_of(path):
    stem = path.stem.removeprefix("syw_")
    for unit in TWO_WORD_UNITS:
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return stem.split("_")[0]


def line_numbers(spec):
    numbers = set()
    for part in spec.split(","):
        if not part:
            continue
        if not re.fullmatch(r"\d+(-\d+)?", part):
            raise Unreadable(f"line list {spec!r}")
        first, _, last = part.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        header = handle.readline().rstrip("\n")
        if header != "# SystemC::Coverage-3":
            raise Unreadable(f"{path}:1: header {header!r}")
        for number, text in enumerate(handle, start=2):
            text = text.rstrip("\n")
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise Unreadable(f"{path}:{number}: {text[:120]!r}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, sep, value = item.partition("\x02")
                if not sep:
                    raise Unreadable(f"{path}:{number}: field {item!r}")
                fields[key] = value
            if "t" not in fields:
                raise Unreadable(f"{path}:{number}: no point type")
            points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path):
    exclusions = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in text.split("|")]
        if len(parts) != 4 or not all(parts) or parts[1] not in ("line", "branch", "all"):
            raise Unreadable(f"{path}:{number}: expected 'file | line, branch or all | source text | reason'")
        exclusions.append({"file": parts[0], "kind": parts[1], "text": parts[2], "reason": parts[3], "used": 0})
    return exclusions


def section(text, title):
    lines = text.splitlines()
    for index, line in enumerate(lines[:-1]):
        if line.strip() == title and set(lines[index + 1].strip()) == {"-"}:
            body = []
            for later, next_line in enumerate(lines[index + 2 :], start=index + 2):
                if later + 1 < len(lines) and lines[later + 1].strip() and set(lines[later + 1].strip()) == {"-"}:
                    break
                body.append(next_line)
            return "\n".join(body)
    raise Unreadable(f"no section {title!r} in the verification plan")


def declared_cover_points(checkers):
    declared = {}
    for path in sorted(checkers.glob("*.sv")):
        for name in re.findall(r"^\s*(c_\w+)\s*:\s*$", path.read_text(), flags=re.M):
            declared[name] = path.name
    return declared


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "cov")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv" / "coverage" / "exclusions.txt")
    parser.add_argument("--plan", type=Path, default=ROOT / "doc" / "verification.rst")
    args = parser.parse_args()
    failures = []

    # every run left its coverage file
    expected = sorted(args.build.glob("*/coverage/*.expected"))
    if not expected:
        print(f"FAIL: no coverage runs under {args.build}")
        return 1
    files = []
    for marker in expected:
        data = marker.with_suffix(".dat")
        if not data.is_file() or data.stat().st_size == 0:
            failures.append(f"missing coverage file {data.relative_to(args.build)}")
        else:
            files.append(data)

    if not files:
        for failure in failures:
            print(f"FAIL: {failure}")
        return 1

    # merge
    tool = shutil.which("verilator_coverage")
    if tool is None:
        print("FAIL: verilator_coverage not found")
        return 1
    merged = args.build / "merged.dat"
    result = subprocess.run([tool, "--write", str(merged), *map(str, files)], capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        print(result.stdout + result.stderr)
        print("FAIL: verilator_coverage could not merge the coverage files")
        return 1

    try:
        points = read_points(merged)
        exclusions = read_exclusions(args.exclusions)
        plan = args.plan.read_text()
        known = set(re.findall(r"``(c_\w+)``", section(plan, "Known issues")))
        planned = set(re.findall(r"``(c_\w+)``", section(plan, "Cover points")))
    except (Unreadable, OSError, UnicodeDecodeError) as error:
        print(f"FAIL: cannot read {error}")
        return 1

    # code points of the shipped RTL, summed over instances and runs
    shipped = {path.name: path for path in sorted((ROOT / "rtl").glob("*.v"))}
    code = defaultdict(int)
    covers = defaultdict(int)
    sources = {}
    for fields, count in points:
        kind = fields["t"]
        path = Path(fields.get("f", ""))
        if kind in ("line", "branch"):
            if path.parent.resolve() != (ROOT / "rtl").resolve() or path.suffix != ".v":
                continue
            arm = fields.get("o", "")
            if arm not in ARMS | BLOCKS:
                failures.append(f"unknown {kind} point kind {arm!r} at {path.name}:{fields.get('l')}")
                continue
            try:
                lines = frozenset(line_numbers(fields.get("S", "")))
            except Unreadable as error:
                print(f"FAIL: cannot read {error}")
                return 1
            key = (path.name, int(fields["l"]), fields.get("n", ""), kind, arm, lines)
            code[key] += count
        elif kind == "user":
            if path.parent.name != "checkers":
                continue
            covers[fields.get("o", "")] += count
        elif kind == "covergroup":
            covers[fields.get("h", "")] += count
        else:
            failures.append(f"unexpected point type {kind!r}")

    # exclusions, matched on the source text of the point's line or, for
    # "function <name>", on every line of that function
    def function_lines(name, function):
        lines = set()
        inside = False
        for number, text in enumerate(sources[name], start=1):
            if re.match(rf"\s*function\b.*\b{re.escape(function)}\s*[;(]", text):
                inside = True
            if inside:
                lines.add(number)
            if inside and re.match(r"\s*endfunction\b", text):
                inside = False
        return lines

    def excluded(name, line, measure):
        if name not in sources:
            sources[name] = shipped[name].read_text().splitlines()
        text = sources[name][line - 1] if 0 < line <= len(sources[name]) else ""
        for entry in exclusions:
            if not fnmatch.fnmatch(f"rtl/{name}", entry["file"]) or entry["kind"] not in (measure, "all"):
                continue
            if entry["text"].startswith("function "):
                hit = line in function_lines(name, entry["text"].split()[1])
            else:
                hit = entry["text"] == "*" or entry["text"] in text
            if hit:
                entry["used"] += 1
                return True
        return False

    # a file without points must hold nothing but instances and continuous
    # assignments, which Verilator does not count
    seen = {key[0] for key in code}
    structural = []
    for name, path in shipped.items():
        if name in seen:
            continue
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", path.read_text(), flags=re.S)
        if re.search(r"\b(always|always_ff|always_comb|initial|function|task|if|case)\b|\?", text):
            failures.append(f"no coverage data for rtl/{name}")
        else:
            structural.append(name)

    # lines: a line is hit when any point that lists it was hit
    line_hits = defaultdict(lambda: defaultdict(bool))
    arm_hits = defaultdict(list)
    for (name, line, column, kind, arm, lines), count in code.items():
        unit = unit_of(Path(name))
        if arm not in SUB_LINE:
            for number in lines:
                if not excluded(name, number, "line"):
                    line_hits[unit][(name, number)] |= count > 0
        if (kind == "branch" or arm in ARMS) and not excluded(name, line, "branch"):
            arm_hits[unit].append(((name, line, column, arm), count > 0))

    missed_path = args.build / "missed.txt"
    print(f"{'unit':10} {'lines':>16} {'branches':>16}")
    totals = [0, 0, 0, 0]
    with open(missed_path, "w") as missed:
        for unit in sorted(set(line_hits) | set(arm_hits)):
            lines = line_hits[unit]
            arms = arm_hits[unit]
            line_hit = sum(lines.values())
            arm_hit = sum(hit for _, hit in arms)
            totals = [totals[0] + line_hit, totals[1] + len(lines), totals[2] + arm_hit, totals[3] + len(arms)]
            line_pct = 100.0 * line_hit / len(lines) if lines else 100.0
            arm_pct = 100.0 * arm_hit / len(arms) if arms else 100.0
            print(
                f"{unit:10} {line_hit:5}/{len(lines):5} {line_pct:5.1f}% {arm_hit:5}/{len(arms):5} {arm_pct:5.1f}%"
            )
            if line_pct < LIMIT:
                failures.append(f"{unit}: {line_pct:.1f}% of lines")
            if arm_pct < LIMIT:
                failures.append(f"{unit}: {arm_pct:.1f}% of branches")
            for (name, number), hit in sorted(lines.items()):
                if not hit:
                    missed.write(f"line   rtl/{name}:{number}: {sources.get(name, [''] * number)[number - 1].strip()}\n")
            for (name, number, column, arm), hit in sorted(arms):
                if not hit:
                    missed.write(f"branch rtl/{name}:{number}:{column} {arm}\n")
    line_pct = 100.0 * totals[0] / totals[1] if totals[1] else 0.0
    arm_pct = 100.0 * totals[2] / totals[3] if totals[3] else 0.0
    print(f"{'all':10} {totals[0]:5}/{totals[1]:5} {line_pct:5.1f}% {totals[2]:5}/{totals[3]:5} {arm_pct:5.1f}%")
    if not totals[1] or not totals[3]:
        failures.append("no line or branch points of the shipped RTL")
    if structural:
        print(f"without points (instances and continuous assignments only): {', '.join(structural)}")
    print(f"missed lines and branches listed in {missed_path}")

    for entry in exclusions:
        if not entry["used"]:
            failures.append(f"exclusion matches nothing: {entry['file']} | {entry['text']}")

    # cover points of the bound checkers and the plan
    declared = declared_cover_points(ROOT / "rtl" / "checkers")
    print("\ncover points")
    for name in sorted(set(declared) | set(covers) | planned):
        where = declared.get(name, "not in any checker")
        if name not in covers:
            state = "no data"
        elif covers[name] > 0:
            state = f"hit {covers[name]}"
        else:
            state = "missed"
        note = ""
        if state in ("missed", "no data") and name in known:
            note = " (known issue)"
        elif state in ("missed", "no data"):
            failures.append(f"cover point {name}: {state}")
        if name not in planned:
            failures.append(f"cover point {name} is not in the plan's cover point table")
        if name not in declared:
            failures.append(f"cover point {name} of the plan is in no checker")
        print(f"  {name:32} {where:28} {state}{note}")

    if failures:
        print("\nFAIL:")
        for failure in failures:
            print(f"  {failure}")
        return 1
    print("\ncoverage passes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
