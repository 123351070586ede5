"""Top-level tests of a WriteClean completed ahead of a snoop of its line, one pytest test per cocotb test"""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import zci_runner  # noqa: E402


def run(testcase):
    zci_runner.run_top("tb_top_wclean", testcase, HERE)


def test_write_clean_read_once():
    run("WriteCleanReadOnceTest")
