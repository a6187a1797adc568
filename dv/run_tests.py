#!/usr/bin/env python3
"""Run the self-checking tests in parallel and summarise the results."""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

from runproc import run_in_group

ROOT = Path(__file__).resolve().parent.parent
PASS_MARK = "TEST PASSED"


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
    here replaces the seeds of every line."""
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
    """Run the post-check in the repository root; return its verdict and output."""
    command = [sys.executable] + shlex.split(test["post"].replace("{run}", run))
    try:
        proc = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, timeout=timeout, text=True,
                              errors="replace")
        verdict = "PASS" if proc.returncode == 0 else "FAIL"
        output = proc.stdout
    except subprocess.TimeoutExpired:
        verdict = "FAIL"
        output = f"[runner] post-check wall-clock limit of {timeout} s reached\n"
    return verdict, f"$ {shlex.join(command[1:])}\n{output}"


def run_one(test, template, outdir, timeout):
    run = run_folder(test, outdir)
    command = template.format(filelist=test["filelist"],
                              cfiles=" ".join(test["cfiles"]),
                              top=test["top"],
                              seed=test["seed"],
                              args=test["args"].replace("{run}", run))
    log = outdir / (test["name"].replace("/", "__") + ".log")
    start = time.time()
    post_output = ""
    code, output = run_in_group(command, ROOT, timeout, shell=True)
    if code is None:
        output += f"\n[runner] wall-clock limit of {timeout} s reached\n"
        verdict = "FAIL"
    else:
        verdict = "PASS" if code == 0 and PASS_MARK in output else "FAIL"
        if code == 0 and PASS_MARK not in output:
            output += f"\n[runner] exit 0 without '{PASS_MARK}'\n"

    # Judge the simulation's outputs once it has passed
    if verdict == "PASS" and test["post"]:
        verdict, post_output = post_check(test, run, timeout)
        output += f"\n[runner] post-check\n{post_output}"
    log.write_text(f"$ {command}\n{output}")
    return test["name"], verdict, time.time() - start, log, post_output


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--template", required=True,
                        help="simulator command with {filelist} {cfiles} {top} {seed} {args}")
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--manifest", default="dv/tests/manifest.txt",
                        help="top-level test list, relative to the repository")
    parser.add_argument("--seeds", type=int, default=0,
                        help="run every top-level test on this many seeds instead of its own")
    parser.add_argument("--seed-base", type=int, default=100,
                        help="the seeds of --seeds follow this number")
    opts = parser.parse_args()
    seed_list = [str(opts.seed_base + i) for i in range(1, opts.seeds + 1)] if opts.seeds > 0 else None

    outdir = ROOT / opts.out
    outdir.mkdir(parents=True, exist_ok=True)
    tests = unit_tests() + manifest_tests(ROOT / opts.manifest, seed_list)
    if opts.filter:
        tests = [t for t in tests if re.search(opts.filter, t["name"])]
    if not tests:
        print("no tests found")
        print("0 passed, 1 failed")
        return 1
    known = known_failures()
    print(f"running {len(tests)} tests on {opts.jobs} jobs", flush=True)

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futures = [pool.submit(run_one, t, opts.template, outdir, opts.timeout) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            name, verdict, seconds, log, post_output = future.result()
            results[name] = verdict
            note = ""
            if verdict == "FAIL":
                note = f"  (known issue: {known[name]})" if name in known else f"  see {log.relative_to(ROOT)}"
            print(f"{verdict} {name} {seconds:.1f} s{note}", flush=True)
            for line in post_output.splitlines()[1:]:
                print(f"    {line}", flush=True)

    passed = sum(1 for v in results.values() if v == "PASS")
    expected_fail = [n for n, v in results.items() if v == "FAIL" and n in known]
    failed = [n for n, v in results.items() if v == "FAIL" and n not in known]
    fixed = [n for n, v in results.items() if v == "PASS" and n in known]
    for name in sorted(expected_fail):
        print(f"known failure: {name}: {known[name]}")
    for name in sorted(fixed):
        print(f"listed as a known failure but passed: {name}")
    for name in sorted(failed):
        print(f"FAILED: {name}")
    print(f"{len(expected_fail)} known failures listed in dv/known_failures.txt")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
