#!/usr/bin/env python3
"""Run the self-checking tests in parallel and summarise the results."""

import argparse
import concurrent.futures
import json
import math
import os
import re
import shlex
import shutil
import sys
import time
from pathlib import Path

from runproc import Slots, cover_labels, run_measured

ROOT = Path(__file__).resolve().parent.parent
PASS_MARK = "TEST PASSED"
TIMES_TABLE = ROOT / "dv" / "tests" / "run_times.txt"
TIMES_FILE = "times.json"
COVER_POINTS = ROOT / "dv" / "tb" / "mvr_cover_points.sv"


# Show a log path relative to the checkout when it lies inside it
def shown(path):
    try:
        return str(Path(path).resolve().relative_to(ROOT))
    except ValueError:
        return str(path)


def read_lines(path):
    lines = []
    for raw in path.read_text().splitlines():
        text = raw.split("#", 1)[0].strip()
        if text:
            lines.append(text)
    return lines


def unit_tests():
    tests = []
    for folder in sorted((ROOT / "dv" / "unit").glob("*")):
        filelist = folder / "test.f"
        seeds_file = folder / "seeds"
        if not filelist.is_file():
            continue
        seeds = read_lines(seeds_file) if seeds_file.is_file() else ["1"]
        cfiles = sorted(str(p.relative_to(ROOT)) for p in folder.glob("*.c"))
        for seed in seeds:
            tests.append({
                "name": f"unit/{folder.name}/{seed}",
                "filelist": str(filelist.relative_to(ROOT)),
                "top": f"tb_{folder.name}",
                "seed": seed,
                "cfiles": cfiles,
                "args": "",
                "post": "",
            })
    return tests


def manifest_tests(manifest, seed_list=None):
    """Top-level tests: name, top, file list, seeds (comma list), plusargs, and after a
    bar an optional post-check (a Python script and its arguments). A seed list given
    here replaces the seeds of every line. In the plusargs {seed} stands for the run's
    seed."""
    tests = []
    if not manifest.is_file():
        raise SystemExit(f"manifest not found: {manifest}")
    for line in read_lines(manifest):
        fields = line.split(None, 4)
        if len(fields) < 4:
            raise SystemExit(f"manifest line not understood: {line}")
        name, top, filelist, seeds = fields[:4]
        args = fields[4] if len(fields) > 4 else ""
        args, _, post = args.partition("|")
        cfiles = sorted(str(p.relative_to(ROOT))
                        for p in (ROOT / filelist).parent.glob("*.c"))
        for seed in (seed_list or seeds.split(",")):
            tests.append({
                "name": f"top/{name}/{seed}",
                "filelist": filelist,
                "top": top,
                "seed": seed,
                "cfiles": cfiles,
                "args": args.strip(),
                "post": post.strip(),
            })
    return tests


def known_failures():
    path = ROOT / "dv" / "known_failures.txt"
    known = {}
    if path.is_file():
        for line in read_lines(path):
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def run_folder(test, outdir):
    """Empty per-test folder for a test whose plusargs or post-check name {run}."""
    if "{run}" not in test["args"] + test["post"]:
        return ""
    folder = outdir / test["name"].replace("/", "__")
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    return os.path.relpath(folder, ROOT)


def post_check(test, run, timeout):
    """Run the post-check in the repository root; return its verdict, output and CPU time."""
    command = [sys.executable] + shlex.split(test["post"].replace("{run}", run))
    code, output, cpu = run_measured(command, ROOT, timeout)
    verdict = "PASS" if code == 0 else "FAIL"
    if code is None:
        output += f"[runner] post-check wall-clock limit of {timeout} s reached\n"
    return verdict, f"$ {shlex.join(command[1:])}\n{output}", cpu


def run_one(test, template, outdir, timeout, threads):
    run = run_folder(test, outdir)
    command = template.format(filelist=test["filelist"],
                              cfiles=" ".join(test["cfiles"]),
                              top=test["top"],
                              seed=test["seed"],
                              threads=threads,
                              args=test["args"].replace("{run}", run).replace("{seed}", test["seed"]))
    log = outdir / (test["name"].replace("/", "__") + ".log")
    start = time.time()
    post_output = ""
    code, output, cpu = run_measured(command, ROOT, timeout, shell=True)
    if code is None:
        output += f"\n[runner] wall-clock limit of {timeout} s reached\n"
        verdict = "FAIL"
    else:
        verdict = "PASS" if code == 0 and PASS_MARK in output else "FAIL"
        if code == 0 and PASS_MARK not in output:
            output += f"\n[runner] exit 0 without '{PASS_MARK}'\n"

    # Judge the simulation's outputs once it has passed
    if verdict == "PASS" and test["post"]:
        verdict, post_output, post_cpu = post_check(test, run, timeout)
        cpu += post_cpu
        output += f"\n[runner] post-check\n{post_output}"
    log.write_text(f"$ {command}\n{output}")
    if code is None:
        verdict = "TIMEOUT"
    return test["name"], verdict, time.time() - start, cpu, log, post_output


def read_times(outdir):
    """CPU seconds of each test: the committed table, overridden by the last run here."""
    times = {}
    if TIMES_TABLE.is_file():
        for line in read_lines(TIMES_TABLE):
            name, _, seconds = line.partition(" ")
            times[name] = float(seconds)
    last = outdir / TIMES_FILE
    if last.is_file():
        times.update({name: row["cpu"] for name, row in json.loads(last.read_text()).items()})
    return times


def guess_seconds(test):
    """Rough CPU seconds of a test with no recorded time, for ordering only."""
    if test["name"].startswith("unit/"):
        return 30.0
    match = re.search(r"\+max_cycles=(\d+)", test["args"])
    return 100.0 + (int(match.group(1)) / 10_000 if match else 0.0)


def plan_threads(tests, expected, jobs, max_threads):
    """Give a test more simulator threads when it alone would outlast the rest of the run.

    A test's threads also count against the job limit, so the cores are never
    oversubscribed. With few cores every test runs on one thread.
    """
    total = sum(expected[t["name"]] for t in tests)
    share = total / jobs
    plan = {}
    for test in tests:
        need = math.ceil(expected[test["name"]] / share) if share > 0 else 1
        plan[test["name"]] = max(1, min(need, max_threads, jobs))
    return plan


def write_times(path, results, previous):
    """Keep the wall and CPU seconds of this run's tests beside those of earlier runs."""
    times = dict(previous)
    for name, (_, wall, cpu, threads) in results.items():
        times[name] = {"wall": round(wall, 1), "cpu": round(cpu, 1), "threads": threads}
    path.write_text(json.dumps(times, indent=1, sort_keys=True) + "\n")


def schedule_length(seconds, cores):
    """Length of a longest-first schedule of the given CPU seconds on a number of cores."""
    finish = [0.0] * cores
    for value in sorted(seconds, reverse=True):
        slot = finish.index(min(finish))
        finish[slot] += value
    return max(finish)


def save_times(tests, outdir):
    """Write the table of typical CPU seconds from the last run's times."""
    path = outdir / TIMES_FILE
    last = json.loads(path.read_text()) if path.is_file() else {}
    missing = [t["name"] for t in tests if t["name"] not in last]
    if missing:
        print(f"no time recorded in {path.relative_to(ROOT)} for {len(missing)} tests,"
              f" such as {missing[0]}")
        return 1
    TIMES_TABLE.write_text(
        "# CPU seconds of each test in one full run of make test, written by\n"
        "# dv/run_tests.py --save-times (make times). The runner orders a fresh\n"
        "# checkout's tests by them.\n"
        + "".join(f"{t['name']} {last[t['name']]['cpu']:.0f}\n"
                  for t in sorted(tests, key=lambda t: t["name"])))
    print(f"times of {len(tests)} tests written to {TIMES_TABLE.relative_to(ROOT)}")
    return 0


def cover_check(outdir, tests, pattern):
    """Sum each cover point's hits over the logs of the run; return the points never hit."""
    names = cover_labels(COVER_POINTS)
    if not names:
        print(f"FAILED: {COVER_POINTS.relative_to(ROOT)} names no cover point")
        return None
    hits = dict.fromkeys(names, 0)
    line = re.compile(pattern, re.M)
    for test in tests:
        log = outdir / (test["name"].replace("/", "__") + ".log")
        if not log.is_file():
            continue
        for name, count in line.findall(log.read_text(errors="replace")):
            if name in hits:
                hits[name] += int(count)
    missed = [name for name, count in hits.items() if count == 0]
    print(f"cover points: {len(names) - len(missed)} of {len(names)} hit by the run")
    return missed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--template", default="",
                        help="simulator command with {filelist} {cfiles} {top} {seed} {args}"
                             " and optionally {threads}")
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                        help="cores to use; a test on several threads takes several")
    parser.add_argument("--max-threads", type=int, default=4,
                        help="most simulator threads of one test")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--manifest", default="dv/tests/manifest.txt",
                        help="top-level test list, relative to the repository")
    parser.add_argument("--seeds", type=int, default=0,
                        help="run every top-level test on this many seeds instead of its own")
    parser.add_argument("--seed-base", type=int, default=100,
                        help="the seeds of --seeds follow this number")
    parser.add_argument("--cover-line", default="",
                        help="regular expression of the simulator's report of a cover point,"
                             " with its label and hit count as groups; a run of the whole"
                             " test list then fails on a cover point that no test hits")
    parser.add_argument("--save-times", action="store_true",
                        help="copy the CPU seconds of the last run to "
                             + str(TIMES_TABLE.relative_to(ROOT)) + " and run nothing")
    opts = parser.parse_args()
    seed_list = [str(opts.seed_base + i) for i in range(1, opts.seeds + 1)] if opts.seeds > 0 else None

    outdir = ROOT / opts.out
    outdir.mkdir(parents=True, exist_ok=True)
    tests = unit_tests() + manifest_tests(ROOT / opts.manifest, seed_list)
    if opts.save_times:
        return save_times(tests, outdir)
    if not opts.template:
        parser.error("--template is required")
    if opts.filter:
        tests = [t for t in tests if re.search(opts.filter, t["name"])]
    if not tests:
        print("no tests found")
        print("0 passed, 1 failed")
        return 1
    known = known_failures()
    jobs = max(1, opts.jobs)

    # Start the longest tests first, by recorded times where there are any
    recorded = read_times(outdir)
    expected = {t["name"]: recorded.get(t["name"], guess_seconds(t)) for t in tests}
    tests.sort(key=lambda t: -expected[t["name"]])
    threads = plan_threads(tests, expected, jobs, max(1, opts.max_threads))
    wide = sum(1 for t in tests if threads[t["name"]] > 1)
    print(f"running {len(tests)} tests on {jobs} jobs, longest first"
          + (f", {wide} of them on more than one thread" if wide else ""), flush=True)

    # Keep the threads of the running tests within the job limit, and within make's when
    # make runs other targets beside this one
    slots = Slots(jobs)
    results = {}
    timed_out = set()
    begin = time.time()
    free = jobs
    pending = list(tests)
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        while pending or running:
            while pending and threads[pending[0]["name"]] <= free:
                test = pending.pop(0)
                count = threads[test["name"]]
                free -= count
                held = slots.acquire(count)
                future = pool.submit(run_one, test, opts.template, outdir, opts.timeout, count)
                future.add_done_callback(lambda _, held=held: slots.release(held))
                running[future] = count
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                free += running.pop(future)
                name, verdict, seconds, cpu, log, post_output = future.result()
                note = ""
                if verdict == "TIMEOUT":
                    timed_out.add(name)
                    note = f"  wall-clock limit of {opts.timeout} s, see {shown(log)}"
                    verdict = "FAIL"
                elif verdict == "FAIL":
                    note = f"  (known issue: {known[name]})" if name in known else f"  see {shown(log)}"
                results[name] = (verdict, seconds, cpu, threads[name])
                print(f"{verdict} {name} {seconds:.1f} s, {cpu:.1f} s CPU{note}", flush=True)
                for line in post_output.splitlines()[1:]:
                    print(f"    {line}", flush=True)

    # Record the times for the next run's order
    times_path = outdir / TIMES_FILE
    previous = json.loads(times_path.read_text()) if times_path.is_file() else {}
    write_times(times_path, results, previous)
    wall = time.time() - begin
    cpu_total = sum(r[2] for r in results.values())
    longest = max(results, key=lambda n: results[n][1])
    print(f"run took {wall:.0f} s on {jobs} jobs, {cpu_total:.0f} s CPU over all tests;"
          f" longest test {longest} {results[longest][1]:.0f} s"
          f" ({results[longest][2]:.0f} s CPU, {results[longest][3]} threads)")

    # Tell what the run would take on an idle machine, one thread per test
    cpu_list = [r[2] for r in results.values()]
    estimates = ", ".join(f"{schedule_length(cpu_list, cores) / 60:.0f} min on {cores} cores"
                          for cores in sorted({jobs, 2}, reverse=True))
    print(f"from the CPU times, longest first on an idle machine: {estimates}")

    verdicts = {name: r[0] for name, r in results.items()}
    passed = sum(1 for v in verdicts.values() if v == "PASS")
    # A known failure that timed out never reached the check it is listed for
    expected_fail = [n for n, v in verdicts.items()
                     if v == "FAIL" and n in known and n not in timed_out]
    failed = [n for n, v in verdicts.items()
              if v == "FAIL" and (n not in known or n in timed_out)]
    fixed = [n for n, v in verdicts.items() if v == "PASS" and n in known]
    for name in sorted(expected_fail):
        print(f"known failure: {name}: {known[name]}")
    for name in sorted(fixed):
        print(f"listed as a known failure but passed: {name}")
    for name in sorted(failed):
        print(f"FAILED: {name}" + (" (wall-clock limit)" if name in timed_out else ""))
    print(f"{len(expected_fail)} known failures listed in dv/known_failures.txt")

    # Check the test plan's cover points over the whole list
    missed = []
    whole = not opts.filter and opts.seeds == 0 and opts.manifest == "dv/tests/manifest.txt"
    if opts.cover_line and whole:
        missed = cover_check(outdir, tests, opts.cover_line)
        if missed is None:
            missed = ["(no cover points)"]
        for name in missed:
            print(f"FAILED: cover point {name} was hit by no test")
    print(f"{passed} passed, {len(failed)} failed"
          + (f", {len(missed)} cover points missed" if missed else ""))
    return 1 if failed or missed else 0


if __name__ == "__main__":
    sys.exit(main())
