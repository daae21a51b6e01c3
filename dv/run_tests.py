#!/usr/bin/env python3
"""Run the cocotb testbenches and tally their results.xml files."""

import argparse
import ast
import os
import re
import signal
import subprocess
import sys
import tempfile
import threading
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from jobslots import Slots

ROOT = Path(__file__).resolve().parent.parent

TIME_UNITS = {"fs": 1e-6, "ps": 1e-3, "ns": 1.0, "us": 1e3, "ms": 1e6, "sec": 1e9, "s": 1e9, "step": 1e-3}


def list_files(path, out):
    """Expand a root-relative file list, with nested -f and -F lists, into absolute paths."""
    if not Path(path).is_file():
        sys.exit(f"file list {path} is missing")
    words = []
    for line in Path(path).read_text().splitlines():
        words += line.split("//")[0].split()
    it = iter(words)
    for word in it:
        if word in ("-f", "-F"):
            name = next(it, None)
            if name is None:
                sys.exit(f"{path}: {word} without a file")
            base = ROOT if word == "-f" else Path(path).parent
            list_files(base / name, out)
        elif word.startswith(("-", "+")):
            sys.exit(f"{path}: cannot take '{word}' into a list of sources")
        else:
            out.append(str(ROOT / word))
    return out


# Tests of a bench that runs one simulator process per test

def _is_test(decorator):
    target = decorator.func if isinstance(decorator, ast.Call) else decorator
    name = target.attr if isinstance(target, ast.Attribute) else getattr(target, "id", "")
    return name == "test"


def list_tests(paths, pattern):
    """module.test for every cocotb test in the files, the longest time limit first."""
    tests = []
    for order, path in enumerate(sorted(paths)):
        module = Path(path).stem
        try:
            tree = ast.parse(Path(path).read_text(), filename=str(path))
        except SyntaxError as error:
            sys.exit(f"{path}: {error}")
        for node in tree.body:
            if not isinstance(node, (ast.AsyncFunctionDef, ast.FunctionDef)):
                continue
            for decorator in node.decorator_list:
                if not _is_test(decorator):
                    continue
                limit = 0.0
                if isinstance(decorator, ast.Call):
                    keywords = {k.arg: k.value for k in decorator.keywords}
                    try:
                        value = ast.literal_eval(keywords["timeout_time"]) if "timeout_time" in keywords else 0
                        unit = ast.literal_eval(keywords["timeout_unit"]) if "timeout_unit" in keywords else "step"
                        limit = float(value) * TIME_UNITS.get(unit, 1.0)
                    except ValueError:
                        limit = 0.0
                name = f"{module}.{node.name}"
                if re.search(pattern, name):
                    tests.append((-limit, order, len(tests), name))
                break
    return [name for *_, name in sorted(tests)]


def merge_results(out, inputs):
    """Merge one results file per test into one; a test without results fails."""
    root = ET.Element("testsuites")
    suite = ET.SubElement(root, "testsuite", name="all")
    failed = 0
    for name in inputs:
        path = Path(name)
        test = path.name[:-len(".xml")]
        code_file = path.with_suffix(".rc")
        code = code_file.read_text().strip() if code_file.is_file() else "unknown"
        cases = []
        problem = None
        if path.is_file():
            try:
                cases = list(ET.parse(path).getroot().iter("testcase"))
            except ET.ParseError as error:
                problem = f"results file unreadable: {error}"
        if not cases and problem is None:
            problem = f"no results, simulator exited {code}"
        if problem:
            module, _, function = test.rpartition(".")
            case = ET.SubElement(suite, "testcase", name=function, classname=module)
            ET.SubElement(case, "error", message=f"{problem}, log in {path.with_suffix('.log')}")
            failed += 1
            continue
        for case in cases:
            if case.find("failure") is not None or case.find("error") is not None:
                failed += 1
            elif code != "0" and case.find("skipped") is None:
                ET.SubElement(case, "error", message=f"simulator exited {code} after the test passed, "
                              f"log in {path.with_suffix('.log')}")
                failed += 1
            suite.append(case)
    suite.set("tests", str(len(suite)))
    suite.set("failures", str(failed))
    ET.ElementTree(root).write(out, encoding="unicode", xml_declaration=True)
    print(f"{len(suite)} tests in {out}, {failed} failed")
    cpu_table(Path(out).with_name("cpu.txt"), inputs)
    return 1 if failed else 0


def cpu_table(out, inputs):
    """Wall and CPU seconds of each test process, from the .time file that
    the bench's rule leaves beside its results, the most CPU first."""
    rows = []
    for name in inputs:
        path = Path(name).with_suffix(".time")
        words = path.read_text().split() if path.is_file() else []
        try:
            wall, user, system = (float(word) for word in words[-3:])
        except ValueError:
            continue
        rows.append((user + system, wall, user, system, Path(name).name[:-len(".xml")]))
    if not rows:
        return
    rows.sort(reverse=True)
    with open(out, "w") as handle:
        handle.write("# cpu_s\twall_s\tuser_s\tsystem_s\ttest\n")
        for cpu, wall, user, system, test in rows:
            handle.write(f"{cpu:.1f}\t{wall:.1f}\t{user:.1f}\t{system:.1f}\t{test}\n")
    print(f"test processes used {sum(row[0] for row in rows) / 60:.1f} CPU-minutes "
          f"({len(rows)} timed), per test in {out}")


# Bench runs

class JobServer:
    """A make jobserver shared by every bench, so that the benches and the
    tests inside them together run at most `jobs` processes."""

    def __init__(self, jobs):
        self.folder = tempfile.TemporaryDirectory(prefix="run_tests.")
        self.path = os.path.join(self.folder.name, "jobserver")
        os.mkfifo(self.path)
        self.fd = os.open(self.path, os.O_RDWR)
        os.write(self.fd, b"+" * max(jobs - 1, 0))
        self.flags = f"-j{jobs} --jobserver-auth=fifo:{self.path}"

    def close(self):
        os.close(self.fd)
        self.folder.cleanup()


def bench_env(jobserver_flags):
    # The variables given to an outer make reach the benches through MAKEFLAGS,
    # whose jobserver is replaced by the shared one
    env = {name: value for name, value in os.environ.items()
           if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    flags = os.environ.get("MAKEFLAGS", "")
    variables = flags.split("-- ", 1)[1] if flags.startswith("-- ") or " -- " in flags else ""
    flags = [jobserver_flags] if jobserver_flags else []
    if variables:
        flags += ["--", variables]
    if flags:
        env["MAKEFLAGS"] = " ".join(flags)
    return env


def wait_with_cpu(process, timeout):
    """Exit code of the process (None when it ran past timeout seconds and
    was killed with its group), and the user and system CPU seconds of it
    and every process under it that was waited for."""
    deadline = time.monotonic() + timeout
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if time.monotonic() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            _, _, usage = os.wait4(process.pid, 0)
            process.returncode = -signal.SIGKILL
            return None, usage.ru_utime + usage.ru_stime
        time.sleep(0.2)


def run_bench(bench, args, timeout, env):
    """Build and run one bench; return (test, status, detail) for each test."""
    bench_dir = args.benches / bench
    out = (args.out / bench).resolve()
    out.mkdir(parents=True, exist_ok=True)
    results = out / "results.xml"
    results.unlink(missing_ok=True)
    if not (bench_dir / "Makefile").is_file():
        return [("(bench)", "fail", f"{bench_dir}/Makefile is missing")], f"{bench}: no Makefile"

    # A bench builds the goal (by default the results file named here) and
    # leaves JUnit XML there. The extra makefile is read after the bench's own,
    # so the bench's settings are kept.
    extra = out / "extra.mk"
    extra.write_text("".join("{} += {}\n".format(*v.split("=", 1)) for v in args.append))
    command = ["make", "-C", str(bench_dir), "-f", "Makefile", "-f", str(extra)]
    for include in args.include:
        command += ["-f", str(Path(include).resolve())]
    command += [f"SIM_BUILD={out}/sim_build", f"COCOTB_RESULTS_FILE={results}"] + args.variables
    command.append(f"{out}/sim_build/Vtop" if args.build_only else (args.goal or str(results)))

    start = time.monotonic()
    with open(out / "log.txt", "w") as handle:
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT, start_new_session=True,
                                   env=env)
        code, cpu = wait_with_cpu(process, timeout)
    ended = "timed out" if code is None else f"exited {code}"
    line = (f"{bench}: make {ended} after {time.monotonic() - start:.1f} s and {cpu:.0f} s of CPU time, "
            f"log in {out}/log.txt")

    if code is None:
        return [("(bench)", "fail", f"timed out after {timeout:.0f} s")], line
    if args.build_only:
        return [("(build)", "pass" if code == 0 else "fail", f"make exited {code}")], line
    if not results.is_file():
        return [("(bench)", "fail", f"no results.xml, make exited {code}")], line
    try:
        cases = list(ET.parse(results).getroot().iter("testcase"))
    except ET.ParseError as error:
        return [("(bench)", "fail", f"results.xml unreadable: {error}")], line
    outcomes = []
    for case in cases:
        problem = case.find("failure")
        if problem is None:
            problem = case.find("error")
        if problem is not None:
            message = (problem.get("message") or problem.get("type") or "no message").strip()
            outcomes.append((case.get("name"), "fail", message.splitlines()[0][:160]))
        elif case.find("skipped") is not None:
            outcomes.append((case.get("name"), "skip", ""))
        else:
            outcomes.append((case.get("name"), "pass", ""))
    if not outcomes:
        outcomes.append(("(bench)", "fail", "results.xml lists no test"))
    elif code != 0 and all(status != "fail" for _, status, _ in outcomes):
        outcomes.append(("(bench)", "fail", f"make exited {code} although no test failed"))
    return outcomes, line


def load_known(path, run):
    """(bench, test) -> reason. A line that starts with a run's name and a
    colon, such as 'test-sim:', holds for that run only."""
    known = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.split("#")[0].strip()
        if not line:
            continue
        first, _, rest = line.partition(" ")
        if first.endswith(":"):
            if first[:-1] != run:
                continue
            line = rest.strip()
        fields = line.split(None, 2)
        if len(fields) < 3:
            sys.exit(f"{path}:{number}: expected '[run:] bench test reason'")
        known[(fields[0], fields[1])] = fields[2]
    return known


def parse_timeouts(values):
    """'SECONDS' for every bench, or 'BENCH=SECONDS' for one."""
    default, per_bench = 900.0, {}
    for value in values:
        for word in value.split():
            bench, _, seconds = word.rpartition("=")
            if bench:
                per_bench[bench] = float(seconds)
            else:
                default = float(seconds)
    return default, per_bench


def main():
    if sys.argv[1:2] == ["files"]:
        print(" ".join(sum((list_files(name, []) for name in sys.argv[2:]), [])))
        return 0
    if sys.argv[1:2] == ["tests"]:
        parser = argparse.ArgumentParser(prog="run_tests.py tests")
        parser.add_argument("--filter", default="")
        parser.add_argument("files", nargs="*")
        args = parser.parse_args(sys.argv[2:])
        print(" ".join(list_tests(args.files, args.filter)))
        return 0
    if sys.argv[1:2] == ["merge"]:
        return merge_results(sys.argv[2], sys.argv[3:])

    parser = argparse.ArgumentParser()
    parser.add_argument("benches_to_run", nargs="*", metavar="BENCH")
    parser.add_argument("--benches", type=Path, default=ROOT / "dv/tests", help="folder of the benches")
    parser.add_argument("--out", type=Path, default=ROOT / "build/test")
    parser.add_argument("--known", type=Path, default=ROOT / "dv/known_issues.txt")
    parser.add_argument("--run", default="test",
                        help="name of this run, for the known issues that hold for one run only")
    parser.add_argument("--timeout", action="append", default=[], metavar="[BENCH=]SECONDS",
                        help="wall-clock limit of a bench, for every bench or one (default 900)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count(),
                        help="processes for all benches together (benches and their tests run at once); "
                        "under an outer make -jN they share that make's N instead")
    parser.add_argument("--append", action="append", default=[], metavar="VAR=VALUE")
    parser.add_argument("--include", action="append", default=[], metavar="MAKEFILE")
    parser.add_argument("--goal", help="make goal (default: the results file)")
    parser.add_argument("--build-only", action="store_true",
                        help="build each bench's model and run no test (a cocotb bench's sim_build/Vtop)")
    parser.add_argument("--set", dest="variables", action="append", default=[], metavar="VAR=VALUE")
    args = parser.parse_args()
    default_timeout, timeouts = parse_timeouts(args.timeout)

    known = load_known(args.known, args.run)
    # Under an outer make -jN (make -j8 test formal mutants) each bench takes
    # one of that make's slots to start, and its tests take more from the
    # same pool, so the benches share the cores with the proofs and mutants
    slots = Slots.from_env()
    jobserver = JobServer(args.jobs) if args.jobs > 1 and not slots.shared else None
    if slots.shared:
        flags = f"-j{args.jobs} --jobserver-auth=fifo:{slots.fifo}"
    else:
        flags = jobserver.flags if jobserver else None
    env = bench_env(flags)
    if slots.shared:
        # The C++ compile of each model then takes its jobs from the shared
        # slots too, instead of starting one per core beside everything else
        env["BUILD_JOBS"] = ""
    start = time.monotonic()
    lock = threading.Lock()

    def one(bench, token):
        try:
            outcomes, line = run_bench(bench, args, timeouts.get(bench, default_timeout), env)
        finally:
            slots.release(token)
        with lock:
            print(line, flush=True)
        return outcomes

    # The bench with the longest time limit starts first, as its build and
    # its longest test make the longest chain of the run
    order = sorted(args.benches_to_run, key=lambda bench: -timeouts.get(bench, default_timeout))
    try:
        with ThreadPoolExecutor(max_workers=max(len(args.benches_to_run), 1)) as pool:
            futures = {}
            for bench in order:
                futures[bench] = pool.submit(one, bench, slots.acquire())
            runs = [futures[bench].result() for bench in args.benches_to_run]
    finally:
        slots.close()
        if jobserver:
            jobserver.close()
    print(f"benches took {time.monotonic() - start:.1f} s")
    if args.build_only:
        failed = [bench for bench, outcomes in zip(args.benches_to_run, runs)
                  if any(status == "fail" for _, status, _ in outcomes)]
        for bench in failed:
            print(f"FAILED build of {bench}")
        return 1 if failed or not runs else 0

    counts = {"pass": 0, "fail": 0, "skip": 0, "known": 0}
    notes = []
    seen = set()
    for bench, outcomes in zip(args.benches_to_run, runs):
        for test, status, detail in outcomes:
            seen.add((bench, test))
            reason = known.get((bench, test))
            if status == "fail" and reason:
                status = "known"
                notes.append(f"known failure, not counted below: {bench} {test} ({reason})")
            elif status == "fail":
                notes.append(f"FAILED {bench} {test}: {detail}")
            elif status == "pass" and reason:
                notes.append(f"passed, so its line in {args.known.name} can go: {bench} {test}")
            counts[status] += 1
    for bench, test in sorted(set(known) - seen):
        if bench in args.benches_to_run:
            notes.append(f"listed in {args.known.name} but did not run: {bench} {test}")

    for line in notes:
        print(line)
    ran = counts["pass"] + counts["fail"]
    if ran == 0:
        print("no test ran, apart from known failures")
    print(f"{counts['pass']} passed, {counts['fail']} failed, {counts['skip']} skipped")
    return 1 if counts["fail"] or ran == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
