"""More top-level tests, one pytest test per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def run(testcase):
    zci_runner.run_top("tb_top_more", testcase, HERE)


def test_throughput():
    run("ThroughputTest")


def test_victim_race():
    run("VictimRaceTest")


def test_victim_race_directed():
    run("VictimRaceDirectedTest")


def test_readonce_after_clean_share():
    run("ReadOnceAfterCleanShareTest")


def test_reserved_trackers():
    run("ReservedTrackerTest")


def test_snoop_timeout():
    run("SnoopTimeoutTest")


def test_ready_in_init():
    run("ReadyInInitTest")
