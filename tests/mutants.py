#!/usr/bin/env python3
"""Mutation run: applies each one-line fault of tests/mutants.tsv to a copy of
the tree under build/mutants/<id>/, runs the fault's test there with
tests/run.py on Verilator, and closes with a total. A fault is killed when
its test fails on its checks or its cycle watchdog; a build failure or a
wall-clock time-out is an error, never a kill."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(REPO / "tests"))
import run  # noqa: E402  pylint: disable=wrong-import-position

TABLE = REPO / "tests" / "mutants.tsv"
COLUMNS = ("id", "unit", "line", "class", "old", "new", "test", "waiver", "note")
# What a test needs besides the RTL: checkers, benches, runner, cases, model.
TREE = ("rtl", "sva", "tb", "tests", "model")
CLASSES = {"control": 15, "datapath": 15}
MAX_WAIVERS = 2
# The runner's own limits bound a test; this only catches a runner that hangs.
RUNNER_SLACK = run.BUILD_TIMEOUT + 120
RESULT = re.compile(r"^(PASS|FAIL) (\S+) verilator [0-9.]+s(?: \((.*)\))?$")


def read_table(path):
    """Table rows as dicts, and the problems found in its shape."""
    rows, problems = [], []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields[0] == "id":
            if tuple(fields) != COLUMNS:
                problems.append(f"{path.name}:{number}: columns are not {COLUMNS}")
            continue
        if len(fields) != len(COLUMNS):
            problems.append(f"{path.name}:{number}: {len(fields)} fields, not {len(COLUMNS)}")
            continue
        row = dict(zip(COLUMNS, fields))
        if not row["line"].isdigit() or row["class"] not in CLASSES or not row["old"]:
            problems.append(f"{path.name}:{number}: bad line, class or old text")
            continue
        row["line"] = int(row["line"])
        rows.append(row)
    ids = [row["id"] for row in rows]
    if len(set(ids)) != len(ids):
        problems.append("duplicate mutant ids")
    for kind, count in CLASSES.items():
        found = sum(1 for row in rows if row["class"] == kind)
        if found != count:
            problems.append(f"{found} {kind} mutants, not {count}")
    waived = [row["id"] for row in rows if row["waiver"]]
    if len(waived) > MAX_WAIVERS:
        problems.append(f"{len(waived)} waivers ({' '.join(waived)}), at most {MAX_WAIVERS}")
    return rows, problems


def manifest_lines():
    """Each test's manifest and line, by name, exactly as written."""
    lines = {}
    for manifest in sorted((REPO / "tests").glob("*.tests")):
        for text in manifest.read_text().splitlines():
            try:
                test = run.parse_line(text)
            except run.ManifestError:
                continue
            if test is not None:
                lines[test["name"]] = (manifest.name, text)
    return lines


def make_copy(folder, manifest, manifest_text):
    """A fresh copy of the tree whose only manifest holds the given test,
    under the name of the manifest it comes from, so that the runner builds
    it as in the tree (a coverage build for the coverage manifests)."""
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    for name in TREE:
        shutil.copytree(REPO / name, folder / name,
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
    for path in (folder / "tests").glob("*.tests"):
        path.unlink()
    (folder / "tests" / manifest).write_text(manifest_text + "\n")


def mutate(folder, row):
    """Applies the fault to the copy; returns an error text if the table is stale."""
    rel = Path("rtl") / f"{row['unit']}.sv"
    lines = (REPO / rel).read_text().splitlines(keepends=True)
    if row["line"] > len(lines):
        return f"stale: {rel} has no line {row['line']}"
    text = lines[row["line"] - 1]
    if text.count(row["old"]) != 1:
        return f"stale: {rel}:{row['line']} does not hold the old text once"
    lines[row["line"] - 1] = text.replace(row["old"], row["new"])
    (folder / rel).write_text("".join(lines))
    return ""


def run_test(folder, test, timeout, base):
    """Runs one test in a copy; returns (verdict, detail, seconds). Every copy
    takes the Verilator runtime objects from the tree's own build folder; an
    unchanged copy also builds there, where make test finds and reuses the
    build while the sources are the same."""
    start = time.monotonic()
    cmd = [sys.executable, str(folder / "tests" / "run.py"), "--out", "out",
           "--sim", "verilator", "-j", "1",
           "--runtime-cache", str(run.RUNTIME_DIR)]
    if base:
        cmd += ["--sim-dir", str(run.SIM_DIR)]
    with open(folder / "run.log", "w") as log:
        try:
            subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT,
                           stdin=subprocess.DEVNULL, timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return "ERROR", "runner time-out", time.monotonic() - start
    seconds = time.monotonic() - start
    for text in (folder / "run.log").read_text(errors="replace").splitlines():
        match = RESULT.match(text)
        if match and match.group(2) == test:
            status, reason = match.group(1), match.group(3) or ""
            if status == "PASS":
                return "PASS", "", seconds
            reason = reason.split("; log ")[0]
            # A kill needs a failure line of the test (a check, its watchdog
            # or an assertion); a crash or a run without a verdict is none.
            if ": " not in reason or reason.startswith(
                    ("build failed", "runner error", "pre command", "timeout")):
                return "ERROR", reason, seconds
            return "FAIL", reason, seconds
    return "ERROR", f"no result for {test} (see {folder / 'run.log'})", seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", type=int, default=os.cpu_count() or 1,
                        help="mutants run in parallel (default: number of CPUs)")
    parser.add_argument("-k", default="", help="only mutants whose id contains this")
    parser.add_argument("--tests", default="",
                        help="comma-separated tests to run on each mutant in place "
                        "of its table test (to find a killer); no verdict")
    parser.add_argument("--out", default="build/mutants", help="folder of the copies")
    parser.add_argument("--table", default=str(TABLE), help="mutant table")
    parser.add_argument("--keep", action="store_true",
                        help="keep each copy's simulator build (out/sim)")
    args = parser.parse_args()
    out = (REPO / args.out).resolve()
    start = time.monotonic()

    rows, problems = read_table(Path(args.table))
    for problem in problems:
        print(f"FAIL table {problem}")
    rows = [row for row in rows if args.k in row["id"]]
    lines = manifest_lines()
    trial = [name for name in args.tests.split(",") if name]
    jobs, lock, results = [], threading.Lock(), {}
    for row in rows:
        for test in trial or [row["test"]]:
            jobs.append((row, test))
    # Every test that decides a kill must pass on the unchanged tree.
    for test in sorted({test for _, test in jobs}):
        jobs.append((None, test))
    missing = sorted({test for _, test in jobs if test not in lines})
    for test in missing:
        print(f"FAIL table: test {test} is in no manifest")

    def work(row, test):
        name = f"base_{test}" if row is None else \
            (f"{row['id']}_{test}" if trial else row["id"])
        folder = out / name
        if test not in lines:
            return row, test, "ERROR", "unknown test", 0.0
        make_copy(folder, *lines[test])
        if row is not None:
            stale = mutate(folder, row)
            if stale:
                return row, test, "STALE", stale, 0.0
        timeout = run.parse_line(lines[test][1])["timeout"] + RUNNER_SLACK
        result = run_test(folder, test, timeout, row is None)
        # The simulator build is about 150 MB a copy; the logs stay.
        if not args.keep:
            shutil.rmtree(folder / "out" / "sim", ignore_errors=True)
        return (row, test) + result

    def report(row, test, verdict, detail, seconds):
        with lock:
            if row is None:
                line = f"base {test}: {'PASS' if verdict == 'PASS' else 'FAIL'}"
                results.setdefault("base", []).append(verdict == "PASS")
            else:
                where = f"{row['id']} {row['unit']}:{row['line']} {row['class']}"
                if verdict == "FAIL":
                    state = f"KILLED by {test}"
                elif verdict == "PASS":
                    state = "SURVIVED (waived)" if row["waiver"] and not trial else "SURVIVED"
                    if trial:
                        state += f" {test}"
                else:
                    state = f"{verdict} {test}"
                line = f"{where} {state}"
                results.setdefault(state.split(" ")[0], []).append(row["id"])
                if state == "SURVIVED (waived)":
                    results.setdefault("waived", []).append(row["id"])
            line += f" ({seconds:.0f}s)" + (f": {detail}" if detail and verdict != "FAIL" else "")
            if verdict == "FAIL" and row is not None:
                line += f" [{detail[:80]}]"
            print(line, flush=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.j)) as pool:
        futures = [pool.submit(work, row, test) for row, test in jobs]
        for future in concurrent.futures.as_completed(futures):
            report(*future.result())

    killed = len(results.get("KILLED", []))
    survived = len(results.get("SURVIVED", []))
    waived = len(results.get("waived", []))
    errors = len(results.get("ERROR", []))
    stale = len(results.get("STALE", []))
    base_failed = results.get("base", []).count(False)
    print(f"mutants: {killed} killed, {survived - waived} survived, {waived} waived, "
          f"{errors} errors, {stale} stale of {len(rows)}; {base_failed} baseline tests "
          f"failed; {time.monotonic() - start:.0f}s")
    if trial:
        return 0
    bad = problems or missing or survived - waived or errors or stale or base_failed \
        or not rows
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
