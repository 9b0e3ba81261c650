#!/usr/bin/env python3
"""Test runner: builds and runs every test of the manifests tests/*.tests on
Verilator and Icarus Verilog and closes with one line 'N passed, N failed'."""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
# Build and run folders live under OUT (--out), so that runs in parallel
# checkouts of the same tree can keep apart.
OUT = REPO / "build"
# Coverage mode (--coverage): Verilator builds with line and user coverage in
# sim/verilator-cov, runs in run/verilator-cov, each writing coverage.dat in
# its run folder.
COVERAGE = False
COVERAGE_KIND = "verilator-cov"
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
COVERAGE_DAT = "coverage.dat"
# Coverage runs start from zeros, not from random state: before the first
# reset edge a random state word would run a full case statement's default
# once, and count an arm that no operation reaches.
COVERAGE_INIT = "0"
# Only the design and the cover-point modules are instrumented: counters in
# the testbenches and the assertion checkers would slow the builds and count
# nothing the figures use.
COVERAGE_VLT = """`verilator_config
coverage_off -file "*tb/*"
coverage_off -file "*sva/*_sva.sv"
"""
# The cover-point modules bind to a top; a coverage build whose sources hold
# that top gets its cover module after them.
COVERAGE_BINDS = {"rtl/herd_tam_engine.sv": "sva/herd_tam_engine_cov.sv",
                  "rtl/herd_tam_wrapper.sv": "sva/herd_tam_wrapper_cov.sv"}
EXPECTED_MANIFESTS = ("unit_wrapper.tests", "unit_engine.tests", "top.tests")
# The suite of the engine and the wrapper that make coverage measures; a
# companion block's manifest measures its own top.
COVERAGE_MANIFESTS = EXPECTED_MANIFESTS + ("unit_cov.tests",)
KEYS = ("name", "top", "src", "vsrc", "param", "plus", "sims", "pre",
        "timeout", "xfail")
SIMS = ("verilator", "icarus")
# Lines that fail a run whatever its exit code: the tests' own verdict, and
# what Verilator ($error, $fatal, failed assertions) and Icarus (ERROR:,
# FATAL:) print for an error.
FAIL_MARKERS = ("TEST FAILED", "%Error", "%Fatal", "Assertion failed",
                "ERROR:", "FATAL:")
BUILD_TIMEOUT = 1200
SIM_MARK = "----- simulation -----\n"
# What a Verilator build folder keeps once the executable is linked.
BUILD_KEEP = ("sim", "build.log", "sources.f", "coverage.vlt")
VERILATOR_FLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal",
                   "-Wno-lint", "-Wno-style", "--x-initial", "unique",
                   "--x-assign", "unique", "-DSIM", "-Irtl", "-Itb",
                   # An implicit net in a bind or a testbench is a slip, and
                   # an elaboration-time parameter check must stop the build.
                   "-Wwarn-IMPLICIT", "-Werror-IMPLICIT", "-Werror-USERFATAL",
                   # Test models run for seconds: unoptimised C++ builds about
                   # six times faster and runs barely slower.
                   "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]
IDENT = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*$")


class ManifestError(Exception):
    pass


def parse_line(text):
    """One manifest line to a dict, or None for a blank or comment line."""
    try:
        tokens = shlex.split(text, comments=True)
    except ValueError as err:
        raise ManifestError(str(err)) from None
    if not tokens:
        return None
    test = {}
    for token in tokens:
        key, sep, value = token.partition("=")
        if not sep or key not in KEYS:
            raise ManifestError(f"not a known key=value token: {token!r}")
        if key in test:
            raise ManifestError(f"key {key} given twice")
        test[key] = value
    for key in ("name", "top", "src"):
        if not test.get(key):
            raise ManifestError(f"missing {key}=")
    if not re.fullmatch(r"[a-z0-9_]+", test["name"]):
        raise ManifestError(f"bad name {test['name']!r}")
    if not IDENT.match(test["top"]):
        raise ManifestError(f"bad top {test['top']!r}")
    test["src"] = split_list(test["src"], "src")
    test["vsrc"] = split_list(test.get("vsrc", ""), "vsrc")
    test["param"] = split_list(test.get("param", ""), "param")
    for param in test["param"]:
        name, sep, value = param.partition("=")
        if not sep or not IDENT.match(name) or not value:
            raise ManifestError(f"bad param {param!r}")
    test["plus"] = split_list(test.get("plus", ""), "plus")
    sims = test.get("sims", "both")
    if sims not in ("both",) + SIMS:
        raise ManifestError(f"bad sims {sims!r}")
    test["sims"] = SIMS if sims == "both" else (sims,)
    timeout = test.get("timeout", "300")
    if not timeout.isdigit() or int(timeout) == 0:
        raise ManifestError(f"bad timeout {timeout!r}")
    test["timeout"] = int(timeout)
    if "xfail" in test and not test["xfail"]:
        raise ManifestError("xfail= needs a reason")
    test["seed"] = "1"
    for plus in test["plus"]:
        if plus.startswith("seed="):
            test["seed"] = plus[len("seed="):]
    return test


def split_list(value, key):
    items = [item for item in value.split(",")]
    if value and not all(items):
        raise ManifestError(f"empty item in {key}={value!r}")
    return items if value else []


def read_manifests():
    """All tests, the parse errors, and notes on absent or empty manifests."""
    tests, errors, notes, names = [], [], [], set()
    found = sorted(p.name for p in (REPO / "tests").glob("*.tests"))
    for manifest in sorted(set(found) | set(EXPECTED_MANIFESTS)):
        path = REPO / "tests" / manifest
        rel = f"tests/{manifest}"
        if not path.is_file():
            notes.append(f"no tests in {rel} (absent)")
            continue
        count = 0
        for number, text in enumerate(path.read_text().splitlines(), 1):
            try:
                test = parse_line(text)
            except ManifestError as err:
                errors.append(f"{rel}:{number}: {err}")
                continue
            if test is None:
                continue
            if test["name"] in names:
                errors.append(f"{rel}:{number}: duplicate name {test['name']}")
                continue
            names.add(test["name"])
            test["manifest"] = rel
            tests.append(test)
            count += 1
        if count == 0:
            notes.append(f"no tests in {rel}")
    return tests, errors, notes


def coverage_manifests():
    return {f"tests/{name}" for name in COVERAGE_MANIFESTS}


def expand_list(entries, seen=()):
    """Source entries with .f lists expanded, paths relative to the root."""
    files = []
    for entry in entries:
        if entry.startswith(("+incdir+", "+define+")):
            files.append(entry)
        elif entry.endswith(".f"):
            if entry in seen:
                raise ManifestError(f"file list {entry} includes itself")
            path = REPO / entry
            if not path.is_file():
                raise ManifestError(f"missing file list {entry}")
            lines = []
            for text in path.read_text().splitlines():
                text = re.split(r"//|#", text, maxsplit=1)[0].strip()
                if text.startswith("-") or (text.startswith("+") and not
                                            text.startswith(("+incdir+", "+define+"))):
                    raise ManifestError(f"option {text!r} in {entry}")
                if text:
                    lines.append(text)
            files += expand_list(lines, seen + (entry,))
        elif not (REPO / entry).is_file():
            raise ManifestError(f"missing source {entry}")
        else:
            files.append(entry)
    return files


def run_cmd(cmd, log, timeout, cwd=REPO, shell=False):
    """Run a command into an open log; returns (exit code or None on timeout)."""
    log.write(f"$ {cmd if shell else shlex.join(cmd)}\n")
    log.flush()
    proc = subprocess.Popen(cmd, cwd=cwd, shell=shell, stdout=log,
                            stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                            start_new_session=True)
    try:
        return proc.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.wait()
        log.write(f"\nTIMEOUT after {timeout} s\n")
        return None


class Build:
    """One simulator build, shared by the tests that differ only in plusargs."""

    def __init__(self, sim, test):
        self.sim, self.top, self.params = sim, test["top"], test["param"]
        self.sources = test["src"] + (test["vsrc"] if sim == "verilator" else [])
        self.coverage = COVERAGE and sim == "verilator"
        self.kind = COVERAGE_KIND if self.coverage else sim
        key = repr((self.kind, self.top, self.sources, self.params)).encode()
        self.dir = (OUT / "sim" / self.kind /
                    f"{self.top}_{hashlib.sha1(key).hexdigest()[:10]}")
        self.ok, self.seconds, self.error = False, 0.0, ""

    def run(self, threads):
        start = time.monotonic()
        self.dir.mkdir(parents=True, exist_ok=True)
        log_path = self.dir / "build.log"
        with open(log_path, "w") as log:
            try:
                files = expand_list(self.sources)
            except ManifestError as err:
                log.write(f"{err}\n")
                self.error = str(err)
                return self
            if self.coverage:
                files += [cov for top, cov in COVERAGE_BINDS.items()
                          if top in files and cov not in files]
            (self.dir / "sources.f").write_text("\n".join(files) + "\n")
            if self.sim == "verilator":
                cover = []
                if self.coverage:
                    (self.dir / "coverage.vlt").write_text(COVERAGE_VLT)
                    cover = COVERAGE_FLAGS + [str(self.dir / "coverage.vlt")]
                cmd = (["verilator"] + VERILATOR_FLAGS + cover +
                       ["--top-module", self.top] +
                       [f"-G{p}" for p in self.params] +
                       ["-f", str(self.dir / "sources.f"), "--Mdir",
                        str(self.dir), "-o", "sim", "-j", str(threads)])
            else:
                cmd = (["iverilog", "-g2012", "-DSIM", "-Irtl", "-Itb",
                        "-s", self.top] +
                       [f"-P{self.top}.{p}" for p in self.params] +
                       ["-c", str(self.dir / "sources.f"), "-o",
                        str(self.dir / "sim.vvp")])
            code = run_cmd(cmd, log, BUILD_TIMEOUT)
        self.ok = code == 0
        if self.ok and self.sim == "verilator":
            self.prune()
        self.error = "" if self.ok else f"build failed (exit {code})"
        self.seconds = time.monotonic() - start
        return self

    def prune(self):
        """Keep only the executable and the build's own records: Verilator's
        C++ sources, objects and precompiled headers take some 150 MB a build,
        over 10 GB for one CI run."""
        for path in self.dir.iterdir():
            if path.name in BUILD_KEEP:
                continue
            if path.is_dir():
                shutil.rmtree(path, ignore_errors=True)
            else:
                path.unlink()

    def log_text(self):
        path = self.dir / "build.log"
        return path.read_text(errors="replace") if path.is_file() else ""


def run_test(test, sim, build):
    """One test on one simulator; a runner fault is a failure too."""
    try:
        return run_one(test, sim, build)
    except Exception as err:  # pylint: disable=broad-except
        return {"test": test, "sim": sim, "ok": False, "seconds": 0.0,
                "reason": f"runner error: {err!r}", "figures": [],
                "log": OUT / "run" / build.kind / test["name"] / "log.txt"}


def run_one(test, sim, build):
    """Pre command and simulation of one test; returns a result dict."""
    rundir = OUT / "run" / build.kind / test["name"]
    shutil.rmtree(rundir, ignore_errors=True)
    rundir.mkdir(parents=True)
    log_path = rundir / "log.txt"
    start = time.monotonic()
    reason = ""
    with open(log_path, "w") as log:
        if not build.ok:
            log.write(build.log_text())
            reason = build.error
        else:
            code = 0
            if test.get("pre"):
                pre = test["pre"].replace("{rundir}", str(rundir))
                code = run_cmd(pre, log, test["timeout"], shell=True)
                if code != 0:
                    reason = ("pre command timed out" if code is None
                              else f"pre command failed (exit {code})")
            if not reason:
                seed = test["seed"]
                plus = [f"+rundir={rundir}"]
                plus += [] if any(p.startswith("seed=") for p in test["plus"]) \
                    else [f"+seed={seed}"]
                plus += [f"+{p}" for p in test["plus"]]
                if sim == "verilator":
                    cmd = [str(build.dir / "sim"), "+verilator+rand+reset+" +
                           (COVERAGE_INIT if build.coverage else "2"),
                           f"+verilator+seed+{seed}"] + plus
                    if build.coverage:
                        cmd.append("+verilator+coverage+file+" +
                                   str(rundir / COVERAGE_DAT))
                else:
                    cmd = ["vvp", "-n", str(build.dir / "sim.vvp")] + plus
                log.write(SIM_MARK)
                code = run_cmd(cmd, log, test["timeout"])
                log.flush()
                lines = log_path.read_text(errors="replace").split(
                    SIM_MARK, 1)[1].splitlines()
                bad = [l for l in lines if any(m in l for m in FAIL_MARKERS)]
                if code is None:
                    reason = f"timeout after {test['timeout']} s"
                elif code != 0:
                    reason = f"exit {code}"
                elif bad:
                    reason = "error line"
                elif not any(l.startswith("TEST PASSED") for l in lines):
                    reason = "no TEST PASSED line"
                elif build.coverage and not (rundir / COVERAGE_DAT).is_file():
                    reason = f"no coverage data file {COVERAGE_DAT}"
                if bad:
                    reason += f": {bad[0].strip()[:160]}"
    seconds = time.monotonic() - start
    figures = []
    if build.ok:
        figures = [l.strip() for l in log_path.read_text(errors="replace")
                   .splitlines() if l.startswith("FIGURE:")]
    return {"test": test, "sim": sim, "ok": not reason, "reason": reason,
            "seconds": seconds, "figures": figures,
            "log": log_path.relative_to(REPO) if log_path.is_relative_to(REPO) else log_path}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", type=int, default=os.cpu_count() or 1,
                        help="parallel jobs (default: number of CPUs)")
    parser.add_argument("-k", default="", help="run tests whose name contains this")
    parser.add_argument("--sim", choices=SIMS, help="one simulator only")
    parser.add_argument("--list", action="store_true", help="list tests and exit")
    parser.add_argument("--extra-pass", type=int, default=0,
                        help="checks passed elsewhere, added to the closing line")
    parser.add_argument("--extra-fail", type=int, default=0,
                        help="checks failed elsewhere, added to the closing line")
    parser.add_argument("--out", default="build",
                        help="folder for builds and runs (default: build)")
    parser.add_argument("--coverage", action="store_true",
                        help="Verilator only, built with line and user coverage "
                        f"in sim/{COVERAGE_KIND}; each run writes {COVERAGE_DAT} "
                        f"in its folder run/{COVERAGE_KIND}/<test>")
    args = parser.parse_args()
    global OUT, COVERAGE  # pylint: disable=global-statement
    OUT = (REPO / args.out).resolve()
    COVERAGE = args.coverage
    if COVERAGE and args.sim == "icarus":
        parser.error("--coverage runs Verilator only")
    if COVERAGE:
        args.sim = "verilator"
    jobs = max(1, args.j)

    tests, errors, notes = read_manifests()
    for note in notes:
        print(note)
    for error in errors:
        print(f"FAIL manifest {error}")
    pairs = [(t, s) for t in tests if args.k in t["name"] for s in t["sims"]
             if args.sim in (None, s) and
             (not COVERAGE or t["manifest"] in coverage_manifests())]
    if args.list:
        for test, sim in pairs:
            print(f"{test['name']} {sim} {test['top']} ({test['manifest']})")
        return 1 if errors else 0

    builds = {}
    for test, sim in pairs:
        build = Build(sim, test)
        builds.setdefault(build.dir, build)
        test.setdefault("builds", {})[sim] = builds[build.dir]
    passed, failed = args.extra_pass, args.extra_fail + len(errors)
    known, lock, results = [], threading.Lock(), []
    if not pairs:
        print("no tests to run")
        failed += 1
    n_verilator = sum(1 for b in builds.values() if b.sim == "verilator")
    threads = max(1, jobs // max(1, min(jobs, n_verilator)))

    def report(result):
        test, sim = result["test"], result["sim"]
        nonlocal passed, failed
        if "xfail" in test:
            status = "XPASS" if result["ok"] else "XFAIL"
        else:
            status = "PASS" if result["ok"] else "FAIL"
        with lock:
            line = f"{status} {test['name']} {sim} {result['seconds']:.1f}s"
            if status == "FAIL":
                line += f" ({result['reason']}; log {result['log']})"
            if status == "XPASS":
                line += " (known failing test passed: take it off the known issues)"
            print(line, flush=True)
            for figure in result["figures"]:
                print(f"  {test['name']} {sim} {figure}", flush=True)
            if status == "PASS":
                passed += 1
            elif status == "XFAIL":
                known.append(f"known failing: {test['name']} {sim}: {test['xfail']}")
            else:
                failed += 1

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        pending = []

        def build_then_queue(build):
            # The runs are queued before this build's future completes, so
            # the loop below always sees them.
            try:
                build.run(threads)
            except Exception as err:  # pylint: disable=broad-except
                build.ok, build.error = False, f"runner error: {err!r}"
            with lock:
                state = "built" if build.ok else "BUILD FAILED"
                print(f"{state} {build.sim} {build.top} {build.dir.name} "
                      f"{build.seconds:.1f}s", flush=True)
                for test, sim in pairs:
                    if test["builds"][sim] is build:
                        pending.append(pool.submit(run_test, test, sim, build))

        with lock:
            # Verilator builds take longest: start them first.
            for build in sorted(builds.values(), key=lambda b: b.sim != "verilator"):
                pending.append(pool.submit(build_then_queue, build))
        done = set()
        while True:
            with lock:
                todo = [f for f in pending if f not in done]
            if not todo:
                break
            for future in concurrent.futures.as_completed(todo):
                done.add(future)
                result = future.result()
                if isinstance(result, dict):
                    report(result)
    for line in known:
        print(line)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
