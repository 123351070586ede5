"""Top-level tests, one pytest test per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def run(testcase):
    zci_runner.run_top("tb_top", testcase, HERE)


def test_read_shared():
    run("ReadSharedTest")


def test_read_unique():
    run("ReadUniqueTest")


def test_write_back():
    run("WriteBackTest")


def test_lite():
    run("LiteTest")


def test_error_response():
    run("ErrorResponseTest")


def test_random():
    run("RandomTest")


def test_fixed_write_id():
    run("FixedWriteIdTest")


def test_reset():
    run("ResetTest")


def test_crossed_id():
    run("CrossedIdTest")


def test_write_back_snoop():
    run("WriteBackSnoopTest")


def test_write_evict_snoop():
    run("WriteEvictSnoopTest")


def test_write_clean_open_b():
    run("WriteCleanOpenBTest")


def test_held_memory_write():
    run("HeldMemoryWriteTest")


def test_latency():
    run("LatencyTest")
