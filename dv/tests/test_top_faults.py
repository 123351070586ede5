"""Top-level fault containment tests, one pytest test per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def run(testcase):
    zci_runner.run_top("tb_top_faults", testcase, HERE)


def test_timeout_quarantine():
    run("TimeoutQuarantineTest")


def test_snoop_timeout_dirty_line():
    run("SnoopTimeoutDirtyLineTest")


def test_write_back_no_wdata():
    run("WriteBackNoWdataTest")


def test_write_unique_no_wdata():
    run("WriteUniqueNoWdataTest")


def test_quarantined_dirty_read():
    run("QuarantinedDirtyReadTest")


def test_containment_ace():
    run("ContainmentAceTest")


def test_containment_lite():
    run("ContainmentLiteTest")


def test_software_quarantine():
    run("SoftwareQuarantineTest")


def test_dropped_cr():
    run("DroppedCrTest")


def test_late_ack():
    run("LateAckTest")


def test_quarantine_offered_snoop():
    run("QuarantineOfferedSnoopTest")
