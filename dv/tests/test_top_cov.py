"""Top-level tests of the functional bins left by the other tests, one pytest test per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def run(testcase):
    zci_runner.run_top("tb_top_cov", testcase, HERE)


def test_maintenance_bins():
    run("MaintenanceBinsTest")


def test_poisoned_shared_read():
    run("PoisonedSharedReadTest")


def test_degraded_write_bins():
    run("DegradedWriteBinsTest")


def test_degraded_miss_requester():
    run("DegradedMissRequesterTest")


def test_snoop_error_dataless():
    run("SnoopErrorDatalessTest")


def test_degraded_all_poisoned():
    run("DegradedAllPoisonedTest")
