#!/usr/bin/env python3
"""Merge Verilator coverage of every test run and report line and branch coverage per unit."""

import argparse
import json
import sys
from collections import defaultdict
from pathlib import Path
from xml.etree import ElementTree

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv/mutants"))

sys.path.insert(0, str(REPO / "dv/model"))
sys.path.insert(0, str(REPO / "dv/tb"))

import ace_defs  # noqa: E402
from ace_defs import LITE_ALLOWED, READ_ENCODING, WRITE_ENCODING, Txn  # noqa: E402
from draw import owner  # noqa: E402
from zci_fcov import FILE_NAME, LINE_STATES, NO_LINE_TYPES  # noqa: E402

TARGET = 90.0

# The writer of a memory-update write holds the line, dirty for WriteBack and WriteClean, clean otherwise.
# WriteEvict is issued only for a UniqueClean line, which no other cache holds.
CANNOT_MEET = {
    Txn.WRITE_BACK: {"miss", "poisoned", "owner-unique clean"},
    Txn.WRITE_CLEAN: {"miss", "poisoned", "owner-unique clean"},
    Txn.WRITE_EVICT: {"miss", "poisoned", "owner-unique dirty", "shared clean"},
    Txn.EVICT: {"miss", "poisoned", "owner-unique dirty"},
}
CRRESP_BINS = ["none", "DataTransfer", "DataTransfer+PassDirty", "IsShared", "DataTransfer+IsShared",
               "DataTransfer+PassDirty+IsShared", "WasUnique", "DataTransfer+WasUnique",
               "DataTransfer+PassDirty+WasUnique", "IsShared+WasUnique", "DataTransfer+IsShared+WasUnique",
               "DataTransfer+PassDirty+IsShared+WasUnique", "Error"]
CORNER_TESTS = {
    "test_clean_unique_race": "two CleanUniques on one Shared line, the loser reissues ReadUnique",
    "test_back_invalidation_write_back": "a back-invalidation victim races the owner's WriteBack",
    "test_make_unique_dirty": "MakeUnique meets a dirty copy, which is dropped",
    "test_snoop_timeout_dirty_line": "a snoop times out on the only dirty copy, then another port reads it",
    "test_barrier_held_memory": "a synchronization barrier while one memory port is held",
}


def parse_key(text):
    """Split a Verilator coverage key into its fields."""
    fields = {}
    for item in text.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def line_span(spec, first):
    """Return the source lines of a block from its S field, or its own line."""
    if not spec:
        return {first}
    lines = set()
    for part in spec.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(files):
    """Sum the counts of every coverage point over all runs, ignoring the instance path."""
    points = defaultdict(int)
    for path in files:
        text = path.read_text(errors="strict").splitlines()
        if not text or not text[0].startswith("# SystemC::Coverage"):
            sys.exit(f"coverage: {path} is not a Verilator coverage file")
        for number, line in enumerate(text[1:], start=2):
            if not line.startswith("C '"):
                sys.exit(f"coverage: {path}:{number} cannot be parsed")
            key, _, count = line[3:].rpartition("' ")
            fields = parse_key(key)
            if not count.isdigit() or "f" not in fields or "l" not in fields or "t" not in fields:
                sys.exit(f"coverage: {path}:{number} cannot be parsed")
            source = Path(fields["f"])
            if source.parent.name != "rtl" or not source.name.startswith("zci_"):
                continue
            point = (source.name, fields["t"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""),
                     fields.get("S", ""))
            points[point] += int(count)
    return points


def design_files():
    """File names of the RTL file list, in its order."""
    names = []
    for line in (REPO / "rtl/zci.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.endswith(".sv"):
            names.append(Path(line).name)
    if not names:
        sys.exit("coverage: rtl/zci.f lists no source")
    return names


def unit_of(name):
    """Return the unit whose tests own an RTL file, or the file's own module for packages and wrappers."""
    module = Path(name).stem
    try:
        return owner(module)[0]
    except SystemExit:
        return module


def request_bins():
    """Every request type of each port kind against every line state, less the cases that cannot occur."""
    kinds = {"ACE": (set(READ_ENCODING) | set(WRITE_ENCODING)) - NO_LINE_TYPES,
             "ACE-Lite": LITE_ALLOWED - NO_LINE_TYPES}
    bins = []
    for kind, types in kinds.items():
        for txn in sorted(types, key=lambda t: t.value):
            for state in LINE_STATES:
                if state not in CANNOT_MEET.get(txn, ()):
                    bins.append((txn.value, state, kind))
    return bins


def passed_tests(results):
    """Names of the tests that passed, the later junit file deciding for a test that both files hold."""
    verdicts = {}
    for path in results:
        for case in ElementTree.parse(path).getroot().iter("testcase"):
            failed = any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))
            verdicts[case.get("name")] = not failed
    return {name for name, passed in verdicts.items() if passed}


def run_passed(folder):
    """Tell whether the cocotb run in a run folder passed, from its own results file."""
    results = folder / "results.xml"
    if not results.exists():
        return False
    cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    return bool(cases) and not any(case.find(tag) is not None
                                   for case in cases for tag in ("failure", "error", "skipped"))


def functional(build):
    """Merge the functional bins of the passing top-level runs and return the number of bins never hit."""
    files = sorted(build.glob(f"*/runs/*/{FILE_NAME}"))
    results = [build / "test-results.xml"]
    if not files:
        sys.exit(f"coverage: no {FILE_NAME} under {build}")
    if not results[0].exists():
        sys.exit(f"coverage: {results[0]} is missing")

    # Let a later partial run decide for the tests it ran again
    partial = build / "test-results-partial.xml"
    if partial.exists():
        results.append(partial)

    # Take the bins of passing runs only, so that a failing or expected-failure test hits none
    requests, crresp, syndromes = set(), set(), set()
    passing = [path for path in files if run_passed(path.parent)]
    for path in files:
        if path not in passing:
            print(f"coverage: bins of {path.parent.name} left out, its run did not pass")
    for path in passing:
        data = json.loads(path.read_text())
        requests.update(tuple(item) for item in data["requests"])
        crresp.update(data["crresp"])
        syndromes.update(data["syndromes"])
    codes = {value: name[4:] for name, value in vars(ace_defs).items() if name.startswith("SYN_")}
    passed = passed_tests(results)
    groups = [
        ("request type, line state, port kind", request_bins(), requests, lambda b: " / ".join(b)),
        ("CRRESP combination", CRRESP_BINS, crresp, str),
        ("syndrome code", sorted(codes), syndromes, lambda c: codes[c]),
        ("corner case", sorted(CORNER_TESTS), passed, lambda t: f"{t} ({CORNER_TESTS[t]})"),
    ]
    print(f"coverage: functional bins from {len(passing)} passing top-level runs of {len(files)}")
    never = 0
    for title, bins, hit, name in groups:
        missing = [b for b in bins if b not in hit]
        never += len(missing)
        print(f"{title}: {len(bins) - len(missing)} of {len(bins)} bins hit")
        for item in missing:
            print(f"  never hit: {name(item)}")

    # Flag samples outside the bins, which are either cases taken as impossible or codes the log must not hold
    kinds = {"ACE": set(READ_ENCODING) | set(WRITE_ENCODING), "ACE-Lite": LITE_ALLOWED}
    allowed = {(txn.value, kind) for kind, types in kinds.items() for txn in types}
    excluded = sorted(item for item in requests - set(request_bins()) if (item[0], item[2]) in allowed)
    for item in excluded:
        print(f"  hit although taken as impossible: {' / '.join(item)}")
    for code in sorted(syndromes - set(codes)):
        print(f"  syndrome code {code} read from the log is not in the specification")
    return never


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", type=Path, help="build folder of the coverage run")
    parser.add_argument("--uncovered", type=Path, help="write the uncovered lines and branches here")
    parser.add_argument("--no-functional", action="store_true", help="report code coverage only")
    args = parser.parse_args()

    files = sorted(args.build.glob("*/runs/*/coverage.dat"))
    if not files:
        sys.exit(f"coverage: no coverage.dat under {args.build}")
    print(f"coverage: merging {len(files)} runs")
    points = read_points(files)
    if not points:
        sys.exit("coverage: the runs hold no RTL coverage points")

    # Count lines and branches per unit
    lines = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    missed = defaultdict(list)
    for (name, kind, line, column, comment, spec), count in sorted(points.items()):
        unit = unit_of(name)
        for source_line in line_span(spec, line):
            key = (name, source_line)
            lines[unit][key] = lines[unit].get(key, False) or count > 0
        if kind == "branch":
            branches[unit][1] += 1
            branches[unit][0] += count > 0
        if count == 0:
            missed[name].append(f"{name}:{line} {kind} {comment}")

    # Print the table
    below = []
    print(f"{'unit':16} {'lines':>16} {'branches':>16}")
    for unit in sorted(lines):
        hit_lines = sum(lines[unit].values())
        all_lines = len(lines[unit])
        hit_branches, all_branches = branches[unit]
        line_pct = 100.0 * hit_lines / all_lines
        branch_pct = 100.0 * hit_branches / all_branches if all_branches else 100.0
        mark = "" if line_pct >= TARGET and branch_pct >= TARGET else "  below target"
        if mark:
            below.append(unit)
        print(f"{unit:16} {hit_lines:5}/{all_lines:5} {line_pct:5.1f}% {hit_branches:5}/{all_branches:5} "
              f"{branch_pct:5.1f}%{mark}")
    if args.uncovered:
        args.uncovered.write_text("\n".join(item for name in sorted(missed) for item in missed[name]) + "\n")
        print(f"coverage: uncovered points written to {args.uncovered}")
    print(f"coverage: {len(lines) - len(below)} of {len(lines)} units at {TARGET:.0f}% of lines and branches"
          + (f", below: {' '.join(below)}" if below else ""))

    # Name the design files without a point, which hold no procedural code and so no line or branch
    covered = {name for name, *_ in points}
    empty = [name for name in design_files() if name not in covered]
    if empty:
        print(f"coverage: no line or branch points in {' '.join(empty)}")
    never = 0 if args.no_functional else functional(args.build)

    # Fail on a unit below target or a bin never hit
    if below or never:
        print(f"coverage: failed, {len(below)} units below {TARGET:.0f}% and {never} functional bins never hit")
        return 1
    print("coverage: every unit at target" + ("" if args.no_functional else " and every functional bin hit"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
