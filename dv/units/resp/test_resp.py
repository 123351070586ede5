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


def test_port_rd():
    rtl = zci_runner.REPO / "rtl"
    sources = [rtl / f"{name}.sv" for name in ("zci_pkg", "zci_fifo", "zci_rr_pick", "zci_port_check",
                                               "zci_slot_table", "zci_port_wait", "zci_port_ack",
                                               "zci_port_dvm", "zci_port_rd_req", "zci_port_rd_slots",
                                               "zci_port_rd_engine", "zci_port_rd")]
    tests, failures = zci_runner.run("zci_port_rd", sources, "unit_port_rd", "tb_port_rd", test_dir=HERE)
    print(f"zci_port_rd: {tests} tests, {failures} failures")
    assert failures == 0
