#!/usr/bin/env python3
"""Run every task of the named proofs with SymbiYosys and print one table.

A proof is a folder of formal/ holding nh_fv_<name>.sby. A task passes only
when sby exits 0 and its status file says PASS. A failure, an error, an
unknown result, a time-out, a missing file or a status that cannot be read
fails the run.
"""

import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys
import time

FORMAL_DIR = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(FORMAL_DIR.parent / "dv"))
from jobslots import Slots  # noqa: E402


def read_sections(path):
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        stripped = line.strip()
        if not stripped or stripped.startswith("#"):
            continue
        match = re.fullmatch(r"\[(\w+)\]", stripped)
        if match:
            name = match.group(1)
            sections.setdefault(name, [])
        elif name is not None:
            sections[name].append(stripped)
    return sections


def task_lines(lines, task, tags):
    """The lines of a section that apply to a task, with their tag removed."""
    chosen = []
    for line in lines:
        match = re.fullmatch(r"(\w+):\s*(.*)", line)
        if match is None:
            chosen.append(line)
        elif match.group(1) == task or match.group(1) in tags:
            chosen.append(match.group(2))
    return chosen


def list_tasks(sby):
    sections = read_sections(sby)
    tasks = []
    for line in sections.get("tasks", []):
        words = line.split()
        tasks.append((words[0], set(words[1:])))
    if not tasks:
        tasks.append((None, set()))
    described = []
    for task, tags in tasks:
        options = {}
        for line in task_lines(sections.get("options", []), task, tags):
            words = line.split(maxsplit=1)
            options[words[0]] = words[1] if len(words) > 1 else ""
        engines = task_lines(sections.get("engines", []), task, tags)
        mode = options.get("mode", "?")
        depth = options.get("depth", "20")
        engine = "; ".join(engines) if engines else "?"
        if mode == "prove" and engine.startswith("abc pdr"):
            kind = "prove, unbounded"
        elif mode == "prove":
            kind = f"prove, induction depth {depth}"
        elif mode == "bmc":
            kind = f"bounded, depth {depth}"
        elif mode == "cover":
            kind = f"cover, depth {depth}"
        else:
            kind = mode
        described.append({"task": task, "kind": kind, "engine": engine})
    return described


def run_task(proof, sby, entry, out_dir, timeout):
    name = proof if entry["task"] is None else f"{proof}_{entry['task']}"
    work = out_dir / name
    # A work folder of its own per task, so that tasks can run side by side
    command = ["sby", "-f", sby.name, "-d", str(work)]
    if entry["task"] is not None:
        command.append(entry["task"])
    start = time.monotonic()
    try:
        finished = subprocess.run(
            command,
            cwd=sby.parent,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            timeout=timeout,
            check=False,
        )
        output = finished.stdout
        code = finished.returncode
        result = None
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        code = None
        result = "TIMEOUT"
    except FileNotFoundError:
        output = "sby not found on PATH"
        code = None
        result = "ERROR"
    seconds = time.monotonic() - start

    if result is None:
        status_file = work / "status"
        words = status_file.read_text().split() if status_file.exists() else []
        status = words[0] if words else "ERROR (no status file)"
        if code == 0 and status == "PASS":
            result = "PASS"
        elif status == "PASS":
            result = f"ERROR (exit {code})"
        else:
            result = status

    # sby's summary gives the CPU time of its solver processes
    cpu = re.search(r"Elapsed process time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", output)
    details = [
        line.strip()
        for line in output.splitlines()
        if re.search(r"failed assertion|Assert failed|Unreached cover|ERROR|timeout", line)
    ]
    return {
        **entry,
        "proof": proof,
        "name": name,
        "result": result,
        "seconds": seconds,
        "cpu": cpu.group(1) if cpu else "-",
        "details": details[:12],
        "log": work / "logfile.txt",
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("proofs", nargs="+", help="folders of formal/ to run")
    parser.add_argument("--out", required=True, type=pathlib.Path, help="work folder")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per task")
    parser.add_argument("--jobs", type=int, default=2, help="tasks run at once (at most; under an outer "
                        "make -jN each task also takes one of that make's slots)")
    args = parser.parse_args()

    if shutil.which("sby") is None:
        print("formal: sby is not on PATH, so no proof ran", file=sys.stderr)
        return 1

    out_dir = args.out.resolve()
    out_dir.mkdir(parents=True, exist_ok=True)
    jobs = []
    missing = []
    for proof in args.proofs:
        sby = FORMAL_DIR / proof / f"nh_fv_{proof}.sby"
        if not sby.exists():
            missing.append(proof)
            continue
        for entry in list_tasks(sby):
            jobs.append((proof, sby, entry))

    slots = Slots.from_env()

    def one(proof, sby, entry):
        # The time limit starts once the task has its slot
        with slots.slot():
            return run_task(proof, sby, entry, out_dir, args.timeout)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(one, proof, sby, entry) for proof, sby, entry in jobs]
        for future in futures:
            results.append(future.result())
    slots.close()

    rows = [("proof", "task", "kind", "engine", "result", "seconds", "cpu")]
    for item in results:
        rows.append(
            (
                item["proof"],
                item["task"] or "-",
                item["kind"],
                item["engine"],
                item["result"],
                f"{item['seconds']:.0f}",
                item["cpu"],
            )
        )
    widths = [max(len(row[column]) for row in rows) for column in range(len(rows[0]))]
    lines = ["  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip() for row in rows]
    for proof in missing:
        lines.append(f"{proof}: no nh_fv_{proof}.sby, so nothing ran")
    summary = "\n".join(lines) + "\n"
    (out_dir / "summary.txt").write_text(summary)
    print(summary, end="")

    failed = [item for item in results if item["result"] != "PASS"]
    for item in failed:
        print(f"\n{item['name']}: {item['result']} (log {item['log']})", file=sys.stderr)
        for line in item["details"]:
            print(f"  {line}", file=sys.stderr)
    if failed or missing or not results:
        print(f"formal: {len(failed) + len(missing)} of {len(results) + len(missing)} failed", file=sys.stderr)
        return 1
    print(f"formal: all {len(results)} tasks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
