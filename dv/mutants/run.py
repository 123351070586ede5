#!/usr/bin/env python3
"""Run every mutant in the table against the unit test named for it."""

import argparse
import difflib
import os
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv/mutants/mutants.tsv"
COLUMNS = ["id", "file", "line", "unit", "kind", "operator", "old", "new", "test", "status", "waiver"]
PENDING = "pending: unit tests not passing"
SEARCH_WINDOW = 40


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
    for folder in ("rtl", "dv"):
        shutil.copytree(REPO / folder, destination / folder, ignore=ignore)


def model_built(folder):
    return any(item.is_file() and os.access(item, os.X_OK) and not item.suffix
               for item in folder.iterdir())


def run_group(command, cwd, env, timeout):
    """Run a command in its own process group, and end the whole group on a time-out."""
    process = subprocess.Popen(command, cwd=cwd, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.PIPE, text=True, start_new_session=True)
    try:
        stdout, stderr = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None
    return subprocess.CompletedProcess(command, process.returncode, stdout, stderr)


def run_tests(copy, build, tests, timeout):
    """Run pytest on a copy and return (passed, built, seconds, log tail)."""
    env = dict(os.environ, ZCI_BUILD=str(build), PYTHONDONTWRITEBYTECODE="1")
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "--runxfail"]
    start = time.monotonic()
    result = run_group(command + tests.split(), copy, env, timeout)
    if result is None:
        return None, True, time.monotonic() - start, "wall-clock time-out"
    (build / "pytest.log").write_text(result.stdout + result.stderr)

    # Count a build only if every model the tests asked for was linked
    models = [folder for folder in build.iterdir() if folder.is_dir()]
    built = bool(models) and all(model_built(folder) for folder in models)
    tail = (result.stdout.strip().splitlines() or [""])[-1]
    return result.returncode == 0, built, time.monotonic() - start, tail


def clean_check(test, root, timeout):
    name = "clean_" + test.replace("/", "_").replace("::", "_").replace(" ", "+")
    copy, build = root / name / "repo", root / name / "build"
    copy_repo(copy)
    build.mkdir(parents=True, exist_ok=True)
    passed, built, seconds, tail = run_tests(copy, build, test, timeout)
    print(f"mutants: clean {test}: {'pass' if passed else 'FAIL'} in {seconds:.0f} s ({tail})",
          flush=True)
    return bool(passed)


def table_version(file):
    """Return the lines of an RTL file as they were when the table last changed."""
    def git(*command):
        return subprocess.run(["git", *command], cwd=REPO, capture_output=True, text=True)
    commit = git("log", "-1", "--format=%H", "--", str(TABLE.relative_to(REPO))).stdout.strip()
    shown = git("show", f"{commit}:{file}") if commit else None
    if not shown or shown.returncode != 0:
        return None
    return [line.strip() for line in shown.stdout.splitlines()]


def find_line(row, current):
    """Follow the drawn line through later edits, or return None if it is gone."""
    number = int(row["line"]) - 1
    if number < len(current) and row["old"] in current[number]:
        return number

    # Map the line through the diff when the drawn version is in git
    drawn = table_version(row["file"])
    if drawn and number < len(drawn) and row["old"] in drawn[number]:
        matcher = difflib.SequenceMatcher(None, drawn, current, autojunk=False)
        for old_start, new_start, size in matcher.get_matching_blocks():
            if old_start <= number < old_start + size:
                return new_start + number - old_start
        return None

    # Otherwise take the nearest copy of the text, because the file was not yet committed
    nearby = [index for index, line in enumerate(current)
              if row["old"] in line and abs(index - number) <= SEARCH_WINDOW]
    return min(nearby, key=lambda index: abs(index - number)) if nearby else None


def run_mutant(row, root, timeout):
    work = root / row["id"]
    copy, build = work / "repo", work / "build"
    copy_repo(copy)
    build.mkdir(parents=True, exist_ok=True)

    # Keep the clean sources of this copy for an equivalence proof
    proof = REPO / "dv/mutants/eqy" / f"{row['id']}.eqy"
    gold = work / "gold"
    if proof.exists():
        shutil.rmtree(gold, ignore_errors=True)
        shutil.copytree(copy / "rtl", gold / "rtl")
        shutil.copytree(copy / "dv/mutants/eqy", gold / "dv/mutants/eqy")

    # Apply the one-line change
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = find_line(row, [line.strip() for line in lines])
    if number is None:
        return "line gone", 0.0, ""
    if number != int(row["line"]) - 1:
        print(f"mutants: {row['id']} line {row['line']} has moved to {number + 1}", flush=True)
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))

    passed, built, seconds, tail = run_tests(copy, build, row["test"], timeout)
    if passed is None:
        status = "timeout"
    elif not built:
        status = "no-build"
    else:
        status = "survived" if passed else "killed"

    # Try the equivalence proof kept for a survivor
    if status == "survived" and proof.exists():
        script = work / proof.name
        script.write_text(proof.read_text().format(gold=gold, gate=copy))
        shutil.rmtree(work / proof.stem, ignore_errors=True)
        env = dict(os.environ, TMPDIR="/tmp")
        result = run_group(["eqy", "-j", "2", "-f", script.name], work, env, timeout)
        if result is not None:
            (work / "eqy.log").write_text(result.stdout + result.stderr)
            if result.returncode == 0:
                status = "equivalent (eqy)"
            tail = (result.stdout.strip().splitlines() or [""])[-1]
    if status in ("killed", "survived", "equivalent (eqy)"):
        shutil.rmtree(copy)
        shutil.rmtree(gold, ignore_errors=True)
    return status, seconds, tail


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--only", nargs="*", help="mutant ids to run")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit per run, s")
    parser.add_argument("--update", action="store_true", help="write results into the table")
    parser.add_argument("--no-clean", action="store_true",
                        help="skip the clean runs, for tests already seen to pass")
    args = parser.parse_args()

    root = Path(os.environ.get("ZCI_BUILD", REPO / "build")) / "mutants"
    root.mkdir(parents=True, exist_ok=True)
    rows = read_table()
    chosen = [row for row in rows if not args.only or row["id"] in args.only]
    print(f"mutants: {len(chosen)} rows, {args.jobs} jobs, build folder {root}", flush=True)

    # Check the named tests on the clean design
    tests = sorted({row["test"] for row in chosen})
    if args.no_clean:
        clean = dict.fromkeys(tests, True)
    else:
        with ThreadPoolExecutor(args.jobs) as pool:
            clean = dict(zip(tests, pool.map(lambda t: clean_check(t, root, args.timeout), tests)))

    # Run each mutant whose test passes clean
    def job(row):
        if not clean[row["test"]]:
            row["status"] = PENDING
        else:
            row["status"], seconds, tail = run_mutant(row, root, args.timeout)
            print(f"mutants: {row['id']} {row['file']}:{row['line']} {row['status']} "
                  f"in {seconds:.0f} s ({tail})", flush=True)
        return row

    with ThreadPoolExecutor(args.jobs) as pool:
        list(pool.map(job, chosen))

    # Report
    write_table(root / "results.tsv", rows)
    if args.update:
        write_table(TABLE, rows)
    count = {name: sum(row["status"] == name for row in chosen)
             for name in ("killed", "survived", "equivalent (eqy)", "no-build", "line gone",
                          "timeout", PENDING)}
    for row in chosen:
        if row["status"] not in ("killed",):
            waiver = f" (waived: {row['waiver']})" if row["waiver"] else ""
            print(f"mutants: {row['id']} {row['unit']} {row['status']}{waiver}")
    print(f"mutants: {count['equivalent (eqy)']} proved equivalent, {count['no-build']} no-build, "
          f"{count['line gone']} line gone, {count['timeout']} timeout, {count[PENDING]} pending")
    print(f"{count['killed']} killed, {count['survived']} survived")
    unwaived = [row["id"] for row in chosen if row["status"] == "survived" and not row["waiver"]]
    if unwaived:
        print(f"mutants: unwaived survivors: {' '.join(unwaived)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
