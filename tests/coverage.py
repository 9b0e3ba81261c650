#!/usr/bin/env python3
"""Coverage report of the Verilator suite: merges the runs' coverage data with
verilator_coverage, prints line and branch figures per top over the files of
its file list, every waiver and every cover point by name and count, and
writes the merged data, lcov info, annotated sources and the report of
uncovered lines to the output folder. Fails on a missing tool, data file or
report output, an unparsable data line, a waiver that matches nothing or
waives a point that ran, a figure below the limit or a cover point never hit."""

import argparse
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(REPO / "tests"))
import run  # noqa: E402  pylint: disable=wrong-import-position

TOPS = {"engine": "rtl/engine.f", "wrapper": "rtl/wrapper.f"}
# Verilator's kinds of line and branch points (the "o" field): a block runs
# unconditionally once its process runs; every other kind is one arm of a
# decision (if and else arms, case items, the arms of a ternary), the implicit
# empty else of an if included.
BLOCK_KINDS = {"block"}
ARM_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
# The arms of a ternary are parts of an expression, not statements: they count
# as branches but do not decide whether their line ran.
EXPR_KINDS = {"cond_then", "cond_else"}
CODE_TYPES = {"line", "branch"}
USER_TYPES = {"user", "covergroup"}
# Covergroup bins that need no hit; an illegal bin must never be hit.
UNCOUNTED_BINS = {"ignore", "default"}
POINT = re.compile(r"C '(.*)' (\d+)$")


def fail(message):
    sys.exit(f"coverage: FAILED: {message}")


def file_list(path):
    files = []
    for text in (REPO / path).read_text().splitlines():
        text = re.split(r"//|#", text, maxsplit=1)[0].strip()
        if text:
            files.append(text)
    return files


def parse_dat(path):
    """Points of a coverage data file: list of (fields dict, count)."""
    points = []
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        fail(f"{path}: not a Verilator coverage data file")
    for number, text in enumerate(lines[1:], 2):
        match = POINT.match(text)
        if not match:
            fail(f"{path}:{number}: unparsable line {text[:80]!r}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, sep, value = item.partition("\x02")
            if not sep:
                fail(f"{path}:{number}: unparsable field {item!r}")
            fields[key] = value
        if "t" not in fields or "f" not in fields or "l" not in fields:
            fail(f"{path}:{number}: point without type, file or line")
        if fields["t"] not in CODE_TYPES | USER_TYPES:
            fail(f"{path}:{number}: unknown point type {fields['t']!r}")
        if not fields["l"].isdigit():
            fail(f"{path}:{number}: unparsable line number {fields['l']!r}")
        points.append((fields, int(match.group(2))))
    return points


def span_lines(span):
    lines = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        if not first.isdigit() or not (last or first).isdigit():
            fail(f"unparsable line list {span!r}")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_waivers(path):
    """Waiver entries: file | point kind | source line text | reason."""
    if not path.is_file():
        fail(f"no waiver file {path.relative_to(REPO)}")
    waivers = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        parts = [p.strip() for p in text.split("|")]
        if len(parts) != 4 or not all(parts):
            fail(f"{path.name}:{number}: want 'file | kind | line text | reason'")
        if parts[1] not in BLOCK_KINDS | ARM_KINDS:
            fail(f"{path.name}:{number}: unknown point kind {parts[1]!r}")
        waivers.append({"where": f"{path.name}:{number}", "file": parts[0],
                        "kind": parts[1], "text": " ".join(parts[2].split()),
                        "reason": parts[3], "matches": 0, "count": 0})
    return waivers


def data_files(runs):
    """Data file of every Verilator test of the measured manifests."""
    tests, errors, _ = run.read_manifests()
    if errors:
        fail("manifest errors: " + "; ".join(errors))
    dats, missing = [], []
    for test in tests:
        if "verilator" not in test["sims"] or \
                test["manifest"] not in run.coverage_manifests():
            continue
        dat = runs / test["name"] / run.COVERAGE_DAT
        if dat.is_file():
            dats.append(dat)
        elif "xfail" not in test:
            missing.append(test["name"])
    if missing:
        fail(f"no coverage data in {runs.relative_to(REPO)} for: {' '.join(missing)}")
    if not dats:
        fail("no coverage data files")
    return dats


def merge(dats, out):
    """Merged data, lcov info and annotated sources by verilator_coverage."""
    out.mkdir(parents=True, exist_ok=True)
    merged, info, annotated = out / "merged.dat", out / "merged.info", out / "annotated"
    for path in (merged, info):
        path.unlink(missing_ok=True)
    shutil.rmtree(annotated, ignore_errors=True)
    for cmd in (["--write", str(merged)] + [str(d) for d in dats],
                ["--write-info", str(info), str(merged)],
                ["--annotate-all", "--annotate", str(annotated), str(merged)]):
        result = subprocess.run(["verilator_coverage"] + cmd, cwd=REPO,
                                capture_output=True, text=True, check=False)
        if result.returncode != 0:
            fail(f"verilator_coverage {cmd[0]}: {result.stderr.strip()[:300]}")
    for path in (merged, info):
        if not path.is_file() or path.stat().st_size == 0:
            fail(f"verilator_coverage wrote no {path.relative_to(REPO)}")
    print(f"coverage: {len(dats)} data files merged into {merged.relative_to(REPO)}")
    return merged, annotated


def collect(points):
    """Code points keyed by location, their lines, and cover points by name.
    Points of one location are summed over instances, hierarchies and
    parameter sets: a location counts as covered when any run reached it."""
    code, spans, user = defaultdict(int), defaultdict(set), {}
    for fields, count in points:
        kind = fields.get("o", "")
        if fields["t"] in CODE_TYPES:
            if kind not in BLOCK_KINDS | ARM_KINDS:
                fail(f"unknown point kind {kind!r} at {fields['f']}:{fields['l']}")
            key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), kind)
            code[key] += count
            spans[key] |= span_lines(fields.get("S", ""))
            continue
        if fields["t"] == "user":
            # A parameterised module's name carries a suffix per parameter
            # set (__N4): a cover property counts over all of them.
            module = re.sub(r"__.*$", "", fields.get("page", "").split("/", 1)[-1])
            if not module or not kind:
                fail(f"cover property without module or name at {fields['f']}:{fields['l']}")
            name = module + "." + kind
        else:
            name = fields.get("h", "")
            if not name:
                fail(f"covergroup bin without name at {fields['f']}:{fields['l']}")
        bin_type = fields.get("bin_type", "")
        old = user.get(name, (0, bin_type))
        user[name] = (old[0] + count, bin_type)
    return code, spans, user


def top_figures(files, code, spans, waivers, sources):
    """Line and branch counts of the files of one top, per file."""
    per_file = {path: {"lines": {}, "branches": 0, "branch_hit": 0, "uncovered": []}
                for path in files}
    for key, count in sorted(code.items()):
        path, line, _, kind = key
        if path not in per_file:
            continue
        if path not in sources:
            sources[path] = (REPO / path).read_text().splitlines()
        text = " ".join(sources[path][line - 1].split())
        waiver = next((w for w in waivers if w["file"] == path and
                       w["kind"] == kind and w["text"] == text), None)
        if waiver:
            waiver["matches"] += 1
            waiver["count"] += count
            continue
        entry = per_file[path]
        if kind in ARM_KINDS:
            entry["branches"] += 1
            entry["branch_hit"] += bool(count)
            if not count:
                entry["uncovered"].append(f"{path}:{line}: {kind}: {text}")
        if kind not in EXPR_KINDS:
            for number in spans[key]:
                entry["lines"].setdefault(number, []).append(count)
    return per_file


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", default="build/cov/run/" + run.COVERAGE_KIND,
                        help="folder of the run folders written by run.py --coverage")
    parser.add_argument("--out", default="build/coverage", help="report folder")
    parser.add_argument("--waivers", default="tests/coverage.waive")
    parser.add_argument("--limit", type=float, default=90.0,
                        help="least line and branch percentage per top")
    args = parser.parse_args()
    runs, out = (REPO / args.runs).resolve(), (REPO / args.out).resolve()
    if not shutil.which("verilator_coverage"):
        fail("verilator_coverage is not on PATH")
    waivers = read_waivers(REPO / args.waivers)
    merged, annotated = merge(data_files(runs), out)
    code, spans, user = collect(parse_dat(merged))

    sources, failed = {}, []
    summary, report = [], []
    for top, flist in TOPS.items():
        per_file = top_figures(file_list(flist), code, spans, waivers, sources)
        lines = line_hit = branches = branch_hit = 0
        top_report = []
        for path, entry in per_file.items():
            text = (REPO / path).read_text()
            if not entry["lines"] and not entry["branches"]:
                # A file with processes but no point was not instrumented.
                if re.search(r"\b(always|always_ff|always_comb|function)\b", text):
                    failed.append(f"{top}: no coverage point in {path}")
                continue
            if not (annotated / Path(path).name).is_file():
                failed.append(f"{top}: no annotated source of {path} in {annotated.relative_to(REPO)}")
            hit = sum(all(counts) for counts in entry["lines"].values())
            lines += len(entry["lines"])
            line_hit += hit
            branches += entry["branches"]
            branch_hit += entry["branch_hit"]
            top_report.append(f"{path}: lines {hit}/{len(entry['lines'])}, "
                              f"branches {entry['branch_hit']}/{entry['branches']}")
            # A line is covered when every statement point on it ran.
            for number, counts in sorted(entry["lines"].items()):
                if not all(counts):
                    top_report.append(f"  line {path}:{number}: {sources[path][number - 1].strip()}")
            top_report += [f"  branch {item}" for item in entry["uncovered"]]
        line_pct, branch_pct = percent(line_hit, lines), percent(branch_hit, branches)
        figure = (f"coverage {top} lines {line_pct:.1f}% ({line_hit}/{lines}) "
                  f"branches {branch_pct:.1f}% ({branch_hit}/{branches})")
        print(figure)
        summary.append(figure)
        for pct, what in ((line_pct, "lines"), (branch_pct, "branches")):
            if pct < args.limit:
                failed.append(f"{top} {what} {pct:.1f}% below {args.limit:.0f}%")
        report.append(f"== {top} ({flist}): per file, uncovered lines and branches")
        report += top_report

    report.append("== waived points (tests/coverage.waive)")
    for waiver in waivers:
        line = (f"waiver {waiver['file']} {waiver['kind']} {waiver['text']!r}: "
                f"{waiver['matches']} points; {waiver['reason']}")
        print(line)
        report.append(line)
        if not waiver["matches"]:
            failed.append(f"{waiver['where']} matches no coverage point")
        elif waiver["count"]:
            failed.append(f"{waiver['where']} waives a point that ran ({waiver['count']} hits)")

    if not user:
        failed.append("no cover points in the data")
    report.append("== cover points (name count)")
    never = []
    for name, (count, bin_type) in sorted(user.items()):
        tag = f" [{bin_type}]" if bin_type else ""
        print(f"cover {name} {count}{tag}")
        report.append(f"{name} {count}{tag}")
        if bin_type == "illegal" and count:
            failed.append(f"illegal bin {name} hit {count} times")
        elif bin_type not in UNCOUNTED_BINS | {"illegal"} and not count:
            never.append(name)
    failed += [f"cover point {name} never hit" for name in never]
    report.append(f"== cover points never hit ({len(never)})")
    report += never

    path = out / "uncovered.txt"
    path.write_text("\n".join(summary + report) + "\n")
    print(f"coverage: {len(user)} cover points; report {path.relative_to(REPO)}, "
          f"annotated sources in {annotated.relative_to(REPO)}")
    if failed:
        for item in failed:
            print(f"coverage: FAILED: {item}")
        return 1
    print("coverage: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
