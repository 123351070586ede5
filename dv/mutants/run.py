#!/usr/bin/env python3
"""Run every mutant in the table against the unit test named for it."""

import argparse
import difflib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path
from xml.etree import ElementTree

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv/mutants/mutants.tsv"
COLUMNS = ["id", "file", "line", "unit", "kind", "operator", "old", "new", "test", "status", "waiver"]
MAX_WAIVED = 2

# Results that match a table status, and results that mean the row could not run
SETTLED = ("killed", "survived", "equivalent (eqy)")
BUILD_ALLOWANCE = 1800
NO_RUN = ("not run", "no-build", "line gone", "timeout", "not applied")

# The line cocotb logs for a failed test, which ends a mutant's run at once
COCOTB_FAILED = re.compile(r"cocotb\.regression\s+(\S+) failed(:|$)")
ANSI = re.compile(r"\x1b\[[0-9;]*m")


def read_table():
    lines = TABLE.read_text().splitlines()
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line.strip()]


def write_table(path, rows):
    out = ["\t".join(COLUMNS)] + ["\t".join(row.get(c, "") for c in COLUMNS) for row in rows]
    path.write_text("\n".join(out) + "\n")


def copy_repo(destination):
    """Copy the sources a unit test needs, leaving out caches and the known-issue list."""
    if destination.exists():
        shutil.rmtree(destination)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc", "sim_build")
    for folder in ("rtl", "dv", "sw"):
        shutil.copytree(REPO / folder, destination / folder, ignore=ignore)


def run_group(command, cwd, env, timeout, stop=None):
    """Run a command in its own process group and return (exit code, output).

    The whole group is ended on a time-out, with None for the exit code, or at
    the first output line that stop matches, with "stopped".
    """
    process = subprocess.Popen(command, cwd=cwd, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace",
                               start_new_session=True)
    lines = []
    matched = threading.Event()

    # Read the output as it comes, to stop at a matching line
    def read():
        for line in process.stdout:
            lines.append(line)
            if stop and not matched.is_set() and stop(line):
                matched.set()
                os.killpg(process.pid, signal.SIGKILL)

    reader = threading.Thread(target=read, daemon=True)
    reader.start()
    try:
        process.wait(timeout=timeout)
        code = "stopped" if matched.is_set() else process.returncode
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        code = None
    reader.join()
    return code, "".join(lines)


def first_failure(line):
    return COCOTB_FAILED.search(ANSI.sub("", line)) is not None


def run_tests(copy, build, test, timeout, build_jobs, stop_at_failure=False):
    """Run one unit test on a copy and return (passed, built, seconds, log tail).

    With stop_at_failure the run ends at the first failing pytest or cocotb
    test, which is all a mutant needs to count as killed.
    """
    env = dict(os.environ, ZCI_BUILD=str(build), ZCI_BUILD_JOBS=str(build_jobs),
               PYTHONDONTWRITEBYTECODE="1")
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "--runxfail"]
    if stop_at_failure:
        command += ["-x", "-s"]
    start = time.monotonic()
    code, output = run_group(command + [test], copy, env, timeout,
                             first_failure if stop_at_failure else None)
    seconds = time.monotonic() - start
    (build / "pytest.log").write_text(output)

    # Count a build only if every model the test asked for was finished
    models = [folder for folder in build.iterdir() if folder.is_dir()]
    built = bool(models) and all((folder / "model.stamp").exists() for folder in models)
    if code is None:
        return None, built, seconds, "wall-clock time-out"
    if code == "stopped":
        failed = [COCOTB_FAILED.search(ANSI.sub("", line)).group(1)
                  for line in output.splitlines() if first_failure(line)]
        return False, built, seconds, f"stopped when {failed[0]} failed"
    tail = (output.strip().splitlines() or [""])[-1]
    return code == 0, built, seconds, tail


def test_key(test):
    """Turn a pytest node id into (dotted module, test name)."""
    path, _, name = test.partition("::")
    return path.removesuffix(".py").replace("/", "."), name


def read_results(path):
    """Return the outcome of every test in a JUnit file written by pytest."""
    outcomes = {}
    for case in ElementTree.parse(path).getroot().iter("testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            outcome = "failed"
        elif case.find("skipped") is not None:
            outcome = case.find("skipped").get("type", "skipped").removeprefix("pytest.")
        else:
            outcome = "passed"
        key = (case.get("classname", ""), case.get("name", ""))
        outcomes[key] = (outcome, float(case.get("time", 0)))
    return outcomes


def outcome_of(test, outcomes):
    """Return the outcome of one test, or of every test in a module named without a test."""
    module, name = test_key(test)
    found = [outcome for (classname, case), outcome in outcomes.items()
             if classname and module.endswith(classname) and (not name or case == name)]
    if not found:
        return "missing from the test results", 0.0
    seconds = sum(time for _, time in found)
    failed = [result for result, _ in found if result != "passed"]
    return (failed[0] if failed else "passed"), seconds


def clean_check(test, root, timeout, build_jobs):
    name = "clean_" + test.replace("/", "_").replace("::", "_")
    copy, build = root / name / "repo", root / name / "build"
    copy_repo(copy)
    build.mkdir(parents=True, exist_ok=True)
    passed, built, seconds, tail = run_tests(copy, build, test, timeout, build_jobs)
    outcome = "passed" if passed else "timed out" if passed is None else "failed"
    print(f"mutants: clean {test} {outcome} in {seconds:.0f} s ({tail})", flush=True)
    return outcome, seconds


def table_version(file):
    """Return the lines of an RTL file as they were when the table last changed."""
    def git(*command):
        return subprocess.run(["git", *command], cwd=REPO, capture_output=True, text=True)
    try:
        commit = git("log", "-1", "--format=%H", "--", str(TABLE.relative_to(REPO))).stdout.strip()
        shown = git("show", f"{commit}:{file}") if commit else None
    except OSError:
        return None
    if not shown or shown.returncode != 0:
        return None
    return [line.strip() for line in shown.stdout.splitlines()]


def expected_position(row, current):
    """Map the drawn line number through the edits made since the table last changed."""
    number = int(row["line"]) - 1
    drawn = table_version(row["file"])
    if not drawn or number >= len(drawn) or drawn[number] != row["old"]:
        return number
    matcher = difflib.SequenceMatcher(None, drawn, current, autojunk=False)
    best = None
    for old_start, new_start, size in matcher.get_matching_blocks():
        if size == 0:
            continue
        if old_start <= number < old_start + size:
            return new_start + number - old_start
        distance = min(abs(number - old_start), abs(number - (old_start + size - 1)))
        if best is None or distance < best[0]:
            best = (distance, new_start + number - old_start)
    return best[1] if best else number


def find_line(row, current):
    """Follow the drawn line through later edits, or return None if its text is gone.

    The line is the nearest copy of the old text to where the diff puts it, so a
    line that only moved is found anywhere in the file. A line whose text was
    edited counts as gone, because the drawn fault no longer applies to it.
    """
    number = int(row["line"]) - 1
    old = row["old"]
    if number < len(current) and current[number] == old:
        return number
    copies = [index for index, line in enumerate(current) if line == old]
    if not copies:
        copies = [index for index, line in enumerate(current) if old in line]
    if not copies:
        return None
    anchor = expected_position(row, current)
    return min(copies, key=lambda index: abs(index - anchor))


def run_mutant(row, root, timeout, build_jobs):
    """Apply one mutant to a copy, run its test and return (status, seconds, detail)."""
    work = root / row["id"]
    copy, build = work / "repo", work / "build"
    copy_repo(copy)
    if build.exists():
        shutil.rmtree(build)
    build.mkdir(parents=True)

    # Keep the clean sources of this copy for an equivalence proof
    proof = REPO / "dv/mutants/eqy" / f"{row['id']}.eqy"
    gold = work / "gold"
    if proof.exists():
        shutil.rmtree(gold, ignore_errors=True)
        shutil.copytree(copy / "rtl", gold / "rtl")
        shutil.copytree(copy / "dv/mutants/eqy", gold / "dv/mutants/eqy")

    # Apply the one-line change
    path = copy / row["file"]
    if not path.exists():
        return "line gone", 0.0, f"{row['file']} no longer exists"
    lines = path.read_text().splitlines(keepends=True)
    number = find_line(row, [line.strip() for line in lines])
    if number is None:
        return "line gone", 0.0, f"no line of {row['file']} reads `{row['old']}`"
    moved = f"line {row['line']} is now {number + 1}, " if number != int(row["line"]) - 1 else ""
    changed = lines[number].replace(row["old"], row["new"], 1)
    if changed == lines[number]:
        return "not applied", 0.0, f"{moved}the new text equals the old"
    lines[number] = changed
    path.write_text("".join(lines))

    passed, built, seconds, tail = run_tests(copy, build, row["test"], timeout, build_jobs,
                                             stop_at_failure=True)
    if passed is None:
        status = "timeout"
    elif not built:
        status, tail = "no-build", f"the model did not build, see {build / 'pytest.log'}"
    else:
        status = "survived" if passed else "killed"

    # Try the equivalence proof kept for a survivor
    if status == "survived" and proof.exists():
        script = work / proof.name
        script.write_text(proof.read_text().format(gold=gold, gate=copy))
        shutil.rmtree(work / proof.stem, ignore_errors=True)
        env = dict(os.environ, TMPDIR="/tmp")
        code, output = run_group(["eqy", "-j", "2", "-f", script.name], work, env, timeout)
        (work / "eqy.log").write_text(output)
        if code == 0:
            status = "equivalent (eqy)"
        tail = "eqy " + ("timed out" if code is None else (output.strip().splitlines() or [""])[-1])
    if status in SETTLED:
        shutil.rmtree(copy)
        shutil.rmtree(gold, ignore_errors=True)
    return status, seconds, moved + tail


def verdict(row):
    """Compare a row's result with the table and return an error, or None when it matches."""
    status, expected = row["result"], row["status"]
    if status.startswith(NO_RUN):
        return f"could not run ({status})"
    if status == "survived" and not row["waiver"]:
        return "survived with no waiver"
    if expected and status != expected:
        return f"{status}, but the table says {expected}"
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2,
                        help="mutants run at once")
    parser.add_argument("--only", nargs="*", help="mutant ids to run")
    parser.add_argument("--units", nargs="*", help="units whose rows run")
    parser.add_argument("--passed", type=Path,
                        help="JUnit file of a test run, in place of the clean runs")
    parser.add_argument("--timeout", type=int, default=2400,
                        help="wall-clock limit per run, s, at most five times the clean run")
    parser.add_argument("--update", action="store_true", help="write results into the table")
    args = parser.parse_args()

    root = Path(os.environ.get("ZCI_BUILD", REPO / "build")) / "mutants"
    root.mkdir(parents=True, exist_ok=True)
    rows = read_table()
    chosen = [row for row in rows
              if (not args.only or row["id"] in args.only)
              and (not args.units or row["unit"] in args.units)]
    jobs = max(1, args.jobs)
    build_jobs = max(1, (os.cpu_count() or 2) // jobs)
    print(f"mutants: {len(chosen)} rows, {jobs} at once, build folder {root}", flush=True)

    # Compile the models through ccache, because a mutant changes few of the
    # C++ files that Verilator writes for its unit
    if shutil.which("ccache"):
        os.environ["OBJCACHE"] = "ccache"
        print("mutants: compiling through ccache", flush=True)
    else:
        print("mutants: ccache not found, so every model compiles in full", flush=True)

    # Check each unit's own tests, from the test run or on a clean copy
    tests = sorted({row["test"] for row in chosen})
    if args.passed:
        if not args.passed.exists():
            print(f"mutants: no test results at {args.passed}")
            return 1
        outcomes = read_results(args.passed)
        clean = {test: outcome_of(test, outcomes) for test in tests}
        for test, (outcome, seconds) in clean.items():
            print(f"mutants: {test} {outcome} in the test run ({seconds:.0f} s)", flush=True)
    else:
        with ThreadPoolExecutor(jobs) as pool:
            found = pool.map(lambda t: clean_check(t, root, args.timeout, build_jobs), tests)
            clean = dict(zip(tests, found))
    units = {}
    for row in chosen:
        units.setdefault(row["unit"], set()).add(row["test"])
    failing = {unit: sorted(t for t in unit_tests if clean[t][0] != "passed")
               for unit, unit_tests in units.items()}
    for unit in sorted(units):
        if failing[unit]:
            names = ", ".join(f"{test} {clean[test][0]}" for test in failing[unit])
            print(f"mutants: {unit} not run, because its own tests do not pass: {names}")

    # Run the mutants of every unit whose tests pass, longest tests first
    def job(row):
        if failing[row["unit"]]:
            row["result"], row["detail"] = "not run", "its unit's own tests do not pass"
            return row
        print(f"mutants: {row['id']} {row['file']}:{row['line']} {row['operator']} started",
              flush=True)
        # Allow five times the clean run, and at least the time a loaded machine needs to
        # build the unit model again, because the clean time may not include that build
        limit = min(args.timeout, max(BUILD_ALLOWANCE, 5 * clean[row["test"]][1]))
        row["result"], seconds, row["detail"] = run_mutant(row, root, limit, build_jobs)
        print(f"mutants: {row['id']} {row['unit']} {row['result']} in {seconds:.0f} s "
              f"({row['detail']})", flush=True)
        return row

    # Start the first row of each test before the other rows of that test, and
    # the first of each unit folder before the other tests there, which share
    # or may share its model. Those wait until it is done and then compile
    # mostly from the ccache entries of its model.
    start = time.monotonic()
    order = sorted(chosen, key=lambda row: -clean[row["test"]][1])
    leaders, folder_leaders = {}, {}
    for row in order:
        leaders.setdefault(row["test"], row["id"])
        folder_leaders.setdefault(Path(row["test"].split("::")[0]).parent, row["id"])
    pending = ([row for row in order if leaders[row["test"]] == row["id"]]
               + [row for row in order if leaders[row["test"]] != row["id"]])
    done = set()
    turn = threading.Condition()

    def ready(row):
        folder_leader = folder_leaders[Path(row["test"].split("::")[0]).parent]
        if row["id"] == folder_leader:
            return True
        if row["id"] == leaders[row["test"]]:
            return folder_leader in done
        return leaders[row["test"]] in done

    def worker():
        while True:
            with turn:
                while pending and not any(ready(row) for row in pending):
                    turn.wait()
                if not pending:
                    return
                row = next(row for row in pending if ready(row))
                pending.remove(row)
            try:
                job(row)
            finally:
                with turn:
                    done.add(row["id"])
                    turn.notify_all()

    with ThreadPoolExecutor(jobs) as pool:
        for running in [pool.submit(worker) for _ in range(jobs)]:
            running.result()
    print(f"mutants: all rows done in {time.monotonic() - start:.0f} s", flush=True)

    # Compare with the table
    errors = [(row, verdict(row)) for row in chosen]
    for row, error in errors:
        if error:
            print(f"mutants: {row['id']} {row['unit']} {row['file']}:{row['line']} {error}: "
                  f"{row['detail']}")
            if row["result"] == "line gone":
                print(f"mutants: {row['id']} its line is gone, so the row leaves the table")
            if row["result"] == "no-build":
                print(f"mutants: {row['id']} does not build, so the row leaves the table")
    waived = [row["id"] for row in rows if row["waiver"]]
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} rows are waived ({' '.join(waived)}), at most {MAX_WAIVED} may be")

    # Report by result and write the results
    for name in SETTLED + NO_RUN:
        ids = [row["id"] for row in chosen if row["result"] == name]
        if ids:
            print(f"mutants: {len(ids)} {name}: {' '.join(ids)}")
    results = [dict(row, status=row["result"]) if "result" in row else row for row in rows]
    write_table(root / "results.tsv", results)
    if args.update:
        write_table(TABLE, [dict(row, status=row["result"])
                            if row.get("result") in SETTLED else row for row in rows])
    failed = sum(1 for _, error in errors if error)
    print(f"mutants: {len(chosen) - failed} passed, {failed} failed")
    return 1 if failed or len(waived) > MAX_WAIVED else 0


if __name__ == "__main__":
    sys.exit(main())
