"""Top-level tests of behaviour found by reasoning, one pytest test per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def run(testcase):
    zci_runner.run_top("tb_top_reason", testcase, HERE)


def test_late_snoop_logged():
    run("LateSnoopLoggedTest")


def test_held_response_containment():
    run("HeldResponseContainmentTest")


def test_lone_barrier_halves():
    run("LoneBarrierHalvesTest")


def test_degraded_requester_timeout():
    run("DegradedRequesterTimeoutTest")


def test_quarantine_bins():
    run("QuarantineBinsTest")


def test_degraded_clear_window():
    run("DegradedClearWindowTest")


def test_lost_poisoned_set():
    run("LostPoisonedSetTest")
