"""Top-level tests of the coherent flows, one pytest test per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def run(testcase):
    zci_runner.run_top("tb_top_flows", testcase, HERE)


def test_clean_unique_race():
    run("CleanUniqueRaceTest")


def test_clean_on_share_upgrade():
    run("CleanOnShareUpgradeTest")


def test_back_invalidation_write_back():
    run("BackInvalidationWriteBackTest")


def test_make_unique_dirty():
    run("MakeUniqueDirtyTest")


def test_clean_shared_owner():
    run("CleanSharedOwnerTest")


def test_eviction_timeout_poison():
    run("EvictionTimeoutPoisonTest")


def test_cr_error_eviction():
    run("CrErrorEvictionTest")


def test_filter_ecc():
    run("FilterEccTest")


def test_no_snoop_burst():
    run("NoSnoopBurstTest")


def test_new_types():
    run("NewTypesTest")


def test_random_flow():
    run("RandomFlowTest")


def test_random_flow_reset():
    run("RandomFlowResetTest")
