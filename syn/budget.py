#!/usr/bin/env python3
"""Port budgets of the units, from their own timing and the top level's wiring."""

import argparse
import math
import os
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import hier  # noqa: E402

MACRO_LIBS = ("fakeram7_2048x39", "fakeregfile_128x64", "fakeregfile_64x64")
TOKEN_RE = re.compile(r"\\(\S+)|(\d+)'[sS]?[bBdDhH][0-9a-fA-FxXzZ_]+|([A-Za-z_]\w*)(?:\[(\d+)(?::(\d+))?\])?")
DECL_RE = re.compile(r"^\s*(input|output|wire)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;", re.M)
CELL_RE = re.compile(r"^  (\w+) (?:#\(\n.*?\n  \) )?(\\\S+|\w+)\s*\(\n(.*?)\n  \);", re.M | re.S)
PIN_RE = re.compile(r"^\s*\.(\w+)\((.*)\),?$", re.M)
TOP = "(top)"


def log(message):
    print(f"budget: {message}", flush=True)


def fail(message):
    sys.exit(f"budget: {message}")


def bus_of(name):
    return re.sub(r"\[\d+\]$", "", name)


def sdc_figures(path):
    """Clock period, uncertainty, shares, port load and driving cell, as the SDC sets them."""
    text = Path(path).read_text()
    figures = {}
    for key in ("clock_period", "clock_uncertainty", "send_share", "wire_share", "port_load",
                "driving_cell"):
        match = re.search(rf"^set {key}\s+(\S+)\s*$", text, re.M)
        if not match:
            fail(f"no {key} found in {path}")
        figures[key] = match.group(1)
    for key in ("clock_period", "clock_uncertainty", "send_share", "wire_share", "port_load"):
        try:
            figures[key] = float(figures[key])
        except ValueError:
            fail(f"{key} in {path} is not a number: {figures[key]}")
    figures["period"] = figures.pop("clock_period")
    figures["uncertainty"] = figures.pop("clock_uncertainty")
    return figures


def liberty_files(platform):
    """Slow corner cell libraries and the macro libraries."""
    folder = Path(platform) / "lib" / "NLDM"
    libs = sorted(folder.glob("*RVT_SS*.lib*")) + [folder / f"{name}.lib" for name in MACRO_LIBS]
    missing = [str(lib) for lib in libs if not lib.exists()]
    if missing or len(libs) == len(MACRO_LIBS):
        fail(f"liberty files missing in {folder}: {missing or 'slow corner cells'}")
    return [str(lib) for lib in libs]


def run_sta(env, log_path):
    """Run one OpenSTA process and stop on any error."""
    script = Path(__file__).resolve().parent / "budget.tcl"
    with open(log_path, "w") as out:
        status = subprocess.run(["sta", "-no_init", "-no_splash", "-exit", str(script)],
                                env={**os.environ, **env}, stdout=out, stderr=subprocess.STDOUT).returncode
    text = Path(log_path).read_text()
    if status != 0 or re.search(r"^Error", text, re.M):
        fail(f"sta failed on {env['DESIGN_NAME']}, see {log_path}")
    return text


def read_model(path):
    """Output, input and port-to-port delays of a unit, by bus."""
    model = {"width": {}, "out": {}, "in": {}, "thru": {}}
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if fields[0] == "width":
            model["width"][fields[1]] = (fields[2], int(fields[3]))
        elif fields[0] in ("out", "in"):
            model[fields[0]][fields[1]] = float(fields[2])
        elif fields[0] == "thru":
            model["thru"][(fields[1], fields[2])] = float(fields[3])
        else:
            fail(f"unparsed line in {path}: {line}")
    if not model["width"]:
        fail(f"empty model {path}")
    return model


def unit_models(args, figures, libs, variants):
    """Model every unit variant, reusing a model newer than its netlist."""
    overrides = dict(item.split("=", 1) for item in args.override)
    unknown = set(overrides) - {unit for unit, _ in variants.values()}
    if unknown:
        fail(f"override of an unknown unit: {sorted(unknown)}")
    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    models = {}
    netlists = {}
    for label, (unit, _) in variants.items():
        if unit in overrides:
            netlist, key = Path(overrides[unit]), f"{unit}_override"
        else:
            netlist, key = Path(args.syn_dir) / "results" / "asap7" / unit / label / "1_2_yosys.v", label
        if not netlist.exists():
            fail(f"missing netlist {netlist}")
        netlists[label] = (unit, key, netlist)

    # Model the small netlists first
    for unit, key, netlist in sorted(set(netlists.values()), key=lambda item: item[2].stat().st_size):
        model_path = work / f"{key}.model"
        if key not in models:
            script = Path(__file__).resolve().parent / "budget.tcl"
            newest = max(netlist.stat().st_mtime, script.stat().st_mtime, Path(args.sdc).stat().st_mtime)
            if not model_path.exists() or model_path.stat().st_mtime < newest:
                log(f"modelling {key} from {netlist}")
                run_sta({"DESIGN_NAME": unit, "ZCI_BUDGET_MODE": "model", "ZCI_NETLIST": str(netlist),
                         "ZCI_LIBS": " ".join(libs), "ZCI_PERIOD": f"{figures['period']:g}",
                         "ZCI_DRIVING_CELL": figures["driving_cell"],
                         "ZCI_PORT_LOAD": f"{figures['port_load']:g}",
                         "ZCI_MODEL": str(model_path) + ".tmp"}, work / f"{key}.model.log")
                os.replace(str(model_path) + ".tmp", model_path)
            else:
                log(f"reusing the model of {key}")
            models[key] = read_model(model_path)
    return models, netlists


def expand(expr, widths):
    """Net bits of a connection, constants dropped."""
    bits = []
    for escaped, const, name, high, low in TOKEN_RE.findall(expr):
        if escaped:
            bits.append(escaped)
        elif const:
            continue
        elif high and low:
            step = 1 if int(low) >= int(high) else -1
            bits += [f"{name}[{i}]" for i in range(int(high), int(low) + step, step)]
        elif high:
            bits.append(f"{name}[{high}]")
        elif name in widths and widths[name] is not None:
            high, low = widths[name]
            step = 1 if low >= high else -1
            bits += [f"{name}[{i}]" for i in range(high, low + step, step)]
        else:
            bits.append(name)
    return bits


def top_wiring(path, owner, models):
    """Drivers and loads of every net bit of the top netlist, by unit port bus."""
    text = Path(path).read_text()
    widths = {}
    top_ports = {}
    for kind, high, low, name in DECL_RE.findall(text):
        name = name.lstrip("\\")
        widths[name] = (int(high), int(low)) if high else None
        if kind != "wire":
            top_ports[name] = kind
    drivers = {}
    loads = {}

    def connect(bits, node, direction):
        for bit in bits:
            if direction == "out":
                if bit in drivers and drivers[bit] != node:
                    fail(f"net {bit} has two drivers, {drivers[bit]} and {node}")
                drivers[bit] = node
            else:
                loads.setdefault(bit, set()).add(node)

    for name, kind in top_ports.items():
        if name in ("i_clk", "i_rst_n"):
            continue
        direction = "out" if kind == "input" else "in"
        connect(expand(name, widths), (TOP, name), direction)

    glue = []
    count = 0
    for cell, name, body in CELL_RE.findall(text):
        name = name.lstrip("\\")
        pins = PIN_RE.findall(body)
        if cell.startswith("zci_"):
            if name not in owner:
                fail(f"instance {name} of {cell} is not in the synthesis plan")
            width = models[owner[name]]["width"]
            for port, expr in pins:
                if port in ("i_clk", "i_rst_n"):
                    continue
                if port not in width:
                    fail(f"port {port} of {name} is not in the model of {cell}")
                connect(expand(expr, widths), (name, port), width[port][0])
            count += 1
        else:
            glue.append((cell, name, pins))
    if count != len(owner):
        fail(f"found {count} unit instances in the top netlist, expected {len(owner)}")

    # Join the nets through the top level's own gates, whose delay is not counted
    for cell, name, pins in glue:
        outputs = [expand(expr, widths) for port, expr in pins if port == "Y"]
        inputs = [bit for port, expr in pins if port != "Y" for bit in expand(expr, widths)]
        if len(outputs) != 1 or len(outputs[0]) != 1:
            fail(f"top-level cell {name} ({cell}) has no single output Y")
        out_bit = outputs[0][0]
        for bit in inputs:
            loads.setdefault(bit, set()).update(loads.get(out_bit, set()))
        loads.pop(out_bit, None)
        log(f"top-level gate {name} ({cell}) joins {', '.join(inputs)} to {out_bit}")
    return drivers, loads


class Graph:
    """Unit port buses as nodes, nets and port-to-port paths as edges."""

    def __init__(self, figures, owner, owner_unit, models, drivers, loads):
        self.period = figures["period"]
        self.uncertainty = figures["uncertainty"]
        self.wire = figures["wire_share"]
        send = figures["send_share"] * self.period
        self.owner = owner
        self.owner_unit = owner_unit
        self.models = models
        self.fanout = {}
        for bit, driver in drivers.items():
            for load in loads.get(bit, ()):
                self.fanout.setdefault(driver, set()).add(load)
        self.fanin = {}
        for driver, nodes in self.fanout.items():
            for load in nodes:
                self.fanin.setdefault(load, set()).add(driver)
        self.thru_out = {}
        self.thru_in = {}
        for name, label in owner.items():
            for (bus_in, bus_out), delay in models[label]["thru"].items():
                self.thru_out.setdefault((name, bus_in), []).append(((name, bus_out), delay))
                self.thru_in.setdefault((name, bus_out), []).append(((name, bus_in), delay))
        # Treat the outside as a unit that sends by the send share and receives in the
        # rest, each less half the wire share of the net to or from it
        self.top_arrival = send - self.wire / 2
        self.top_required = send + self.wire / 2 - self.uncertainty

    def model(self, node):
        return self.models[self.owner[node[0]]]

    def order(self):
        """Driving output nodes in wiring order, or a loop stops the run."""
        edges = {}
        for driver, nodes in self.fanout.items():
            for load in nodes:
                for out_node, _ in self.thru_out.get(load, ()):
                    edges.setdefault(driver, set()).add(out_node)
        indegree = {node: 0 for node in self.fanout}
        for targets in edges.values():
            for node in targets:
                indegree[node] = indegree.get(node, 0) + 1
        ready = sorted(node for node, degree in indegree.items() if degree == 0)
        order = []
        while ready:
            node = ready.pop()
            order.append(node)
            for target in sorted(edges.get(node, ())):
                indegree[target] -= 1
                if indegree[target] == 0:
                    ready.append(target)
        if len(order) != len(indegree):
            left = sorted(node for node, degree in indegree.items() if degree > 0)
            fail(f"combinational loop through unit ports: {left[:8]}")
        return order

    def times(self):
        """Arrival and required time of every driving output node."""
        order = self.order()
        arrival = {}
        for node in order:
            if node[0] == TOP:
                arrival[node] = self.top_arrival
                continue
            times = [self.model(node)["out"].get(node[1], -math.inf)]
            for in_node, delay in self.thru_in.get(node, ()):
                for driver in self.fanin.get(in_node, ()):
                    times.append(arrival[driver] + self.wire + delay)
            arrival[node] = max(times)
        # Take the wire share of the net off the required time at its loads
        required = {}
        for node in reversed(order):
            times = []
            for load in self.fanout.get(node, ()):
                if load[0] == TOP:
                    times.append(self.top_required - self.wire)
                    continue
                register = self.model(load)["in"].get(load[1])
                if register is not None:
                    times.append(self.period - self.uncertainty - register - self.wire)
                for out_node, delay in self.thru_out.get(load, ()):
                    if out_node in required:
                        times.append(required[out_node] - delay - self.wire)
            required[node] = min(times, default=math.inf)
        return arrival, required

    def is_thru(self, node):
        return node in self.thru_in or node in self.thru_out

    def budgets(self):
        """Input and output delays of the nets that touch a port-to-port path."""
        arrival, required = self.times()
        delays = {}
        nets = []

        def keep(module, port, kind, delay):
            key = (module, port)
            if key not in delays or delay > delays[key][1]:
                delays[key] = (kind, delay)

        for node, loads in sorted(self.fanout.items()):
            if not (self.is_thru(node) or any(self.is_thru(load) for load in loads)):
                continue
            at, rt = arrival[node], required[node]
            if math.isinf(at) or math.isinf(rt):
                continue
            if node[0] == TOP:
                split = at
            else:
                length = at + self.period - rt
                split = at + (rt - at) * at / length
            nets.append((node, at, rt, split))
            if node[0] != TOP:
                keep(self.unit(node), node[1], "out", self.period - self.uncertainty - split)
            for load in loads:
                if load[0] != TOP:
                    keep(self.unit(load), load[1], "in", split + self.wire)
        return delays, nets

    def unit(self, node):
        return self.owner_unit[node[0]]


def write_budgets(path, delays):
    """Write the Tcl dict that the unit SDC applies."""
    lines = ["# Written by make budgets from the unit netlists and the top wiring, do not edit by hand",
             "set port_budgets {"]
    for module in sorted({module for module, _ in delays}):
        lines.append(f"  {module} {{")
        for (owner, port), (kind, delay) in sorted(delays.items()):
            if owner != module:
                continue
            lines.append(f"    {port} {{{kind} {delay:.1f}}}")
        lines.append("  }")
    lines.append("}")
    Path(path).write_text("\n".join(lines) + "\n")
    log(f"{len(delays)} port budgets written to {path}")


def check_units(args, figures, libs, netlists):
    """Time every unit netlist alone with the unit SDC."""
    results = []
    for key, unit, netlist in sorted({(key, unit, netlist) for unit, key, netlist in netlists.values()}):
        log(f"checking {key}")
        text = run_sta({"DESIGN_NAME": unit, "ZCI_BUDGET_MODE": "check", "ZCI_NETLIST": str(netlist),
                        "ZCI_LIBS": " ".join(libs), "SDC_FILE": str(Path(args.sdc).resolve())},
                       Path(args.work) / f"{key}.check.log")
        match = re.search(r"^budget: check (\S+) worst (\S+) port-to-port (\S+) failing-ends (\d+) of (\d+)",
                          text, re.M)
        if not match:
            fail(f"no check result for {key}")
        results.append((key, match.group(2), match.group(3), match.group(4), match.group(5)))
        log(f"{key}: worst setup slack {match.group(2)} ps, port-to-port {match.group(3)} ps,"
            f" {match.group(4)} of {match.group(5)} port-to-port endpoints negative")
    short = [key for key, _, _, failing, _ in results if int(failing) > 0]
    log(f"{len(short)} of {len(results)} unit netlists have a negative port-to-port path"
        + (f": {' '.join(short)}" if short else ""))
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("syn_dir", help="folder of a make synth-hier run")
    parser.add_argument("out", help="budget file to write")
    parser.add_argument("--platform", required=True, help="ASAP7 platform folder of the flow")
    parser.add_argument("--sdc", default="syn/constraints.sdc")
    parser.add_argument("--work", required=True, help="folder for the unit models and logs")
    parser.add_argument("--override", action="append", default=[], metavar="UNIT=NETLIST",
                        help="time every instance of UNIT from NETLIST in place of the plan's")
    parser.add_argument("--check", action="store_true", help="time every unit alone with the SDC")
    args = parser.parse_args()

    figures = sdc_figures(args.sdc)
    libs = liberty_files(args.platform)
    if args.check and Path(args.out).resolve() != Path(args.sdc).resolve().parent / "layout" / "budgets.tcl":
        fail(f"the SDC reads its budgets from layout/budgets.tcl beside it, not from {args.out}")
    plan = Path(args.syn_dir) / "variants.mk"
    top = Path(args.syn_dir) / "results" / "asap7" / "zci_top" / "hier" / "1_2_yosys.v"
    for path in (plan, top):
        if not path.exists():
            fail(f"missing {path}")
    variants = hier.read_plan(plan)
    log(f"period {figures['period']:g} ps, uncertainty {figures['uncertainty']:g} ps,"
        f" {len(variants)} unit variants")

    models, netlists = unit_models(args, figures, libs, variants)
    owner = {}
    owner_unit = {}
    for label, (unit, names) in variants.items():
        for name in names:
            owner[name.lstrip("\\")] = netlists[label][1]
            owner_unit[name.lstrip("\\")] = unit
    drivers, loads = top_wiring(top, owner, models)
    graph = Graph(figures, owner, owner_unit, models, drivers, loads)
    delays, nets = graph.budgets()

    period = figures["period"]
    log(f"every net between units gets {figures['wire_share']:g} ps, every input is driven by"
        f" {figures['driving_cell']} and every output loaded with {figures['port_load']:g} fF")
    for node, at, rt, split in nets:
        log(f"net {node[0]}.{node[1]}: arrival {at:.1f}, required {rt:.1f},"
            f" slack {rt - at:.1f}, split at {split:.1f} ps")

    # List the chains that the wire shares leave short
    short = sorted((rt - at, node) for node, at, rt, _ in nets if rt < at)
    for slack, node in short:
        log(f"miss: the chain through net {node[0]}.{node[1]} is {-slack:.1f} ps short with its wire shares")
    log(f"{len(short)} of {len(nets)} budgeted nets are on a chain that misses with its wire shares")
    for module in sorted({module for module, _ in delays}):
        for kind, side in (("in", "from its inputs"), ("out", "up to its outputs")):
            shares = [(period - delay) / period for (name, _), (port_kind, delay) in delays.items()
                      if name == module and port_kind == kind]
            if shares:
                log(f"{module}: {len(shares)} budgeted ports get {min(shares):.1%} to {max(shares):.1%}"
                    f" of the period {side}")
    write_budgets(args.out, delays)

    if args.check:
        check_units(args, figures, libs, netlists)


if __name__ == "__main__":
    main()
