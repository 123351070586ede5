"""Unit tests of the barrier and DVM unit, one pytest test per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
import zci_runner  # noqa: E402


def sources():
    rtl = zci_runner.REPO / "rtl"
    helpers = [rtl / "zci_rr_pick.sv", rtl / "zci_fifo.sv"]
    return [rtl / "zci_pkg.sv"] + helpers + sorted(rtl.glob("zci_dvm_*.sv")) + [rtl / "zci_bar_dvm.sv"]


def run(testcase):
    print(f"running {testcase}")
    tests, failures = zci_runner.run("zci_bar_dvm", sources(), "unit_dvm", "tb_dvm", testcase=testcase,
                                     test_dir=HERE)
    print(f"zci_bar_dvm {testcase}: {tests} tests, {failures} failures")
    assert tests == 1
    assert failures == 0


def test_barrier_pairing():
    run("test_barrier_pairing")


def test_barrier_late_drop():
    run("test_barrier_late_drop")


def test_dvm_messages():
    run("test_dvm_messages")


def test_dvm_turns():
    run("test_dvm_turns")


def test_sync_complete():
    run("test_sync_complete")


def test_sync_early_complete():
    run("test_sync_early_complete")


def test_sync_back_to_back():
    run("test_sync_back_to_back")


def test_sync_timeout():
    run("test_sync_timeout")


def test_timer_pause():
    run("test_timer_pause")


def test_timer_pause_cap():
    run("test_timer_pause_cap")


def test_timer_pause_random():
    run("test_timer_pause_random")


def test_timer_pause_zero():
    run("test_timer_pause_zero")


def test_timer_ar_wait():
    run("test_timer_ar_wait")


def test_timer_ar_wait_then_hang():
    run("test_timer_ar_wait_then_hang")


def test_sync_lost_target():
    run("test_sync_lost_target")


def test_timeout_disabled():
    run("test_timeout_disabled")


def test_quarantine():
    run("test_quarantine")


def test_spurious_complete():
    run("test_spurious_complete")


def test_random_mix():
    run("test_random_mix")


def test_random_mix_fast():
    run("test_random_mix_fast")


def test_random_mix_slow():
    run("test_random_mix_slow")
