"""Known issues from the README mark tests as expected failures."""

import re
from pathlib import Path

import pytest

README = Path(__file__).resolve().parents[1] / "README.md"
ROW = re.compile(r"^\|\s*`(test_[A-Za-z0-9_\[\]-]+)`\s*\|\s*(.+?)\s*\|\s*$")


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
