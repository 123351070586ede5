"""Top-level fault containment tests, one pytest test per cocotb test"""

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
    tests, failures = zci_runner.run("zci_tb_top", sources(), "top", "tb_top_faults", testcase=testcase,
                                     test_dir=HERE)
    assert tests == 1
    assert failures == 0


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
