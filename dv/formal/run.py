#!/usr/bin/env python3
"""Run the proofs of dv/formal side by side and print one line per proof."""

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

ROOT = Path(__file__).resolve().parents[2]
SOLVERS = {"yices": "yices-smt2", "boolector": "boolector", "bitwuzla": "bitwuzla", "z3": "z3"}


def read_sections(path):
    """Split an sby file into its sections, keeping raw lines."""
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        match = re.match(r"^\[(\w+)\]\s*$", line)
        if match:
            name = match.group(1)
            sections[name] = []
        elif name is not None and line.strip() and not line.lstrip().startswith("#"):
            sections[name].append(line.strip())
    return sections


def describe(path):
    """The proof's kind as the report prints it: its depth or its engine."""
    sections = read_sections(path)
    options = dict(line.split(None, 1) for line in sections.get("options", []) if len(line.split(None, 1)) == 2)
    engines = sections.get("engines", [])
    if not engines:
        raise ValueError("no engine")
    mode = options.get("mode", "")
    if mode == "bmc":
        return f"bounded, depth {options.get('depth', '20')}"
    if mode == "prove":
        return f"unbounded, {engines[0]}"
    raise ValueError(f"mode {mode!r} is neither bmc nor prove")


def needed_tools(path):
    tools = ["yosys"]
    for line in read_sections(path).get("engines", []):
        words = line.split()
        if words[0] == "abc":
            tools.append("yosys-abc")
        for word in words[1:]:
            if word in SOLVERS:
                tools.append(SOLVERS[word])
    return tools


def run_one(path, build, seconds):
    name = path.parent.name
    work = build / name
    started = time.monotonic()
    try:
        kind = describe(path)
    except ValueError as error:
        return name, "ERROR", f"unreadable sby file ({error})", 0.0, 0.0
    missing = [tool for tool in ["sby"] + needed_tools(path) if shutil.which(tool) is None]
    if missing:
        return name, "ERROR", kind + ", missing " + " ".join(missing), 0.0, 0.0

    shutil.rmtree(work, ignore_errors=True)
    build.mkdir(parents=True, exist_ok=True)
    log = open(build / f"{name}.log", "w")
    process = subprocess.Popen(["sby", "-f", "-d", str(work.resolve()), path.name],
                               cwd=path.parent, stdout=log, stderr=subprocess.STDOUT,
                               start_new_session=True, env=dict(os.environ, TMPDIR="/tmp"))
    timer = threading.Timer(seconds, lambda: os.killpg(process.pid, signal.SIGKILL))
    timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    timed_out = not timer.is_alive()
    timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    log.close()
    wall = time.monotonic() - started
    cpu = usage.ru_utime + usage.ru_stime

    if timed_out:
        return name, "TIMEOUT", kind, wall, cpu
    status_file = work / "status"
    result = status_file.read_text().split()[0] if status_file.exists() and status_file.read_text().split() else "ERROR"
    if result == "PASS" and process.returncode != 0:
        result = "ERROR"
    return name, result, kind, wall, cpu


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "formal")
    parser.add_argument("--seconds", type=float, default=900, help="time limit of each proof")
    parser.add_argument("proofs", nargs="*", type=Path)
    arguments = parser.parse_args()

    if not arguments.proofs:
        sys.exit("no proofs given")
    proofs = [path.resolve() for path in arguments.proofs]
    for path in proofs:
        if path.stem != path.parent.name:
            sys.exit(f"{path}: a proof NAME lives in dv/formal/NAME/NAME.sby")

    with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        results = list(pool.map(lambda path: run_one(path, arguments.build.resolve(), arguments.seconds), proofs))

    width = max(len(name) for name, *_ in results)
    total = 0.0
    for name, result, kind, wall, cpu in results:
        total += cpu
        print(f"{name:<{width}}  {result:<7}  {kind}, {wall:.1f} s wall, {cpu:.1f} s CPU")
    failed = [name for name, result, *_ in results if result != "PASS"]
    print(f"{len(results) - len(failed)} passed, {len(failed)} failed, {total:.1f} s CPU in all")
    if failed:
        print("logs: " + " ".join(str(arguments.build / f"{name}.log") for name in failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
