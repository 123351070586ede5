import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
import zci_runner  # noqa: E402

SUBMODULES = ["zci_ram_1r1w", "zci_fifo", "zci_rr_pick", "zci_port_check", "zci_slot_table", "zci_wbuf",
              "zci_port_flt", "zci_port_wait", "zci_port_ack", "zci_port_dvm", "zci_port_rd_req",
              "zci_port_rd_slots", "zci_port_rd_engine", "zci_port_rd",
              "zci_port_slice", "zci_port_wdata", "zci_port_bar", "zci_port_wr_aw", "zci_port_wr_bar", "zci_port_wr_class", "zci_port_wr_req", "zci_port_wr_resp",
              "zci_port_wr_slots",
              "zci_port_wr", "zci_port_core"]


def sources(*tops):
    rtl = zci_runner.REPO / "rtl"
    return [rtl / "zci_pkg.sv"] + [rtl / f"{name}.sv" for name in SUBMODULES + list(tops)]


def test_ace_port():
    tests, failures = zci_runner.run("zci_ace_port", sources("zci_ace_snoop", "zci_ace_port"),
                                     "unit_ace_port", "tb_ace_port", test_dir=HERE)
    print(f"zci_ace_port: {tests} tests, {failures} failures")
    assert failures == 0


def test_ace_port_rd():
    tests, failures = zci_runner.run("zci_ace_port", sources("zci_ace_snoop", "zci_ace_port"),
                                     "unit_ace_port", "tb_ace_port_rd", test_dir=HERE)
    print(f"zci_ace_port read side: {tests} tests, {failures} failures")
    assert failures == 0


def test_ace_port_snoop():
    tests, failures = zci_runner.run("zci_ace_port", sources("zci_ace_snoop", "zci_ace_port"),
                                     "unit_ace_port", "tb_ace_port_snoop", test_dir=HERE)
    print(f"zci_ace_port snoop answers: {tests} tests, {failures} failures")
    assert failures == 0


def test_lite_port():
    tests, failures = zci_runner.run("zci_lite_port", sources("zci_lite_port"),
                                     "unit_lite_port", "tb_lite_port", test_dir=HERE)
    print(f"zci_lite_port: {tests} tests, {failures} failures")
    assert failures == 0
