import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
import zci_runner  # noqa: E402


def test_trk_mut():
    sources = zci_runner.trk_sources()
    tests, failures = zci_runner.run("zci_trk", sources, "unit_trk", "tb_trk_mut", test_dir=HERE)
    print(f"zci_trk mutation checks: {tests} tests, {failures} failures")
    assert failures == 0
