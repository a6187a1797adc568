#!/usr/bin/env python3
"""Line and branch coverage of the unit tests"""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import signal
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PASS_MARK = "TEST PASSED"
BLOCK_WORD = re.compile(r"\b(begin|end|function|endfunction|task|endtask|case|casez|casex|"
                        r"endcase|fork|join|join_any|join_none)\b")

# Compile the models without optimisation. At -O1 the RAM testbench alone took over
# 20 minutes to compile, far more than the slower runs cost.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "--coverage-line",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-UNOPTFLAT",
    "-CFLAGS", "-O0",
]


def read_lines(path):
    lines = []
    for raw in path.read_text().splitlines():
        text = raw.split("#", 1)[0].strip()
        if text:
            lines.append(text)
    return lines


def log(message):
    print(message, flush=True)


# Find unit testbenches and their seeds
def unit_tests(name_filter):
    units = []
    for folder in sorted((ROOT / "dv" / "unit").glob("*")):
        filelist = folder / "test.f"
        if not filelist.is_file():
            continue
        if name_filter and not re.search(name_filter, folder.name):
            continue
        seeds_file = folder / "seeds"
        seeds = read_lines(seeds_file) if seeds_file.is_file() else ["1"]
        cfiles = sorted(str(p.relative_to(ROOT)) for p in folder.glob("*.c"))
        units.append({
            "name": folder.name,
            "filelist": str(filelist.relative_to(ROOT)),
            "top": f"tb_{folder.name}",
            "cfiles": cfiles,
            "seeds": seeds,
        })
    return units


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
    proc = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, errors="replace",
                            start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=timeout)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        # Stop the compiler jobs too, which run in the command's own process group
        os.killpg(proc.pid, signal.SIGKILL)
        output, _ = proc.communicate()
        output += f"\n[coverage] wall-clock limit of {timeout} s reached\n"
        code = -1
    logfile.write_text("$ " + " ".join(command) + "\n" + output)
    return code, output, time.time() - start


# Build one testbench
def build(unit, outdir, build_jobs, timeout):
    folder = outdir / unit["name"]
    folder.mkdir(parents=True, exist_ok=True)
    for old in folder.glob("seed_*.dat"):
        old.unlink()
    command = (["verilator"] + VERILATOR_FLAGS +
               ["-j", str(build_jobs), "-f", unit["filelist"]] + unit["cfiles"] +
               ["--top-module", unit["top"], "-Mdir", str(folder / "obj"), "-o", "sim"])
    code, _, seconds = run(command, folder / "build.log", timeout)
    if code != 0 or not (folder / "obj" / "sim").is_file():
        log(f"FAIL build {unit['name']} ({seconds:.0f} s), see {rel(folder / 'build.log')}")
        return False
    log(f"built {unit['name']} in {seconds:.0f} s")
    return True


# Run one seed of a built testbench
def run_seed(unit, seed, outdir, timeout):
    folder = outdir / unit["name"]
    data = folder / f"seed_{seed}.dat"
    logfile = folder / f"seed_{seed}.log"
    command = [str(folder / "obj" / "sim"), f"+verilator+seed+{seed}",
               f"+verilator+coverage+file+{data}"]
    code, output, seconds = run(command, logfile, timeout)
    passed = code == 0 and PASS_MARK in output and data.is_file()
    verdict = "PASS" if passed else "FAIL"
    note = "" if passed else f", see {rel(logfile)}"
    log(f"{verdict} {unit['name']} seed {seed} ({seconds:.1f} s{note})")
    return (f"{unit['name']}/{seed}", passed, data if passed else None, logfile)


def rel(path):
    return str(Path(path).resolve().relative_to(ROOT))


# Read a coverage database into points keyed by source position
def read_points(path):
    points = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for line in path.read_text(errors="replace").splitlines():
        match = pattern.match(line)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        kind = fields.get("t", "")
        if kind not in ("line", "branch"):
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
        if kind not in ("lines", "match", "block", "region") or not argument:
            raise SystemExit(f"{rel(path)}:{number}: unknown selector '{selector}'")
        waivers.append({"glob": glob, "kind": kind, "argument": argument.strip(),
                        "reason": reason, "where": f"{rel(path)}:{number}", "used": 0})
    return waivers


# Lines of one file that a waiver excludes
def waived_lines(waiver, source_lines):
    found = set()
    if waiver["kind"] == "lines":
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


# Score every RTL file against the target
def score(points, waivers, rtl_files, compiled, attempted, target):
    by_file = defaultdict(list)
    for key, count in points.items():
        by_file[key[0]].append((key, count))

    rows = []
    for path in rtl_files:
        source = (ROOT / path).read_text(errors="replace").splitlines()
        excluded = set()
        for waiver in waivers:
            if fnmatch.fnmatch(path, waiver["glob"]):
                lines = waived_lines(waiver, source)
                if lines:
                    waiver["used"] += 1
                excluded |= lines

        line_counts = {}
        branches = []
        for (_, first, column, kind, comment, span), count in by_file.get(path, []):
            if first in excluded:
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
            "tested": path in compiled,
            "line_total": line_total,
            "line_hit": line_total - len(missed_lines),
            "branch_total": branch_total,
            "branch_hit": branch_total - len(missed_branches),
            "missed_lines": missed_lines,
            "missed_branches": missed_branches,
        }
        row["line_pct"] = 100.0 * row["line_hit"] / line_total if line_total else None
        row["branch_pct"] = 100.0 * row["branch_hit"] / branch_total if branch_total else None
        if not row["tested"]:
            row["verdict"] = "NOT RUN" if path in attempted else "NO TEST"
        elif line_total == 0 and branch_total == 0:
            row["verdict"] = "no points"
        elif ((row["line_pct"] is None or row["line_pct"] >= target) and
              (row["branch_pct"] is None or row["branch_pct"] >= target)):
            row["verdict"] = "ok"
        else:
            row["verdict"] = "LOW"
        rows.append(row)
    return rows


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


def report(rows, target):
    lines = [f"{'file':<28} {'lines':>14} {'':>6}  {'branches':>14} {'':>6}  result"]
    for row in rows:
        lines.append(f"{row['file']:<28} {row['line_hit']:>6} of {row['line_total']:<5} "
                     f"{percent(row['line_pct'])}  {row['branch_hit']:>6} of "
                     f"{row['branch_total']:<5} {percent(row['branch_pct'])}  {row['verdict']}")
    line_total = sum(r["line_total"] for r in rows)
    line_hit = sum(r["line_hit"] for r in rows)
    branch_total = sum(r["branch_total"] for r in rows)
    branch_hit = sum(r["branch_hit"] for r in rows)
    lines.append(f"{'all RTL':<28} {line_hit:>6} of {line_total:<5} "
                 f"{percent(100.0 * line_hit / max(line_total, 1))}  {branch_hit:>6} of "
                 f"{branch_total:<5} {percent(100.0 * branch_hit / max(branch_total, 1))}")
    lines.append("")
    for row in rows:
        if row["verdict"] == "LOW":
            lines.append(f"{row['file']} below {target:.0f}%:")
            if row["missed_lines"]:
                lines.append(f"  lines not reached: {ranges(row['missed_lines'])}")
            if row["missed_branches"]:
                text = ", ".join(f"{n} {c}" for n, c in row["missed_branches"])
                lines.append(f"  branches not taken: {text}")
        elif row["verdict"] == "NO TEST":
            lines.append(f"{row['file']}: no unit test compiles it")
        elif row["verdict"] == "NOT RUN":
            lines.append(f"{row['file']}: every testbench that compiles it failed")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--filter", default="", help="regular expression on unit names")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--rescore", action="store_true",
                        help="score the databases of the last run again, without running")
    opts = parser.parse_args()

    outdir = ROOT / opts.out
    outdir.mkdir(parents=True, exist_ok=True)
    units = unit_tests(opts.filter)
    if not units:
        log("no unit tests found")
        return 1
    waivers = read_waivers(ROOT / opts.waivers)

    # Build and run the testbenches in parallel
    workers = max(1, min(len(units), opts.jobs // 2 or 1))
    build_jobs = max(1, opts.jobs // workers)
    log(f"coverage: {len(units)} testbenches, {sum(len(u['seeds']) for u in units)} runs, "
        f"{workers} builds at a time")
    results = []
    if opts.rescore:
        for unit in units:
            for seed in unit["seeds"]:
                data = outdir / unit["name"] / f"seed_{seed}.dat"
                logfile = outdir / unit["name"] / f"seed_{seed}.log"
                results.append((f"{unit['name']}/{seed}", data.is_file(),
                                data if data.is_file() else None, logfile))
    else:
        # Start the largest testbenches first, and each seed as soon as its build is done
        order = sorted(units, key=lambda u: -len(listed_files(u["filelist"])))
        with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as runner:
            with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as builder:
                builds = {builder.submit(build, unit, outdir, build_jobs, opts.timeout): unit
                          for unit in order}
                runs = []
                for future in concurrent.futures.as_completed(builds):
                    unit = builds[future]
                    if future.result():
                        runs += [runner.submit(run_seed, unit, seed, outdir, opts.timeout)
                                 for seed in unit["seeds"]]
                    else:
                        results.append((f"{unit['name']}/build", False, None,
                                        outdir / unit["name"] / "build.log"))
            for future in concurrent.futures.as_completed(runs):
                results.append(future.result())
    failed = sorted(name for name, passed, _, _ in results if not passed)
    databases = sorted(str(data) for _, passed, data, _ in results if passed)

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
    subprocess.run(["verilator_coverage", "--annotate", str(outdir / "annotated"),
                    "--annotate-min", "1", str(merged)],
                   cwd=ROOT, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)

    # Score each file of rtl/ that is not a macro model
    passing_units = {name.split("/")[0] for name, passed, _, _ in results if passed}
    compiled = set()
    attempted = set()
    for unit in units:
        files = listed_files(unit["filelist"])
        attempted.update(files)
        if unit["name"] in passing_units:
            compiled.update(files)
    rtl_files = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl").glob("*.sv"))
    if opts.filter:
        rtl_files = [f for f in rtl_files if f in compiled]
    rows = score(read_points(merged), waivers, rtl_files, compiled, attempted, opts.target)
    text = report(rows, opts.target)
    (outdir / "report.txt").write_text(text + "\n")
    log("")
    log(text)

    for waiver in waivers:
        if not waiver["used"]:
            log(f"waiver matches no RTL line: {waiver['where']}")
    for name in failed:
        log(f"FAILED: {name}")
    low = [r["file"] for r in rows if r["verdict"] in ("LOW", "NO TEST", "NOT RUN")]
    log(f"coverage: {len(results) - len(failed)} runs passed, {len(failed)} failed, "
        f"{len(low)} files below {opts.target:.0f}% or not tested, annotated sources in "
        f"{rel(outdir / 'annotated')}")
    return 1 if failed or low else 0


if __name__ == "__main__":
    sys.exit(main())
