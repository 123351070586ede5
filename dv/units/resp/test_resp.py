import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
import zci_runner  # noqa: E402


def test_resp():
    rtl = zci_runner.REPO / "rtl"
    sources = [rtl / "zci_pkg.sv", rtl / "zci_rr_pick.sv", rtl / "zci_resp.sv"]
    tests, failures = zci_runner.run("zci_resp", sources, "unit_resp", "tb_resp", test_dir=HERE)
    print(f"zci_resp: {tests} tests, {failures} failures")
    assert failures == 0
