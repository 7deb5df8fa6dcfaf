#!/usr/bin/env python3
import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from draw import ROOT, TABLE, read_table  # noqa: E402
from run import plant  # noqa: E402


def rename_modules(path, suffix):
    """Give every module of a file a suffix, so that both versions elaborate together."""
    text = path.read_text()
    text, count = re.subn(r"^(\s*)module\s+(\w+)", rf"\1module \2{suffix}", text, flags=re.M)
    path.write_text(text)
    return count


def run_tool(command, work, timeout):
    """Run a prover in work; None when it did not finish in time."""
    with open(work / "prove.log", "w") as log:
        try:
            return subprocess.run(
                command, cwd=work, stdout=log, stderr=subprocess.STDOUT, timeout=timeout
            ).returncode
        except subprocess.TimeoutExpired:
            return None


def prove(row, out, timeout):
    eqy = HERE / f"{row['id']}.eqy"
    sby = HERE / f"{row['id']}.sby"
    scripts = [path for path in (eqy, sby) if path.exists()]
    if len(scripts) != 1:
        return f"needs exactly one of {eqy.name} and {sby.name}"
    script = scripts[0]
    if row["status"] != f"equivalent: dv/mutants/equivalence/{script.name}":
        return f"status does not name {script.name}"

    # a miter must be unbounded, a bounded run proves nothing about equivalence
    if script is sby and not re.search(r"^mode\s+prove\s*$", script.read_text(), flags=re.M):
        return f"{script.name} is not in prove mode"

    # gold is the unmutated rtl, gate a copy with the row planted
    work = (out / f"prove_{row['id']}").resolve()
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    (work / "gold").symlink_to(ROOT / "rtl")
    shutil.copytree(ROOT / "rtl", work / "mutant" / "rtl")
    if not plant(work / "mutant", row):
        return "line gone"
    (work / "gate").symlink_to(work / "mutant" / "rtl")

    start = time.monotonic()
    if script is eqy:
        code = run_tool(["eqy", "-f", str(script), "-d", "proof"], work, timeout)
        passed = "Successfully proved designs equivalent"
    else:
        # the miter instantiates the mutated modules under the name with _gate
        if rename_modules(work / "mutant" / row["file"], "_gate") == 0:
            return f"no module in {row['file']}"
        for source in sorted(HERE.glob(f"{row['id']}*")):
            shutil.copy(source, work / source.name)
        code = run_tool(["sby", "-f", script.name, "-d", "proof"], work, timeout)
        passed = "DONE (PASS, rc=0)"
    seconds = time.monotonic() - start

    log = work / "prove.log"
    if code is None:
        return f"not proved, no result within {timeout} s, see {log}"
    if code != 0 or passed not in log.read_text():
        return f"not proved, exit {code}, see {log}"
    return f"proved in {seconds:.0f} s"


def main():
    parser = argparse.ArgumentParser(description="Prove mutants equivalent to the rtl with eqy or an sby miter.")
    parser.add_argument("ids", nargs="*", help="rows to prove")
    parser.add_argument("--all", action="store_true", help="every row whose status is equivalent")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one proof in s")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "mutants")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(TABLE)}
    names = list(args.ids)
    if args.all:
        names += [name for name, row in rows.items() if row["status"].startswith("equivalent") and name not in names]
    if not names:
        raise SystemExit("prove.py: no rows selected")

    failed = 0
    for name in names:
        if name not in rows:
            print(f"{name}: no such row")
            failed += 1
            continue
        result = prove(rows[name], args.out, args.timeout)
        print(f"{name}: {result}", flush=True)
        failed += not result.startswith("proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
