"""Top-level QoS test, one pytest test per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def sources():
    return zci_runner.read_filelist("dv/sim.f") + [
        zci_runner.REPO / "dv/tb/zci_tb_mem_delay.sv",
        zci_runner.REPO / "dv/tb/zci_tb_top.sv",
    ]


def test_qos():
    print("running QosTest")
    tests, failures = zci_runner.run("zci_tb_top", sources(), "top", "tb_top_qos", testcase="QosTest", test_dir=HERE)
    assert tests == 1
    assert failures == 0


def test_qos_write():
    print("running QosWriteTest")
    tests, failures = zci_runner.run("zci_tb_top", sources(), "top", "tb_top_qos", testcase="QosWriteTest",
                                     test_dir=HERE)
    assert tests == 1
    assert failures == 0
