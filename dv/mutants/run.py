#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""

import argparse
import os
import queue
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
OUT = ROOT / "build/mutants"
COPIED = ["Makefile", "rtl", "dv", "tools", "sw"]

# Mutants build without coverage, because compile time is nearly all of a run
MAKE_VARIABLES = ["TB_COVERAGE_FLAGS=", "FLOW_TB_COVERAGE_FLAGS="]
CLOSING = re.compile(r"^\S+: (\d+) passed, (\d+) failed", re.MULTILINE)
COUNTED_AS_PASSED = {"killed", "waived", "proved equivalent"}
PROOFS = ROOT / "dv/mutants/proofs"


def read_table(path):
    rows = []
    columns = None
    for text in path.read_text().splitlines():
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        if fields[0] == "id":
            columns = fields
            continue
        if columns is None:
            sys.exit(f"{path}: rows before the column line")
        rows.append(dict(zip(columns, fields + [""] * (len(columns) - len(fields)))))
    return rows


def read_known(path):
    """Survivors listed as known issues: reported, counted as skipped."""
    known = {}
    if not path.exists():
        return known
    for text in path.read_text().splitlines():
        if text.startswith("#") or not text.strip():
            continue
        identifier, _, reason = text.partition("\t")
        if not reason.strip():
            sys.exit(f"{path}: {identifier} has no reason")
        known[identifier.strip()] = reason.strip()
    return known


def read_waivers(path):
    waivers = {}
    if path.exists():
        for text in path.read_text().splitlines():
            if text.startswith("#") or not text.strip():
                continue
            identifier, _, reason = text.partition("\t")
            if not reason.strip():
                sys.exit(f"{path}: waiver of {identifier} has no reason")
            waivers[identifier.strip()] = reason.strip()
    if len(waivers) > 2:
        sys.exit(f"{path}: {len(waivers)} waivers, at most two are allowed")
    return waivers


def clean_environment():
    env = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES", "SWL_ROOT"):
        env.pop(name, None)

    # Compiled objects are shared through ccache where it is installed
    if shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_DIR=str(ROOT / "build/ccache"), CCACHE_BASEDIR=str(OUT),
                   CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime")
    return env


def group_seconds(group):
    """Processor seconds of a process group, with those of the children it reaped."""
    ticks = 0
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[2]) == group:
            ticks += sum(int(field) for field in fields[11:15])
    return ticks / os.sysconf("SC_CLK_TCK")


def call(command, log, timeout, cwd=None):
    """Runs a command into the log; returns its exit code, or None on a time-out.
    The limit is in processor seconds, because the table may run at low
    priority beside other checks. A command that sleeps is stopped an hour
    past the limit in wall-clock time."""
    log.write(f"$ {' '.join(str(part) for part in command)}\n")
    log.flush()
    process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                               env=clean_environment(), process_group=0)
    started = time.monotonic()
    while True:
        try:
            return process.wait(timeout=5)
        except subprocess.TimeoutExpired:
            if (group_seconds(process.pid) > timeout
                    or time.monotonic() - started > timeout + 3600):
                break
    os.killpg(process.pid, signal.SIGKILL)
    process.wait()
    log.write(f"time-out after {timeout} processor seconds or an hour more in wall-clock time\n")
    return None


class Test:
    """One entry of the test column: harness:BUILD:TEST or unit:BUILD:BENCH for
    the LPM engine, flow:BUILD:TEST or flowunit:BUILD:BENCH for the flow table."""

    # Kind: output folder, binary, jobs variable, seed variable, one-test target
    KINDS = {
        "harness": ("build/harness/{build}", "harness", "TB_JOBS", None, "test-one"),
        "unit": ("build/unit/{name}/{build}", "Vtb", "UNIT_JOBS", "UNIT_SEED", None),
        "flow": ("build/flow/harness/{build}", "harness", "FLOW_JOBS", None, "flow-test-one"),
        "flowunit": ("build/flow/unit/{name}/{build}", "Vtb", "FLOW_JOBS", "FLOW_SEED", None),
    }

    def __init__(self, spec):
        self.spec = spec
        self.kind, self.build, self.name = spec.split(":")
        if self.kind not in self.KINDS:
            raise ValueError(f"unknown test kind in {spec}")
        self.folder, self.binary, self.jobs_variable, self.seed_variable, self.target = \
            self.KINDS[self.kind]

    def outputs(self, tree):
        return tree / self.folder.format(build=self.build, name=self.name)

    def make(self, tree, jobs):
        return ["make", "-C", tree, "--no-print-directory", f"SWL_ROOT={tree}",
                f"{self.jobs_variable}={jobs}"] + MAKE_VARIABLES

    def build_command(self, tree, jobs):
        return self.make(tree, jobs) + [self.outputs(tree) / self.binary]

    def run_command(self, tree, jobs):
        if self.target:
            return self.make(tree, jobs) + [self.target, f"BUILD={self.build}", f"TEST={self.name}"]
        seed = subprocess.run(
            self.make(tree, jobs) + ["-s", "--eval",
                                     f"mutants-seed: ; @echo $({self.seed_variable})",
                                     "mutants-seed"],
            capture_output=True, text=True, env=clean_environment()).stdout.strip()
        if not seed:
            raise RuntimeError(f"no {self.seed_variable} in the testbench makefiles")
        return [self.outputs(tree) / "Vtb", f"+seed={seed}"]


def build(test, tree, log, args):
    """Returns None when the test binary was built, else no-build or time-out."""
    status = call(test.build_command(tree, args.build_jobs), log, args.build_timeout)
    if status is None:
        return "time-out"
    return None if status == 0 else "no-build"


def run(test, tree, log, args):
    """Returns passed, failed or time-out."""
    log.flush()
    mark = os.path.getsize(log.name)
    try:
        status = call(test.run_command(tree, args.build_jobs), log, args.timeout)
    except RuntimeError as error:
        log.write(f"{error}\n")
        status = 1
    if status is None:
        return "time-out"
    with open(log.name, "rb") as output:
        output.seek(mark)
        closing = CLOSING.findall(output.read().decode(errors="replace"))
    return "passed" if status == 0 and closing and closing[-1][1] == "0" else "failed"


def build_and_run(test, tree, log_path, args):
    """Returns the outcome, the build seconds and the run seconds."""
    with open(log_path, "w") as log:
        start = time.monotonic()
        outcome = build(test, tree, log, args)
        built = time.monotonic()
        if outcome is None:
            outcome = run(test, tree, log, args)
    return outcome, built - start, time.monotonic() - built


def first_failure(log_path):
    for text in Path(log_path).read_text(errors="replace").splitlines():
        if re.search(r"FAIL|%Error|%Fatal|watchdog|[1-9]\d* failed", text):
            return text.strip()[:120]
    return ""


def find_line(lines, row):
    """Index of the row's line in the file, or None when it is gone. A line
    that moved but is still unique in the file is found again."""
    number = int(row["line"]) - 1
    if number < len(lines) and lines[number].strip() == row["old"]:
        return number
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def run_mutant(row, baseline, slots, args):
    identifier = row["id"]
    result = {"id": identifier, "build_s": 0.0, "run_s": 0.0, "detail": ""}
    if baseline[row["test"]] != "passed":
        return dict(result, result="baseline fails",
                    detail=f"{row['test']} fails without the mutant")

    base = OUT / "base"
    source = base / row["file"]
    lines = source.read_text().splitlines(keepends=True) if source.exists() else []
    index = find_line(lines, row)
    if index is None:
        return dict(result, result="line gone")
    if index + 1 != int(row["line"]):
        result["detail"] = f"line moved to {index + 1}; "
    text = lines[index]
    lines[index] = text[:len(text) - len(text.lstrip())] + row["new"] + "\n"
    shutil.rmtree(OUT / identifier, ignore_errors=True)
    mutated = OUT / identifier / row["file"]
    mutated.parent.mkdir(parents=True, exist_ok=True)
    mutated.write_text("".join(lines))

    # Each worker keeps its own copy of the tree and its builds from mutant to
    # mutant, so that only the generated files that differ are compiled again.
    # The last mutant's file is written back first, and a build that stopped
    # half way is dropped for a fresh copy of the baseline's.
    test = Test(row["test"])
    slot = slots.get()
    tree = OUT / f"slot{slot}"
    try:
        if not tree.exists():
            shutil.copytree(base, tree, symlinks=True, ignore=lambda folder, names:
                            ["build"] if Path(folder) == base else [])
        for restored in (tree / "restore").read_text().split() if (tree / "restore").exists() else []:
            (tree / restored).write_text((base / restored).read_text())
        (tree / "restore").write_text(row["file"])
        if not test.outputs(tree).exists():
            shutil.copytree(test.outputs(base), test.outputs(tree), symlinks=True)
        (tree / row["file"]).write_text("".join(lines))
        log_path = OUT / identifier / "mutant.log"
        outcome, build_s, run_s = build_and_run(test, tree, log_path, args)
        if outcome in ("no-build", "time-out"):
            shutil.rmtree(test.outputs(tree), ignore_errors=True)
    finally:
        slots.put(slot)

    verdict = {"passed": "survived", "failed": "killed"}.get(outcome, outcome)
    if verdict == "killed":
        result["detail"] += first_failure(log_path) + "; "
    return dict(result, result=verdict, build_s=build_s, run_s=run_s,
                detail=result["detail"] + f"log {log_path.relative_to(ROOT)}")


def proof_template(identifier):
    """The row's proof, an EQY or a SymbiYosys file, or None."""
    for suffix in ("eqy", "sby"):
        path = PROOFS / f"{identifier}.{suffix}"
        if path.exists():
            return path
    return None


def prove(row, result, args):
    """Runs the row's proof of the original against the mutated file. EQY
    takes both as gold.sv and gate.sv. A SymbiYosys miter instantiates both,
    so their module is renamed with _gold and _gate, and the miter's own
    sources (proofs/ID_*.sv) are copied beside them."""
    work = OUT / row["id"] / "proof"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    template = proof_template(row["id"])
    gold = (OUT / "base" / row["file"]).read_text()
    gate = (OUT / row["id"] / row["file"]).read_text()
    if template.suffix == ".sby":
        module = Path(row["file"]).stem
        pattern = re.compile(rf"^module {module}\b", re.MULTILINE)
        gold = pattern.sub(f"module {module}_gold", gold)
        gate = pattern.sub(f"module {module}_gate", gate)
        for source in PROOFS.glob(f"{row['id']}_*.sv"):
            shutil.copy2(source, work / source.name)
    (work / "gold.sv").write_text(gold)
    (work / "gate.sv").write_text(gate)
    proof = work / f"proof{template.suffix}"
    proof.write_text(template.read_text().replace("@ROOT@", str(OUT / "base")))
    tool = "eqy" if template.suffix == ".eqy" else "sby"
    started = time.monotonic()
    with open(work / f"{tool}.log", "w") as log:
        passed = call([tool, "-f", proof.name], log, args.proof_timeout, cwd=work) == 0
    seconds = time.monotonic() - started
    verdict = "proved equivalent" if passed else "survived"
    detail = (f"{tool} {'passed' if passed else 'did not pass'} in {seconds:.0f} s; "
              + result["detail"])
    return dict(result, result=verdict, detail=detail)


def prepare_base(tests, args):
    """Copies the tree once and runs every named test without mutants."""
    base = OUT / "base"
    if base.exists():
        shutil.rmtree(base)
    base.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, base / name, symlinks=True)
        elif source.exists():
            shutil.copy2(source, base / name)

    # Each test binary is built once, then its tests run on it
    outcomes = {}
    groups = {}
    for spec in sorted(tests):
        try:
            test = Test(spec)
        except ValueError as error:
            outcomes[spec] = str(error)
            continue
        groups.setdefault(test.outputs(base), []).append(test)

    def baseline(group):
        outputs = group[0].outputs(base).relative_to(base)
        with open(base / f"baseline-{'-'.join(outputs.parts[1:])}.log", "w") as log:
            start = time.monotonic()
            failure = build(group[0], base, log, args)
            print(f"baseline build {outputs}: "
                  f"{failure or 'built'} in {time.monotonic() - start:.0f} s", flush=True)
            for test in group:
                start = time.monotonic()
                outcome = failure or run(test, base, log, args)
                print(f"baseline {test.spec}: {outcome} in {time.monotonic() - start:.1f} s",
                      flush=True)
                outcomes[test.spec] = outcome

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(baseline, groups.values()))
    return outcomes


def main():
    global OUT, PROOFS
    cores = os.cpu_count() or 2
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="mutants to run, all when none are given")
    parser.add_argument("--table", type=Path, default=ROOT / "dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", type=Path, default=ROOT / "dv/mutants/waivers.tsv")
    parser.add_argument("--known", type=Path, default=ROOT / "dv/mutants/known.tsv")
    parser.add_argument("--out", type=Path, default=OUT, help="work folder")
    parser.add_argument("-j", "--jobs", type=int, default=cores)
    parser.add_argument("--timeout", type=int, default=300, help="processor seconds per test run")
    parser.add_argument("--build-timeout", type=int, default=2400, help="processor seconds per build")
    parser.add_argument("--proof-timeout", type=int, default=1800, help="processor seconds per proof")
    parser.add_argument("--keep", action="store_true", help="keep the workers' copies and builds")
    args = parser.parse_args()
    args.build_jobs = max(2, cores // args.jobs)

    # Each table has its own work folder and its proofs beside it
    OUT = args.out.resolve()
    PROOFS = args.table.resolve().parent / "proofs"

    rows = read_table(args.table)
    waivers = read_waivers(args.waivers)
    known = read_known(args.known)
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            sys.exit(f"not in {args.table}: {' '.join(sorted(unknown))}")
        rows = [row for row in rows if row["id"] in args.ids]
    live = [row for row in rows if not row.get("removed")]

    OUT.mkdir(parents=True, exist_ok=True)
    started = time.monotonic()
    baseline = prepare_base({row["test"] for row in live}, args)

    results = {row["id"]: dict(id=row["id"], result=f"removed ({row['removed']})", build_s=0.0,
                               run_s=0.0, detail="")
               for row in rows if row.get("removed")}

    for old in OUT.glob("slot*"):
        shutil.rmtree(old)
    slots = queue.Queue()
    for slot in range(args.jobs):
        slots.put(slot)

    def one(row):
        result = run_mutant(row, baseline, slots, args)
        if result["result"] == "survived" and proof_template(row["id"]):
            result = prove(row, result, args)

        # A waived or known row keeps the note of a moved line before its reason
        moved = re.search(r"line moved to \d+; ", result["detail"])
        moved = moved.group(0) if moved else ""
        if result["result"] == "survived" and row["id"] in waivers:
            result["result"] = "waived"
            result["detail"] = moved + waivers[row["id"]]
        elif result["result"] == "survived" and row["id"] in known:
            result["result"] = "known survivor"
            result["detail"] = moved + known[row["id"]]
        print(f"{row['id']} {row['file']}:{row['line']} {result['result']} "
              f"(build {result['build_s']:.0f} s, run {result['run_s']:.1f} s)", flush=True)
        return result

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for result in pool.map(one, live):
            results[result["id"]] = result
    if not args.keep:
        for slot in range(args.jobs):
            shutil.rmtree(OUT / f"slot{slot}", ignore_errors=True)

    # Results table and summary
    with open(OUT / "results.tsv", "w") as out:
        out.write("id\tunit\tfile\tline\tclass\ttest\tresult\tbuild_s\trun_s\tdetail\n")
        for row in rows:
            result = results[row["id"]]
            out.write("\t".join([row["id"], row["unit"], row["file"], row["line"], row["class"],
                                 row["test"], result["result"], f"{result['build_s']:.0f}",
                                 f"{result['run_s']:.1f}", result["detail"]]) + "\n")

    counts = {}
    for row in live:
        outcome = results[row["id"]]["result"]
        counts[outcome] = counts.get(outcome, 0) + 1
    passed = sum(counts.get(outcome, 0) for outcome in COUNTED_AS_PASSED)
    known_left = counts.get("known survivor", 0)
    failed = len(live) - passed - known_left
    skipped = len(rows) - len(live) + known_left
    print(", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items()))
          + f" in {time.monotonic() - started:.0f} s; results in {OUT.relative_to(ROOT)}/results.tsv")
    print(f"mutants: {passed} passed, {failed} failed" + (f", {skipped} skipped" if skipped else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
