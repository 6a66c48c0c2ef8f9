#!/usr/bin/env python3
"""Run mutants from the table, each in its own copy of the repository."""

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from draw import check_anchor

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "mutants"
COPIED = ("Makefile", "rtl", "dv", "sw", "tools")
TIMEOUT_CODES = (124, 137)
MAX_WAIVERS = 2

# A make above us must not lend its job server to the copies. The simulation
# log is written unbuffered, so that a mutant can stop at its first failure.
ENVIRONMENT = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
ENVIRONMENT["PYTHONUNBUFFERED"] = "1"

# The copies share the compiler cache of the product's build folder
ENVIRONMENT.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))

# A failing test, or an assertion that fired between tests
KILL = re.compile(r"^FAILED: \S+ verilator(?: \w+: |: simulator error outside a test)")

# The same in a simulation log while it runs
FIRST_KILL = re.compile(r"\b\S+\.(?P<test>\w+) failed\b|^(\[\d+\] )?%(Error|Fatal)", re.M)
POLL_SECONDS = 1


def read_table(path):
    lines = path.read_text().splitlines()
    if not lines or "deliberate test bugs" not in lines[0].lower():
        sys.exit(f"{path}: the first line must say that these are deliberate test bugs")
    return list(csv.DictReader(lines[1:]))


def known_benches():
    result = subprocess.run(["make", "-s", "-C", str(ROOT), "--eval", "benches: ; @echo $(BENCHES)", "benches"],
                            capture_output=True, text=True, env=ENVIRONMENT)
    proofs = {"formal:" + path.stem for path in [*ROOT.glob("dv/formal/*/*.sby"), *ROOT.glob("dv/formal/*/*.py")]
              if path.stem == path.parent.name}
    return set(result.stdout.split()) | proofs


def placement(row, root):
    """None when the row's old text and anchor hold at its line in root, else why not."""
    target = root / row["file"]
    if not target.exists():
        return "file gone"
    return check_anchor(row, target.read_text().splitlines())


def prepare(row, work):
    """Copy the repository into work and apply the row's fault, if any.
    Returns None, or why the fault could not be applied."""
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for name in COPIED:
        if (ROOT / name).is_dir():
            shutil.copytree(ROOT / name, work / name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(ROOT / name, work / name)
    if row is None:
        return None

    # The old text and its anchor must still be on the row's line
    reason = placement(row, work)
    if reason:
        return reason
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return None


def classify(work, bench, log):
    run_dir = work / "build" / "verilator" / bench
    exit_file = run_dir / "exit"
    if not exit_file.exists():
        return "error"
    if int(exit_file.read_text().split()[0]) in TIMEOUT_CODES:
        return "time-out"

    # The bench runner starts the simulation log only after a good build
    if not (run_dir / "sim.log").exists():
        return "no build"
    if not (run_dir / "results.xml").exists():
        return "crash"
    if any(KILL.match(line) for line in log.splitlines()):
        return "killed"
    return "survived" if re.search(r"^\d+ passed, 0 failed$", log, re.M) else "error"


def descendants(pid):
    children = {}
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            parent = int(stat.read_text().rsplit(")", 1)[1].split()[1])
        except (OSError, IndexError):
            continue
        children.setdefault(parent, []).append(int(stat.parent.name))
    found, queue = [], [pid]
    while queue:
        for child in children.get(queue.pop(), []):
            found.append(child)
            queue.append(child)
    return found


def stop(process):
    # The bench time limit sits in a process group of its own, so we stop each descendant by id
    for pid in [process.pid] + descendants(process.pid):
        try:
            os.kill(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    process.communicate()


def first_failure(log, known):
    """The first failing test that is not a known failure. With known failures
    an assertion message can't be told from theirs, so only tests count."""
    try:
        text = log.read_text(errors="replace")
    except OSError:
        return None
    for match in FIRST_KILL.finditer(text):
        if not known or (match.group("test") and match.group("test") not in known):
            return match
    return None


def is_miter(bench):
    """Whether the bench is a proof of equality, written for each faulted copy."""
    name = bench.split(":", 1)[-1]
    return bench.startswith("formal:") and (ROOT / "dv" / "formal" / name / f"{name}.py").exists()


def run_equivalence(script, work, timeout):
    """Run a Yosys equivalence script. It ends on an assertion that fails
    with unproven pairs when the faulted copy differs from the product."""
    log_path = script.with_suffix(".log")
    try:
        result = subprocess.run(["yosys", "-q", "-l", str(log_path), str(script)], cwd=work,
                                capture_output=True, text=True, env=ENVIRONMENT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out"
    log = log_path.read_text(errors="replace") if log_path.exists() else ""
    (work / "make.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0 and "Equivalence successfully proven!" in log:
        return "equal"
    if re.search(r"^ERROR: Found \d+ unproven \$equiv cells", log, re.M):
        return "differs"
    return "error"


def run_proof(row, proof, work, timeout):
    """Run a proof of dv/formal on a copy. A failed proof kills the mutant. A
    miter is written for the row first, and passes when the faulted copy shows
    the same at every port as the product."""
    start = time.monotonic()
    reason = prepare(row, work)
    if reason:
        return reason, 0
    sby = Path("dv/formal") / proof / f"{proof}.sby"
    outcomes = {"FAIL": "killed", "PASS": "survived"}
    if is_miter(f"formal:{proof}"):
        sby = Path("build/formal/miters") / proof / f"{proof}.sby"
        written = subprocess.run([sys.executable, f"dv/formal/{proof}/{proof}.py", "--rtl", str(ROOT / "rtl"),
                                  "--faulted", str(work / "rtl"), "--out", str(sby.parent)], cwd=work)
        if written.returncode != 0:
            return "error", round(time.monotonic() - start)
        script = work / sby.with_suffix(".ys")
        if script.exists():
            return run_equivalence(script, work, timeout), round(time.monotonic() - start)
        outcomes = {"FAIL": "differs", "PASS": "equal"}
    command = [sys.executable, "dv/formal/run.py", "--jobs", "1", "--seconds", str(timeout),
               "--build", "build/formal", str(sby)]
    output = subprocess.run(command, cwd=work, capture_output=True, text=True, env=ENVIRONMENT).stdout
    (work / "make.log").write_text(output)
    match = re.search(rf"^{re.escape(proof)}\s+(\S+)", output, re.M)
    outcomes["TIMEOUT"] = "time-out"
    return outcomes.get(match and match.group(1), "error"), round(time.monotonic() - start)


def accepted(row, result):
    """A row run on a proof of equality must be proved equal, any other killed.
    A survivor passes only with a waiver, which a proved row never needs."""
    if is_miter(row["bench"]):
        return result == "equal" and not row["waiver"].strip()
    return result == "killed" or (result == "survived" and bool(row["waiver"].strip()))


def known_failing(bench):
    """The Verilator tests of this bench that dv/known_failures.txt lists."""
    listed = ROOT / "dv" / "known_failures.txt"
    if not listed.exists():
        return set()
    tests = set()
    for line in listed.read_text().splitlines():
        fields = line.partition("#")[0].split()
        if len(fields) == 3 and fields[0].split(".")[0] == bench and fields[1] == "verilator":
            tests.add(fields[2])
    return tests


def run_bench(row, bench, work, timeout):
    """Run a bench on a copy. A mutant stops at the first test that fails, other
    than a known failure of the bench. A mutant that no test fails runs to the end
    and is judged by the report, which leaves known failures out."""
    if bench.startswith("formal:"):
        return run_proof(row, bench.split(":", 1)[1], work, timeout)
    start = time.monotonic()
    reason = prepare(row, work)
    if reason:
        return reason, 0
    known = known_failing(bench)

    command = ["make", "-C", str(work), "--no-print-directory", "test", f"BENCH={bench}", "SIM=verilator",
               "LINE_COVERAGE=0"]
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               env=ENVIRONMENT)
    log = work / "build" / "verilator" / bench / "sim.log"
    while True:
        try:
            output = process.communicate(timeout=POLL_SECONDS)[0]
            break
        except subprocess.TimeoutExpired:
            seconds = round(time.monotonic() - start)
            if seconds > timeout:
                stop(process)
                return "time-out", seconds
            if row is not None and first_failure(log, known):
                stop(process)
                (work / "make.log").write_text(f"stopped at the first failure in {log}\n")
                return "killed", seconds
    (work / "make.log").write_text(output)
    return classify(work, bench, output), round(time.monotonic() - start)


def product_passed(bench, runs):
    """Whether the product passed this bench on Verilator in the runs of make test,
    made after the last change to the sources."""
    exit_file = runs / "verilator" / bench / "exit"
    if not exit_file.exists():
        return False
    newest = max(path.stat().st_mtime for name in COPIED for path in [ROOT / name, *(ROOT / name).rglob("*")]
                 if path.is_file() and "__pycache__" not in path.parts)
    if exit_file.stat().st_mtime < newest:
        return False
    report = subprocess.run([sys.executable, str(ROOT / "tools" / "cocotb_bench.py"), "report", str(exit_file)],
                            capture_output=True, text=True, env=ENVIRONMENT)
    return report.returncode == 0 and re.search(r"^\d+ passed, 0 failed$", report.stdout, re.M) is not None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="*", help="units to run, all rows when none is given")
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants" / "table.csv")
    parser.add_argument("--ids", nargs="*", default=[], help="run only these row ids")
    parser.add_argument("--jobs", "-j", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per mutant, build included")
    parser.add_argument("--passed-in", type=Path, help="take a bench's pass on the product from the runs "
                        "of make test in this folder, if they are newer than the sources")
    args = parser.parse_args()

    table = read_table(args.table)
    waived = [row for row in table if row["waiver"].strip()]
    if len(waived) > MAX_WAIVERS:
        sys.exit(f"{len(waived)} waived rows, at most {MAX_WAIVERS} are allowed")
    rows = [row for row in table if (not args.units or row["unit"] in args.units)
            and (not args.ids or row["id"] in args.ids)]
    for unit in sorted(set(args.units) - {row["unit"] for row in table}):
        print(f"no rows for unit {unit}")
    if not rows:
        sys.exit("no mutant selected")

    # A row off its anchor fails at once and is not run, and the rest still run
    misplaced = {row["id"]: placement(row, ROOT) for row in rows}
    misplaced = {key: reason for key, reason in misplaced.items() if reason}
    for row in rows:
        if row["id"] in misplaced:
            print(f"row {row['id']} {row['file']}:{row['line']}: {misplaced[row['id']]}, not run")

    # Every bench must pass on the product first, or its kills mean nothing
    BUILD.mkdir(parents=True, exist_ok=True)
    known = known_benches()
    needed = sorted({row["bench"] for row in rows if not is_miter(row["bench"]) and row["id"] not in misplaced} & known)
    reused = {bench for bench in needed if args.passed_in and product_passed(bench, args.passed_in)}
    good = set(reused)
    for bench in sorted(reused):
        print(f"bench {bench} on the product: passed in {args.passed_in / 'verilator' / bench}")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = {bench: pool.submit(run_bench, None, bench, BUILD / f"product-{bench.replace(':', '-')}", args.timeout)
                for bench in needed if bench not in reused}
        for bench in jobs:
            result, seconds = jobs[bench].result()
            print(f"bench {bench} on the product: {'passed' if result in ('survived', 'equal') else result}, {seconds} s")
            if result in ("survived", "equal"):
                good.add(bench)

    results = {row["id"]: ("no bench", 0) for row in rows if row["bench"] not in known}
    good |= {row["bench"] for row in rows if is_miter(row["bench"])} & known
    results.update({row["id"]: ("bench fails", 0) for row in rows if row["bench"] in set(needed) - good})
    results.update({key: (reason, 0) for key, reason in misplaced.items()})
    # The mutants of the slowest benches start first
    def seconds(row):
        exit_file = args.passed_in / "verilator" / row["bench"] / "exit" if args.passed_in else None
        return int(exit_file.read_text().split()[1]) if exit_file and exit_file.exists() else 0

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = {row["id"]: pool.submit(run_bench, row, row["bench"], BUILD / row["id"], args.timeout)
                for row in sorted(rows, key=seconds, reverse=True)
                if row["bench"] in good and row["id"] not in misplaced}
        for row in rows:
            if row["id"] in jobs:
                results[row["id"]] = jobs[row["id"]].result()
            result, seconds = results[row["id"]]
            waived = " (waived)" if row["waiver"].strip() else ""
            print(f"{row['id']:>4} {row['unit']:<14} {row['file'] + ':' + row['line']:<34} {result:<11} {seconds:>5} s{waived}")

    with (BUILD / "results.csv").open("w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "unit", "file", "line", "kind", "bench", "result", "seconds", "waiver"])
        for row in rows:
            writer.writerow([row[key] for key in ("id", "unit", "file", "line", "kind", "bench")]
                            + list(results[row["id"]]) + [row["waiver"]])

    # Survivors are counted as waived or not, and every row is counted once
    counts = {}
    for row in rows:
        result = results[row["id"]][0]
        if result == "survived":
            result = "survived, waived" if row["waiver"].strip() else "survived, not waived"
        counts[result] = counts.get(result, 0) + 1
    summary = [f"{counts.pop(name, 0)} {name}" for name in
               ("killed", "equal", "survived, waived", "survived, not waived", "no build")]
    print(f"{len(rows)} rows: " + "; ".join(summary + [f"{count} {name}" for name, count in sorted(counts.items())]))
    failures = [row["id"] for row in rows if not accepted(row, results[row["id"]][0])]
    if failures:
        print("not accepted: " + " ".join(failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
