"""Top-level stress tests, one pytest test per cocotb test"""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def run(testcase):
    # Name the seed, which the simulation takes from ZCI_STRESS_SEED or else from the test's default
    seed = os.environ.get("ZCI_STRESS_SEED")
    print(f"{testcase}: seed {seed if seed else 'of the test'}")
    zci_runner.run_top("tb_top_stress", testcase, HERE)


def test_same_line_stress():
    run("SameLineStressTest")


def test_set_conflict_stress():
    run("SetConflictStressTest")


def test_allocation_pressure():
    run("AllocationPressureTest")


def test_snoop_race_stress():
    run("SnoopRaceStressTest")


def test_memory_delay_stress():
    run("MemoryDelayStressTest")
