import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
import zci_runner  # noqa: E402


def test_mem_if():
    rtl = zci_runner.REPO / "rtl"
    sources = [rtl / "zci_pkg.sv", rtl / "zci_mem_if.sv"]
    tests, failures = zci_runner.run("zci_mem_if", sources, "unit_mem_if", "tb_mem_if", test_dir=HERE)
    print(f"zci_mem_if: {tests} tests, {failures} failures")
    assert failures == 0
