import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
import zci_runner  # noqa: E402


def test_trk_handover_data():
    rtl = zci_runner.REPO / "rtl"
    sources = [
        rtl / "zci_pkg.sv",
        rtl / "zci_trk_pkg.sv",
        rtl / "zci_rr_pick.sv",
        rtl / "zci_excl.sv",
        rtl / "zci_trk_entry.sv",
        rtl / "zci_trk_decide.sv",
        rtl / "zci_trk_snoop.sv",
        rtl / "zci_trk_issue.sv",
        rtl / "zci_trk_flt.sv",
        rtl / "zci_trk.sv",
    ]
    tests, failures = zci_runner.run("zci_trk", sources, "unit_trk", "tb_trk_handover", test_dir=HERE)
    print(f"zci_trk hand-over data: {tests} tests, {failures} failures")
    assert failures == 0
