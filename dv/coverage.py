#!/usr/bin/env python3
"""Line and branch coverage of the unit and top-level tests"""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shlex
import subprocess
import sys
import threading
import time
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from runproc import Slots, cover_labels, run_measured  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
PASS_MARK = "TEST PASSED"
MANIFEST = ROOT / "dv" / "tests" / "manifest.txt"
RUN_LIST = ROOT / "dv" / "coverage_tests.txt"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
COVER_POINTS = ROOT / "dv" / "tb" / "mvr_cover_points.sv"
BLOCK_WORD = re.compile(r"\b(begin|end|function|endfunction|task|endtask|case|casez|casex|"
                        r"endcase|fork|join|join_any|join_none)\b")

# Verilator's line coverage also counts each branch of an if or case as a point of its own.
# The configuration file leaves the testbenches and macro models out of it and keeps the
# RTL modules apart rather than inlined, so that every instance of a module shares its
# code. --coverage-user records the SVA cover points.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-UNOPTFLAT",
]

# Optimise the per-cycle code at -O1 and leave the initial and constructor code at -O0.
# Join the C++ files into a few groups. Every file loads the build's precompiled header,
# and an almost empty file of the whole design took 1.6 CPU seconds for that alone, so the
# whole design's 637 files of one file a group took 1,587 CPU seconds to compile. Left to
# itself, Verilator makes one group a compiler job, which gave two files of tens of MB.
BUILD = ["-MAKEFLAGS", "OPT_FAST=-O1"]

# Unroll no loop in the unit builds. Their testbenches call inlined reference models from
# loops over lanes and voxels, and the unrolled copies made the gradient unit test's C++
# 200 MB, in functions of up to 100,000 lines.
UNIT_BUILD = BUILD + ["--output-groups", "4", "--unroll-count", "1"]
TOP_BUILD = BUILD + ["--output-groups", "16"]

# Compiler jobs of one build
UNIT_BUILD_JOBS = 1
TOP_BUILD_JOBS = 2


def read_lines(path):
    lines = []
    for raw in path.read_text().splitlines():
        text = raw.split("#", 1)[0].strip()
        if text:
            lines.append(text)
    return lines


def log(message):
    print(message, flush=True)


def rel(path):
    try:
        return str(Path(path).resolve().relative_to(ROOT))
    except ValueError:
        return str(path)


def wanted(name, name_filter):
    return not name_filter or re.search(name_filter, name)


# Read the run list: kind/name/seed, then plusargs of that run
def read_runs(path):
    if not path.is_file():
        raise SystemExit(f"coverage: the run list {path} is missing")
    runs = {"unit": {}, "top": []}
    seen = set()
    for line in read_lines(path):
        words = line.split()
        parts = words[0].split("/")
        if len(parts) != 3 or parts[0] not in runs or not parts[2]:
            raise SystemExit(f"coverage: {rel(path)}: run not understood: {line}")
        if words[0] in seen:
            raise SystemExit(f"coverage: {rel(path)}: {words[0]} is listed twice")
        seen.add(words[0])
        kind, name, seed = parts
        if kind == "unit":
            runs["unit"].setdefault(name, []).append((seed, words[1:]))
        else:
            runs["top"].append((name, seed, words[1:]))
    return runs


# Find unit testbenches and the runs of each
def unit_benches(runs, name_filter):
    benches = []
    folders = {f.name: f for f in sorted((ROOT / "dv" / "unit").glob("*"))
               if (f / "test.f").is_file()}
    for name in runs["unit"]:
        if name not in folders:
            raise SystemExit(f"coverage: unit/{name} has no testbench under dv/unit")
    for name, folder in folders.items():
        if name not in runs["unit"]:
            log(f"coverage: unit/{name} is not in the run list")
            continue
        if not wanted(f"unit/{name}", name_filter):
            continue
        filelist = folder / "test.f"
        benches.append({
            "name": f"unit/{name}",
            "folder": name,
            "filelist": str(filelist.relative_to(ROOT)),
            "top": f"tb_{name}",
            "cfiles": sorted(str(p.relative_to(ROOT)) for p in folder.glob("*.c")),
            "options": UNIT_BUILD,
            "jobs": UNIT_BUILD_JOBS,
            "tests": [{"name": f"unit/{name}/{seed}", "seed": seed, "plusargs": plusargs,
                       "data": f"seed_{seed}"} for seed, plusargs in runs["unit"][name]],
        })
    return benches


# Read the top-level manifest: name, top, file list, seeds, plusargs | post-check
def read_manifest():
    entries = {}
    for line in read_lines(MANIFEST):
        fields = line.split(None, 4)
        if len(fields) < 4:
            raise SystemExit(f"coverage: manifest line not understood: {line}")
        name, top, filelist, seeds = fields[:4]
        args, _, post = (fields[4] if len(fields) > 4 else "").partition("|")
        entries[name] = {"top": top, "filelist": filelist, "seeds": seeds.split(","),
                         "args": args.strip(), "post": post.strip()}
    return entries


# Group the listed top-level tests by build: defines go to the build, plusargs to the run
def top_benches(runs, name_filter):
    entries = read_manifest()
    benches = {}
    for name, seed, extra in runs["top"]:
        entry = entries.get(name)
        if entry is None or seed not in entry["seeds"]:
            raise SystemExit(f"coverage: top/{name}/{seed} is not in {rel(MANIFEST)}")
        if entry["post"] or "{run}" in entry["args"]:
            raise SystemExit(f"coverage: top/{name}/{seed} needs a post-check, which the "
                             "coverage run does not take")
        test_name = f"top/{name}/{seed}"
        if not wanted(test_name, name_filter):
            continue
        words = shlex.split(entry["args"].replace("{seed}", seed))
        options = [w for w in words if w.startswith(("+define+", "+incdir+", "-D", "-I"))]
        plusargs = [w for w in words if w not in options] + extra
        defines = [w.split("+")[2] for w in options if w.startswith("+define+")]
        folder = "_".join(["top"] + [d.lower().replace("=", "_") for d in defines])
        key = (entry["top"], entry["filelist"], tuple(options))
        if key not in benches:
            filelist = ROOT / entry["filelist"]
            benches[key] = {
                "name": folder,
                "folder": folder,
                "filelist": entry["filelist"],
                "top": entry["top"],
                "cfiles": sorted(str(p.relative_to(ROOT))
                                 for p in filelist.parent.glob("*.c")),
                "options": TOP_BUILD + options,
                "jobs": TOP_BUILD_JOBS,
                "tests": [],
            }
        benches[key]["tests"].append({"name": test_name, "seed": seed,
                                      "plusargs": plusargs, "data": f"{name}_{seed}"})
    return list(benches.values())


def known_failures():
    known = {}
    if KNOWN_FAILURES.is_file():
        for line in read_lines(KNOWN_FAILURES):
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


# Collect the files a list names, following nested lists
def listed_files(filelist):
    files = []
    for entry in read_lines(ROOT / filelist):
        words = entry.split()
        if words[0] in ("-f", "-F") and len(words) > 1:
            files += listed_files(words[1])
        elif not entry.startswith(("-", "+")):
            files.append(os.path.normpath(entry))
    return files


def run(command, logfile, timeout):
    start = time.time()
    code, output, cpu = run_measured(command, ROOT, timeout)
    if code is None:
        output += f"\n[coverage] wall-clock limit of {timeout} s reached\n"
        code = -1
    logfile.write_text("$ " + " ".join(command) + "\n" + output)
    return code, output, time.time() - start, cpu


# Wall and CPU seconds of every build and run
class Costs:
    def __init__(self):
        self.items = []
        self.lock = threading.Lock()

    def add(self, name, seconds, cpu):
        with self.lock:
            self.items.append((name, seconds, cpu))

    def report(self):
        lines = [f"{'item':<44} {'wall s':>8} {'CPU s':>8}"]
        for name, seconds, cpu in sorted(self.items, key=lambda item: -item[2]):
            lines.append(f"{name:<44} {seconds:>8.1f} {cpu:>8.1f}")
        builds = sum(cpu for name, _, cpu in self.items if name.startswith("build "))
        runs = sum(cpu for name, _, cpu in self.items if name.startswith("run "))
        lines.append(f"CPU seconds: builds {builds:.0f}, runs {runs:.0f}, "
                     f"total {builds + runs:.0f}")
        return "\n".join(lines)


COSTS = Costs()


# Build one testbench
def build(bench, outdir, build_jobs, timeout, tokens, reuse):
    folder = outdir / bench["folder"]
    folder.mkdir(parents=True, exist_ok=True)
    for test in bench["tests"]:
        old = folder / f"{test['data']}.dat"
        if old.exists():
            old.unlink()
    if reuse and (folder / "obj" / "sim").is_file():
        log(f"reusing the build of {bench['name']}")
        return True
    held = tokens.acquire(build_jobs)
    try:
        code, seconds, cpu = build_once(bench, folder, build_jobs, timeout)
    finally:
        tokens.release(held)
    COSTS.add(f"build {bench['name']}", seconds, cpu)
    if code != 0 or not (folder / "obj" / "sim").is_file():
        log(f"FAIL build {bench['name']} ({seconds:.0f} s, {cpu:.0f} CPU-s), "
            f"see {rel(folder / 'build.log')}")
        return False
    log(f"built {bench['name']} in {seconds:.0f} s ({cpu:.0f} CPU-s)")
    return True


def build_once(bench, folder, build_jobs, timeout):
    command = (["verilator"] + VERILATOR_FLAGS + ["dv/coverage.vlt"] + bench["options"] +
               ["-j", str(build_jobs), "-f", bench["filelist"]] + bench["cfiles"] +
               ["--top-module", bench["top"], "-Mdir", str(folder / "obj"), "-o", "sim"])
    code, _, seconds, cpu = run(command, folder / "build.log", timeout)
    return code, seconds, cpu


# Run one test of a built testbench
def run_test(bench, test, outdir, timeout, known, tokens):
    folder = outdir / bench["folder"]
    data = folder / f"{test['data']}.dat"
    logfile = folder / f"{test['data']}.log"
    command = ([str(folder / "obj" / "sim"), f"+verilator+seed+{test['seed']}",
                f"+verilator+coverage+file+{data}"] + test["plusargs"])
    held = tokens.acquire(1)
    try:
        code, output, seconds, cpu = run(command, logfile, timeout)
    finally:
        tokens.release(held)
    COSTS.add(f"run {test['name']}", seconds, cpu)
    passed = code == 0 and PASS_MARK in output and data.is_file()
    if passed:
        log(f"PASS {test['name']} ({seconds:.1f} s, {cpu:.1f} CPU-s)")
    else:
        note = f", known issue: {known[test['name']]}" if test["name"] in known else ""
        log(f"FAIL {test['name']} ({seconds:.1f} s, see {rel(logfile)}{note})")
    return (test["name"], passed, data if passed else None, logfile)


# Read a coverage database into points keyed by source position
def read_points(path):
    points = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = pattern.match(line)
        if not match:
            raise SystemExit(f"coverage: {rel(path)}:{number}: line not understood: {line[:80]}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        kind = fields.get("t", "")
        if kind not in ("line", "branch", "user"):
            continue
        key = (os.path.normpath(fields.get("f", "")), int(fields.get("l", "0")),
               int(fields.get("n", "0")), kind, fields.get("o", ""), fields.get("S", ""))
        points[key] += int(match.group(2))
    return points


def spanned_lines(span, first):
    lines = set()
    for part in span.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {first}


# Parse the exclusion list: file glob | selector | reason
def read_waivers(path):
    waivers = []
    if not path.is_file():
        return waivers
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        parts = [part.strip() for part in text.split(" | ", 2)]
        if len(parts) != 3 or not parts[2]:
            raise SystemExit(f"{rel(path)}:{number}: expected 'glob | selector | reason'")
        glob, selector, reason = parts
        kind, _, argument = selector.partition(" ")
        if kind not in ("lines", "match", "block", "region", "file"):
            raise SystemExit(f"{rel(path)}:{number}: unknown selector '{selector}'")
        if (kind == "file") != (not argument):
            raise SystemExit(f"{rel(path)}:{number}: selector '{selector}' needs "
                             f"{'no' if kind == 'file' else 'an'} argument")
        waivers.append({"glob": glob, "kind": kind, "argument": argument.strip(),
                        "reason": reason, "where": f"{rel(path)}:{number}", "used": 0})
    return waivers


# Lines of one file that a waiver excludes
def waived_lines(waiver, source_lines):
    found = set()
    if waiver["kind"] == "file":
        found.update(range(1, len(source_lines) + 1))
    elif waiver["kind"] == "lines":
        low, _, high = waiver["argument"].partition("-")
        found.update(range(int(low), int(high or low) + 1))
    elif waiver["kind"] == "match":
        pattern = re.compile(waiver["argument"])
        for number, text in enumerate(source_lines, 1):
            if pattern.search(text):
                found.add(number)
    elif waiver["kind"] == "block":
        # Take each opening line through the end of the construct it opens
        opening = re.compile(waiver["argument"])
        depth = 0
        inside = False
        for number, text in enumerate(source_lines, 1):
            if not inside:
                if not opening.search(text):
                    continue
                inside = True
            found.add(number)
            code = re.sub(r'"[^"]*"', "", text.split("//", 1)[0])
            words = BLOCK_WORD.findall(code)
            for word in words:
                depth += -1 if word.startswith(("end", "join")) else 1
            if depth <= 0 and (words or code.rstrip().endswith(";")):
                depth = 0
                inside = False
    else:
        # Skip from an opening line to the matching `endif, counting nested ones
        opening = re.compile(waiver["argument"])
        depth = 0
        for number, text in enumerate(source_lines, 1):
            stripped = text.strip()
            if depth:
                found.add(number)
                if stripped.startswith(("`ifdef", "`ifndef")):
                    depth += 1
                elif stripped.startswith("`endif"):
                    depth -= 1
            elif opening.search(text):
                found.add(number)
                depth = 1
    return found


# Score every RTL file
def score(points, waivers, rtl_files, compiled, attempted, target):
    by_file = defaultdict(list)
    for key, count in points.items():
        by_file[key[0]].append((key, count))

    rows = []
    for path in rtl_files:
        source = (ROOT / path).read_text(errors="replace").splitlines()
        excluded = set()
        whole = False
        for waiver in waivers:
            if fnmatch.fnmatch(path, waiver["glob"]):
                lines = waived_lines(waiver, source)
                if lines:
                    waiver["used"] += 1
                excluded |= lines
                whole = whole or waiver["kind"] == "file"

        line_counts = {}
        branches = []
        for (_, first, column, kind, comment, span), count in by_file.get(path, []):
            if first in excluded or kind == "user":
                continue
            if kind == "branch":
                branches.append((first, column, comment, count))
            for number in spanned_lines(span, first):
                if number not in excluded:
                    line_counts[number] = max(line_counts.get(number, 0), count)
        missed_lines = sorted(n for n, c in line_counts.items() if c == 0)
        missed_branches = sorted((first, comment) for first, _, comment, count in branches
                                 if count == 0)
        line_total = len(line_counts)
        branch_total = len(branches)
        row = {
            "file": path,
            "line_total": line_total,
            "line_hit": line_total - len(missed_lines),
            "branch_total": branch_total,
            "branch_hit": branch_total - len(missed_branches),
            "missed_lines": missed_lines,
            "missed_branches": missed_branches,
            "note": "",
        }
        row["line_pct"] = 100.0 * row["line_hit"] / line_total if line_total else None
        row["branch_pct"] = 100.0 * row["branch_hit"] / branch_total if branch_total else None
        if whole:
            row["verdict"] = "waived"
        elif path not in compiled:
            row["verdict"] = "NO DATA"
            row["note"] = ("every testbench that compiles it failed" if path in attempted
                           else "no testbench compiles it")
        elif not by_file.get(path):
            row["verdict"] = "NO DATA"
            row["note"] = "the coverage databases hold no point of it"
        elif line_total == 0 and branch_total == 0:
            row["verdict"] = "waived"
        elif ((row["line_pct"] is None or row["line_pct"] >= target) and
              (row["branch_pct"] is None or row["branch_pct"] >= target)):
            row["verdict"] = "ok"
        else:
            row["verdict"] = "low"
        rows.append(row)
    return rows


# Sum the hits of each cover point over every instance and run
def cover_hits(points, names):
    hits = {name: 0 for name in names}
    where = rel(COVER_POINTS)
    for (path, _, _, kind, comment, _), count in points.items():
        if kind == "user" and path == where and comment in hits:
            hits[comment] += count
    return hits


def cover_report(hits):
    width = max(len(name) for name in hits) + 2
    lines = [f"{'cover point':<{width}} hits"]
    lines += [f"{name:<{width}} {count}" for name, count in hits.items()]
    missed = [name for name, count in hits.items() if count == 0]
    lines.append(f"{len(hits) - len(missed)} of {len(hits)} cover points hit")
    return "\n".join(lines)


def ranges(numbers):
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans)


def percent(value):
    return "   n/a" if value is None else f"{value:5.1f}%"


def totals(rows):
    line_total = sum(r["line_total"] for r in rows)
    line_hit = sum(r["line_hit"] for r in rows)
    branch_total = sum(r["branch_total"] for r in rows)
    branch_hit = sum(r["branch_hit"] for r in rows)
    return {
        "line_total": line_total,
        "line_hit": line_hit,
        "line_pct": 100.0 * line_hit / line_total if line_total else None,
        "branch_total": branch_total,
        "branch_hit": branch_hit,
        "branch_pct": 100.0 * branch_hit / branch_total if branch_total else None,
    }


def report(rows, target):
    width = max([len(r["file"]) for r in rows] + [len("all RTL")]) + 2
    lines = [f"{'file':<{width}} {'lines':>22}  {'branches':>22}  result"]
    for row in rows + [dict(totals(rows), file="all RTL", verdict="")]:
        lines.append(f"{row['file']:<{width}} {row['line_hit']:>6} of {row['line_total']:<5} "
                     f"{percent(row['line_pct'])}  {row['branch_hit']:>6} of "
                     f"{row['branch_total']:<5} {percent(row['branch_pct'])}  {row['verdict']}")
    lines.append("")
    for row in rows:
        if row["verdict"] == "low":
            lines.append(f"{row['file']} below {target:.0f}%:")
            if row["missed_lines"]:
                lines.append(f"  lines not reached: {ranges(row['missed_lines'])}")
            if row["missed_branches"]:
                text = ", ".join(f"{n} {c}" for n, c in row["missed_branches"])
                lines.append(f"  branches not taken: {text}")
        elif row["verdict"] == "NO DATA":
            lines.append(f"{row['file']}: no coverage data, {row['note']}")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--filter", default="",
                        help="regular expression on unit/<unit> and top/<test>/<seed>")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--timeout", type=int, default=1200, help="seconds a run may take")
    parser.add_argument("--build-timeout", type=int, default=2400,
                        help="seconds a testbench build may take")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--runs", default=str(RUN_LIST.relative_to(ROOT)),
                        help="list of the unit and top-level runs")
    parser.add_argument("--reuse", action="store_true",
                        help="keep the builds of the last run, whose sources must not have changed")
    parser.add_argument("--rescore", action="store_true",
                        help="score the databases of the last run again, without running")
    opts = parser.parse_args()
    started = time.time()

    outdir = ROOT / opts.out
    outdir.mkdir(parents=True, exist_ok=True)
    runs = read_runs(ROOT / opts.runs)
    benches = unit_benches(runs, opts.filter) + top_benches(runs, opts.filter)
    if not benches:
        log("coverage: no tests found")
        return 1
    waivers = read_waivers(ROOT / opts.waivers)
    known = known_failures()

    # Keep the builds and runs within the job count, a unit build taking one job
    workers = max(1, min(len(benches), opts.jobs))
    tokens = Slots(opts.jobs)
    runs_planned = sum(len(b["tests"]) for b in benches)
    log(f"coverage: {len(benches)} testbenches, {runs_planned} runs, "
        f"{workers} builds at a time")
    results = []
    if opts.rescore:
        for bench in benches:
            for test in bench["tests"]:
                data = outdir / bench["folder"] / f"{test['data']}.dat"
                logfile = outdir / bench["folder"] / f"{test['data']}.log"
                results.append((test["name"], data.is_file(),
                                data if data.is_file() else None, logfile))
    else:
        # Start the largest testbenches first, and each run as soon as its build is done
        order = sorted(benches, key=lambda b: -len(listed_files(b["filelist"])))
        with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as runner:
            with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as builder:
                builds = {builder.submit(build, bench, outdir, min(bench["jobs"], opts.jobs),
                                         opts.build_timeout,
                                         tokens, opts.reuse): bench
                          for bench in order}
                runs = []
                for future in concurrent.futures.as_completed(builds):
                    bench = builds[future]
                    if future.result():
                        runs += [runner.submit(run_test, bench, test, outdir, opts.timeout,
                                               known, tokens)
                                 for test in bench["tests"]]
                    else:
                        results.append((f"{bench['name']}/build", False, None,
                                        outdir / bench["folder"] / "build.log"))
            for future in concurrent.futures.as_completed(runs):
                results.append(future.result())
    failed = sorted(name for name, passed, _, _ in results if not passed)
    databases = sorted(str(data) for _, passed, data, _ in results if passed)

    # Write the cost of each build and run
    if not opts.rescore:
        costs = COSTS.report()
        (outdir / "costs.txt").write_text(costs + "\n")
        log(costs.splitlines()[-1])

    # Merge the databases of passing runs
    merged = outdir / "merged.dat"
    if merged.exists():
        merged.unlink()
    if not databases:
        log("coverage: no run passed, nothing to merge")
        return 1
    log(f"merging {len(databases)} coverage databases")
    proc = subprocess.run(["verilator_coverage", "-write", str(merged)] + databases,
                          cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if proc.returncode != 0 or not merged.is_file():
        log(proc.stdout)
        log("coverage: merge failed")
        return 1
    proc = subprocess.run(["verilator_coverage", "--annotate", str(outdir / "annotated"),
                           "--annotate-min", "1", str(merged)],
                          cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if proc.returncode != 0:
        log(proc.stdout)
        log("coverage: annotation failed")
        return 1

    # Score each RTL file outside the macro models
    passing = {name for name, passed, _, _ in results if passed}
    compiled = set()
    attempted = set()
    for bench in benches:
        files = listed_files(bench["filelist"])
        attempted.update(files)
        if any(test["name"] in passing for test in bench["tests"]):
            compiled.update(files)
    rtl_files = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl").rglob("*.sv")
                       if "models" not in p.relative_to(ROOT / "rtl").parts)
    if opts.filter:
        rtl_files = [f for f in rtl_files if f in compiled]
    points = read_points(merged)
    rows = score(points, waivers, rtl_files, compiled, attempted, opts.target)
    text = report(rows, opts.target)

    # Count the cover points
    names = cover_labels(COVER_POINTS) if COVER_POINTS.is_file() else None
    hits = None
    if names:
        hits = cover_hits(points, names)
        text += "\n\n" + cover_report(hits)
    (outdir / "report.txt").write_text(text + "\n")
    log("")
    log(text)

    # Judge the totals, the runs and the files
    # Refuse a stale waiver, unless a filter left its files out
    stale = [w for w in waivers if not w["used"]]
    for waiver in stale:
        log(f"{'note' if opts.filter else 'FAILED'}: waiver matches no RTL line: "
            f"{waiver['where']}")
    if opts.filter:
        stale = []
    for name in failed:
        note = f" (known issue: {known[name]})" if name in known else ""
        log(f"FAILED: {name}{note}")
    summary = totals(rows)
    short = [kind for kind in ("line", "branch")
             if summary[f"{kind}_pct"] is None or summary[f"{kind}_pct"] < opts.target]
    for kind in short:
        log(f"FAILED: {kind} coverage {percent(summary[kind + '_pct']).strip()} is below "
            f"{opts.target:.0f}%")
    no_data = [r["file"] for r in rows if r["verdict"] == "NO DATA"]
    for name in no_data:
        log(f"FAILED: {name} has no coverage data")
    low = sum(1 for r in rows if r["verdict"] == "low")
    missed = []
    if names is None:
        log(f"FAILED: the cover point file {rel(COVER_POINTS)} is missing")
    elif not names:
        log(f"FAILED: {rel(COVER_POINTS)} names no cover point")
    else:
        # The runs of this list are a subset, so a point they miss is only reported here.
        # make test fails on a point that no test of the whole list hits.
        missed = [name for name, count in hits.items() if count == 0]
        log(f"coverage: {len(names) - len(missed)} of {len(names)} cover points hit by this "
            f"list; make test checks them over every test")
    cover_failed = not names
    log(f"coverage: {time.time() - started:.0f} s wall in all")
    log(f"coverage: lines {percent(summary['line_pct']).strip()}, branches "
        f"{percent(summary['branch_pct']).strip()}, {len(results) - len(failed)} runs passed, "
        f"{len(failed)} failed, {len(no_data)} files without data, {low} files below "
        f"{opts.target:.0f}%, {len(missed)} cover points missed, annotated sources in "
        f"{rel(outdir / 'annotated')}")
    return 1 if failed or short or no_data or cover_failed or stale else 0


if __name__ == "__main__":
    sys.exit(main())
