"""Exclusive monitor unit test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
import zci_runner  # noqa: E402


def test_excl():
    rtl = zci_runner.REPO / "rtl"
    sources = [rtl / "zci_pkg.sv", rtl / "zci_excl.sv"]
    tests, failures = zci_runner.run("zci_excl", sources, "unit_excl", "tb_excl", test_dir=HERE)
    print(f"zci_excl: {tests} tests, {failures} failures")
    assert tests == 11
    assert failures == 0
