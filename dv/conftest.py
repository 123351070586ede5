"""Known issues from the README mark tests as expected failures."""

import re
import sys
from pathlib import Path

import pytest

README = Path(__file__).resolve().parents[1] / "README.md"
ROW = re.compile(r"^\|\s*`(test_[A-Za-z0-9_\[\]-]+)`\s*\|\s*(.+?)\s*\|\s*$")
TOP_TESTS = Path(__file__).resolve().parent / "tests"
UNIT_TESTS = Path(__file__).resolve().parent / "units"
DURATIONS = Path(__file__).resolve().parent / "test_durations.txt"


def known_issues():
    issues = {}
    if README.exists():
        for line in README.read_text().splitlines():
            match = ROW.match(line)
            if match:
                issues[match.group(1)] = match.group(2)
    return issues


def durations():
    """Return the last measured seconds of each test, from the generated table."""
    table = {}
    if DURATIONS.exists():
        for line in DURATIONS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                seconds, nodeid = line.split(maxsplit=1)
                table[nodeid] = float(seconds)
    return table


def model_of(item):
    """Name the model group of a test: the top level, a unit folder, or none."""
    if item.path.parent == TOP_TESTS:
        return "top"
    if item.path.parent.parent == UNIT_TESTS:
        return item.path.parent.name
    return None


def pytest_collection_modifyitems(config, items):
    issues = known_issues()
    for item in items:
        reason = issues.get(item.name) or issues.get(item.originalname)
        if reason:
            item.add_marker(pytest.mark.xfail(reason=reason, strict=False))

    # Sort each group longest first, by the table when it has the test
    seconds = durations()
    items.sort(key=lambda item: -seconds.get(item.nodeid, 0.0))

    # Start the first test of every model at once, the top level first and
    # then the units with the most test time, so that the models build side
    # by side. Each is paired with a test that needs no model, which a worker
    # queues behind it. Then come the other tests without a model, the other
    # unit tests, and the top-level tests last, because they wait for the
    # longest build.
    leaders, plain, units, top = {}, [], [], []
    work = {}
    for item in items:
        model = model_of(item)
        work[model] = work.get(model, 0.0) + seconds.get(item.nodeid, 0.0)
        if model is None:
            plain.append(item)
        elif model not in leaders:
            leaders[model] = item
        else:
            (top if model == "top" else units).append(item)
    first = sorted(leaders.values(), key=lambda item: (model_of(item) != "top", -work[model_of(item)]))
    paired = []
    for leader in first:
        paired.append(leader)
        if plain:
            paired.append(plain.pop(0))
    items[:] = paired + plain + units + top


@pytest.hookimpl(wrapper=True)
def pytest_runtest_call(item):
    # Record the time a test spent building or waiting for its model, which
    # the duration table leaves out
    runner = sys.modules.get("zci_runner")
    before = runner.build_seconds if runner else 0.0
    try:
        return (yield)
    finally:
        runner = sys.modules.get("zci_runner")
        if runner:
            item.user_properties.append(("build_seconds", f"{runner.build_seconds - before:.1f}"))
