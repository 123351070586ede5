#!/usr/bin/env python3
"""Gate-level checks of the unit netlists of a synth-hier run."""

import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
sys.path.insert(0, str(REPO / "dv" / "common"))
sys.path.insert(0, str(REPO / "syn"))

import hier  # noqa: E402

TOP_RTL = REPO / "rtl" / "zci_top.sv"
BUILD_ROOT = Path(os.environ.get("ZCI_BUILD", REPO / "build"))
MACROS = sorted((REPO / "dv" / "macros").glob("*.sv"))
SEQ_MODELS = HERE / "seq_cells.v"
CELL_GROUPS = ["AO", "INVBUF", "OA", "SIMPLE"]
PORT_RE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?(\w+)\s*;", re.M)
CONTROL_RE = re.compile(r"^o_\w*(valid|ready|irq|pslverr)\w*$")
STATUS_RE = re.compile(r"^o_\w*(done|busy|_ok|drained|degraded|can_alloc|wait|lost)\w*$")
REQUEST_RE = re.compile(r"^i_\w*(valid|psel|penable)\w*$")

MACRO_RE = re.compile(r"^\s*fakeram7_(\d+)x(\d+)\s+\\((\w+)\[(\d+)\]\.(\w+))\.g_row\[0\]\.g_col\[0\]\.u_macro\s", re.M)
CONNECT_RE = re.compile(r"\.(\w+)\s*\(\s*([A-Za-z_]\w*)")

RESET_CYCLES = 16
KNOWN_FROM = 2
AFTER_CYCLES = 32


def log(message):
    print(f"gate: {message}", flush=True)


def cell_models(platform):
    """The PDK's standard-cell Verilog models, sequential cells last."""
    folder = Path(platform) / "verilog" / "stdcell"
    models = [folder / f"asap7sc7p5t_{group}_RVT_TT_201020.v" for group in CELL_GROUPS]
    models.append(folder / "asap7sc7p5t_SEQ_RVT_TT_220101.v")
    missing = [str(path) for path in models if not path.exists()]
    if missing:
        raise RuntimeError(f"cell models not found: {', '.join(missing)}")
    return models


def verilator_cell_models(platform, netlists):
    """The PDK's combinational cell models and the project's flop models, which must cover every flop used."""
    models = cell_models(platform)
    library = set(re.findall(r"^module (\w+)", models[-1].read_text(), re.M))
    covered = set(re.findall(r"^module (\w+)", SEQ_MODELS.read_text(), re.M))
    used = {cell for text in netlists for cell in re.findall(r"^\s*(\w+_ASAP7_75t_R)\s", text, re.M)}
    missing = sorted((used & library) - covered)
    if missing:
        raise RuntimeError(f"no Verilator model in {SEQ_MODELS.name} for the sequential cells {', '.join(missing)}")
    return models[:-1] + [SEQ_MODELS]


def variants(syn_dir, unit):
    """Labels, parameters and netlist paths of every variant of a unit in the run's plan."""
    plan = Path(syn_dir) / "variants.mk"
    if not plan.exists():
        raise RuntimeError(f"no synth-hier plan {plan}")
    table = {}
    for line in plan.read_text().splitlines():
        name, _, value = line.partition(" := ")
        table[name] = value.split()
    found = []
    for label in table.get("SYN_VARIANTS", []):
        if table[f"SYN_VARIANT_{label}"][0] != unit:
            continue
        words = table.get(f"SYN_PARAMS_{label}", [])
        params = [(words[i], int(words[i + 1])) for i in range(0, len(words), 2)]
        netlist = Path(syn_dir) / "results" / "asap7" / unit / label / "1_2_yosys.v"
        if not netlist.exists():
            raise RuntimeError(f"missing netlist {netlist} of {label}")
        found.append((label, params, netlist))
    if not found:
        raise RuntimeError(f"{unit} has no variant in {plan}")
    return found


def ports(text, module):
    """Direction, width and name of every port of a module in a Yosys netlist."""
    start = re.search(rf"^module {re.escape(module)}\(", text, re.M)
    if not start:
        raise RuntimeError(f"module {module} not found in the netlist")
    end = text.index("\nendmodule", start.end())
    return [(direction, int(msb) - int(lsb) + 1 if msb else 1, name)
            for direction, msb, lsb, name in PORT_RE.findall(text[start.end():end])]


def netlist_name(label):
    """Module name of a variant netlist, distinct from the unit name that the wrapper takes."""
    return f"{label}_netlist"


def write_unit(unit, found, out):
    """Write every variant netlist under its own name and a module of the unit's name that picks one."""
    parts = []
    port_list = None
    for label, _, netlist in found:
        text, _ = hier.rename_modules(netlist.read_text(), unit, netlist_name(label))
        parts.append(text)
        port_list = ports(text, netlist_name(label))
    params = found[0][1]
    header = ",\n".join(f"  parameter {key} = {value}" for key, value in params)
    declarations = ",\n".join(f"  {direction} wire [{width - 1}:0] {name}" for direction, width, name in port_list)
    connections = ",\n".join(f"      .{name}({name})" for _, _, name in port_list)
    lines = [f"module {unit}" + (f" #(\n{header}\n)" if params else "") + f" (\n{declarations}\n);\n"]

    # Give the testbench the RAM contents at their RTL path, as a copy of each macro
    macros = {}
    for (label, _, _), text in zip(found, parts):
        for depth, width, path, block, index, name in MACRO_RE.findall(text):
            macros.setdefault((block, name, int(depth), int(width)), {}).setdefault(label, []).append((int(index), path))
    for (block, name, depth, width), by_label in macros.items():
        count = max(index for paths in by_label.values() for index, _ in paths) + 1
        lines.append(f"  logic [{width - 1}:0] {block}_{name}_copy[{count}][{depth}];\n"
                     f"  for (genvar i = 0; i < {count}; i++) begin : {block}\n"
                     f"    if (1) begin : {name}\n"
                     f"      logic [{width - 1}:0] mem[{depth}]  /* verilator public_flat_rw */;\n"
                     f"      assign mem = {block}_{name}_copy[i];\n    end\n  end\n")

    for index, (label, values, _) in enumerate(found):
        condition = " && ".join(f"{key} == {value}" for key, value in values) or "1"
        keyword = "if" if index == 0 else "end else if"
        lines.append(f"  {keyword} ({condition}) begin : g_{label}\n    {netlist_name(label)} u_gate (\n{connections}\n    );\n")
        for (block, name, _, _), by_label in macros.items():
            for macro_index, path in by_label.get(label, []):
                lines.append(f"    assign {block}_{name}_copy[{macro_index}] = "
                             f"u_gate.\\{path}.g_row[0].g_col[0].u_macro .mem;\n")
    lines.append("  end else begin : g_missing\n"
                 f"    initial $fatal(1, \"{unit}: no netlist for these parameters\");\n  end\n")
    lines.append("endmodule\n")
    parts.append("".join(lines))
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text("\n".join(parts))
    return out


def run_probe(platform):
    """Fail unless RTL samples the flop models one clock after they update.

    A cell in the probe buffers one output bus bit into another. With the public signals that cocotb asks for,
    Verilator takes the bus for a combinational loop and moves the flops that feed it into its active region,
    where the library's UDP flops update before the RTL's clocked blocks sample them.
    """
    import zci_runner

    cells = HERE / "probe_cells.v"
    sources = verilator_cell_models(platform, [cells.read_text()]) + [cells, HERE / "zci_gate_probe.sv"]
    log("probe: RTL sampling of the flop models")
    tests, failures = zci_runner.run("zci_gate_probe", sources, "gate/probe", "gate_probe", test_dir=HERE)
    if tests != 1 or failures:
        raise RuntimeError("RTL samples the flop models early in this Verilator build")


# Top-level test with one unit's netlist in place of its RTL
def run_top(unit, syn_dir, platform, test_module, testcase):
    import zci_runner

    found = variants(syn_dir, unit)
    work = BUILD_ROOT / "gate" / unit
    gate = write_unit(unit, found, work / f"{unit}_gate.v")
    rtl = REPO / "rtl" / f"{unit}.sv"
    sources = [source for source in zci_runner.read_filelist("dv/sim.f") if source != rtl]
    if len(sources) == len(zci_runner.read_filelist("dv/sim.f")):
        raise RuntimeError(f"{rtl.name} is not in the simulation file list")
    sources += [REPO / name for name in zci_runner.TOP_BENCH]
    sources = verilator_cell_models(platform, [gate.read_text()]) + MACROS + [gate] + sources
    log(f"{unit}: {testcase} with {', '.join(label for label, _, _ in found)}")

    # Compile the C++ without optimization, because the netlist makes it several times larger than
    # that of the RTL model and the build would take longer than the test. Fail on a second module
    # of one name, which would let the RTL or the wrapper stand in for the netlist.
    if "-O0" not in zci_runner.VERILATOR_ARGS:
        zci_runner.VERILATOR_ARGS = zci_runner.VERILATOR_ARGS + ["-CFLAGS", "-O0", "-Werror-MODDUP"]
    run_probe(platform)
    tests, failures = zci_runner.run("zci_tb_top", sources, f"gate/{unit}/top", test_module,
                                     testcase=testcase, test_dir=REPO / "dv" / "tests")
    if tests != 1 or failures:
        raise RuntimeError(f"{testcase}: {tests} ran, {failures} failed")


# Reset from X in Icarus
def instances():
    """Unit name and port connections of every unit instance in the RTL of zci_top."""
    text = TOP_RTL.read_text()
    blocks = re.findall(r"^\s*(zci_\w+)\s*(?:#\(.*?\)\s*)?u_\w+\s*\((.*?)\n\s*\);", text, re.M | re.S)
    if not blocks:
        raise RuntimeError("no unit instance found in zci_top")
    return [(unit, dict(CONNECT_RE.findall(block))) for unit, block in blocks]


def checked_outputs(unit, names):
    """Outputs that the check requires to be known: control outputs, status flags and the register settings."""
    payload = {name for name in names for valid in names if valid.endswith("_valid") and name != valid
               and (name == valid[:-len("_valid")] or name.startswith(valid[:-len("valid")]))}
    return {name for name in names if CONTROL_RE.match(name) or (name not in payload and (
        STATUS_RE.match(name) or (unit == "zci_regs" and name != "o_prdata")))}


def held_inputs(unit):
    """Inputs that zci_top drives from an output that the check of another unit requires to be known."""
    known = set()
    for other, block in instances():
        if other != unit:
            outputs = [port for port in block if port.startswith("o_")]
            known |= {block[port] for port in checked_outputs(other, outputs) if not block[port].startswith("o_")}

    # Follow the glue of zci_top, a net that is a function of known nets only
    for net, expression in re.findall(r"^\s*assign\s+(\w+)\s*=\s*(.*?);", TOP_RTL.read_text(), re.M | re.S):
        if set(re.findall(r"[A-Za-z_]\w*", expression)) <= known:
            known.add(net)
    blocks = [block for name, block in instances() if name == unit]
    if not blocks:
        raise RuntimeError(f"{unit} is not instantiated in zci_top")
    return sorted({port for block in blocks for port, net in block.items() if port.startswith("i_") and net in known})


def write_harness(unit, label, port_list, out, held):
    """Testbench that drives every input as X except clock and reset and checks the control outputs."""
    names = [name for direction, _, name in port_list if direction == "output"]
    checked = checked_outputs(unit, names)
    controls = [(width, name) for direction, width, name in port_list if direction == "output" and name in checked]
    if not controls:
        raise RuntimeError(f"{label} has no control output")
    inputs = [(width, name) for direction, width, name in port_list
              if direction == "input" and name not in ("i_clk", "i_rst_n")]
    lines = ["`timescale 1ns/1ps", "module zci_gate_x;", "  reg i_clk = 0;", "  reg i_rst_n = 0;",
             "  integer cycle = 0;", "  integer errors = 0;", "  reg ones;"]
    lines += [f"  reg [{width - 1}:0] {name} = {width}'bx;" for width, name in inputs]
    lines += [f"  wire [{width - 1}:0] {name};" for direction, width, name in port_list
              if direction == "output"]
    connections = ",\n".join(f"    .{name}({name})" for _, _, name in port_list)
    lines.append(f"  {label} u_dut (\n{connections}\n  );")
    lines.append("  always #1 i_clk = ~i_clk;")

    # Check the control outputs just before every rising edge
    lines.append("  task check;\n  begin")
    for width, name in controls:
        lines.append(f"    if (^{name} === 1'bx) begin\n"
                     f"      errors = errors + 1;\n"
                     f"      if (errors <= 20) $display(\"xcheck: cycle %0d {name} = %b\", cycle, {name});\n"
                     "    end")
    lines.append("  end\n  endtask")

    # Hold reset with every input X, then drive the requests low as a master in reset must
    requests = [name for width, name in inputs if REQUEST_RE.match(name) or name in held]
    lines.append("  initial begin")
    lines.append("    ones = $test$plusargs(\"ones\");")
    lines.append(f"    repeat ({KNOWN_FROM}) begin\n      @(negedge i_clk);\n      cycle = cycle + 1;\n    end")
    lines += [f"    {name} = 0;" if REQUEST_RE.match(name) else f"    {name} = ones ? ~{width}'b0 : {width}'b0;"
              for width, name in inputs if name in requests]
    lines.append(f"    repeat ({RESET_CYCLES - KNOWN_FROM}) begin\n      @(negedge i_clk);\n      cycle = cycle + 1;\n"
                 "      check;\n    end")

    # Release reset with the requests still low and the rest X
    lines.append("    i_rst_n = 1;")
    lines.append(f"    repeat ({AFTER_CYCLES}) begin\n      @(negedge i_clk);\n      cycle = cycle + 1;\n"
                 "      check;\n    end")
    lines.append(f"    $display(\"xcheck: {len(controls)} control outputs, %0d unknown samples\", errors);")
    lines.append("    if (errors == 0) $display(\"xcheck: PASS\");\n    else $display(\"xcheck: FAIL\");")
    lines.append("    $finish;\n  end\nendmodule\n")
    out.write_text("\n".join(lines))
    return [name for _, name in controls], requests


def run_x(unit, syn_dir, platform):
    found = variants(syn_dir, unit)
    cells = cell_models(platform)
    held = held_inputs(unit)
    failed = []
    for label, _, netlist in found:
        work = BUILD_ROOT / "gate" / unit / "x" / label
        work.mkdir(parents=True, exist_ok=True)
        text, _ = hier.rename_modules(netlist.read_text(), unit, netlist_name(label))
        gate = work / f"{label}.v"
        gate.write_text(text)
        controls, requests = write_harness(unit, netlist_name(label), ports(text, netlist_name(label)),
                                           work / "zci_gate_x.v", held)
        log(f"{label}: {len(controls)} control outputs, known from reset cycle {KNOWN_FROM + 1}: "
            f"{' '.join(requests) or 'none'}")
        image = work / "sim.vvp"
        image.unlink(missing_ok=True)
        build = subprocess.run(["iverilog", "-g2012", "-o", str(image), "-s", "zci_gate_x",
                                *map(str, cells + MACROS), str(gate), str(work / "zci_gate_x.v")],
                               capture_output=True, text=True)
        (work / "build.log").write_text(build.stdout + build.stderr)
        if build.returncode or not image.exists():
            failed.append(f"{label} did not build in Icarus (see {work / 'build.log'})")
            continue

        # Run with the inputs from other units at zeros, then at ones
        for level in ("zeros", "ones"):
            sim = subprocess.run(["vvp", "-n", str(image), f"+{level}"], capture_output=True, text=True, cwd=work)
            (work / f"sim_{level}.log").write_text(sim.stdout + sim.stderr)
            for line in sim.stdout.splitlines():
                if line.startswith("xcheck:"):
                    print(f"  {label} {level} {line}", flush=True)
            verdicts = [line for line in sim.stdout.splitlines() if line in ("xcheck: PASS", "xcheck: FAIL")]
            if sim.returncode or verdicts != ["xcheck: PASS"]:
                failed.append(f"{label} with {level} left a control output unknown or did not finish "
                              f"(see {work / f'sim_{level}.log'})")
    if failed:
        raise RuntimeError("; ".join(failed))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("check", choices=["top", "x"])
    parser.add_argument("units", nargs="+")
    parser.add_argument("--syn-dir", required=True, help="folder of a make synth-hier run")
    parser.add_argument("--platform", required=True, help="the flow's ASAP7 platform folder")
    parser.add_argument("--test", default="tb_top:RandomTest", help="cocotb module and test of the top-level run")
    args = parser.parse_args()

    results = []
    for unit in args.units:
        start = time.monotonic()
        try:
            if args.check == "top":
                module, _, testcase = args.test.partition(":")
                run_top(unit, args.syn_dir, args.platform, module, testcase)
            else:
                run_x(unit, args.syn_dir, args.platform)
            verdict = "pass"
        except Exception as error:  # every failure of one unit is reported and the next unit still runs
            verdict = f"FAIL: {error}"
        seconds = time.monotonic() - start
        log(f"{unit} {args.check}: {verdict} ({seconds:.0f} s)")
        results.append((unit, verdict, seconds))

    print(f"\n{'unit':<16} {'check':<6} {'time':>7}  result")
    for unit, verdict, seconds in results:
        print(f"{unit:<16} {args.check:<6} {seconds:>6.0f}s  {verdict}")
    sys.exit(1 if any(verdict != "pass" for _, verdict, _ in results) else 0)


if __name__ == "__main__":
    main()
