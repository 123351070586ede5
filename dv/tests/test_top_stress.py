"""Top-level stress tests, one pytest test per cocotb test"""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402

SEED_VARIABLE = "ZCI_STRESS_SEED"


def sources():
    return zci_runner.read_filelist("dv/sim.f") + [
        zci_runner.REPO / "dv/tb/zci_tb_mem_delay.sv",
        zci_runner.REPO / "dv/tb/zci_tb_top.sv",
    ]


def run(testcase):
    # Pass a seed given in the environment on to the test, which uses its own seed otherwise
    seed = os.environ.get(SEED_VARIABLE)
    print(f"running {testcase}" + (f" with seed {seed}" if seed else " with its default seed"))
    tests, failures = zci_runner.run("zci_tb_top", sources(), "top", "tb_top_stress", testcase=testcase,
                                     test_dir=HERE, extra_env={SEED_VARIABLE: seed} if seed else None)
    assert tests == 1
    assert failures == 0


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
