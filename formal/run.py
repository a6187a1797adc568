#!/usr/bin/env python3
"""Run every formal proof"""

import argparse
import concurrent.futures
import json
import os
import re
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FORMAL = ROOT / "formal"

sys.path.insert(0, str(ROOT / "dv"))
from runproc import Slots, run_measured  # noqa: E402


def log(message):
    print(message, flush=True)


# Read the sections of a .sby file
def sections(path):
    found = {}
    current = None
    for raw in path.read_text().splitlines():
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        header = re.fullmatch(r"\[(\w+)\]", text)
        if header:
            current = header.group(1)
            found.setdefault(current, [])
        elif current:
            found[current].append(text)
    return found


# List the tasks of a .sby file with their mode and depth
def tasks(path):
    parts = sections(path)
    names = {}
    for line in parts.get("tasks", []):
        words = line.split()
        names[words[0]] = set(words)
    if not names:
        names[""] = set()

    found = []
    for name, tags in names.items():
        options = {}
        for line in parts.get("options", []):
            match = re.match(r"([\w ,]+):\s*(.*)", line)
            if match:
                prefixes = set(re.split(r"[ ,]+", match.group(1).strip()))
                if not prefixes & tags:
                    continue
                line = match.group(2)
            key, _, value = line.partition(" ")
            options[key] = value.strip()
        mode = options.get("mode", "")
        depth = options.get("depth", "20" if mode != "prove" else "")
        found.append({"file": path, "task": name, "mode": mode, "depth": depth})
    return found


# Name a task as the summary does
def label_of(task):
    proof = task["file"].parent.name
    return f"{proof}/{task['file'].stem}" + (f":{task['task']}" if task["task"] else "")


# Run one task in its own folder under the build tree
def run(task, outdir, timeout, slots):
    proof = task["file"].parent.name
    label = label_of(task)
    workdir = outdir / (f"{proof}_{task['file'].stem}" + (f"_{task['task']}" if task["task"] else ""))
    command = ["sby", "-f", task["file"].name, "-d", str(workdir)]
    if task["task"]:
        command.append(task["task"])
    logfile = outdir / (workdir.name + ".log")
    held = slots.acquire()
    start = time.time()
    try:
        code, output, cpu = run_measured(command, task["file"].parent, timeout)
    finally:
        slots.release(held)
    if code is None:
        output += f"\n[formal] wall-clock limit of {timeout} s reached\n"
        verdict = "UNDECIDED"
    elif code == 0 and re.search(r"DONE \(PASS", output):
        verdict = "PASS"
    elif re.search(r"DONE \(FAIL", output):
        verdict = "FAIL"
    elif re.search(r"DONE \((UNKNOWN|TIMEOUT)", output):
        verdict = "UNDECIDED"
    else:
        verdict = "ERROR"
    logfile.write_text("$ " + " ".join(command) + "\n" + output)
    return label, task, verdict, time.time() - start, cpu, logfile


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--filter", default="", help="regular expression on proof names")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for each task")
    opts = parser.parse_args()

    outdir = ROOT / opts.out
    outdir.mkdir(parents=True, exist_ok=True)
    found = []
    for path in sorted(FORMAL.glob("*/*.sby")):
        found += tasks(path)
    if opts.filter:
        found = [t for t in found
                 if re.search(opts.filter, f"{t['file'].parent.name}:{t['task']}")]
    if not found:
        log("formal: no proofs found")
        return 1
    log(f"formal: {len(found)} tasks, {opts.jobs} at a time")

    # Run the tasks, longest first by the times of the last run, else proofs first
    times_file = outdir / "times.json"
    last = json.loads(times_file.read_text()) if times_file.exists() else {}
    found.sort(key=lambda t: (-last.get(label_of(t), 1e9), t["mode"] != "prove"))
    results = []
    begin = time.time()
    slots = Slots(opts.jobs)
    cpu_total = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futures = [pool.submit(run, task, outdir, opts.timeout, slots) for task in found]
        for future in concurrent.futures.as_completed(futures):
            label, task, verdict, seconds, cpu, logfile = future.result()
            cpu_total += cpu
            note = "" if verdict == "PASS" else f", see {logfile.relative_to(ROOT)}"
            log(f"formal: {verdict} {label} ({seconds:.0f} s{note})")
            results.append((label, task, verdict, seconds))

    # Summarise with mode and depth
    log("")
    log(f"{'task':<38} {'mode':<6} {'depth':<20} {'time':>7}  result")
    for label, task, verdict, seconds in sorted(results):
        depth = task["depth"]
        if task["mode"] == "prove":
            depth = f"unbounded, k = {depth}" if depth else "unbounded"
        log(f"{label:<38} {task['mode']:<6} {depth:<20} {seconds:>6.0f}s  {verdict}")
    last.update({label: round(seconds) for label, _, _, seconds in results})
    times_file.write_text(json.dumps(last, indent=1, sort_keys=True))
    failed = [label for label, _, verdict, _ in results if verdict != "PASS"]
    log(f"formal: {len(results) - len(failed)} passed, {len(failed)} failed or undecided"
        f" in {time.time() - begin:.0f} s, {cpu_total:.0f} s CPU")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
