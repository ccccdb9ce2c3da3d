#!/usr/bin/env python3

import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time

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


def make_env(cache):
    # A row's make must not join the jobserver of a make that started run.py
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    if cache:
        env["CCACHE_DIR"] = cache
    return env


def run_make(tree, targets, build, timeout, log, settings):
    cmd = ["make", "-C", tree, *targets, f"BUILD={build}", f"JOBS={settings.build_jobs}",
           f"COVERAGE={settings.coverage}", *settings.make_args]
    with open(log, "a") as out:
        proc = subprocess.Popen(cmd, stdout=out, stderr=subprocess.STDOUT, start_new_session=True,
                                env=make_env(settings.cache))
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return None


def classify(build, test, status, timeout, make_out):
    """Outcome of one test run in a mutated copy: (result, detail, seconds)."""
    if f"No rule to make target 'test-{test}'" in make_out:
        return "error", f"no test {test}", None
    test_dir = os.path.join(build, test)
    result_file = os.path.join(test_dir, "result")
    seconds = read_seconds(test_dir)

    # The result rule depends on the bench binary, so a missing result after
    # a finished make is a build error
    if not os.path.exists(result_file):
        if status is None:
            return "timeout", f"wall clock over {timeout} s", None
        if status != 0:
            return "no build", "build error", None
        return "error", "no result file", None
    with open(result_file) as f:
        result = f.read().strip()
    if result == "pass":
        return "survived", "", seconds

    # The bench run ends with SIGXCPU at its CPU limit (152) and with
    # timeout(1) at its wall-clock limit (124, or 137 after SIGKILL)
    if any(f"exit {code}" in result for code in (124, 137, 152)):
        return "timeout", "bench run hit its time limit", seconds
    return "killed", first_failure(os.path.join(test_dir, "run.log")), seconds


def read_seconds(test_dir):
    path = os.path.join(test_dir, "seconds")
    try:
        with open(path) as f:
            return float(f.read())
    except (OSError, ValueError):
        return None


def checked_run(row, settings):
    """The row, once its unmutated test passes, because a kill says nothing
    otherwise."""
    if settings.baseline and not baseline_passes(row["test"], settings):
        state = baseline_state(settings.baseline, row["test"]) or "missing"
        return row, "error", f"unmutated {row['test']} is not passing ({state})", None
    return run_one(row, settings)


def run_one(row, settings):
    tree = tempfile.mkdtemp(prefix=f"imd_mutant_{row['id']}_")
    log = os.path.join(settings.logs, f"{row['id']}.log")
    open(log, "w").close()
    begin = time.monotonic()
    try:
        copy_tree(tree)
        error = plant(tree, row)
        if error:
            return row, error, error, None

        build = os.path.join(tree, "build")
        test = row["test"]
        status = run_make(tree, [f"test-{test}"], build, settings.timeout, log, settings)
        with open(log) as f:
            make_out = f.read()
        result, detail, seconds = classify(build, test, status, settings.timeout, make_out)
        run_log = os.path.join(build, test, "run.log")
        if os.path.exists(run_log):
            shutil.copy(run_log, os.path.join(settings.logs, f"{row['id']}.run.log"))
        if status is None and result != "killed":
            result, detail = "timeout", f"wall clock over {settings.timeout} s"
        if result == "killed" and settings.survey and seconds is not None:
            result, detail = survey(row, tree, build, seconds, detail, log, settings)
        return row, result, detail, time.monotonic() - begin
    finally:
        if not settings.keep:
            shutil.rmtree(tree, ignore_errors=True)


# FASTEST KILLING TEST
test_builds = {}
ci_tests = set()


def read_make_database():
    """Build folder of every test, and the tests of make test."""
    if test_builds:
        return
    out = subprocess.run(["make", "-C", ROOT, "-pn", "BUILD=build"], capture_output=True, text=True,
                         env=make_env(None)).stdout
    for match in re.finditer(r"^build/(\w+)/result: build/(\S+)/V\w+$", out, re.M):
        test_builds[match.group(1)] = match.group(2)
    match = re.search(r"^CI_TESTS := (.*)$", out, re.M)
    if not match or not test_builds:
        sys.exit("mutants: make -pn gave no test list")
    ci_tests.update(match.group(1).split())


def unit_folder(test):
    """The unit bench folder whose make fragments define the test."""
    for path in glob.glob(os.path.join(ROOT, "dv", "unit", "*", "*.mk")):
        with open(path) as f:
            if re.search(rf"call vtest,{test},", f.read()):
                return os.path.dirname(path)
    return None


def candidates(test, known, wide):
    """The other tests of make test that run on the row's test's build, and
    with wide every such test of its unit bench folder. A row runs in CI
    against its killer, so a test of make test-long is never named."""
    read_make_database()
    build = test_builds.get(test)
    names = {n for n, b in test_builds.items() if b == build}
    folder = unit_folder(test) if wide else None
    if folder:
        names |= {n for n in test_builds if unit_folder(n) == folder}
    return sorted(n for n in names if n != test and n not in known and n in ci_tests)


baseline_locks = {}
baseline_guard = threading.Lock()


def baseline_passes(test, settings):
    """Result of the unmutated test, run in the baseline folder when missing.
    While the make named by --beside runs, it writes the result instead."""
    with baseline_guard:
        lock = baseline_locks.setdefault(test, threading.Lock())
    with lock:
        while baseline_state(settings.baseline, test) is None and alive(settings.beside):
            time.sleep(5)
        if baseline_state(settings.baseline, test) is None:
            log = os.path.join(settings.logs, f"baseline_{test}.log")
            run_make(ROOT, [f"test-{test}"], settings.baseline, None, log, settings)
        return baseline_state(settings.baseline, test) == "pass"


def alive(pid):
    """Whether the process runs and is not a zombie."""
    if not pid:
        return False
    try:
        with open(f"/proc/{pid}/stat") as f:
            return f.read().rsplit(")", 1)[1].split()[0] != "Z"
    except (OSError, IndexError):
        return False


def survey(row, tree, build, seconds, detail, log, settings):
    """Runs the other tests of the row's build on the same mutated copy, each
    cut off at the time the row's test took to kill it, and names the
    fastest one that kills the row and passes unmutated."""
    names = candidates(row["test"], settings.known_tests, settings.wide)
    limit = max(2, int(seconds + 1.0))
    run_make(tree, ["-k", f"-j{settings.survey_jobs}", f"RUN_LIMIT={limit}", *[f"test-{n}" for n in names]],
             build, settings.timeout, log, settings)
    kills = []
    for name in names:
        result, text, taken = classify(build, name, 0, settings.timeout, "")
        if result == "killed" and taken is not None and taken < seconds:
            kills.append((taken, name, text))
    for taken, name, text in sorted(kills):
        if baseline_passes(name, settings):
            row["fastest"] = (name, taken, seconds)
            return "killed", f"{name} in {taken:.1f} s, {row['test']} in {seconds:.1f} s: {text}"
    row["fastest"] = (row["test"], seconds, seconds)
    return "killed", f"{row['test']} fastest of {len(names) + 1} in {seconds:.1f} s: {detail}"


def first_failure(run_log):
    if not os.path.exists(run_log):
        return ""
    with open(run_log, errors="replace") as f:
        for text in f:
            if any(k in text for k in ("%Error", "%Fatal", "ASSERT", "FAIL", "ERROR", "watchdog", "mismatch")):
                return text.strip()[:100]
    return ""


def baseline_state(baseline, test):
    """Result of the unmutated test, or None while it has not been written."""
    if not baseline:
        return "pass"
    try:
        with open(os.path.join(baseline, test, "result")) as f:
            return f.read().strip() or None
    except OSError:
        return None


def baseline_seconds(baseline, test):
    if not baseline:
        return 0.0
    return read_seconds(os.path.join(baseline, test)) or 0.0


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
    parser.add_argument("--jobs", type=int, default=os.cpu_count(), help="rows planted at once")
    parser.add_argument("--build-jobs", type=int, default=2, help="JOBS of each row's make")
    parser.add_argument("--coverage", default="1", help="COVERAGE of each row's make")
    # A row's bench run has its own time limit, so this wall-clock limit on
    # the copy, build and run of a row only ends a stuck row. It is no kill
    # either way, and a loaded machine builds a top-level row slowly.
    parser.add_argument("--timeout", type=int, default=3600, help="wall clock per mutant, seconds")
    parser.add_argument("--baseline", help="build directory holding unmutated results")
    parser.add_argument("--beside", type=int, default=0,
                        help="process id of a make test that writes the unmutated results; rows wait for "
                             "them while it runs, and once it has ended a missing result is run here")
    parser.add_argument("--survey", action="store_true",
                        help="also run the other tests of each killed row's bench to find its fastest killer")
    parser.add_argument("--survey-jobs", type=int, default=2)
    parser.add_argument("--wide", action="store_true",
                        help="survey every test of the row's unit bench folder, not only those of its build")
    parser.add_argument("--logs", default=os.path.join(tempfile.gettempdir(), "imd_mutants"))
    parser.add_argument("--list-tests", action="store_true")
    parser.add_argument("--update", action="store_true", help="write results into the table")
    parser.add_argument("--keep", action="store_true")
    parser.add_argument("--all", action="store_true", help="also plant settled rows")
    parser.add_argument("--known", default=os.path.join(HERE, "..", "known_failures.txt"),
                        help="known failures, where a line may name a surviving row")
    parser.add_argument("make_args", nargs="*", help="extra make arguments for each row")
    args = parser.parse_args()

    rows = read_table(args.table)
    picked = select(rows, args.units.split(), args.ids.split())
    if args.list_tests:
        print(" ".join(sorted({r["test"] for r in picked})))
        return 0

    # Every row runs in CI, so its test must be one of make test
    read_make_database()
    outside = sorted({r["test"] for r in picked if r["test"] not in ci_tests})
    if outside:
        print(f"mutants: tests outside make test: {' '.join(outside)}")
        return 1
    if not picked:
        print("mutants: no rows selected")
        return 1

    waived = [r for r in rows if r["note"].startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} waivers, at most {MAX_WAIVED} allowed")
        return 1

    # Known failures: surviving rows, and tests that never name a killer
    known = set()
    known_tests = set()
    if os.path.exists(args.known):
        for line in open(args.known):
            words = line.split()
            if words and not words[0].startswith("#"):
                (known if re.fullmatch(r"M\d+", words[0]) else known_tests).add(words[0])

    # The rows share the compiled objects of the unmutated builds
    if args.baseline:
        args.baseline = os.path.abspath(args.baseline)
    args.cache = os.environ.get("CCACHE_DIR") or os.path.join(args.baseline or os.path.join(ROOT, "build"), "ccache")
    args.known_tests = known_tests
    if args.survey and not args.baseline:
        print("mutants: --survey needs --baseline")
        return 1

    # Rows proved equivalent or waived are settled and not planted again
    outcome = {}
    if not args.all:
        for row in picked:
            if row["result"] == "equivalent" or row["note"].startswith("waived:"):
                found = line_count(row)
                outcome[row["id"]] = (row["result"], "settled") if found == 1 else ("line gone", "")
    pending = [r for r in picked if r["id"] not in outcome]

    # Top-level benches take longest to build, and then the longest runs
    def cost(row):
        return (row["test"].startswith("top_"), baseline_seconds(args.baseline, row["test"]))
    pending.sort(key=cost, reverse=True)

    os.makedirs(args.logs, exist_ok=True)
    begin = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = []
        waiting = list(pending)
        while waiting:
            # A row starts once its unmutated test has passed, which the make
            # beside writes or, once that has ended, the row's job runs itself
            for row in list(waiting):
                state = baseline_state(args.baseline, row["test"])
                if state == "pass" or (state is None and not alive(args.beside)):
                    jobs.append(pool.submit(checked_run, row, args))
                    waiting.remove(row)
                elif state is not None:
                    outcome[row["id"]] = ("error", f"unmutated {row['test']} is not passing ({state})")
                    print(f"{row['id']} {row['test']:22} error     {outcome[row['id']][1]}", flush=True)
                    waiting.remove(row)
            if waiting:
                time.sleep(5)
        for job in concurrent.futures.as_completed(jobs):
            row, result, detail, seconds = job.result()
            outcome[row["id"]] = (result, detail)
            taken = f"{seconds:6.0f} s" if seconds is not None else "       "
            print(f"{row['id']} {row['test']:22} {result:9} {taken} {detail}", flush=True)

    # A survivor named in the known failures is reported but does not fail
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
                if result == "killed" and "fastest" in row:
                    row["test"] = row["fastest"][0]
                if result in ("no build", "line gone"):
                    row["note"] = f"retired, {result}"
                    retired.append(row)
                    continue
            kept.append(row)
        write_table(args.table, kept)
        if retired:
            write_table(args.retired, retired)

    # Counts of the whole selection
    counts = {"killed": 0, "proved equivalent": 0, "waived": 0, "known survivors": 0, "other": 0}
    for row in picked:
        result = outcome[row["id"]][0]
        if result == "killed":
            counts["killed"] += 1
        elif row["result"] == "equivalent" and result in ("survived", "equivalent"):
            counts["proved equivalent"] += 1
        elif row["note"].startswith("waived:") and result == "survived":
            counts["waived"] += 1
        elif result == "survived" and row["id"] in known:
            counts["known survivors"] += 1
        else:
            counts["other"] += 1
    summary = ", ".join(f"{count} {name}" for name, count in counts.items())
    print(f"mutants: {len(picked)} rows, {summary}, in {time.monotonic() - begin:.0f} s, logs in {args.logs}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
