#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from draw import ROOT, TABLE, read_table, write_table

COPIED = ("rtl", "dv", "sw")
IGNORED = shutil.ignore_patterns("__pycache__", ".pytest_cache", "sim_build", "*.xml", "*.pyc")
KEPT_STATUS = ("equivalent", "waived", "dropped")
PROOF = re.compile(r"equivalent: (?P<script>\S+) at N_LINKS = (?P<size>\d+)")
PART_PROOF = re.compile(r"proof: (?P<script>\S+) at N_LINKS = (?P<size>\d+)")
PROVEN = "Equivalence successfully proven!"
WAIVER_LIMIT = 2

# Written into every copy. It marks a failed build, because cocotb raises the
# same RuntimeError for a failed compile as for a crashed simulator, and it
# holds each Verilator compile to a given number of make jobs.
CONFTEST = """\
from pathlib import Path

import cocotb_tools.runner as runner

runner.MAX_PARALLEL_BUILD_JOBS = {build_jobs}
original_build = runner.Runner.build


def marked_build(self, *args, **kwargs):
    try:
        return original_build(self, *args, **kwargs)
    except BaseException:
        Path(__file__).with_name("build_failed").touch()
        raise


runner.Runner.build = marked_build
"""

live = set()
live_lock = threading.Lock()


def prepare(work, build_jobs, proof=False):
    if work.exists():
        shutil.rmtree(work)
    if proof:
        shutil.copytree(ROOT / "rtl", work / "rtl", ignore=IGNORED)
        return
    for name in COPIED:
        shutil.copytree(ROOT / name, work / name, ignore=IGNORED)
    (work / "conftest.py").write_text(CONFTEST.format(build_jobs=build_jobs))


def plant(work, row):
    """Apply the row's change; False when the old text is not at its line."""
    path = work / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    text = lines[number - 1]
    lines[number - 1] = text[: len(text) - len(text.lstrip())] + row["new"]
    path.write_text("\n".join(lines))
    return True


def call(command, work, log_name, timeout, environment=None):
    """Exit code of the command, None when it was stopped at the time-out."""
    with open(work / log_name, "w") as log:
        process = subprocess.Popen(
            command, cwd=work, env=environment, stdout=log, stderr=subprocess.STDOUT, start_new_session=True
        )
        with live_lock:
            live.add(process)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None
        finally:
            with live_lock:
                live.discard(process)


def run_test(work, test, timeout):
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", "-p", "no:xdist", *test.split()]

    # one failed case is a kill, so the run stops there instead of waiting
    # out the watchdogs of the cases after it
    environment = dict(os.environ, COCOTB_MAX_FAILURES="1")

    start = time.monotonic()
    code = call(command, work, "pytest.log", timeout, environment)
    seconds = time.monotonic() - start

    if code is None:
        return "no-kill", f"time-out after {timeout} s", seconds
    if (work / "build_failed").exists():
        return "no-kill", "build error", seconds
    if code == 0:
        return "survived", "", seconds
    # exit 1 is also what a python without pytest gives, so a kill needs a
    # failed test in the summary
    if code == 1 and re.search(r"\b\d+ failed\b", (work / "pytest.log").read_text(errors="replace")):
        return "killed", "", seconds
    return "no-kill", f"pytest exit {code}", seconds


def rename_modules(path, suffix):
    """Give every module of a file a suffix, so that both versions elaborate together."""
    text, count = re.subn(r"^(\s*)module\s+(\w+)", rf"\1module \2{suffix}", path.read_text(), flags=re.M)
    path.write_text(text)
    return count


def proof_size(script):
    """The N_LINKS values that a Yosys script or an sby miter sets."""
    if script.suffix == ".ys":
        return set(re.findall(r"chparam -set N_LINKS (\d+)", script.read_text()))
    miters = script.parent.glob(f"{script.stem}_miter.sv")
    return {size for miter in miters for size in re.findall(r"\b(?:parameter|localparam)\s+N_LINKS\s*=\s*(\d+)", miter.read_text())}


def harness_files(script):
    """Files of the [files] section of an sby script that sit beside it."""
    section = re.search(r"^\[files\]\n(?P<body>.*?)(?=^\[|\Z)", script.read_text(), flags=re.M | re.S)
    if not section:
        return []
    names = [line.split()[-1] for line in section["body"].splitlines() if line.strip()]
    return [name for name in names if (script.parent / name).is_file()]


def run_proof(work, row, timeout):
    """Check the proof named in the status on the planted copy."""
    if row.get("part"):
        match = PART_PROOF.search(row["status"])
    else:
        match = PROOF.fullmatch(row["status"])
    if not match:
        return "not proved", "status names no proof script and size", 0.0
    script = ROOT / match["script"]
    if not script.exists():
        return "not proved", f"no script {match['script']}", 0.0
    if proof_size(script) != {match["size"]}:
        return "not proved", f"{script.name} does not run at N_LINKS = {match['size']}", 0.0

    # gold is the unmutated rtl, gate the planted copy
    (work / "gold").symlink_to(ROOT / "rtl")
    (work / "gate").symlink_to("rtl")

    if script.suffix == ".ys":
        command = ["yosys", "-q", "-l", "proof.log", "-s", str(script)]
        output, log, passed = "yosys.log", work / "proof.log", PROVEN
    else:
        # a bounded run proves nothing about equivalence
        if not re.search(r"^mode\s+prove\s*$", script.read_text(), flags=re.M):
            return "not proved", f"{script.name} is not in prove mode", 0.0

        # the miter instantiates the mutated modules under their name with _gate
        if rename_modules(work / row["file"], "_gate") == 0:
            return "not proved", f"no module in {row['file']}", 0.0
        shutil.copy(script, work / script.name)
        for name in harness_files(script):
            shutil.copy(script.parent / name, work / name)
        command = ["sby", "-f", script.name, "-d", "proof"]
        output, log, passed = "sby.log", work / "sby.log", "DONE (PASS, rc=0)"

    start = time.monotonic()
    try:
        code = call(command, work, output, timeout)
    except FileNotFoundError:
        return "not proved", f"no {command[0]}", 0.0
    seconds = time.monotonic() - start

    if code is None:
        return "not proved", f"time-out after {timeout} s", seconds
    if code != 0 or not log.exists() or passed not in log.read_text():
        return "not proved", f"{command[0]} exit {code}, see {log}", seconds
    return "proved", "", seconds


def run_row(row, args):
    work = args.out / row["id"]
    proof = row.get("part") or not row.get("baseline") and row["status"].startswith("equivalent")
    prepare(work, args.build_jobs, proof)
    if proof:
        if plant(work, row):
            outcome = run_proof(work, row, args.timeout)
        else:
            outcome = ("not proved", "line gone", 0.0)
    elif row.get("baseline"):
        outcome = run_test(work, row["test"], args.timeout)
    elif not plant(work, row):
        outcome = ("no-kill", "line gone", 0.0)
    else:
        outcome = run_test(work, row["test"], args.timeout)
    if not args.keep:
        shutil.rmtree(work / "build", ignore_errors=True)
    result, detail, seconds = outcome
    if row.get("baseline"):
        result = {"survived": "passed", "killed": "failed"}.get(result, result)
        outcome = (result, detail, seconds)
    print(f"{row['id']}: {result} {detail} ({seconds:.0f} s)", flush=True)
    return outcome


def failures(rows, results):
    """Reasons that make the run fail."""
    reasons = []
    waived = [row for row in rows if row["status"].startswith("waived")]
    if len(waived) > WAIVER_LIMIT:
        reasons.append(f"{len(waived)} rows waived, at most {WAIVER_LIMIT} allowed")
    for row in waived:
        if not row["status"][len("waived") :].strip(" :"):
            reasons.append(f"{row['id']} is waived without a reason")
    for row, (result, detail, _) in results:
        outcome = f"{result}: {detail}" if detail else result
        if row.get("baseline"):
            if result != "passed":
                reasons.append(f"unmutated copy, {row['test']} {outcome}")
        elif row.get("part"):
            if row["ci"] == "yes" and result != "proved":
                reasons.append(f"{row['id']} is in CI and {outcome}")
        elif row["status"].startswith("equivalent"):
            if row["ci"] == "yes" and result != "proved":
                reasons.append(f"{row['id']} is in CI as equivalent and {outcome}")
        elif row["ci"] == "yes" and result != "killed" and not row["status"].startswith(KEPT_STATUS):
            reasons.append(f"{row['id']} is in CI and {outcome}")
    return reasons


def main():
    parser = argparse.ArgumentParser(description="Plant each mutant in a copy and run its test.")
    parser.add_argument("ids", nargs="*", help="rows to run, all rows when none and no --ci or --unit")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--ci", action="store_true", help="rows marked ci=yes")
    parser.add_argument("--unit", nargs="*", default=[], help="rows of these units")
    parser.add_argument("--baseline", action="store_true", help="run each selected test on an unmutated copy")
    parser.add_argument("--jobs", type=int, default=4, choices=range(1, 9), help="rows at a time, at most 8")
    parser.add_argument("--build-jobs", type=int, default=1, help="make jobs of each Verilator compile")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one test run in s")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--keep", action="store_true", help="keep the simulator builds of each copy")
    parser.add_argument("--record", action="store_true", help="write the results into the status column")
    args = parser.parse_args()

    rows = read_table(args.table)
    selected = [row for row in rows if not row["status"].startswith("dropped")]
    if args.ids:
        selected = [row for row in selected if row["id"] in args.ids]
        missing = set(args.ids) - {row["id"] for row in selected}
        if missing:
            raise SystemExit(f"run.py: no such row or row dropped: {' '.join(sorted(missing))}")
    if args.ci:
        selected = [row for row in selected if row["ci"] == "yes"]
    if args.unit:
        selected = [row for row in selected if row["unit"] in args.unit]
    if not selected:
        raise SystemExit("run.py: no rows selected")
    if args.baseline:
        tests = sorted({row["test"] for row in selected})
        selected = [
            {"id": f"baseline{index}", "unit": "", "class": "", "operator": "", "test": test, "ci": "", "status": "",
             "baseline": True}
            for index, test in enumerate(tests, 1)
        ]
    else:
        # a row that is not equivalent as a whole can name a proof of a part
        # of it, which runs as a row of its own next to the row's test
        selected += [
            dict(row, id=f"{row['id']}-proof", part=True)
            for row in selected
            if not row["status"].startswith("equivalent") and PART_PROOF.search(row["status"])
        ]

    # a waived row survives and runs its whole test, so it starts first
    order = sorted(range(len(selected)), key=lambda index: not selected[index]["status"].startswith("waived"))

    args.out.mkdir(parents=True, exist_ok=True)
    outcomes = [None] * len(selected)
    try:
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            for index, outcome in zip(order, pool.map(lambda index: run_row(selected[index], args), order)):
                outcomes[index] = outcome
    except KeyboardInterrupt:
        with live_lock:
            for process in live:
                os.killpg(process.pid, signal.SIGKILL)
        raise
    results = list(zip(selected, outcomes))

    # summary
    lines = ["id\tunit\tclass\toperator\tci\tresult\tdetail\tseconds\ttest"]
    for row, (result, detail, seconds) in results:
        lines.append(
            f"{row['id']}\t{row['unit']}\t{row['class']}\t{row['operator']}\t{row['ci']}\t{result}\t{detail}"
            f"\t{seconds:.0f}\t{row['test']}"
        )
    (args.out / "results.tsv").write_text("\n".join(lines) + "\n")
    print()
    print("\n".join(lines))
    counts = {}
    for _, (result, _, _) in results:
        counts[result] = counts.get(result, 0) + 1
    print(", ".join(f"{count} {result}" for result, count in sorted(counts.items())))

    if args.record and not args.baseline:
        by_id = {row["id"]: outcome for row, outcome in results}
        for row in rows:
            if row["id"] in by_id and not row["status"].startswith(KEPT_STATUS):
                result, detail, _ = by_id[row["id"]]
                row["status"] = f"{result}: {detail}" if detail else result
        write_table(args.table, rows)

    reasons = failures(rows, results)
    for reason in reasons:
        print(f"FAIL: {reason}")
    return 1 if reasons else 0


if __name__ == "__main__":
    sys.exit(main())
