"""Top-level tests of waits caused by the port itself, one pytest test per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def run(testcase):
    zci_runner.run_top("tb_top_waits", testcase, HERE)


def test_wdata_held_buffer():
    run("WdataHeldBufferTest")


def test_dvm_complete_behind_read():
    run("DvmCompleteBehindReadTest")


def test_dvm_complete_behind_two_reads():
    run("DvmCompleteBehindTwoReadsTest")


def test_barrier_behind_held_writes():
    run("BarrierBehindHeldWritesTest")


def test_barrier_ignored_fields():
    run("BarrierIgnoredFieldsTest")
