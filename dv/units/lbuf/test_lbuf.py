import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
import zci_runner  # noqa: E402


def test_lbuf():
    rtl = zci_runner.REPO / "rtl"
    sources = [rtl / "zci_pkg.sv", rtl / "zci_rr_pick.sv", rtl / "zci_ram_1r1w.sv", rtl / "zci_lbuf.sv"]
    tests, failures = zci_runner.run("zci_lbuf", sources, "unit_lbuf", "tb_lbuf", test_dir=HERE)
    print(f"zci_lbuf: {tests} tests, {failures} failures")
    assert failures == 0
