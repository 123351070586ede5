"""Top-level tests of the port protocol rules, one pytest test per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def run(testcase):
    zci_runner.run_top("tb_top_proto", testcase, HERE)


def test_held_response():
    run("HeldResponseTest")


def test_late_snoop():
    run("LateSnoopTest")


def test_late_snoop_reset():
    run("LateSnoopResetTest")


def test_read_error_completion():
    run("ReadErrorCompletionTest")


def test_write_back_stream():
    run("WriteBackStreamTest")


def test_apb_wait_state():
    run("ApbWaitStateTest")
