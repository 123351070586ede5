"""Top-level tests of design review cases first tested in the units, one pytest test per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def run(testcase):
    zci_runner.run_top("tb_top_findings", testcase, HERE)


def test_disabled_barrier():
    run("DisabledBarrierTest")


def test_disabled_dvm():
    run("DisabledDvmTest")


def test_monitor_refill():
    run("MonitorRefillTest")


def test_failed_exclusive_upgrade():
    run("FailedExclusiveUpgradeTest")
