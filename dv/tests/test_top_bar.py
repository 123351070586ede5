"""Top-level barrier tests, one pytest test per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def run(testcase):
    zci_runner.run_top("tb_top_bar", testcase, HERE)


def test_barrier_basic():
    run("BarrierBasicTest")


def test_barrier_decode():
    run("BarrierDecodeTest")


def test_barrier_held_memory():
    run("BarrierHeldMemoryTest")


def test_barrier_write_back_cross():
    run("BarrierWriteBackCrossTest")


def test_barrier_reserved_tracker():
    run("BarrierReservedTrackerTest")


def test_barrier_flag():
    run("BarrierFlagTest")


def test_lite_barrier():
    run("LiteBarrierTest")


def test_barrier_pairing():
    run("BarrierPairingTest")


def test_barrier_collecting_write():
    run("BarrierCollectingWriteTest")


def test_lite_read_barrier():
    run("LiteReadBarrierTest")


def test_barrier_quarantine():
    run("BarrierQuarantineTest")


def test_barrier_dvm():
    run("BarrierDvmTest")


def test_random_barrier():
    run("RandomBarrierTest")


def test_random_mix():
    run("RandomMixTest")


def test_random_flow_mix():
    run("RandomFlowMixTest")
