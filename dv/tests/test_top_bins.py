"""Top-level tests of request types against line states, one pytest test per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def run(testcase):
    zci_runner.run_top("tb_top_bins", testcase, HERE)


def test_cached_line_bins():
    run("CachedLineBinsTest")


def test_poisoned_line_bins():
    run("PoisonedLineBinsTest")


def test_clean_unique_bins():
    run("CleanUniqueBinsTest")


def test_degraded_set_bins():
    run("DegradedSetBinsTest")


def test_local_answer_codes():
    run("LocalAnswerCodesTest")


def test_snoop_protocol_code():
    run("SnoopProtocolCodeTest")


def test_all_ways_poisoned():
    run("AllWaysPoisonedTest")
