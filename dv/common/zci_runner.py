"""Build and run cocotb testbenches on Verilator."""

import fcntl
import hashlib
import json
import os
import re
import subprocess
import sys
import time
from contextlib import contextmanager
from pathlib import Path
from xml.etree import ElementTree

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[2]
BUILD_ROOT = Path(os.environ.get("ZCI_BUILD", REPO / "build"))

VERILATOR_ARGS = [
    "--assert",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-O2",
]

# Count line and branch coverage when asked, for make coverage
COVERAGE = os.environ.get("ZCI_COVERAGE", "0") == "1"
if COVERAGE:
    VERILATOR_ARGS += ["--coverage-line"]

# Compile the C++ of a model on every core, because the other workers are
# mostly blocked on that model while it builds.
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("ZCI_BUILD_JOBS", os.cpu_count() or 4))


TRK_MODULES = ["zci_pkg", "zci_trk_pkg", "zci_rr_pick", "zci_excl", "zci_trk_entry_queue", "zci_trk_entry",
               "zci_trk_cam_line", "zci_trk_cam", "zci_trk_alloc", "zci_trk_lookup", "zci_trk_decide",
               "zci_trk_fanout", "zci_trk_mon", "zci_trk_snoop", "zci_trk_issue", "zci_trk_note",
               "zci_trk_flt", "zci_trk_events", "zci_trk_chain", "zci_trk"]


def trk_sources():
    """Sources of a tracker slice built alone, for its unit testbenches."""
    return [REPO / "rtl" / f"{name}.sv" for name in TRK_MODULES]


def read_filelist(name):
    """Return the source paths of an rtl or dv file list, relative to the repository."""
    path = REPO / name
    sources = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            sources += read_filelist(line[3:].strip())
        else:
            sources.append(REPO / line)
    return sources


@contextmanager
def locked(path):
    """Hold an exclusive lock on a file for the length of the block."""
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "a") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        try:
            yield
        finally:
            fcntl.flock(handle, fcntl.LOCK_UN)


def build_key(top, sources, args):
    """Hash everything a model depends on, so a finished model is never rebuilt."""
    digest = hashlib.sha256()
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True).stdout
    digest.update(json.dumps([top, list(args), version.strip()]).encode())
    for source in sources:
        digest.update(str(source).encode())
        digest.update(Path(source).read_bytes())
    return digest.hexdigest()


# Seconds this process has spent building models or waiting for them
build_seconds = 0.0


def build(top, sources, name, extra_args=()):
    """Compile a Verilator model once per build folder name.

    Parallel pytest workers share one model per name. The first one to take the
    lock builds it and the others wait, then find the stamp and skip the build.
    """
    global build_seconds
    start = time.monotonic()
    try:
        return build_locked(top, sources, name, extra_args)
    finally:
        build_seconds += time.monotonic() - start


def build_locked(top, sources, name, extra_args):
    runner = get_runner("verilator")
    build_dir = BUILD_ROOT / name
    args = VERILATOR_ARGS + list(extra_args)
    key = build_key(top, sources, args)
    stamp = build_dir / "model.stamp"
    failed = build_dir / "model.failed"
    session = os.environ.get("PYTEST_XDIST_TESTRUNUID", str(os.getpid()))
    with locked(BUILD_ROOT / f"{name}.lock"):
        if stamp.exists() and stamp.read_text() == key and (build_dir / top).exists():
            print(f"build: {name} is up to date")
            return runner, build_dir

        # Fail at once when another worker of this run saw the same build fail
        if failed.exists() and failed.read_text() == f"{key} {session}":
            raise RuntimeError(f"model {name} failed to build earlier in this run")

        print(f"build: {name} from {len(sources)} sources")
        start = time.monotonic()
        stamp.unlink(missing_ok=True)
        build_dir.mkdir(parents=True, exist_ok=True)

        # Name the sources relative to the build folder, because Verilator writes
        # the names into the C++ and a mutant copy of the repository then
        # produces the same C++ as the copy before it.
        file_list = build_dir / "sources.f"
        file_list.write_text("".join(f"{os.path.relpath(s, build_dir)}\n" for s in sources))
        try:
            runner.build(
                sources=[],
                hdl_toplevel=top,
                build_dir=str(build_dir),
                build_args=args + ["-f", str(file_list)],
                timescale=("1ns", "1ps"),
                always=True,
            )
        except BaseException:
            failed.write_text(f"{key} {session}")
            raise
        failed.unlink(missing_ok=True)
        stamp.write_text(key)

        # Log every build, so that a run shows each model was built once
        with open(BUILD_ROOT / "builds.log", "a") as log:
            log.write(f"{name} built in {time.monotonic() - start:.0f} s by process {os.getpid()}\n")
    return runner, build_dir


def run(top, sources, name, test_module, testcase=None, seed=1, test_dir=None, extra_env=None):
    """Run cocotb tests and return (tests, failures) from the results file.

    test_dir is the folder of the cocotb test module. Each run works in its own
    folder under the build, so runs that share a model never share files.
    """
    runner, build_dir = build(top, sources, name)
    if test_dir and str(test_dir) not in sys.path:
        sys.path.insert(0, str(test_dir))
    tag = testcase if isinstance(testcase, str) else "all"
    work = build_dir / "runs" / re.sub(r"[^\w.-]+", "_", f"{test_module}_{tag}")
    work.mkdir(parents=True, exist_ok=True)
    results = work / "results.xml"
    if results.exists():
        results.unlink()
    runner.test(
        test_module=test_module,
        hdl_toplevel=top,
        hdl_toplevel_lang="verilog",
        testcase=testcase,
        seed=seed,
        build_dir=str(build_dir),
        test_dir=str(work),
        results_xml=str(results),
        extra_env=extra_env or {},
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
    )
    if not results.exists():
        raise RuntimeError(f"simulation ended without a results file: {results}")
    tests = failures = 0
    for suite in ElementTree.parse(results).getroot().iter("testsuite"):
        for case in suite.iter("testcase"):
            tests += 1
            if case.find("failure") is not None or case.find("error") is not None:
                failures += 1
    if tests == 0:
        raise RuntimeError(f"no test ran in {test_module}")
    return tests, failures


TOP_BENCH = ["dv/tb/zci_tb_mem_delay.sv", "dv/tb/zci_tb_top.sv"]


def top_sources():
    """Sources of the top-level testbench: the simulation file list and the bench around zci_top."""
    return read_filelist("dv/sim.f") + [REPO / name for name in TOP_BENCH]


def run_top(test_module, testcase, test_dir):
    """Run one cocotb test of a top-level module on the shared top model, and fail unless it ran and passed."""
    print(f"running {testcase}")
    tests, failures = run("zci_tb_top", top_sources(), "top", test_module, testcase=testcase, test_dir=test_dir)
    assert tests == 1, f"{testcase}: {tests} cocotb tests ran, expected 1"
    assert failures == 0, f"{testcase} failed"
