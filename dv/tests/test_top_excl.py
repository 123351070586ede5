"""Top-level exclusive access tests, one pytest test per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def run(testcase):
    zci_runner.run_top("tb_top_excl", testcase, HERE)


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
