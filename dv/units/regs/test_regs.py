import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
import zci_runner  # noqa: E402


def test_regs():
    rtl = zci_runner.REPO / "rtl"
    sources = [rtl / "zci_pkg.sv", rtl / "zci_regs_log.sv", rtl / "zci_regs.sv"]
    tests, failures = zci_runner.run("zci_regs", sources, "unit_regs", "tb_regs", test_dir=HERE)
    print(f"zci_regs: {tests} tests, {failures} failures")
    assert failures == 0
