#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile

sys.dont_write_bytecode = True
from table import read_table, write_table

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
TREE = ["Makefile", "rtl", "dv", "include", "syn"]
PASSING = ("killed", "equivalent")
MAX_WAIVED = 2


def copy_tree(dest):
    for name in TREE:
        src = os.path.join(ROOT, name)
        if os.path.isdir(src):
            shutil.copytree(src, os.path.join(dest, name), symlinks=True)
        elif os.path.exists(src):
            shutil.copy2(src, os.path.join(dest, name))


def plant(tree, row):
    """Replace the row's line in the copy. Returns an error text or None."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return "line gone"
    with open(path) as f:
        lines = f.read().split("\n")
    hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not hits:
        return "line gone"
    if len(hits) > 1:
        return f"line found {len(hits)} times"
    text = lines[hits[0]]
    lines[hits[0]] = text[:len(text) - len(text.lstrip())] + row["new"]
    with open(path, "w") as f:
        f.write("\n".join(lines))
    return None


def line_count(row):
    path = os.path.join(ROOT, row["file"])
    if not os.path.exists(path):
        return 0
    with open(path) as f:
        return sum(1 for text in f if text.strip() == row["old"])


def run_make(tree, target, build, timeout, log):
    cmd = ["make", "-C", tree, target, f"BUILD={build}", "JOBS=2", "COVERAGE=0"]
    with open(log, "a") as out:
        proc = subprocess.Popen(cmd, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return None


def run_one(row, timeout, log_dir, keep):
    tree = tempfile.mkdtemp(prefix=f"imd_mutant_{row['id']}_")
    log = os.path.join(log_dir, f"{row['id']}.log")
    open(log, "w").close()
    try:
        copy_tree(tree)
        error = plant(tree, row)
        if error:
            return row, error, error

        build = os.path.join(tree, "build")
        test = row["test"]
        status = run_make(tree, f"test-{test}", build, timeout, log)
        with open(log) as f:
            make_out = f.read()
        if "No rule to make target" in make_out:
            return row, "error", f"no test {test}"
        if status is None:
            return row, "timeout", f"wall clock over {timeout} s"

        # The result rule depends on the bench binary, so a missing result
        # after a finished make is a build error
        test_dir = os.path.join(build, test)
        result_file = os.path.join(test_dir, "result")
        if not os.path.exists(result_file):
            if status != 0:
                return row, "no build", "build error"
            return row, "error", "no result file"
        with open(result_file) as f:
            result = f.read().strip()
        run_log = os.path.join(test_dir, "run.log")
        if os.path.exists(run_log):
            shutil.copy(run_log, os.path.join(log_dir, f"{row['id']}.run.log"))
        if result == "pass":
            return row, "survived", ""
        # The bench run is wrapped in timeout(1), whose exit status is 124
        if "exit 124" in result or "exit 137" in result:
            return row, "timeout", "bench run hit its wall-clock limit"
        return row, "killed", first_failure(run_log)
    finally:
        if not keep:
            shutil.rmtree(tree, ignore_errors=True)


def first_failure(run_log):
    if not os.path.exists(run_log):
        return ""
    with open(run_log, errors="replace") as f:
        for text in f:
            if any(k in text for k in ("%Error", "%Fatal", "ASSERT", "FAIL", "ERROR", "watchdog", "mismatch")):
                return text.strip()[:100]
    return ""


def select(rows, units, ids):
    picked = rows
    if units:
        picked = [r for r in picked if r["unit"] in units]
    if ids:
        picked = [r for r in picked if r["id"] in ids]
    return picked


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(HERE, "table.tsv"))
    parser.add_argument("--retired", default=os.path.join(HERE, "retired.tsv"))
    parser.add_argument("--units", default="", help="space separated unit names")
    parser.add_argument("--ids", default="", help="space separated row ids")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=600, help="wall clock per mutant, seconds")
    parser.add_argument("--baseline", help="build directory holding unmutated results")
    parser.add_argument("--logs", default=os.path.join(tempfile.gettempdir(), "imd_mutants"))
    parser.add_argument("--list-tests", action="store_true")
    parser.add_argument("--update", action="store_true", help="write results into the table")
    parser.add_argument("--keep", action="store_true")
    parser.add_argument("--all", action="store_true", help="also plant settled rows")
    parser.add_argument("--known", default=os.path.join(HERE, "..", "known_failures.txt"),
                        help="known failures, where a line may name a surviving row")
    args = parser.parse_args()

    rows = read_table(args.table)
    picked = select(rows, args.units.split(), args.ids.split())
    if args.list_tests:
        print(" ".join(sorted({r["test"] for r in picked})))
        return 0
    if not picked:
        print("mutants: no rows selected")
        return 1

    waived = [r for r in rows if r["note"].startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} waivers, at most {MAX_WAIVED} allowed")
        return 1

    # An unmutated test must pass, otherwise a kill says nothing
    if args.baseline:
        for test in sorted({r["test"] for r in picked}):
            result_file = os.path.join(args.baseline, test, "result")
            result = open(result_file).read().strip() if os.path.exists(result_file) else "missing"
            if result != "pass":
                print(f"mutants: unmutated {test} is not passing ({result})")
                return 1

    # Rows proved equivalent or waived are settled and not planted again
    outcome = {}
    if not args.all:
        for row in picked:
            if row["result"] == "equivalent" or row["note"].startswith("waived:"):
                found = line_count(row)
                outcome[row["id"]] = (row["result"], "settled") if found == 1 else ("line gone", "")
    pending = [r for r in picked if r["id"] not in outcome]

    os.makedirs(args.logs, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_one, r, args.timeout, args.logs, args.keep) for r in pending]
        for job in concurrent.futures.as_completed(jobs):
            row, result, detail = job.result()
            outcome[row["id"]] = (result, detail)
            print(f"{row['id']} {row['test']:16} {result:9} {detail}", flush=True)

    # A survivor named in the known failures is reported but does not fail
    known = set()
    if os.path.exists(args.known):
        for line in open(args.known):
            words = line.split()
            if words and re.fullmatch(r"M\d+", words[0]):
                known.add(words[0])

    failed = False
    print()
    for row in picked:
        result, detail = outcome[row["id"]]
        settled = row["result"] == "equivalent" or row["note"].startswith("waived:")
        allowed = result in PASSING or (result == "survived" and settled)
        listed = result == "survived" and row["id"] in known
        mark = "ok   " if allowed else "KNOWN" if listed else "BAD  "
        print(f"{mark} {row['id']} {row['file']}:{row['line']} {result}")
        failed |= not (allowed or listed)

    if args.update:
        retired = read_table(args.retired) if os.path.exists(args.retired) else []
        kept = []
        for row in rows:
            if row["id"] in outcome and outcome[row["id"]][1] != "settled":
                result, detail = outcome[row["id"]]
                if not (result == "survived" and row["result"] == "equivalent"):
                    row["result"] = result
                if result in ("no build", "line gone"):
                    row["note"] = f"retired, {result}"
                    retired.append(row)
                    continue
            kept.append(row)
        write_table(args.table, kept)
        if retired:
            write_table(args.retired, retired)

    print(f"mutants: {sum(1 for r in outcome.values() if r[0] == 'killed')} of {len(picked)} killed, "
          f"logs in {args.logs}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
