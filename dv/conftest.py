"""Known issues from the README mark tests as expected failures."""

import re
from pathlib import Path

import pytest

README = Path(__file__).resolve().parents[1] / "README.md"
ROW = re.compile(r"^\|\s*`(test_[A-Za-z0-9_\[\]-]+)`\s*\|\s*(.+?)\s*\|\s*$")
TOP_TESTS = Path(__file__).resolve().parent / "tests"


def known_issues():
    issues = {}
    if README.exists():
        for line in README.read_text().splitlines():
            match = ROW.match(line)
            if match:
                issues[match.group(1)] = match.group(2)
    return issues


def pytest_collection_modifyitems(config, items):
    issues = known_issues()
    for item in items:
        reason = issues.get(item.name) or issues.get(item.originalname)
        if reason:
            item.add_marker(pytest.mark.xfail(reason=reason, strict=False))

    # Start one top-level test first, so that its worker builds the shared model
    # while the others run the unit tests, and queue the other top-level tests last.
    top = [item for item in items if item.path.parent == TOP_TESTS]
    rest = [item for item in items if item.path.parent != TOP_TESTS]
    items[:] = top[:1] + rest + top[1:]
