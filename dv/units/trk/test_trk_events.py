import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
import zci_runner  # noqa: E402


def run_one(testcase):
    sources = zci_runner.trk_sources()
    tests, failures = zci_runner.run("zci_trk", sources, "unit_trk", "tb_trk_events", testcase=testcase,
                                     test_dir=HERE)
    print(f"zci_trk {testcase}: {tests} tests, {failures} failures")
    assert tests == 1
    assert failures == 0


def test_trk_snoop_protocol_per_port():
    run_one("snoop_protocol_per_port")


def test_trk_snoop_protocol_burst():
    run_one("snoop_protocol_burst")


def test_trk_gone_owner_poison_read():
    run_one("gone_owner_poison_read")


def test_trk_gone_port_not_owner():
    run_one("gone_port_not_owner")
