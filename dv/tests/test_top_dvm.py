"""Top-level DVM tests, one pytest test per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def sources():
    return zci_runner.read_filelist("dv/sim.f") + [
        zci_runner.REPO / "dv/tb/zci_tb_mem_delay.sv",
        zci_runner.REPO / "dv/tb/zci_tb_top.sv",
    ]


def run(testcase):
    print(f"running {testcase}")
    tests, failures = zci_runner.run("zci_tb_top", sources(), "top", "tb_top_dvm", testcase=testcase,
                                     test_dir=HERE)
    assert tests == 1
    assert failures == 0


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
