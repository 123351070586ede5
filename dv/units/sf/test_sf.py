import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
import zci_runner  # noqa: E402


def test_sf():
    rtl = zci_runner.REPO / "rtl"
    sources = [
        rtl / "zci_pkg.sv",
        rtl / "zci_ram_1p.sv",
        rtl / "zci_ram_1r1w.sv",
        rtl / "zci_sf_ecc_enc.sv",
        rtl / "zci_sf_ecc_dec.sv",
        rtl / "zci_sf_plru.sv",
        rtl / "zci_sf_walk.sv",
        rtl / "zci_sf.sv",
    ]
    tests, failures = zci_runner.run("zci_sf", sources, "unit_sf", "tb_sf", test_dir=HERE)
    print(f"zci_sf: {tests} tests, {failures} failures")
    assert failures == 0
