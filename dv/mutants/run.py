#!/usr/bin/env python3
"""Mutant runs on copies of the RTL"""

import argparse
import concurrent.futures
import os
import re
import shutil
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import draw  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from runproc import Slots, run_measured  # noqa: E402

ROOT = draw.ROOT
OUT = ROOT / "build" / "mutants"
PASS_MARK = "TEST PASSED"
MAX_WAIVED = 2
CPU_SECONDS = [0.0]
CPU_LOCK = threading.Lock()
SLOTS = [None]


def locate(lines, row):
    """Return the line index holding the row's old text, or None when it is gone."""
    recorded = int(row["Line"]) - 1
    if 0 <= recorded < len(lines) and lines[recorded].strip() == row["Old text"]:
        return recorded
    matches = [i for i, text in enumerate(lines) if text.strip() == row["Old text"]]
    if not matches:
        return None
    return min(matches, key=lambda i: abs(i - recorded))


def make_copy(row, folder):
    """Copy rtl/ and dv/ into the folder and apply the row's fault to the copy."""
    folder = folder.resolve()
    if OUT.resolve() not in folder.parents:
        raise SystemExit(f"refusing to write outside {OUT}: {folder}")
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    shutil.copytree(ROOT / "dv", folder / "dv",
                    ignore=shutil.ignore_patterns("__pycache__", "mutants"))

    target = folder / row["File"]
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return None
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    ending = "\n" if text.endswith("\n") else ""
    lines[index] = indent + row["New text"] + ending
    target.write_text("".join(lines))
    return index + 1


def fill(template, row, seed):
    unit = row["Test"].split("/", 1)[1]
    folder = ROOT / "dv" / "unit" / unit
    cfiles = " ".join(sorted(str(p.relative_to(ROOT)) for p in folder.glob("*.c")))
    return template.format(filelist=f"dv/unit/{unit}/test.f", cfiles=cfiles,
                           top=f"tb_{unit}", seed=seed, threads=1, args="")


def run_command(command, folder, log, timeout):
    """Return the exit code and output, or None for the code after a time-out."""
    held = SLOTS[0].acquire()
    try:
        code, output, cpu = run_measured(command, folder, timeout, shell=True)
    finally:
        SLOTS[0].release(held)
    with CPU_LOCK:
        CPU_SECONDS[0] += cpu
    if code is None:
        output += f"\n[mutants] wall-clock limit of {timeout} s reached\n"
    with log.open("a") as handle:
        handle.write(f"$ {command}\n{output}\n")
    return code, output


def run_row(row, opts, folder):
    """Apply one row to a copy and run its test; return the verdict and a note."""
    print(f"{row['ID']}: {row['File']}:{row['Line']} {row['Operator']} -> {row['Test']}",
          flush=True)
    original = (ROOT / row["File"]).read_bytes() if (ROOT / row["File"]).is_file() else None
    line = make_copy(row, folder)
    log = folder / "run.log"
    if line is None:
        return "line-gone", "the old text is no longer in the file"
    note = f"applied at line {line}" if line == int(row["Line"]) else f"line moved to {line}"

    # A build failure is never a kill
    if opts.build_template:
        command = fill(opts.build_template, row, row["Seeds"].split()[0])
        code, _ = run_command(command, folder, log, opts.timeout)
        if code != 0:
            return "no-build", note

    verdict = "survived"
    for seed in row["Seeds"].split():
        print(f"{row['ID']}: seed {seed}", flush=True)
        code, output = run_command(fill(opts.template, row, seed), folder, log, opts.timeout)
        if code is None:
            verdict = "timeout"
            note += f", seed {seed} reached the wall-clock limit"
            break
        if code != 0 or PASS_MARK not in output:
            verdict = "killed"
            note += f", seed {seed} failed"
            break

    if original is not None and (ROOT / row["File"]).read_bytes() != original:
        raise SystemExit(f"{row['File']} changed during the run")
    return verdict, note


def prove_equivalent(row, proof, folder, timeout):
    """Run the row's miter proof on the mutated copy; return True when it passes."""
    module = Path(row["File"]).stem
    work = folder / "equiv"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)

    # Rename the mutated module, so the miter holds the product and the mutant side by side
    text = (folder / row["File"]).read_text()
    renamed = re.sub(rf"^module {module}\b", f"module {module}_mutant", text, count=1,
                     flags=re.MULTILINE)
    mutant = work / f"{module}_mutant.sv"
    mutant.write_text(renamed)
    config = (ROOT / proof).read_text().format(root=ROOT, mutant=mutant)
    (work / "proof.sby").write_text(config)
    code, output = run_command("sby -f proof.sby", work, folder / "equiv.log", timeout)
    return code == 0 and "DONE (PASS" in output


def baseline(unit, seeds, opts):
    """Run a unit test unchanged on its own copy, so a kill means the fault."""
    row = {"ID": f"baseline-{unit}", "File": "", "Test": f"unit/{unit}", "Seeds": seeds}
    folder = OUT / "baseline" / unit
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    shutil.copytree(ROOT / "dv", folder / "dv",
                    ignore=shutil.ignore_patterns("__pycache__", "mutants"))
    log = folder / "run.log"
    for seed in seeds.split():
        code, output = run_command(fill(opts.template, row, seed), folder, log, opts.timeout)
        if code != 0 or PASS_MARK not in output:
            print(f"baseline: unit/{unit} seed {seed} fails without a fault, see "
                  f"{log.relative_to(ROOT)}", flush=True)
            return False
    print(f"baseline: unit/{unit} passes", flush=True)
    return True


def expected_seconds(row):
    """CPU seconds of the row's unit test over its seeds, from the committed table."""
    table = ROOT / "dv" / "tests" / "run_times.txt"
    times = {}
    if table.is_file():
        for raw in table.read_text().splitlines():
            words = raw.split("#", 1)[0].split()
            if len(words) == 2:
                times[words[0]] = float(words[1])
    return sum(times.get(f"{row['Test']}/{seed}", 30.0) for seed in row["Seeds"].split())


def judge_row(row, opts, healthy, proofs, waivers):
    """Run one row, prove or waive a survivor; return its verdict, note and seconds."""
    start = time.time()
    if healthy.get(row["Unit"], True):
        verdict, note = run_row(row, opts, OUT / row["ID"])
    else:
        verdict, note = "not-run", "the unit test fails without a fault"
    if verdict == "survived" and row["ID"] in proofs:
        print(f"{row['ID']}: survived, proving it equivalent", flush=True)
        if prove_equivalent(row, proofs[row["ID"]], OUT / row["ID"], opts.timeout):
            verdict, note = "equivalent", f"proved by {proofs[row['ID']]}"
        else:
            note += f", and {proofs[row['ID']]} did not pass"
    if verdict == "survived" and row["ID"] in waivers:
        verdict, note = "waived", waivers[row["ID"]]
    return row["ID"], verdict, note, time.time() - start


def main():
    parser = argparse.ArgumentParser(description="Apply mutants to copies and run their tests")
    parser.add_argument("ids", nargs="*", help="row IDs (default: every row of --units)")
    parser.add_argument("--template", required=True,
                        help="simulator command with {filelist} {cfiles} {top} {seed} {args}")
    parser.add_argument("--build-template", default="",
                        help="command that only builds the test, same fields")
    parser.add_argument("--units", default="", help="comma list of enabled units")
    parser.add_argument("--table", default=str(draw.TABLE))
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit per run, s")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                        help="rows run side by side")
    parser.add_argument("--no-baseline", action="store_true",
                        help="skip the unchanged run of each unit")
    opts = parser.parse_args()

    tables = draw.read_tables(Path(opts.table))
    rows = tables.get(draw.TABLE_TITLE, [])
    waivers = {w["ID"]: w["Reason"] for w in tables.get(draw.WAIVER_TITLE, [])}
    proofs = {p["ID"]: p["Proof"] for p in tables.get(draw.EQUIV_TITLE, [])}
    if len(waivers) > MAX_WAIVED or not all(waivers.values()):
        print(f"mutants: at most {MAX_WAIVED} waivers, each with a reason")
        return 1
    if opts.ids:
        rows = [r for r in rows if r["ID"] in opts.ids]
        missing = set(opts.ids) - {r["ID"] for r in rows}
        if missing:
            print(f"mutants: no rows {', '.join(sorted(missing))}")
            return 1
    if opts.units:
        units = {u.strip() for u in opts.units.replace(",", " ").split()}
        rows = [r for r in rows if r["Unit"] in units]
    if not rows:
        print("mutants: no rows to run")
        return 1
    print(f"mutants: {len(rows)} rows", flush=True)

    # Check each unit unchanged, and start its rows once it passes, slowest first
    jobs = max(1, opts.jobs)
    SLOTS[0] = Slots(jobs)
    begin = time.time()
    units = sorted({r["Unit"] for r in rows},
                   key=lambda u: -max(expected_seconds(r) for r in rows if r["Unit"] == u))
    healthy = {}
    finished = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        runs = []

        def start_rows(unit):
            for row in sorted(rows, key=lambda r: -expected_seconds(r)):
                if row["Unit"] == unit:
                    runs.append(pool.submit(judge_row, row, opts, healthy, proofs, waivers))

        if opts.no_baseline:
            for unit in units:
                start_rows(unit)
        else:
            checks = {pool.submit(baseline, unit,
                                  next(r["Seeds"] for r in rows if r["Unit"] == unit),
                                  opts): unit for unit in units}
            for check in concurrent.futures.as_completed(checks):
                healthy[checks[check]] = check.result()
                start_rows(checks[check])
        for future in concurrent.futures.as_completed(runs):
            ident, verdict, note, seconds = future.result()
            finished[ident] = (verdict, note)
            print(f"{ident}: {verdict} ({note}) {seconds:.1f} s", flush=True)
    results = [(r["ID"], *finished[r["ID"]]) for r in rows]

    summary = OUT / "summary.txt"
    summary.parent.mkdir(parents=True, exist_ok=True)
    summary.write_text("".join(f"{i} {v} {n}\n" for i, v, n in results))
    counts = {}
    for _, verdict, _ in results:
        counts[verdict] = counts.get(verdict, 0) + 1
    print("mutants: " + ", ".join(f"{n} {v}" for v, n in sorted(counts.items())))
    print(f"mutants: {time.time() - begin:.0f} s on {jobs} jobs, {CPU_SECONDS[0]:.0f} s CPU",
          flush=True)
    for ident, verdict, note in results:
        if verdict in ("no-build", "line-gone"):
            print(f"mutants: {ident} {verdict}: the row leaves the table")
    failing = [i for i, v, _ in results if v not in ("killed", "equivalent", "waived")]
    if failing:
        print(f"mutants: FAILED: {' '.join(failing)}")
        return 1
    print("mutants: every mutant killed, proved equivalent or waived")
    return 0


if __name__ == "__main__":
    sys.exit(main())
