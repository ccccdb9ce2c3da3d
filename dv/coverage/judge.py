#!/usr/bin/env python3
"""Merge the coverage data of the test runs and judge it against the bar.

Every run of make test writes coverage.dat into its own folder. This script
merges them with verilator_coverage, counts the line and branch points of
rtl/ once per source position (a point is hit when any instance or
configuration hits it), takes out the exclusions and checks every cover point
of the test plan.
"""
import argparse
import collections
import os
import re
import subprocess
import sys

BAR = 90.0
COVER_FILES = ["dv/tb/imd_tb_cover.sv"]


def fail(msg):
    print(f"coverage: {msg}")
    sys.exit(1)


def read_exclusions(path):
    runs, points = {}, {}
    with open(path) as f:
        for number, raw in enumerate(f, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 2)
            if len(parts) < 3:
                fail(f"{path}:{number}: an exclusion needs a kind, a target and a reason")
            kind, target, reason = parts
            if kind == "run":
                runs[target] = reason
            elif kind == "point":
                m = re.fullmatch(r"(rtl/[\w.]+):(\d+)", target)
                if not m:
                    fail(f"{path}:{number}: point must be rtl/FILE:LINE, not {target}")
                points[(m.group(1), int(m.group(2)))] = reason
            else:
                fail(f"{path}:{number}: unknown exclusion kind {kind}")
    return runs, points


def parse_dat(path):
    """Yield (fields, count) for every point of a verilator_coverage file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as f:
        for line in f:
            m = pattern.match(line.rstrip("\n"))
            if not m:
                continue
            fields = {}
            for item in m.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            yield fields, int(m.group(2))


def cover_labels(path):
    with open(path) as f:
        return re.findall(r"^\s*(cp_\w+)\s*:\s*cover\s+property", f.read(), re.M)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", required=True)
    ap.add_argument("--tests", required=True)
    ap.add_argument("--exclusions", required=True)
    ap.add_argument("--known", default="dv/known_failures.txt")
    args = ap.parse_args()

    runs_excluded, points_excluded = read_exclusions(args.exclusions)
    for root, _, files in os.walk("rtl"):
        for name in files:
            with open(os.path.join(root, name), errors="replace") as f:
                if re.search(r"coverage_off|coverage_block_off", f.read()):
                    fail(f"{name} turns coverage off in the source; exclusions belong in {args.exclusions}")

    # Data of every run. A test of the known failures may have stopped
    # before writing its data, which is reported but does not fail.
    known = set()
    if os.path.isfile(args.known):
        with open(args.known) as f:
            known = {line.split()[0] for line in f if line.strip() and not line.startswith("#")}
    data, missing, known_missing = [], [], []
    tests = args.tests.split()
    for name in tests:
        if name in runs_excluded:
            continue
        dat = os.path.join(args.build, name, "coverage.dat")
        if os.path.isfile(dat):
            data.append(dat)
        elif name in known:
            known_missing.append(name)
        else:
            missing.append(name)
    for name in runs_excluded:
        if name not in tests:
            fail(f"excluded run {name} is not a test")
    for name in known_missing:
        print(f"coverage: known failure {name} left no coverage data")
    if missing:
        fail(f"no coverage data from {len(missing)} runs (run make test first): {' '.join(missing)}")

    out = os.path.join(args.build, "coverage")
    os.makedirs(out, exist_ok=True)
    merged = os.path.join(out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True)

    # Line and branch points of rtl/ by source position
    hits = collections.defaultdict(int)
    user = collections.defaultdict(int)
    used_exclusions = set()
    for fields, count in parse_dat(merged):
        path, kind = fields.get("f", ""), fields.get("t", "")
        if kind in ("line", "branch") and path.startswith("rtl/"):
            line = int(fields.get("l", "0"))
            if (path, line) in points_excluded:
                used_exclusions.add((path, line))
                continue
            hits[(path, line, fields.get("n", ""), kind, fields.get("o", ""))] += count
        elif kind == "user" and path in COVER_FILES:
            label = fields.get("o", "")
            user[label] += count

    for key in points_excluded:
        if key not in used_exclusions:
            fail(f"exclusion {key[0]}:{key[1]} matches no coverage point")

    totals = {}
    uncovered = []
    for kind in ("line", "branch"):
        points = [k for k in hits if k[3] == kind]
        hit = [k for k in points if hits[k] > 0]
        totals[kind] = (len(hit), len(points))
        uncovered += [k for k in points if hits[k] == 0]

    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for k, count in hits.items():
        slot = 0 if k[3] == "line" else 2
        per_file[k[0]][slot + 1] += 1
        if count > 0:
            per_file[k[0]][slot] += 1

    with open(os.path.join(out, "uncovered.txt"), "w") as f:
        for k in sorted(uncovered):
            f.write(f"{k[0]}:{k[1]} {k[3]} {k[4]}\n")
    with open(os.path.join(out, "summary.txt"), "w") as f:
        for path in sorted(per_file):
            lh, lf, bh, bf = per_file[path]
            f.write(f"{path:32s} lines {lh:5d}/{lf:5d}  branches {bh:5d}/{bf:5d}\n")

    ok = True
    print(f"coverage: {len(data)} runs merged into {merged}")
    for kind, plural in (("line", "lines"), ("branch", "branches")):
        hit, total = totals[kind]
        pct = 100.0 * hit / total if total else 0.0
        verdict = "pass" if total and pct >= BAR else "FAIL"
        ok &= verdict == "pass"
        print(f"coverage: rtl/ {plural} {hit}/{total} = {pct:.1f}% (bar {BAR:.0f}%) {verdict}")
    print(f"coverage: {len(points_excluded)} exclusions, uncovered points in {out}/uncovered.txt")

    # Cover points of the test plan
    missing_points = []
    for path in COVER_FILES:
        for label in cover_labels(path):
            matches = [v for k, v in user.items() if k == label or k.endswith("." + label)]
            if not matches:
                missing_points.append(f"{label} (not in the data)")
            elif sum(matches) == 0:
                missing_points.append(label)
            else:
                print(f"coverage: {label} hit {sum(matches)}")
    # A point missed because its only test is a known failure is reported
    # by its own line in the known failures, like a failing test.
    unexplained = []
    for label in missing_points:
        if label in known:
            print(f"coverage: cover point {label} never hit, known")
        else:
            print(f"coverage: cover point {label} never hit")
            unexplained.append(label)
    for label in known:
        if label.startswith("cp_") and label not in missing_points:
            fail(f"cover point {label} is listed as a known miss but was hit")
    ok &= not unexplained
    if not ok:
        fail("below the bar or a cover point missed")
    print("coverage: pass")


if __name__ == "__main__":
    main()
