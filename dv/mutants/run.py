#!/usr/bin/env python3
"""Run mutants of the table against their benches, each on its own copy of rtl/."""

import argparse
import os
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

import mutant_table
import schema
from mutant_table import ROOT

sys.path.insert(0, str(ROOT / "dv"))
from jobslots import Slots  # noqa: E402
from run_tests import list_tests, wait_with_cpu  # noqa: E402

BENCH_DIR = ROOT / "dv/tests"

# Benches that are not cocotb benches: the make variable that holds the
# repository root, the variable with their design files, and the goals that
# build and run them. {root} is the copy.
PLAIN_BENCHES = {
    "common": {
        "root_var": "ROOT",
        "sources_var": "LIB_FILES",
        "build_goal": "{root}/build/common/obj_dir/tb_common",
        "test_goal": "test",
        "extra": ["RUN_TIMEOUT={limit}"],
    },
    # The prefetch unit's bench is the simulation of its proof harness, so the
    # copy also links formal/, which no row changes
    "pf": {
        "root_var": "ROOT",
        "sources_var": "BENCH_FILES",
        "build_goal": "{root}/build/pf/obj_dir/nh_fv_pf_tb",
        "test_goal": "test",
        "extra": ["RUN_TIMEOUT={limit}"],
        "links": ["formal"],
    },
}

# Outcomes
KILLED = "killed"
SURVIVED = "survived"
TIMEOUT = "time-out"
NO_BUILD = "no build"
LINE_GONE = "line gone"
NOT_RUN = "not run"
PASSED = "passed"


class Result:
    def __init__(self, name, bench, outcome, seconds=0.0, detail=""):
        self.name = name
        self.bench = bench
        self.outcome = outcome
        self.seconds = seconds
        self.detail = " ".join(detail.split())
        # CPU seconds of its builds and test runs, taken from the thread that ran it
        self.cpu = getattr(CPU, "seconds", 0.0)
        CPU.seconds = 0.0


# Benches run as from a shell: variables given to an outer make on its command
# line (BUILD, for one) would otherwise reach them through MAKEFLAGS.
BENCH_ENV = {name: value for name, value in os.environ.items()
             if name not in ("MAKEFLAGS", "MFLAGS", "MAKEOVERRIDES", "MAKELEVEL")}

# Under an outer make -jN the builds and test runs take their jobs from its
# jobserver, which share_jobserver() puts into BENCH_ENV, and get no -j of
# their own
SHARED = {"on": False}


def share_jobserver(fifo):
    BENCH_ENV["MAKEFLAGS"] = f"-j{os.cpu_count() or 1} --jobserver-auth=fifo:{fifo}"
    BENCH_ENV["BUILD_JOBS"] = ""
    SHARED["on"] = True

# Compiler cache for the C++ that Verilator writes. A copy compiles from its
# own folder with its design files named relative to it, so that the C++ of
# every copy names the same paths and an unchanged file is a cache hit. The
# sloppiness lets ccache take Verilator's precompiled headers.
CACHE_ENV = {
    "OBJCACHE": "ccache",
    "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime",
    "CCACHE_NOHASHDIR": "1",
}


# CPU seconds of the make runs of the row or unmutated run that this thread
# is working on
CPU = threading.local()


def run_make(arguments, log, limit, env=None):
    """Run make in its own process group; return its exit code, or None
    when the wall-clock limit ran out."""
    with open(log, "a") as handle:
        handle.write("$ " + " ".join(arguments) + "\n")
        handle.flush()
        process = subprocess.Popen(arguments, stdout=handle, stderr=subprocess.STDOUT, start_new_session=True,
                                   env=env or BENCH_ENV)
        code, seconds = wait_with_cpu(process, limit)
        CPU.seconds = getattr(CPU, "seconds", 0.0) + seconds
        return code


def make_variable(bench, name, overrides, work):
    """Value of a make variable as the bench's own Makefile sets it."""
    printer = work / "print.mk"
    printer.write_text("print-%:\n\t@echo '$($*)'\n")
    result = subprocess.run(["make", "-s", "--no-print-directory", "-C", str(BENCH_DIR / bench), "-f", "Makefile",
                             "-f", str(printer), *overrides, f"print-{name}"],
                            capture_output=True, text=True, env=BENCH_ENV)
    if result.returncode != 0:
        raise RuntimeError(f"make could not print {name} for bench {bench}: {result.stderr.strip()[:300]}")
    return result.stdout.split()


def bench_tests(field):
    """Bench of a row and the tests it names: 'top' or 'top:test_top.test_a,test_random.test_random'."""
    bench, _, tests = field.partition(":")
    return bench, [name for name in tests.split(",") if name]


def test_filter(tests):
    """cocotb test filter for the named tests, quoted for the shell of cocotb's
    makefile, with the end anchor doubled for make."""
    names = "|".join(name.replace(".", r"\.") for name in tests)
    return f"COCOTB_TEST_FILTER='^({names})$$'"


def function_filter(functions):
    """cocotb test filter for test functions of any module, quoted as above."""
    return f"COCOTB_TEST_FILTER='^[^.]*\\.({'|'.join(functions)})$$'"


def test_modules(tests):
    return "COCOTB_TEST_MODULES=" + ",".join(sorted({name.split(".")[0] for name in tests}))


def bench_copy(bench, copy):
    """Give the copy a folder of the bench that links to the bench's own
    files, and links to the rest of dv/, so the bench runs from the copy."""
    real = BENCH_DIR / bench
    folder = copy / "dv/tests" / bench
    folder.mkdir(parents=True, exist_ok=True)
    for entry in real.iterdir():
        if entry.name in ("sim_build", "results.xml", "__pycache__") or (folder / entry.name).exists():
            continue
        (folder / entry.name).symlink_to(entry)
    for entry in (ROOT / "dv/tests").iterdir():
        if entry.is_dir() and not (copy / "dv/tests" / entry.name).exists():
            (copy / "dv/tests" / entry.name).symlink_to(entry)
    for entry in (ROOT / "dv").iterdir():
        if entry.name != "tests" and not (copy / "dv" / entry.name).exists():
            (copy / "dv" / entry.name).symlink_to(entry)
    return folder


def failed_tests(results):
    """Names of the failed test cases in a results file, and the count of all."""
    cases = list(ET.parse(results).getroot().iter("testcase"))
    failed = [case.get("name") for case in cases if case.find("failure") is not None or case.find("error") is not None]
    return failed, len(cases)


def run_bench(bench, tests, copy, mutated_file, build_limit, run_limit, build_jobs, cache_dir, first=None,
              settings=(), test_jobs=1, cache_log=None, extra_files=(), run_dir=None, plusargs=""):
    """Build and run one bench, or the named tests of it, against the copy.
    A cocotb bench given first (test functions) runs those one at a time,
    then the named tests one at a time, and the first failure ends the run.
    settings go to make for a cocotb bench, and test_jobs is the tests it may
    run at once. extra_files (relative to the copy) go ahead of the design
    files of a cocotb bench. With run_dir, the log and results go there
    rather than into the copy, so that several rows can run their tests on
    the build of one copy, each with its own plusargs. Returns (outcome, detail)."""
    env = None
    run_dir = run_dir or copy
    log = run_dir / "bench.log"
    log.write_text("")
    bench_path = BENCH_DIR / bench
    if not (bench_path / "Makefile").is_file():
        return NOT_RUN, f"{bench_path.relative_to(ROOT)}/Makefile is missing"

    if bench in PLAIN_BENCHES:
        setting = PLAIN_BENCHES[bench]
        # The bench's own files are read from under its root, so the copy
        # gets a link to the real bench folder
        link = copy / "dv/tests" / bench
        link.parent.mkdir(parents=True, exist_ok=True)
        if not link.exists():
            link.symlink_to(bench_path)
        for folder_name in setting.get("links", []):
            if not (copy / folder_name).exists():
                (copy / folder_name).symlink_to(ROOT / folder_name)
        overrides = [f"{setting['root_var']}={copy}"]
        overrides += [item.format(limit=int(run_limit * 2) + 60) for item in setting["extra"]]
        sources = make_variable(bench, setting["sources_var"], overrides, copy)
        sources = [str((copy / name).resolve()) if not Path(name).is_absolute() else name for name in sources]
        build_goal = setting["build_goal"].format(root=copy)
        test_goal = setting["test_goal"]
    else:
        verilog = make_variable(bench, "VERILOG_SOURCES", [], copy)
        rtl = str(ROOT / "rtl") + "/"
        sources = [str(copy / "rtl" / name[len(rtl):]) if name.startswith(rtl) else name for name in verilog]
        sources = [str(copy / name) for name in extra_files] + sources
        folder = bench_copy(bench, copy)
        # Design files by their path from the bench folder of the copy, which
        # is the same text in every copy
        relative = [os.path.relpath(name, folder) if name.startswith(str(copy) + "/") else name for name in sources]
        results = run_dir / "results.xml"
        jobs = "" if SHARED["on"] else build_jobs
        overrides = ["SIM_BUILD=sim_build", f"COCOTB_RESULTS_FILE={results}", f"BUILD_JOBS={jobs}",
                     "DESIGN_FILES=" + " ".join(relative), "VERILOG_SOURCES=" + " ".join(relative), *settings]
        bench_path = folder
        build_goal = "sim_build/Vtop"
        test_goal = str(results)
        env = dict(BENCH_ENV, **CACHE_ENV, CCACHE_DIR=str(cache_dir))
        if cache_log is not None:
            env["CCACHE_STATSLOG"] = str(cache_log)

    if mutated_file is not None and str(copy / mutated_file) not in sources:
        return NOT_RUN, f"bench {bench} does not compile {mutated_file}"
    outside = [name for name in sources if "/rtl/" in name and not name.startswith(str(copy) + "/")]
    if outside:
        return NOT_RUN, f"bench {bench} still reads design files outside the copy: {outside[0]}"

    command = ["make", "-C", str(bench_path), *overrides]
    code = run_make(command + [build_goal], log, build_limit, env)
    if code is None:
        return TIMEOUT, f"build passed the {build_limit:.0f} s limit"
    if code != 0:
        return NO_BUILD, f"build exited {code}"

    if bench not in PLAIN_BENCHES:
        # The run limit holds for all the runs of one copy together
        deadline = time.monotonic() + run_limit
        if first is None:
            runs = [[test_modules(tests), test_filter(tests)] if tests else []]
        elif tests:
            runs = [[test_modules([name]), test_filter([name])] for name in tests]
        else:
            # The killing tests alone, then the whole bench
            runs = [[function_filter([name])] for name in first] + [[]]
        passed = 0
        selected = [f"SIM_ARGS={plusargs}"] if plusargs else []
        for selection in runs:
            results.unlink(missing_ok=True)
            parallel = [] if SHARED["on"] else [f"-j{test_jobs}"]
            code = run_make(command + [*parallel, *selection, *selected, test_goal], log,
                            max(1.0, deadline - time.monotonic()), env)
            if code is None:
                return TIMEOUT, f"run passed the {run_limit:.0f} s limit"
            outcome, detail, total = cocotb_outcome(results, code)
            if total == 0 and selection and not tests:
                # A killing test that ran no case decides nothing; the whole bench still runs
                continue
            if total == 0 and selection and results.is_file():
                # A test that the row names and that ran no case is no kill
                return NOT_RUN, f"no test matched {selection[-1]}"
            if outcome != SURVIVED:
                return outcome, detail
            passed = passed + total if selection else total
        return SURVIVED, f"{passed} tests passed"

    code = run_make(command + [test_goal], log, run_limit, env)
    if code is None:
        return TIMEOUT, f"run passed the {run_limit:.0f} s limit"
    if code == 0:
        return SURVIVED, "bench passed"
    text = log.read_text()
    if "Error 124" in text:
        return TIMEOUT, "the bench's own time limit ran out"
    failures = [line.strip() for line in text.splitlines() if line.startswith("FAIL ")]
    failures = failures or [line.strip() for line in text.splitlines() if "Assertion failed" in line]
    return KILLED, "; ".join(failures[:3]) or f"bench exited {code}"


def cocotb_outcome(results, code):
    """Outcome, detail and test count of one run of a cocotb bench, from its
    results file and the exit code of make."""
    if not results.is_file():
        # The simulation ended without a results file, which is a failed bench
        return KILLED, f"no results file, make exited {code}", 0
    try:
        failed, total = failed_tests(results)
    except ET.ParseError as error:
        return KILLED, f"results file unreadable: {error}", 0
    if total == 0:
        return KILLED, "results file lists no test", 0
    if failed:
        return KILLED, "failed: " + " ".join(failed), total
    if code != 0:
        return KILLED, f"make exited {code} although no test failed", total
    return SURVIVED, f"{total} tests passed", total


def fresh_copy(work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl", symlinks=True)


def apply(row, copy, changes=None):
    """Change the row's line in the copy to its new text, or make the
    changes {line number: text}; None when done, else why not."""
    path = copy / row.file
    if not path.is_file():
        return f"{row.file} is gone"
    lines = path.read_text().split("\n")
    if row.line < 1 or row.line > len(lines):
        return f"{row.file} has no line {row.line}"
    current = lines[row.line - 1]
    if current.strip() != row.old:
        elsewhere = [str(number) for number, text in enumerate(lines, 1) if text.strip() == row.old]
        hint = f", the old text stands at line {', '.join(elsewhere)}" if elsewhere else ""
        return f"line {row.line} now reads '{current.strip()}'{hint}"
    for number, text in (changes or {row.line: row.new}).items():
        indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + text if text else ""
    path.write_text("\n".join(lines))
    return None


def tidy(copy, keep):
    if keep:
        return
    for name in ("sim_build", "build"):
        if (copy / name).exists():
            shutil.rmtree(copy / name, ignore_errors=True)
    for folder in (copy / "dv/tests").glob("*/sim_build"):
        shutil.rmtree(folder, ignore_errors=True)


def cocotb_settings(args, bench):
    """make settings of a cocotb bench build: each C++ file of Verilator on
    its own, so that the compiler cache serves the unchanged ones, and the
    optimization of the model for the benches that --opt is for."""
    settings = ["OUTPUT_GROUPS=0"]
    if args.opt and bench in args.opt_benches.split(","):
        settings += [f"OPT_FAST={args.opt}", f"OPT_SLOW={args.opt}"]
    return settings


def killing_tests(row):
    """Test functions of the row's bench that its status names as killing it.
    A word of the status that names no test of the bench is left out."""
    if not row.status.startswith("killed:"):
        return []
    bench = bench_tests(row.bench)[0]
    functions = {name.rpartition(".")[2] for name in list_tests((BENCH_DIR / bench).glob("test_*.py"), "")}
    return [name for name in row.status.partition(":")[2].split() if name in functions]


def killers_first(row, tests):
    """The row's tests with those its status names as killing tests first."""
    rank = {name: order for order, name in enumerate(killing_tests(row))}
    return sorted(tests, key=lambda name: rank.get(name.rpartition(".")[2], len(rank)))


def shared_rows(rows, args):
    """Rows of each cocotb bench that can share one build, by bench: row id
    to the changes {line number: text} that put its fault behind its
    switch. A row whose line has no such form, or whose changes meet those
    of another row, is left out and gets a copy of its own."""
    shared = {}
    if args.copy_each:
        return shared
    taken = set()
    for row in rows:
        bench = bench_tests(row.bench)[0]
        path = ROOT / row.file
        if bench in PLAIN_BENCHES or not path.is_file():
            continue
        text = schema.rewrite(row.id, row.old, row.new)
        if text is not None:
            changes = {row.line: text}
        else:
            lines = path.read_text().split("\n")
            inside = 0 < row.line <= len(lines)
            changes = schema.rewrite_statement(lines, row.line - 1, row.id, row.old, row.new) if inside else None
        if changes is None or any((row.file, number) in taken for number in changes):
            continue
        taken.update((row.file, number) for number in changes)
        shared.setdefault(bench, {})[row.id] = changes
    return shared


def shared_copy(copy, rows, lines):
    """Put the faults of the rows into the copy behind their switches;
    returns the rows whose line could not be changed, with the reason."""
    (copy / "rtl" / schema.PACKAGE_FILE).write_text(schema.PACKAGE_TEXT)
    gone = {}
    for row in rows:
        problem = apply(row, copy, lines[row.id])
        if problem:
            gone[row.id] = problem
    return gone


def baseline(bench, tests, out, args, rows=(), lines=None):
    """Build the bench on an unmutated copy and run the named tests. With
    rows (and their lines from shared_rows), the copy holds their faults
    behind switches and selects none, and the build is kept for the rows."""
    copy = out / f"baseline-{bench}"
    fresh_copy(copy)
    start = time.monotonic()
    gone = shared_copy(copy, rows, lines) if rows else {}
    extra = [f"rtl/{schema.PACKAGE_FILE}"] if rows else []
    try:
        outcome, detail = run_bench(bench, tests, copy, None, args.build_timeout, args.timeout or 3600,
                                    args.baseline_build_jobs, args.cache, settings=cocotb_settings(args, bench),
                                    test_jobs=args.baseline_build_jobs, extra_files=extra)
    except RuntimeError as error:
        outcome, detail = NOT_RUN, str(error)
    if not rows or outcome not in (SURVIVED, KILLED):
        tidy(copy, args.keep)
    # A baseline passes or fails, it does not survive or get killed
    outcome = {SURVIVED: PASSED, KILLED: "failed"}.get(outcome, outcome)
    result = Result(f"baseline-{bench}", bench, outcome, time.monotonic() - start, detail)
    result.copy = copy
    result.gone = gone
    return result


def mutant(row, out, run_limit, args):
    copy = out / row.id
    fresh_copy(copy)
    start = time.monotonic()
    problem = apply(row, copy)
    if problem:
        return Result(row.id, row.bench, LINE_GONE, 0.0, problem)
    bench, tests = bench_tests(row.bench)
    try:
        outcome, detail = run_bench(bench, killers_first(row, tests), copy, row.file, args.build_timeout, run_limit,
                                    args.build_jobs, args.cache, first=killing_tests(row),
                                    settings=cocotb_settings(args, bench), cache_log=args.cache_log)
    except RuntimeError as error:
        outcome, detail = NOT_RUN, str(error)
    tidy(copy, args.keep)
    return Result(row.id, row.bench, outcome, time.monotonic() - start, detail)


def shared_mutant(row, base, out, run_limit, args):
    """Run the row's tests on the build of its bench's unmutated copy, with
    the row's switch on."""
    run_dir = out / row.id
    if run_dir.exists():
        shutil.rmtree(run_dir)
    run_dir.mkdir(parents=True)
    start = time.monotonic()
    if row.id in base.gone:
        return Result(row.id, row.bench, LINE_GONE, 0.0, base.gone[row.id])
    bench, tests = bench_tests(row.bench)
    try:
        outcome, detail = run_bench(bench, killers_first(row, tests), base.copy, row.file, args.build_timeout,
                                    run_limit, args.build_jobs, args.cache, first=killing_tests(row),
                                    settings=cocotb_settings(args, bench), cache_log=args.cache_log,
                                    extra_files=[f"rtl/{schema.PACKAGE_FILE}"], run_dir=run_dir,
                                    plusargs=f"+{schema.PLUSARG}={schema.number(row.id)}")
    except RuntimeError as error:
        outcome, detail = NOT_RUN, str(error)
    return Result(row.id, row.bench, outcome, time.monotonic() - start, detail)


def cache_stats(cache, log):
    """Hits and misses of the compiler cache in the builds that wrote the log."""
    if not log.is_file():
        return None
    result = subprocess.run(["ccache", "--print-log-stats"], capture_output=True, text=True,
                            env=dict(BENCH_ENV, CCACHE_DIR=str(cache), CCACHE_STATSLOG=str(log)))
    if result.returncode != 0:
        return None
    stats = dict(line.split("\t", 1) for line in result.stdout.splitlines() if "\t" in line)
    hits = int(stats.get("direct_cache_hit", 0)) + int(stats.get("preprocessed_cache_hit", 0))
    return hits, int(stats.get("cache_miss", 0))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("benches", nargs="*", help="run the rows of these benches (default: every row)")
    parser.add_argument("--ids", help="comma-separated row ids to run")
    parser.add_argument("--table", type=Path, default=mutant_table.TABLE)
    parser.add_argument("--out", type=Path, default=ROOT / "build/mutants")
    parser.add_argument("--build-timeout", type=float, default=2400, help="seconds to build one copy")
    parser.add_argument("--timeout", type=float, help="seconds to run one mutant (default: six times the "
                        "unmutated build and run, at least 300)")
    parser.add_argument("--jobs", type=int, default=1, help="mutants run at once (at most; under an outer "
                        "make -jN each also takes one of that make's slots)")
    parser.add_argument("--build-jobs", type=int, help="compile jobs of each mutant build (default: the cores over --jobs)")
    parser.add_argument("--baseline-build-jobs", type=int, help="compile jobs of each unmutated build, which "
                        "fills the compiler cache (default: all cores)")
    parser.add_argument("--cache", type=Path, help="compiler cache folder (default: ccache/ under --out)")
    parser.add_argument("--keep", action="store_true", help="keep the simulator builds of each copy")
    parser.add_argument("--opt", help="C++ optimization of the models of the --opt-benches, for example -O0 "
                        "(default: each bench's own)")
    parser.add_argument("--opt-benches", default="top", help="comma-separated benches that --opt is for "
                        "(default: top)")
    parser.add_argument("--copy-each", action="store_true", help="give every row a copy and build of its own, "
                        "rather than one build per cocotb bench with each fault behind a switch")
    args = parser.parse_args()

    rows = mutant_table.read(args.table)
    if args.benches:
        rows = [row for row in rows if bench_tests(row.bench)[0] in args.benches]
    if args.ids:
        wanted = set(args.ids.split(","))
        unknown = wanted - {row.id for row in rows}
        if unknown:
            raise SystemExit(f"no such rows for these benches: {' '.join(sorted(unknown))}")
        rows = [row for row in rows if row.id in wanted]
    if not rows:
        print("no mutant selected, so nothing was checked")
        print("0 passed, 0 failed")
        return 1
    if shutil.which("ccache") is None:
        raise SystemExit("ccache is not on PATH (apt-get install ccache)")
    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)
    args.cache = (args.cache or out / "ccache").resolve()
    args.cache.mkdir(parents=True, exist_ok=True)
    args.build_jobs = args.build_jobs or max(1, (os.cpu_count() or 1) // max(1, args.jobs))
    args.baseline_build_jobs = args.baseline_build_jobs or os.cpu_count() or 1
    # The mutant builds log their own cache hits, apart from the unmutated ones
    args.cache_log = out / "ccache-mutants.log"
    args.cache_log.unlink(missing_ok=True)
    started = time.monotonic()

    # Each bench must pass on the unmutated tree, with every test that one of
    # its rows names, before its mutants count
    wanted_tests = {}
    for row in rows:
        bench, tests = bench_tests(row.bench)
        if bench in wanted_tests and wanted_tests[bench] is None:
            continue
        wanted_tests[bench] = None if not tests else sorted(set(wanted_tests.get(bench) or []) | set(tests))
    # The bench with the most rows starts first, as its build is the longest
    rows_of = {bench: sum(bench_tests(row.bench)[0] == bench for row in rows) for bench in wanted_tests}
    benches = sorted(wanted_tests, key=lambda bench: (-rows_of[bench], bench))
    for bench in args.benches:
        if bench not in benches:
            print(f"bench {bench} has no row in the table")
    # Each unmutated build and each row holds one slot of an outer make, and
    # its wall-clock limit starts once it has the slot
    # The mutants come last: they take a slot only while two more are free,
    # so the benches and proofs of the same make are not held up behind them
    slots = Slots.from_env(spare=2)
    if slots.shared:
        share_jobserver(slots.fifo)

    shared = shared_rows(rows, args)
    bases = {}

    def unmutated(bench):
        own = [row for row in rows if row.id in shared.get(bench, {})]
        with slots.slot():
            base = baseline(bench, wanted_tests[bench], out, args, own, shared.get(bench))
            if own and base.outcome in (NO_BUILD, "failed"):
                # The switches must not cost a row its run, so the bench's
                # rows fall back to a copy each, and the plain copy decides
                # whether the bench passes unmutated
                what = "did not build" if base.outcome == NO_BUILD else "failed its tests"
                print(f"baseline-{bench}: the switched copy ({len(own)} rows) {what} "
                      f"({base.detail}), so each row gets a copy of its own", flush=True)
                shared.pop(bench, None)
                base = baseline(bench, wanted_tests[bench], out, args)
            return base

    limits = {}

    def one(row):
        bench = bench_tests(row.bench)[0]
        with slots.slot():
            if row.id in shared.get(bench, {}):
                result = shared_mutant(row, bases[bench], out, limits[bench], args)
            else:
                result = mutant(row, out, limits[bench], args)
        print(f"{row.id} {row.bench} {row.file}:{row.line} {row.operator}: {result.outcome} "
              f"({result.seconds:.0f} s, {result.cpu:.0f} s of CPU time, {result.detail})", flush=True)
        return result

    # The rows of a bench start as soon as its own unmutated run has passed,
    # behind the unmutated runs still waiting. Of one bench, rows that run the
    # whole bench go first. One whose fault hangs the bench runs until the
    # bench's cycle watchdog, which made them the longest rows, and started
    # last they would run on alone.
    blocked = []
    futures = []
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        unmutated_runs = {pool.submit(unmutated, bench): bench for bench in benches}
        for future in as_completed(unmutated_runs):
            base = future.result()
            bases[base.bench] = base
            verdict = "passes" if base.outcome == PASSED else f"FAILS ({base.outcome})"
            switched = len(shared.get(base.bench, {}))
            print(f"{base.name}: {verdict} in {base.seconds:.0f} s and {base.cpu:.0f} s of CPU time, {base.detail}"
                  + (f", with {switched} rows behind switches in one build" if switched else ""), flush=True)
            own = [row for row in rows if bench_tests(row.bench)[0] == base.bench]
            if base.outcome != PASSED:
                blocked += [Result(row.id, row.bench, NOT_RUN, 0.0, f"bench {base.bench} did not pass unmutated")
                            for row in own]
                continue
            limits[base.bench] = args.timeout or max(300.0, 6 * base.seconds)
            own.sort(key=lambda row: bool(bench_tests(row.bench)[1]))
            futures += [pool.submit(one, row) for row in own]
        done = [future.result() for future in futures]
    slots.close()
    for base in bases.values():
        tidy(base.copy, args.keep)
    results = [future.result() for future in unmutated_runs]
    by_id = {result.name: result for result in done + blocked}
    for result in blocked:
        print(f"{result.name} {result.bench}: {result.outcome} ({result.detail})")
    stats = cache_stats(args.cache, args.cache_log)
    if stats and sum(stats):
        print(f"compiler cache over the mutant builds: {stats[0]} hits, {stats[1]} misses "
              f"({100 * stats[0] / sum(stats):.0f}% hit rate)")
    print(f"wall time {time.monotonic() - started:.0f} s")

    # Tally, with waivers and proofs from the table
    passed = failed = 0
    notes = []
    for row in rows:
        result = by_id[row.id]
        results.append(result)
        accepted = row.status.startswith(("waived:", "equivalent:"))
        if result.outcome == KILLED:
            passed += 1
            if accepted:
                notes.append(f"{row.id} is killed now, so its '{row.status}' can go")
        elif result.outcome == SURVIVED and accepted:
            notes.append(f"{row.id} survived, accepted as {row.status}")
        elif result.outcome in (SURVIVED, TIMEOUT, NOT_RUN):
            failed += 1
    gone = [row.id for row in rows if by_id[row.id].outcome in (NO_BUILD, LINE_GONE)]

    with open(out / "results.tsv", "w") as handle:
        handle.write("# Mutation test results written by dv/mutants/run.py\n")
        handle.write("id\tbench\toutcome\tseconds\tcpu_seconds\tdetail\n")
        for result in results:
            handle.write(f"{result.name}\t{result.bench}\t{result.outcome}\t{result.seconds:.0f}\t{result.cpu:.0f}\t"
                         f"{result.detail}\n")

    for line in notes:
        print(line)
    for outcome in (NO_BUILD, LINE_GONE):
        names = [row.id for row in rows if by_id[row.id].outcome == outcome]
        if names:
            print(f"{outcome}, so these rows leave the table: {' '.join(names)}")
    print(f"results in {out / 'results.tsv'}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or gone else 0


if __name__ == "__main__":
    sys.exit(main())
