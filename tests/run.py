#!/usr/bin/env python3
"""Test runner: builds and runs every test of the manifests tests/*.tests on
Verilator and Icarus Verilog and closes with one line 'N passed, N failed'."""

import argparse
import fcntl
import hashlib
import heapq
import json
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
# Builds live in SIM_DIR (--sim-dir, default OUT/sim); the Verilator runtime
# objects they share in RUNTIME_DIR (--runtime-cache), so that make mutants
# can share both with make test.
SIM_DIR = OUT / "sim"
RUNTIME_DIR = SIM_DIR / "verilator-runtime"
# Durations of earlier builds and runs in SIM_DIR, to start the longest first;
# with none, a Verilator build is guessed at GUESS_BUILD seconds and a run at
# GUESS_RUN seconds for the default time-out, in proportion to its time-out.
TIMES = "times.json"
GUESS_BUILD = {"verilator": 30.0, "icarus": 3.0}
GUESS_RUN = {"verilator": 5.0, "icarus": 15.0}
# Coverage mode (--coverage): the tests of COVERAGE_MANIFESTS on Verilator,
# run in run/verilator-cov, each writing coverage.dat in its run folder. Their
# Verilator builds, with line and user coverage, live in sim/verilator-cov in
# either mode: make test runs the same tests on the same builds (the counters
# change no behaviour, and the random initial value of each variable is drawn
# from the seed and its name, not from what else the model holds), so one
# build serves both targets.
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
# What a Verilator build folder keeps once the executable is linked: the
# executable, the build's own records, and the content key and dependency
# hashes that let a later run reuse it.
BUILD_KEEP = ("sim", "build.log", "sources.f", "coverage.vlt", "key.txt",
              "deps.json")
# --binary is --main --exe --timing --build: the runner runs the build step
# itself, so that the Verilator runtime objects, the same for every model
# built with the same flags, are compiled once and not once a build.
VERILATOR_FLAGS = ["--cc", "--exe", "--main", "--timing", "--assert",
                   "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-initial",
                   "unique", "--x-assign", "unique", "-DSIM", "-Irtl", "-Itb",
                   # An implicit net in a bind or a testbench is a slip, and
                   # an elaboration-time parameter check must stop the build.
                   "-Wwarn-IMPLICIT", "-Werror-IMPLICIT", "-Werror-USERFATAL"]
# Test models run for seconds: unoptimised C++ builds about six times faster
# and runs barely slower.
MAKE_FLAGS = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]
# A build is reused only when its key (tools, flags, top, parameters, every
# source by content) and the content of every file Verilator read match.
CACHE_FORMAT = "1"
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


class FileLock:
    """An exclusive lock on a file, between the threads and processes that
    build into one folder (make mutants runs several runners at once)."""

    def __init__(self, path, wait=True):
        self.path, self.wait, self.handle, self.held = path, wait, None, False

    def __enter__(self):
        self.path.parent.mkdir(parents=True, exist_ok=True)
        self.handle = open(self.path, "a")
        try:
            fcntl.flock(self.handle, fcntl.LOCK_EX | (0 if self.wait else fcntl.LOCK_NB))
            self.held = True
        except BlockingIOError:
            self.held = False
        return self

    def __exit__(self, *exc):
        if self.held:
            fcntl.flock(self.handle, fcntl.LOCK_UN)
        self.handle.close()


DIGESTS, DIGEST_LOCK = {}, threading.Lock()


def file_digest(path):
    """SHA-256 of a file's content (a path relative to the root or absolute),
    remembered for this run while its size and modification time hold."""
    full = REPO / path
    stat = full.stat()
    memo = (str(full), stat.st_size, stat.st_mtime_ns)
    with DIGEST_LOCK:
        if memo in DIGESTS:
            return DIGESTS[memo]
    digest = hashlib.sha256(full.read_bytes()).hexdigest()
    with DIGEST_LOCK:
        DIGESTS[memo] = digest
    return digest


def text_digest(value):
    return hashlib.sha256(json.dumps(value, sort_keys=True).encode()).hexdigest()


TOOLS, TOOLS_LOCK = {}, threading.Lock()


def verilator_tools():
    """What identifies the Verilator install and its C++ compiler: version
    texts, and the size and date of every file of its include folder (the
    runtime sources and headers every model compiles against)."""
    with TOOLS_LOCK:
        if not TOOLS:
            def output(cmd):
                return subprocess.run(cmd, capture_output=True, text=True,
                                      check=True, stdin=subprocess.DEVNULL).stdout.strip()
            root = Path(output(["verilator", "--getenv", "VERILATOR_ROOT"]))
            cxx = output(["verilator", "--getenv", "CXX"]) or "c++"
            include = sorted((str(p.relative_to(root)), p.stat().st_size, p.stat().st_mtime_ns)
                             for p in (root / "include").rglob("*") if p.is_file())
            compiler = shutil.which(cxx.split()[0])
            TOOLS.update(verilator=output(["verilator", "--version"]), root=str(root),
                         include=text_digest(include), cxx=cxx,
                         cxx_version=output(cxx.split() + ["--version"]),
                         cxx_path=os.path.realpath(compiler) if compiler else "")
        return dict(TOOLS)


class Build:
    """One simulator build, shared by the tests that differ only in plusargs.
    A Verilator build is kept with a key of everything it was made from, and
    a later run reuses it while the key and every file it read are unchanged."""

    def __init__(self, sim, test):
        self.sim, self.top, self.params = sim, test["top"], test["param"]
        self.sources = test["src"] + (test["vsrc"] if sim == "verilator" else [])
        self.coverage = sim == "verilator" and \
            test["manifest"] in coverage_manifests()
        self.kind = COVERAGE_KIND if self.coverage else sim
        key = repr((self.kind, self.top, self.sources, self.params)).encode()
        self.dir = (SIM_DIR / self.kind /
                    f"{self.top}_{hashlib.sha1(key).hexdigest()[:10]}")
        self.ok, self.seconds, self.error, self.reused = False, 0.0, "", False

    def run(self, threads):
        start = time.monotonic()
        try:
            if self.sim == "verilator":
                with FileLock(self.dir.with_name(self.dir.name + ".lock")):
                    self.build_verilator(threads)
            else:
                self.build_icarus()
        finally:
            self.seconds = time.monotonic() - start
        return self

    def start_folder(self):
        """An empty build folder: nothing of an earlier build is left to mix in."""
        shutil.rmtree(self.dir, ignore_errors=True)
        self.dir.mkdir(parents=True, exist_ok=True)

    def files(self, log):
        try:
            files = expand_list(self.sources)
        except ManifestError as err:
            log.write(f"{err}\n")
            self.error = str(err)
            return None
        if self.coverage:
            files += [cov for top, cov in COVERAGE_BINDS.items()
                      if top in files and cov not in files]
        return files

    def build_icarus(self):
        self.start_folder()
        with open(self.dir / "build.log", "w") as log:
            files = self.files(log)
            if files is None:
                return
            (self.dir / "sources.f").write_text("\n".join(files) + "\n")
            cmd = (["iverilog", "-g2012", "-DSIM", "-Irtl", "-Itb", "-s", self.top] +
                   [f"-P{self.top}.{p}" for p in self.params] +
                   ["-c", str(self.dir / "sources.f"), "-o", str(self.dir / "sim.vvp")])
            code = run_cmd(cmd, log, BUILD_TIMEOUT)
        self.ok = code == 0
        self.error = "" if self.ok else f"build failed (exit {code})"

    def verilator_cmd(self, threads):
        cover = []
        if self.coverage:
            cover = COVERAGE_FLAGS + [str(self.dir / "coverage.vlt")]
        return (["verilator"] + VERILATOR_FLAGS + cover +
                ["--top-module", self.top] + [f"-G{p}" for p in self.params] +
                ["-f", str(self.dir / "sources.f"), "--Mdir", str(self.dir),
                 "-o", "sim", "-j", str(threads)])

    def content_key(self, files):
        """Tools, flags, top, parameters and every source file by content."""
        cmd = [arg.replace(str(self.dir), "<build>")
               for arg in self.verilator_cmd(1)[:-2]]
        return text_digest({
            "format": CACHE_FORMAT, "tools": verilator_tools(), "cmd": cmd,
            "make": MAKE_FLAGS, "vlt": COVERAGE_VLT if self.coverage else "",
            "files": [(f, f if f.startswith("+") else file_digest(f)) for f in files]})

    def reusable(self, key):
        """The kept build has this key and every file it read is unchanged."""
        try:
            if (self.dir / "key.txt").read_text() != key or \
                    not (self.dir / "sim").is_file():
                return False
            deps = json.loads((self.dir / "deps.json").read_text())
            return bool(deps) and all(file_digest(path) == digest
                                      for path, digest in deps.items())
        except (OSError, ValueError):
            return False

    def build_verilator(self, threads):
        deadline = time.monotonic() + BUILD_TIMEOUT
        with open(os.devnull, "w") as scratch:
            files = self.files(scratch)
        if files is None:
            self.start_folder()
            (self.dir / "build.log").write_text(self.error + "\n")
            return
        key = self.content_key(files)
        if self.reusable(key):
            self.ok = self.reused = True
            return
        self.start_folder()
        with open(self.dir / "build.log", "w") as log:
            (self.dir / "sources.f").write_text("\n".join(files) + "\n")
            if self.coverage:
                (self.dir / "coverage.vlt").write_text(COVERAGE_VLT)
            code = run_cmd(self.verilator_cmd(threads), log, BUILD_TIMEOUT)
            if code == 0:
                code = self.runtime_objects(log, threads, deadline)
            if code == 0:
                code = self.one_header(log, threads, deadline)
            if code == 0:
                code = run_cmd(["make", "-f", f"V{self.top}.mk"] + MAKE_FLAGS +
                               ["-j", str(threads)], log,
                               max(1, deadline - time.monotonic()), cwd=self.dir)
        self.ok = code == 0 and (self.dir / "sim").is_file()
        self.error = "" if self.ok else f"build failed (exit {code})"
        if self.ok:
            deps = self.read_deps()
            self.prune()
            # The key is written last: a build cut short is never reused.
            if deps and self.content_key(files) == key:
                (self.dir / "deps.json").write_text(json.dumps(deps, indent=0))
                (self.dir / "key.txt").write_text(key)
        else:
            self.prune()

    def one_header(self, log, threads, deadline):
        """Precompiles the model's header once, not once for the fast and once
        for the slow objects: with OPT_FAST equal to OPT_SLOW both commands
        compile the same header the same way (checked on make's own commands),
        so the slow one is a link to the fast one."""
        header = f"V{self.top}__pch.h"
        fast, slow = f"{header}.fast.gch", f"{header}.slow.gch"
        if not (self.dir / header).is_file():
            return 0
        dry = subprocess.run(["make", "-n", "-f", f"V{self.top}.mk"] + MAKE_FLAGS + [fast, slow],
                             cwd=self.dir, capture_output=True, text=True,
                             stdin=subprocess.DEVNULL)
        commands = dry.stdout.replace(fast, "<pch>").replace(slow, "<pch>").splitlines()
        if dry.returncode != 0 or len(commands) != 2 or commands[0] != commands[1]:
            return 0
        code = run_cmd(["make", "-f", f"V{self.top}.mk"] + MAKE_FLAGS + [fast], log,
                       max(1, deadline - time.monotonic()), cwd=self.dir)
        if code == 0:
            os.link(self.dir / fast, self.dir / slow)
            log.write(f"{slow}: the same header and command as {fast}, linked\n")
        return code

    def read_deps(self):
        """Every file Verilator read (sources, includes, its own files), by
        content, from its record of inputs; empty if that record is missing."""
        record = self.dir / f"V{self.top}__verFiles.dat"
        deps = {}
        try:
            for text in record.read_text().splitlines():
                if text.startswith("S "):
                    path = shlex.split(text)[-1]
                    if not (REPO / path).resolve().is_relative_to(self.dir):
                        deps[path] = file_digest(path)
        except (OSError, ValueError):
            return {}
        return deps

    def runtime_objects(self, log, threads, deadline):
        """The Verilator runtime objects of this build (verilated.o and the
        like), from the runtime cache when an earlier build compiled them
        with the same commands; otherwise compiled here and stored."""
        mk = f"V{self.top}.mk"
        try:
            classes = (self.dir / f"V{self.top}_classes.mk").read_text()
        except OSError as err:
            log.write(f"no class list of the build: {err}\n")
            return 1
        names = []
        for var in ("VM_GLOBAL_FAST", "VM_GLOBAL_SLOW"):
            for block in re.findall(rf"^{var} \+?= ((?:.*\\\n)*.*)$", classes, re.M):
                names += block.replace("\\", " ").split()
        objs = [f"{name}.o" for name in names]
        if not objs:
            return 0
        dry = subprocess.run(["make", "-n", "-f", mk] + MAKE_FLAGS + objs, cwd=self.dir,
                             capture_output=True, text=True, stdin=subprocess.DEVNULL)
        if dry.returncode != 0:
            log.write(dry.stdout + dry.stderr)
            return dry.returncode
        key = text_digest({"format": CACHE_FORMAT, "tools": verilator_tools(),
                           "commands": dry.stdout})
        store = RUNTIME_DIR / key
        with FileLock(RUNTIME_DIR / f"{key}.lock", wait=False) as lock:
            if lock.held and all((store / obj).is_file() for obj in objs):
                for obj in objs:
                    shutil.copyfile(store / obj, self.dir / obj)
                log.write(f"runtime objects {' '.join(objs)} from {store}\n")
                return 0
            code = run_cmd(["make", "-f", mk] + MAKE_FLAGS + ["-j", str(threads)] + objs,
                           log, max(1, deadline - time.monotonic()), cwd=self.dir)
            if code == 0 and lock.held:
                scratch = RUNTIME_DIR / f"{key}.tmp"
                shutil.rmtree(scratch, ignore_errors=True)
                scratch.mkdir(parents=True)
                for obj in objs:
                    shutil.copyfile(self.dir / obj, scratch / obj)
                shutil.rmtree(store, ignore_errors=True)
                scratch.rename(store)
            return code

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
                "log": run_dir(test, sim) / "log.txt"}


def run_dir(test, sim):
    return OUT / "run" / (COVERAGE_KIND if COVERAGE else sim) / test["name"]


def run_one(test, sim, build):
    """Pre command and simulation of one test; returns a result dict."""
    rundir = run_dir(test, sim)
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
                           (COVERAGE_INIT if COVERAGE else "2"),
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
                elif COVERAGE and not (rundir / COVERAGE_DAT).is_file():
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


def cpu_count():
    """CPUs this process may run on (a CI job pinned to 2 cores sees 2)."""
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


def load_times():
    try:
        times = json.loads((SIM_DIR / TIMES).read_text())
        return times if isinstance(times, dict) else {}
    except (OSError, ValueError):
        return {}


def save_times(measured):
    """Durations of this run over those on file now (another runner may have
    written since this one started), for the order of the next; written whole
    to a new file and renamed, so a reader never sees half."""
    merged = {**load_times(), **measured}
    scratch = SIM_DIR / f"{TIMES}.{os.getpid()}"
    try:
        SIM_DIR.mkdir(parents=True, exist_ok=True)
        scratch.write_text(json.dumps(merged, sort_keys=True, indent=0))
        scratch.replace(SIM_DIR / TIMES)
    except OSError:
        pass


def estimate_build(build, times):
    seconds = times.get(f"build {build.kind} {build.dir.name}")
    if isinstance(seconds, (int, float)):
        return seconds
    return GUESS_BUILD[build.sim]


def estimate_run(test, build, times):
    seconds = times.get(f"run {build.kind} {test['name']}")
    if isinstance(seconds, (int, float)):
        return seconds
    # With no earlier run, a longer time-out marks a longer test.
    return GUESS_RUN[build.sim] * test["timeout"] / 300


class Scheduler:
    """A pool of workers taking the ready job with the longest estimated path
    to its end first: a build counts its own time and its longest run, so the
    longest chains start first and the run ends with short jobs."""

    def __init__(self, workers):
        self.workers, self.cond, self.ready, self.count, self.active = workers, \
            threading.Condition(), [], 0, 0
        self.errors = []

    def submit(self, priority, job):
        with self.cond:
            heapq.heappush(self.ready, (-priority, self.count, job))
            self.count += 1
            self.cond.notify()

    def work(self):
        while True:
            with self.cond:
                while not self.ready and self.active:
                    self.cond.wait()
                if not self.ready:
                    self.cond.notify_all()
                    return
                _, _, job = heapq.heappop(self.ready)
                self.active += 1
            try:
                job()
            except Exception as err:  # pylint: disable=broad-except
                with self.cond:
                    self.errors.append(repr(err))
            finally:
                with self.cond:
                    self.active -= 1
                    self.cond.notify_all()

    def run(self):
        threads = [threading.Thread(target=self.work) for _ in range(self.workers)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", type=int, default=cpu_count(),
                        help="parallel jobs (default: number of CPUs this process may use)")
    parser.add_argument("-k", default="", help="run tests whose name contains this")
    parser.add_argument("--sim", choices=SIMS, help="one simulator only")
    parser.add_argument("--list", action="store_true", help="list tests and exit")
    parser.add_argument("--extra-pass", type=int, default=0,
                        help="checks passed elsewhere, added to the closing line")
    parser.add_argument("--extra-fail", type=int, default=0,
                        help="checks failed elsewhere, added to the closing line")
    parser.add_argument("--out", default="build",
                        help="folder for builds and runs (default: build)")
    parser.add_argument("--sim-dir", default="",
                        help="folder of the simulator builds (default: OUT/sim)")
    parser.add_argument("--runtime-cache", default="",
                        help="folder of the Verilator runtime objects shared by "
                        "builds (default: OUT/sim/verilator-runtime)")
    parser.add_argument("--coverage", action="store_true",
                        help="the tests of the coverage manifests on Verilator, from "
                        f"zero initial state; each run writes {COVERAGE_DAT} "
                        f"in its folder run/{COVERAGE_KIND}/<test>")
    args = parser.parse_args()
    global OUT, SIM_DIR, RUNTIME_DIR, COVERAGE  # pylint: disable=global-statement
    OUT = (REPO / args.out).resolve()
    SIM_DIR = (REPO / args.sim_dir).resolve() if args.sim_dir else OUT / "sim"
    RUNTIME_DIR = ((REPO / args.runtime_cache).resolve() if args.runtime_cache
                   else SIM_DIR / "verilator-runtime")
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
    known, lock, reported = [], threading.Lock(), 0
    if not pairs:
        print("no tests to run")
        failed += 1
    n_verilator = sum(1 for b in builds.values() if b.sim == "verilator")
    threads = max(1, jobs // max(1, min(jobs, n_verilator)))

    def report(result):
        test, sim = result["test"], result["sim"]
        nonlocal passed, failed, reported
        if "xfail" in test:
            status = "XPASS" if result["ok"] else "XFAIL"
        else:
            status = "PASS" if result["ok"] else "FAIL"
        with lock:
            reported += 1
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

    times, measured = load_times(), {}
    runs_of = {}
    for test, sim in pairs:
        runs_of.setdefault(test["builds"][sim].dir, []).append((test, sim))
    scheduler = Scheduler(jobs)

    def run_job(test, sim, build):
        result = run_test(test, sim, build)
        with lock:
            measured[f"run {build.kind} {test['name']}"] = round(result["seconds"], 1)
        report(result)

    def build_job(build):
        try:
            build.run(threads)
        except Exception as err:  # pylint: disable=broad-except
            build.ok, build.error = False, f"runner error: {err!r}"
        with lock:
            if build.reused:
                state = "reused"
            else:
                state = "built" if build.ok else "BUILD FAILED"
                if build.ok:
                    measured[f"build {build.kind} {build.dir.name}"] = round(build.seconds, 1)
            print(f"{state} {build.sim} {build.top} {build.dir.name} "
                  f"{build.seconds:.1f}s", flush=True)
        for test, sim in runs_of[build.dir]:
            scheduler.submit(estimate_run(test, build, times),
                             lambda t=test, s=sim: run_job(t, s, build))

    for build in builds.values():
        longest = max(estimate_run(test, build, times) for test, _ in runs_of[build.dir])
        scheduler.submit(estimate_build(build, times) + longest,
                         lambda b=build: build_job(b))
    scheduler.run()
    save_times(measured)
    for error in scheduler.errors:
        print(f"FAIL runner error: {error}")
        failed += 1
    # Every test and simulator reports once; one that did not is a failure.
    if reported != len(pairs):
        print(f"FAIL runner: {len(pairs) - reported} of {len(pairs)} runs reported no result")
        failed += 1
    for line in known:
        print(line)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
