#!/usr/bin/env python3
"""Run one cocotb bench on poppy or Verilator, and report over all runs."""

import argparse
import os
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PRIMARY = "poppy"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"

# Lines that mark a failed assertion or $error in each simulator's log
SIM_ERROR = {
    "poppy": re.compile(r"^(ERROR|FATAL):"),
    "verilator": re.compile(r"^(\[\d+\] )?%(Error|Fatal)"),
}
TEST_START = re.compile(r"\brunning \S+\.(\w+) \(\d+/\d+\)")
TEST_END = re.compile(r"\b\S+\.\w+ (passed|failed|skipped)\b")
TIMEOUT_CODES = (124, 137)

# Bench options that only Verilator's build takes. With --hierarchical, the
# modules named by hier_block in a .vlt file of the bench are built once each.
VERILATOR_ONLY = ("--hierarchical",)


def expand_file_list(path, out):
    """Flatten a file list into tokens with absolute paths."""
    text = Path(path).read_text()
    text = re.sub(r"//.*|#.*", "", text)
    tokens = iter(text.split())
    for token in tokens:
        if token in ("-f", "-F"):
            expand_file_list(ROOT / next(tokens), out)
        elif token.startswith("+incdir+"):
            out.append("+incdir+" + str(ROOT / token[len("+incdir+"):]))
        elif token.startswith(("-", "+")):
            out.append(token)
        else:
            out.append(str(ROOT / token))


def write_sources(args, build):
    tokens = []
    for name in args.files:
        if name.endswith(".f"):
            expand_file_list(ROOT / name, tokens)
        elif name.endswith(".vlt") and args.sim != "verilator":
            continue
        else:
            tokens.append(str(ROOT / name))
    sources = build / "sources.f"
    sources.write_text("\n".join(tokens) + "\n")
    return sources


def test_modules(args):
    names = sorted(p.stem for p in (ROOT / args.tests).glob("test_*.py"))
    if not names:
        sys.exit(f"no test_*.py in {args.tests}")
    # Further tests run first, so that a check from power-up sees the start
    if args.extra_tests:
        names = sorted(p.stem for p in (ROOT / args.extra_tests).glob("test_*.py")) + names
    return ",".join(names)


TEST_DEF = re.compile(r"^async def (test_\w+)", re.M)


def any_of(names):
    return "(" + "|".join(re.escape(n) for n in names) + r")\b"


def test_filter(args):
    """Filter for the tests of this run, or None for every test.

    The tests left after --skip, and of those only the ones --keep names if it
    is given, are dealt out to the K parts in file order. The last part takes
    every test that no other part names or leaves out, so none can be missed."""
    names = []
    for path in sorted((ROOT / args.tests).glob("test_*.py")):
        names += [f"{path.stem}.{name}" for name in TEST_DEF.findall(path.read_text())]
    unknown = set(args.skip + args.keep) - {name.split(".")[1] for name in names}
    if unknown:
        sys.exit(f"no such test to skip or keep in {args.tests}: {' '.join(sorted(unknown))}")
    kept = [name for name in names if name.split(".")[1] not in args.skip
            and (not args.keep or name.split(".")[1] in args.keep)]
    skipped = [name for name in names if name not in kept]
    index, count = (int(x) for x in args.shard.split("/")) if args.shard else (1, 1)
    dealt = [kept[i::count] for i in range(count)]
    if index < count:
        if not dealt[index - 1]:
            sys.exit(f"shard {args.shard} of {args.tests} has no test")
        return "^" + any_of(dealt[index - 1])
    others = skipped + [name for i in range(count - 1) for name in dealt[i]]
    return "^(?!" + any_of(others) + ")" if others else None


def python_path(args):
    folders = [str(ROOT / args.tests), str(ROOT / "dv" / "model"), str(ROOT / "dv" / "lib")]
    if args.extra_tests:
        folders.append(str(ROOT / args.extra_tests))
    return folders


def run_poppy(args, build, sources, modules):
    from cocotb_tools import config
    import find_libpython

    env = dict(os.environ)
    # cocotb loads through its Icarus VPI library on poppy
    env.update(
        COCOTB_TEST_MODULES=modules,
        COCOTB_TOPLEVEL=args.toplevel,
        TOPLEVEL_LANG="verilog",
        COCOTB_RESULTS_FILE=str(build / "results.xml"),
        COCOTB_RANDOM_SEED=str(args.seed),
        PYGPI_PYTHON_BIN=sys.executable,
        GPI_USERS=f"{find_libpython.find_libpython()};{config.pygpi_entry_point()}",
        PYTHONPATH=os.pathsep.join(python_path(args) + sys.path),
    )
    if args.from_x and args.random_cells:
        states = ["-initreg", f"random:{args.seed}"]
    elif args.from_x:
        states = []
    else:
        states = [f"--two-state=random:{args.seed}", "--two-state-module", args.dut or args.toplevel]
    # A netlist runs with the cell models' timing off
    if args.gate_level:
        states.append("-nospecify")
    if args.threads:
        states += ["--threads", str(args.threads), "--build-threads", str(args.threads)]
    command = [
        "poppy", "sim", "-f", str(sources), *args.compile_options,
        "--top", args.toplevel,
        "--timescale", "1ns/1ps",
        "--seed", str(args.seed),
        *states,
        "-vpi", str(config.lib_name_path("vpi", "icarus")),
        *args.plusargs,
    ]
    (build / "command.txt").write_text(" ".join(command) + "\n")
    sys.stdout.flush()
    os.chdir(build)
    os.execvpe(command[0], command, env)


def ports_only_options(args, build):
    """Options that make the toplevel's own signals visible to the tests, and nothing below it.

    Verilator evaluates every combinational block that reads a visible signal
    once more at the start of each evaluation. We therefore avoid --public-depth,
    which also opens the modules below the top. In the chain's hierarchical
    block those are the chip's units, and their filters and lanes then ran on
    every clock edge of every chip."""
    control = build / "ports.vlt"
    control.write_text(f'`verilator_config\npublic_flat_rw -module "{args.toplevel}" -var "*"\n')
    return ["--no-public-flat-rw", str(control)]


CXX_ALIAS_LIMITS = ("--param=sccvn-max-alias-queries-per-access=100", "--param=dse-max-alias-queries-per-store=32")


def build_verilator(args, build, sources):
    import cocotb_tools.runner
    from cocotb_tools.runner import get_runner

    # The level applies to the model's per-cycle code (OPT_FAST) alone, and the
    # code that runs once stays unoptimized as Verilator builds it. A variable in
    # MAKEFLAGS counts as one on the command line of the make the runner starts.
    #
    # GCC's alias walks (value numbering and dead-store removal) over the
    # model's long functions took a large share of each per-cycle file, so we
    # cap the queries that each access and store may make. A capped walk only
    # gives up an optimization, and the runs took within 6% of their time.
    if args.cxx_opt:
        flags = os.environ.get("MAKEFLAGS", "")
        separator = " " if " -- " in f" {flags} " else " -- "
        # a space inside a value in MAKEFLAGS is escaped
        fast = "\\ ".join([f"-O{args.cxx_opt}", *CXX_ALIAS_LIMITS])
        os.environ["MAKEFLAGS"] = f"{flags}{separator}OPT_FAST={fast}"

    # The runner starts the C++ build with its own job count
    threads = []
    if args.threads:
        cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = args.threads
        threads = ["--verilate-jobs", str(args.threads)]

    # The platform's models leave their timing checks in specify blocks, which
    # Verilator skips with a warning each. The stage times go to Vtop__stats.txt.
    gate = ["-Wno-SPECIFYIGN", "-Wno-TIMESCALEMOD", "--stats"] if args.gate_level else []
    runner = get_runner("verilator")
    runner.build(
        hdl_toplevel=args.toplevel,
        build_dir=build,
        build_args=[
            "--assert", "--timing", "-Wno-fatal",
            "--x-assign", "unique", "--x-initial", "unique",
            *([] if args.no_coverage else ["--coverage-line"]),
            *(ports_only_options(args, build) if args.ports_only else []),
            *threads, *gate,
            "-f", str(sources), *args.compile_options, *args.verilator_options,
        ],
        timescale=("1ns", "1ps"),
        log_file=build / "build.log",
    )
    return runner


def run_verilator(args, build, sources, modules):
    sys.path[:0] = python_path(args)
    (build / "coverage.dat").unlink(missing_ok=True)
    if args.build:
        # A shard runs the model that one shared build made
        from cocotb_tools.runner import get_runner

        runner = get_runner("verilator")
        build_dir = Path(args.build).resolve()
    else:
        runner = build_verilator(args, build, sources)
        build_dir = build
    try:
        runner.test(
            test_module=modules,
            hdl_toplevel=args.toplevel,
            hdl_toplevel_lang="verilog",
            build_dir=build_dir,
            test_dir=build,
            seed=args.seed,
            plusargs=[
                "+verilator+rand+reset+2",
                f"+verilator+seed+{args.seed}",
                "+verilator+error+limit+100",
                f"+verilator+coverage+file+{build / 'coverage.dat'}",
                *args.plusargs,
            ],
            results_xml=str(build / "results.xml"),
            log_file=build / "sim.log",
        )
    except RuntimeError as error:
        print(error)
        return 1
    return 0


def run(args):
    build = Path(args.dir).resolve()
    build.mkdir(parents=True, exist_ok=True)
    sources = write_sources(args, build)
    # --ports-only: the tests touch the toplevel's ports alone, so Verilator
    # need not make every signal visible, which costs a large design most of
    # its build time
    args.ports_only = "--ports-only" in args.options
    args.options = [o for o in args.options if o != "--ports-only"]
    args.compile_options = [o for o in args.options if o.startswith(("-G", "-D"))]
    args.verilator_options = [o for o in args.options if o in VERILATOR_ONLY]
    args.plusargs = [o for o in args.options if o.startswith("+")]
    if len(args.compile_options) + len(args.verilator_options) + len(args.plusargs) != len(args.options):
        sys.exit(f"bench options must be -G, -D, --ports-only, {', '.join(VERILATOR_ONLY)} or plusargs: {args.options}")
    if args.command == "build":
        build_verilator(args, build, sources)
        return 0
    modules = test_modules(args)
    if args.shard or args.skip or args.keep:
        selected = test_filter(args)
        if selected:
            os.environ["COCOTB_TEST_FILTER"] = selected
    if args.sim == "verilator":
        return run_verilator(args, build, sources, modules)
    return run_poppy(args, build, sources, modules)


def load_known_failures():
    """Map (bench, sim, test) to the written reason."""
    known = {}
    if not KNOWN_FAILURES.exists():
        return known, []
    problems = []
    for number, line in enumerate(KNOWN_FAILURES.read_text().splitlines(), 1):
        entry, _, reason = line.partition("#")
        fields = entry.split()
        if not fields:
            continue
        if len(fields) != 3 or not reason.strip():
            problems.append(f"{KNOWN_FAILURES.name}:{number}: expected 'bench sim test  # reason'")
            continue
        bench, sim, test = fields
        # The table names the project simulator by role, not by tool
        sim = PRIMARY if sim == "simulator" else sim
        known[(bench, sim, test)] = reason.strip()
    return known, problems


def read_results(xml_path):
    """Return [(name, outcome, message)] from a cocotb JUnit file."""
    cases = []
    for case in ET.parse(xml_path).getroot().iter("testcase"):
        name = case.get("name")
        outcome, message = "passed", ""
        for tag in ("failure", "error", "skipped"):
            element = case.find(tag)
            if element is not None:
                outcome = "skipped" if tag == "skipped" else "failed"
                message = (element.get("message") or tag).splitlines()[0][:160]
                break
        cases.append([name, outcome, message])
    return cases


def scan_log(log_path, sim):
    """Errors printed by the simulator, keyed by the test running at the time."""
    pattern = SIM_ERROR[sim]
    errors = {}
    current = None
    if not log_path.exists():
        return errors
    for line in log_path.read_text(errors="replace").splitlines():
        start = TEST_START.search(line)
        if start:
            current = start.group(1)
        elif TEST_END.search(line):
            current = None
        elif pattern.match(line):
            errors.setdefault(current, line.strip()[:160])
    return errors


def judge(run_dir, known):
    # A shard's folder is BENCH.I, and the known failures name the bench
    sim, shard = run_dir.parent.name, run_dir.name
    bench = shard.split(".")[0]
    status = (run_dir / "exit").read_text().split()
    code, seconds = int(status[0]), int(status[1])
    cpu = sum(float(x) for x in status[2:4])
    log = run_dir / ("sim.log" if sim == "verilator" else "run.log")
    results = run_dir / "results.xml"
    problems = []
    cases = []
    if code in TIMEOUT_CODES:
        problems.append(f"time-out after {seconds} s")
    elif results.exists():
        try:
            cases = read_results(results)
        except ET.ParseError as error:
            problems.append(f"unreadable results.xml ({error})")
    else:
        problems.append("no results.xml")
    if not cases and not problems:
        problems.append("no test ran")

    errors = scan_log(log, sim)
    for case in cases:
        if case[0] in errors:
            case[1:] = ["failed", errors.pop(case[0])]
    for test, line in errors.items():
        if test not in [case[0] for case in cases]:
            problems.append(f"simulator error outside a test: {line}")
    if code and not problems and all(case[1] == "passed" for case in cases):
        problems.append(f"exit code {code}")

    lines = []
    passed = failed = 0
    for name, outcome, message in cases:
        reason = known.get((bench, sim, name))
        if outcome == "passed":
            passed += 1
            if reason is not None:
                lines.append(f"unexpected pass: {bench} {sim} {name}")
        elif reason is not None:
            lines.append(f"known failure: {bench} {sim} {name} ({reason})")
        else:
            failed += 1
            lines.append(f"FAILED: {bench} {sim} {name}: {outcome} {message}")
    for problem in problems:
        failed += 1
        lines.append(f"FAILED: {bench} {sim}: {problem} (see {os.path.relpath(run_dir, ROOT)})")
    row = f"{shard:<16}{sim:<12}{passed:>6}{failed:>8}{seconds:>8} s{cpu:>8.0f} s"
    return passed, failed, row, lines


def build_row(run_dir):
    """The shared Verilator build of a sharded bench, once per bench."""
    times = run_dir.parent / run_dir.name.split(".")[0] / "model" / "time"
    if "." not in run_dir.name or not times.exists():
        return None
    fields = times.read_text().split()
    return f"{run_dir.name.split('.')[0] + ' build':<16}{run_dir.parent.name:<12}{'':>14}{fields[1]:>8} s" \
        f"{sum(float(x) for x in fields[2:4]):>8.0f} s"


def report(args):
    known, problems = load_known_failures()
    total_passed = total_failed = 0
    rows, details = [], []
    for exit_file in args.runs:
        run_dir = (ROOT / exit_file).parent
        if not (run_dir / "exit").exists():
            total_failed += 1
            details.append(f"FAILED: {os.path.relpath(run_dir, ROOT)} did not run")
            continue
        passed, failed, row, lines = judge(run_dir, known)
        total_passed += passed
        total_failed += failed
        build = build_row(run_dir)
        if build and build not in rows:
            rows.append(build)
        rows.append(row)
        details += lines
    for problem in problems:
        total_failed += 1
        details.append(f"FAILED: {problem}")
    print(f"{'bench':<16}{'sim':<12}{'passed':>6}{'failed':>8}{'time':>10}{'cpu':>10}")
    print("\n".join(rows))
    if details:
        print("\n".join(details))
    print(f"{total_passed} passed, {total_failed} failed")
    return 1 if total_failed or not args.runs else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    for command in ("run", "build"):
        bench = commands.add_parser(command)
        bench.add_argument("--sim", required=True, choices=sorted(SIM_ERROR))
        bench.add_argument("--dir", required=True)
        bench.add_argument("--toplevel", required=True)
        bench.add_argument("--dut")
        bench.add_argument("--tests", required=True)
        bench.add_argument("--seed", type=int, default=1)
        bench.add_argument("--files", nargs="*", default=[])
        bench.add_argument("--options", type=str.split, default=[])
        bench.add_argument("--shard", help="I/K: run the I-th of K parts of the tests")
        bench.add_argument("--build", help="Verilator: run the model built in this folder")
        bench.add_argument("--no-coverage", action="store_true", help="Verilator: build without coverage")
        bench.add_argument("--cxx-opt", choices=("0", "1", "2", "s"),
                           help="Verilator: compile the model's per-cycle code at this C++ optimization level")
        bench.add_argument("--skip", type=str.split, default=[], help="tests this run leaves out")
        bench.add_argument("--keep", type=str.split, default=[], help="the only tests this run takes")
        bench.add_argument("--gate-level", action="store_true",
                           help="a netlist, without the cell models' timing checks")
        bench.add_argument("--from-x", action="store_true",
                           help="poppy: four states from X, with no part in two states")
        bench.add_argument("--random-cells", action="store_true",
                           help="poppy, with --from-x: the cells' flops start from random values")
        bench.add_argument("--extra-tests", help="a folder of further test modules")
        bench.add_argument("--threads", type=int,
                           help="at most this many threads, to build and to run (Verilator: to build)")
    summary = commands.add_parser("report")
    summary.add_argument("runs", nargs="*")
    args = parser.parse_args()
    return report(args) if args.command == "report" else run(args)


if __name__ == "__main__":
    sys.exit(main())
