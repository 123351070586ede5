"""Top-level tests of memory write errors, lost poison, quota changes and design review cases, one pytest test
per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def run(testcase):
    zci_runner.run_top("tb_top_review", testcase, HERE)


def test_memory_write_error():
    run("MemoryWriteErrorTest")


def test_memory_write_error_channel():
    run("MemoryWriteErrorChannelTest")


def test_eviction_write_error_sets():
    run("EvictionWriteErrorSetsTest")


def test_lost_poisoned_way():
    run("LostPoisonedWayTest")


def test_degraded_poison_clear():
    run("DegradedPoisonClearTest")


def test_poisoned_piece():
    run("PoisonedPieceTest")


def test_same_id_write_back():
    run("SameIdWriteBackTest")


def test_bypass_write_error():
    run("BypassWriteErrorTest")


def test_quota_change():
    run("QuotaChangeTest")


def test_interleave_off_quota():
    run("InterleaveOffQuotaTest")
