"""Top-level exclusive access tests, one pytest test per cocotb test"""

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
    tests, failures = zci_runner.run("zci_tb_top", sources(), "top", "tb_top_excl", testcase=testcase,
                                     test_dir=HERE)
    assert tests == 1
    assert failures == 0


def test_exclusive_race():
    run("ExclusiveRaceTest")


def test_lite_exclusive_pair():
    run("LiteExclusivePairTest")


def test_monitor_replacement():
    run("MonitorReplacementTest")


def test_exclusive_cross_line():
    run("ExclusiveCrossLineTest")


def test_exclusive_read_once():
    run("ExclusiveReadOnceTest")


def test_monitor_clear():
    run("MonitorClearTest")


def test_quarantine_monitor():
    run("QuarantineMonitorTest")


def test_exclusive_counter():
    run("ExclusiveCounterTest")
