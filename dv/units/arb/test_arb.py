import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
import zci_runner  # noqa: E402


def test_arb():
    rtl = zci_runner.REPO / "rtl"
    sources = [rtl / "zci_pkg.sv", rtl / "zci_arb_mover.sv", rtl / "zci_arb_qos.sv",
               rtl / "zci_arb.sv"]
    tests, failures = zci_runner.run("zci_arb", sources, "unit_arb", "tb_arb", test_dir=HERE)
    print(f"zci_arb: {tests} tests, {failures} failures")
    assert failures == 0
