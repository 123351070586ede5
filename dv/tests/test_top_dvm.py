"""Top-level DVM tests, one pytest test per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def run(testcase):
    zci_runner.run_top("tb_top_dvm", testcase, HERE)


def test_dvm_message():
    run("DvmMessageTest")


def test_dvm_sync():
    run("DvmSyncTest")


def test_dvm_snoop_timeout():
    run("DvmSnoopTimeoutTest")


def test_dvm_random():
    run("DvmRandomTest")


def test_dvm_timeout():
    run("DvmTimeoutTest")


def test_dvm_wait_pause():
    run("DvmWaitPauseTest")


def test_dvm_pause_cap():
    run("DvmPauseCapTest")


def test_dvm_complete_order():
    run("DvmCompleteOrderTest")


def test_dvm_quarantine_sync():
    run("DvmQuarantineSyncTest")


def test_dvm_complete_barrier():
    run("DvmCompleteBarrierTest")


def test_dvm_lite_quarantine():
    run("DvmLiteQuarantineTest")
