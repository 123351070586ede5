"""Top-level QoS test, one pytest test per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def run(testcase):
    zci_runner.run_top("tb_top_qos", testcase, HERE)


def test_qos():
    run("QosTest")


def test_qos_write():
    run("QosWriteTest")
