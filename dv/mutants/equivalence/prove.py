#!/usr/bin/env python3
import argparse
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from draw import ROOT, TABLE, read_table  # noqa: E402
from run import plant  # noqa: E402


def prove(row, out):
    script = HERE / f"{row['id']}.eqy"
    if not script.exists():
        return f"no script {script.name}"

    # gold is the unmutated rtl, gate a copy with the row planted
    work = (out / f"eqy_{row['id']}").resolve()
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    (work / "gold").symlink_to(ROOT / "rtl")
    shutil.copytree(ROOT / "rtl", work / "mutant" / "rtl")
    if not plant(work / "mutant", row):
        return "line gone"
    (work / "gate").symlink_to(work / "mutant" / "rtl")

    with open(work / "eqy.log", "w") as log:
        code = subprocess.call(["eqy", "-f", str(script), "-d", "proof"], cwd=work, stdout=log, stderr=subprocess.STDOUT)
    text = (work / "eqy.log").read_text()
    if code != 0 or "Successfully proved designs equivalent" not in text:
        return f"not proved, eqy exit {code}, see {work / 'eqy.log'}"
    return "proved"


def main():
    parser = argparse.ArgumentParser(description="Prove mutants equivalent to the rtl with eqy.")
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "mutants")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(TABLE)}
    failed = 0
    for name in args.ids:
        if name not in rows:
            print(f"{name}: no such row")
            failed += 1
            continue
        result = prove(rows[name], args.out)
        print(f"{name}: {result}", flush=True)
        failed += result != "proved"
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
