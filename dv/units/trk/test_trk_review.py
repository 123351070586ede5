import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
import zci_runner  # noqa: E402

PIPELINE_TESTS = [
    "decision_window_same_line", "decision_window_random", "decision_window_evictions",
    "reserves_under_churn",
]


def test_trk_pipelining():
    sources = zci_runner.trk_sources()
    tests, failures = zci_runner.run("zci_trk", sources, "unit_trk", "tb_trk_review", testcase=PIPELINE_TESTS,
                                     test_dir=HERE)
    print(f"zci_trk pipelining: {tests} tests, {failures} failures")
    assert tests == len(PIPELINE_TESTS)
    assert failures == 0


def test_trk_eviction_lookup_held_update():
    sources = zci_runner.trk_sources()
    tests, failures = zci_runner.run("zci_trk", sources, "unit_trk", "tb_trk_review",
                                     testcase="eviction_lookup_behind_held_update", test_dir=HERE)
    print(f"zci_trk eviction lookup behind a held update: {tests} tests, {failures} failures")
    assert tests == 1
    assert failures == 0


def test_trk_eviction_done_lookup_held_update():
    sources = zci_runner.trk_sources()
    tests, failures = zci_runner.run("zci_trk", sources, "unit_trk", "tb_trk_review",
                                     testcase="eviction_done_lookup_behind_held_update", test_dir=HERE)
    print(f"zci_trk lookup of an evicted line behind a held update: {tests} tests, {failures} failures")
    assert tests == 1
    assert failures == 0
