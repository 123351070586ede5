"""Build and run cocotb testbenches on Verilator."""

import os
from pathlib import Path
from xml.etree import ElementTree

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


def build(top, sources, name, extra_args=()):
    """Compile a Verilator model once per build folder name."""
    runner = get_runner("verilator")
    build_dir = BUILD_ROOT / name
    runner.build(
        sources=[str(s) for s in sources],
        hdl_toplevel=top,
        build_dir=str(build_dir),
        build_args=VERILATOR_ARGS + list(extra_args),
        timescale=("1ns", "1ps"),
        always=False,
    )
    return runner, build_dir


def run(top, sources, name, test_module, testcase=None, seed=1, test_dir=None, extra_env=None):
    """Run cocotb tests and return (tests, failures) from the results file."""
    runner, build_dir = build(top, sources, name)
    tag = testcase if isinstance(testcase, str) else "all"
    results = build_dir / f"results_{test_module}_{tag}.xml"
    if results.exists():
        results.unlink()
    runner.test(
        test_module=test_module,
        hdl_toplevel=top,
        testcase=testcase,
        seed=seed,
        build_dir=str(build_dir),
        test_dir=str(test_dir) if test_dir else str(build_dir),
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
