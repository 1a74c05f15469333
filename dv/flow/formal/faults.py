#!/usr/bin/env python3
"""Apply each planted proof fault of the table to a copy of the tree and expect its proof to fail."""

import argparse
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
TABLE = Path(__file__).resolve().parent / "faults.tsv"
OUT = ROOT / "build/flow/formal/faults"
COPIED = ["rtl", "dv/formal", "dv/flow/formal"]
PROOFS = "dv/flow/formal/proofs"
COLUMNS = ["id", "file", "old", "new", "proof"]


def read_table(path):
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        if fields[0] == "id":
            if fields[:len(COLUMNS)] != COLUMNS:
                sys.exit(f"{path}:{number}: columns must start with {' '.join(COLUMNS)}")
            continue
        if len(fields) < len(COLUMNS):
            sys.exit(f"{path}:{number}: {len(fields)} fields, expected {len(COLUMNS)}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def plant(row, tree):
    """Replace the one line that reads row['old'] (spaces at the ends aside)."""
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    hits = [i for i, line in enumerate(lines) if line.strip() == row["old"].strip()]
    if len(hits) != 1:
        return f"{row['file']}: the old line occurs {len(hits)} times"
    line = lines[hits[0]]
    indent = line[:len(line) - len(line.lstrip())]
    lines[hits[0]] = indent + row["new"].strip() + "\n"
    path.write_text("".join(lines))
    return None


def run_fault(row, args):
    tree = OUT / row["id"]
    shutil.rmtree(tree, ignore_errors=True)
    for part in COPIED:
        shutil.copytree(ROOT / part, tree / part)
    error = plant(row, tree)
    if error:
        return row, "not planted", error
    proof, _, task = row["proof"].partition(":")
    work = tree / "run"
    log = tree / "sby.log"
    command = ["timeout", str(args.timeout), "sby", "-f", "-d", str(work), f"{proof}.sby", task]
    environment = dict(os.environ, TMPDIR="/tmp")
    with open(log, "w") as handle:
        status = subprocess.call(command, cwd=tree / PROOFS, stdout=handle,
                                 stderr=subprocess.STDOUT, env=environment)
    text = log.read_text(errors="replace")
    done = re.findall(r"DONE \(([A-Z]+)", text)
    result = done[-1] if done else ("TIMEOUT" if status == 124 else "no result")
    failed = sorted(set(re.findall(r"failed assertion \S*?\.\\?u_props\.([A-Za-z]+)", text)))
    if result == "FAIL":
        props = ", ".join(failed) if failed else "an assertion"
        return row, "caught", f"counterexample for {props} ({log})"
    # k-induction that no longer closes, with the base case passing, is a
    # failed proof without a trace; a time-out or an error is not a catch
    if result == "UNKNOWN" and re.search(r"returned FAIL for induction|induction.*failed", text):
        return row, "caught", f"induction fails, no counterexample in the base case ({log})"
    return row, "not caught", f"{result}, exit code {status} ({log})"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("ids", nargs="*", help="faults to run, all by default")
    args = parser.parse_args()

    rows = read_table(TABLE)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
        if not rows:
            sys.exit("flow-formal-faults: no fault of that id")
    OUT.mkdir(parents=True, exist_ok=True)
    missed = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, detail in pool.map(lambda row: run_fault(row, args), rows):
            print(f"flow-formal-faults: {row['id']} ({row['proof']}): {outcome}, {detail}", flush=True)
            missed += outcome != "caught"
    print(f"flow-formal-faults: {len(rows) - missed} of {len(rows)} caught")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
