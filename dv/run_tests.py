#!/usr/bin/env python3
"""Run the cocotb testbenches and tally their results.xml files."""

import argparse
import os
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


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


def load_known(path):
    known = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.split("#")[0].strip()
        if not line:
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            sys.exit(f"{path}:{number}: expected 'bench test reason'")
        known[(fields[0], fields[1])] = fields[2]
    return known


def run_bench(bench, args):
    """Build and run one bench; return (test, status, detail) for each test."""
    bench_dir = args.benches / bench
    out = (args.out / bench).resolve()
    out.mkdir(parents=True, exist_ok=True)
    results = out / "results.xml"
    results.unlink(missing_ok=True)
    if not (bench_dir / "Makefile").is_file():
        return [("(bench)", "fail", f"{bench_dir}/Makefile is missing")]

    # A bench builds the goal (by default the results file named here) and
    # leaves JUnit XML there. The extra makefile is read after the bench's own,
    # so the bench's settings are kept.
    extra = out / "extra.mk"
    extra.write_text("".join("{} += {}\n".format(*v.split("=", 1)) for v in args.append))
    command = ["make", f"-j{os.cpu_count()}", "-C", str(bench_dir), "-f", "Makefile", "-f", str(extra)]
    for include in args.include:
        command += ["-f", str(Path(include).resolve())]
    command += [f"SIM_BUILD={out}/sim_build", f"COCOTB_RESULTS_FILE={results}"] + args.variables
    command.append(args.goal or str(results))

    start = time.monotonic()
    with open(out / "log.txt", "w") as handle:
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    ended = "timed out" if code is None else f"exited {code}"
    print(f"{bench}: make {ended} after {time.monotonic() - start:.1f} s, log in {out}/log.txt")

    if code is None:
        return [("(bench)", "fail", f"timed out after {args.timeout:.0f} s")]
    if not results.is_file():
        return [("(bench)", "fail", f"no results.xml, make exited {code}")]
    try:
        cases = list(ET.parse(results).getroot().iter("testcase"))
    except ET.ParseError as error:
        return [("(bench)", "fail", f"results.xml unreadable: {error}")]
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
    return outcomes


def main():
    if sys.argv[1:2] == ["files"]:
        print(" ".join(sum((list_files(name, []) for name in sys.argv[2:]), [])))
        return 0

    parser = argparse.ArgumentParser()
    parser.add_argument("benches_to_run", nargs="*", metavar="BENCH")
    parser.add_argument("--benches", type=Path, default=ROOT / "dv/tests", help="folder of the benches")
    parser.add_argument("--out", type=Path, default=ROOT / "build/test")
    parser.add_argument("--known", type=Path, default=ROOT / "dv/known_issues.txt")
    parser.add_argument("--timeout", type=float, default=900, help="seconds per bench")
    parser.add_argument("--append", action="append", default=[], metavar="VAR=VALUE")
    parser.add_argument("--include", action="append", default=[], metavar="MAKEFILE")
    parser.add_argument("--goal", help="make goal (default: the results file)")
    parser.add_argument("--set", dest="variables", action="append", default=[], metavar="VAR=VALUE")
    args = parser.parse_args()

    known = load_known(args.known)
    counts = {"pass": 0, "fail": 0, "skip": 0, "known": 0}
    notes = []
    seen = set()
    for bench in args.benches_to_run:
        for test, status, detail in run_bench(bench, args):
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
