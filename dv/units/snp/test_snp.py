import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
import zci_runner  # noqa: E402


def run_bench(test_module):
    rtl = zci_runner.REPO / "rtl"
    sources = [rtl / "zci_pkg.sv", rtl / "zci_snp_chan.sv", rtl / "zci_snp.sv"]
    tests, failures = zci_runner.run("zci_snp", sources, "unit_snp", test_module, test_dir=HERE)
    print(f"zci_snp {test_module}: {tests} tests, {failures} failures")
    assert failures == 0


def test_snp():
    run_bench("tb_snp")


def test_snp_dvm():
    run_bench("tb_snp_dvm")
