#!/usr/bin/env python3
"""Draw one-line RTL faults for mutation testing."""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv/mutants/mutants.tsv"
COLUMNS = ["id", "file", "line", "unit", "kind", "operator", "old", "new", "test", "status", "waiver"]
SEED = "zander-ci mutants"

SKIP_FILES = {"zci_pkg.sv", "zci_trk_pkg.sv", "zci_top.sv", "zci_ram_1p.sv", "zci_ram_1r1w.sv"}

ARB = ("zci_arb", "dv/units/arb/test_arb.py::test_arb")
ACE = ("zci_ace_port", "dv/units/ports/test_ports.py::test_ace_port")
LITE = ("zci_lite_port", "dv/units/ports/test_ports.py::test_lite_port")
LBUF = ("zci_lbuf", "dv/units/lbuf/test_lbuf.py::test_lbuf")
MEM_IF = ("zci_mem_if", "dv/units/mem_if/test_mem_if.py::test_mem_if")
REGS = ("zci_regs", "dv/units/regs/test_regs.py::test_regs")
RESP = ("zci_resp", "dv/units/resp/test_resp.py::test_resp")
SF = ("zci_sf", "dv/units/sf/test_sf.py::test_sf")
SNP = ("zci_snp", "dv/units/snp/test_snp.py::test_snp")
TRK = ("zci_trk", "dv/units/trk/test_trk.py::test_trk")
BAR_DVM = ("zci_bar_dvm", "dv/units/dvm/test_dvm.py")
EXCL = ("zci_excl", "dv/units/excl/test_excl.py::test_excl")
PORT_RD = ("zci_ace_port", "dv/units/resp/test_resp.py::test_port_rd")

# Shared submodules are charged to the first unit test that builds them.
OWNER = {
    "zci_arb": ARB, "zci_arb_mover": ARB, "zci_rr_pick": ARB,
    "zci_ace_port": ACE, "zci_ace_snoop": ACE, "zci_fifo": ACE, "zci_port_check": ACE,
    "zci_port_flt": ACE, "zci_port_rd": ACE, "zci_port_wr": ACE, "zci_slot_table": ACE,
    "zci_wbuf": ACE, "zci_lite_port": LITE,
    "zci_port_rd_req": PORT_RD, "zci_port_rd_slots": PORT_RD, "zci_port_rd_engine": PORT_RD,
    "zci_lbuf": LBUF, "zci_mem_if": MEM_IF, "zci_regs": REGS, "zci_regs_log": REGS,
    "zci_resp": RESP,
    "zci_sf": SF, "zci_sf_ecc_dec": SF, "zci_sf_ecc_enc": SF, "zci_sf_plru": SF,
    "zci_snp": SNP, "zci_snp_chan": SNP, "zci_bar_dvm": BAR_DVM, "zci_excl": EXCL,
    "zci_trk": TRK, "zci_trk_decide": TRK, "zci_trk_entry": TRK, "zci_trk_flt": TRK,
    "zci_trk_issue": TRK, "zci_trk_snoop": TRK, "zci_trk_cam": TRK, "zci_trk_cam_line": TRK,
}

PREFIX_OWNER = {"zci_port_": ACE, "zci_ace_": ACE, "zci_trk_": TRK, "zci_sf_": SF, "zci_arb_": ARB}


def owner(module):
    """Return (unit, test) for an RTL module, by name or by its unit prefix."""
    if module in OWNER:
        return OWNER[module]
    for prefix, unit in PREFIX_OWNER.items():
        if module.startswith(prefix):
            return unit
    sys.exit(f"draw: no unit test is known for {module}, add it to OWNER")


CONTROL_NAME = re.compile(
    r"valid|ready|vld|rdy|state|cnt|count|credit|ptr|busy|full|empty|pend|grant|gnt|req|ack|"
    r"lock|stall|hit|last|done|sel|pick|advance|accept|fire|_en\b|_en_|enable|push|pop|load|"
    r"wait|hold|busy|free|alloc|block|retry", re.I)
DECL = re.compile(r"^\s*(logic|wire|reg|bit|int|integer|input|output|inout|parameter|localparam|"
                  r"typedef|genvar|import|module|function|task|for|foreach|while|return)\b")
VALID_NAME = re.compile(r"valid|ready|vld|rdy", re.I)
ASSIGN = re.compile(r"^(\s*(?:assign\s+|else\s+)?)([\w.\[\]:+\-* ]+?)(\s*(?:<=|=)\s*)(.+?)(;\s*)$")
COND = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*(?:begin\s*)?|\s+[^;]*;\s*)$")
LABEL = re.compile(r"^(\s*)((?:[\w']+\s*,\s*)*[\w']+)(\s*:\s*)(?!:)")
TOKEN = r"!?~?[\w.']+(?:\[[^\[\]]*\])*(?:\.\w+)?"
OPERAND = r"[\w.]+(?:\[[^\[\]]*\])*"


def balanced(text):
    depth = 0
    for char in text:
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth < 0:
            return False
    return depth == 0


def bump(literal):
    """Move a constant by one, or flip a one-bit or fill constant."""
    fills = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}
    if literal in fills:
        return fills[literal]
    match = re.fullmatch(r"(\d+)'d(\d+)", literal)
    if match:
        width, value = int(match[1]), int(match[2])
        value = value + 1 if value + 1 < 2 ** width else value - 1
        return f"{width}'d{value}"
    if literal.isdigit():
        return str(int(literal) + 1)
    return None


def op_invert(expr, kind):
    return f"!({expr})" if kind == "cond" else None


def op_and_or(expr, kind):
    if "&&" in expr:
        return expr.replace("&&", "||", 1)
    if "||" in expr:
        return expr.replace("||", "&&", 1)
    return None


def op_eq(expr, kind):
    match = re.search(r"==|!=", expr)
    if not match:
        return None
    return expr[:match.start()] + ("!=" if match[0] == "==" else "==") + expr[match.end():]


def op_less(expr, kind):
    match = re.search(r" (<=|<|>=|>) ", expr)
    if not match:
        return None
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match[1]]
    return expr[:match.start()] + f" {swap} " + expr[match.end():]


def op_constant(expr, kind):
    for match in re.finditer(r"(?<![\w'])(\d+'[db]\d+|'[01]|\d+)(?![\w'])", expr):
        new = bump(match[0])
        if new:
            return expr[:match.start()] + new + expr[match.end():]
    return None


def op_drop_or(expr, kind):
    match = re.search(r"\s*(\|\||\|)\s*" + TOKEN + r"(?=\s*(\)|$))", expr)
    if not match:
        return None
    return expr[:match.start()] + expr[match.end():]


def op_swap(expr, kind):
    match = re.search(r"\?\s*(" + TOKEN + r")\s*:\s*(" + TOKEN + r")\s*$", expr)
    if match:
        return expr[:match.start()] + f"? {match[2]} : {match[1]}"
    match = re.search(r"(?<![\w'.\])])(" + OPERAND + r")\s+-\s+(" + OPERAND + r")(?![\w'(\[.])", expr)
    if match:
        return expr[:match.start()] + f"{match[2]} - {match[1]}" + expr[match.end():]
    return None


ZERO = re.compile(r"'0|\d*'[bdh]0+|0")
ONES = re.compile(r"'1|1'b1")


def op_stick_0(expr, kind):
    return "'0" if kind == "valid" and not ZERO.fullmatch(expr) else None


def op_stick_1(expr, kind):
    return "'1" if kind == "valid" and not ONES.fullmatch(expr) else None


def op_zero_data(expr, kind):
    return "'0" if kind == "data" and not ZERO.fullmatch(expr) else None


OPERATORS = [
    ("invert-condition", op_invert),
    ("and-or", op_and_or),
    ("eq-ne", op_eq),
    ("lt-le", op_less),
    ("constant", op_constant),
    ("drop-or-term", op_drop_or),
    ("swap-operands", op_swap),
    ("stick-0", op_stick_0),
    ("stick-1", op_stick_1),
    ("zero-data", op_zero_data),
]


def split_line(text):
    """Return (prefix, expression, suffix, role, kind) for a line that carries logic."""
    code = text.split("//")[0].rstrip()
    stripped = code.strip()
    if not stripped or DECL.match(code) or stripped.startswith(("`", "a_")):
        return None

    # Conditions
    match = COND.match(code)
    if match and match[2].strip() == "!i_rst_n":
        return None
    if match and balanced(match[2]):
        return match[1] + "(", match[2], ")" + match[3], "cond", "control"

    # Case items, with or without a statement
    label = LABEL.match(code)
    head = label[0] if label else ""
    rest = code[len(head):]
    if label and rest.strip() in ("", "begin"):
        return label[1], label[2], label[3] + rest, "label", "control"

    # Assignments
    match = ASSIGN.match(rest)
    if match and balanced(match[4]):
        target = match[2]
        kind = "control" if CONTROL_NAME.search(target) else "data"
        role = "valid" if VALID_NAME.search(target) else "state" if kind == "control" else "data"
        return head + match[1] + target + match[3], match[4], match[5], role, kind
    return None


def candidates(files=None):
    """List every (file, line, kind, text) where at least one operator applies."""
    found = []
    for path in sorted((REPO / "rtl").glob("zci_*.sv")):
        if path.name in SKIP_FILES or (files and path.name not in files):
            continue
        in_asserts = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if text.startswith("`ifndef SYNTHESIS"):
                in_asserts = True
            if in_asserts:
                in_asserts = not text.startswith("`endif")
                continue
            parts = split_line(text)
            if parts and any(function(parts[1], parts[3]) for _, function in OPERATORS):
                found.append((f"rtl/{path.name}", number, parts[4], text))
    return found


def random_source(seed):
    """Write a fixed byte stream for shuf, so every draw can be repeated."""
    handle = tempfile.NamedTemporaryFile(prefix="zci_mut_", delete=False)
    block = hashlib.sha256(f"{SEED} {seed}".encode()).digest()
    for _ in range(4096):
        handle.write(block)
        block = hashlib.sha256(block).digest()
    handle.close()
    return handle.name


def shuffle(items, count, source):
    keys = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=keys, capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def mutate(text, pick):
    prefix, expr, suffix, role, _ = split_line(text)
    applicable = [(name, function(expr, role)) for name, function in OPERATORS]
    applicable = [(name, new) for name, new in applicable if new]
    name, new = applicable[pick % len(applicable)]
    return name, (prefix + new + suffix).strip()


def read_table():
    if not TABLE.exists():
        return []
    lines = TABLE.read_text().splitlines()
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line.strip()]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30, help="faults to draw, half control")
    parser.add_argument("--add", action="store_true", help="append a new draw to the table")
    parser.add_argument("--files", nargs="+", help="draw only from these RTL files, by name")
    args = parser.parse_args()

    rows = read_table()
    if rows and not args.add:
        sys.exit(f"draw: {TABLE.relative_to(REPO)} already holds {len(rows)} rows, use --add")

    # Leave out lines already in the table
    taken = {(row["file"], int(row["line"])) for row in rows}
    pool = [item for item in candidates(args.files) if (item[0], item[1]) not in taken]
    # Seed each draw from the table size, so the first draw uses 1
    seed = len(rows) + 1
    source = random_source(seed)
    print(f"draw: seed {seed}, {len(pool)} candidate lines")

    # Draw half from control logic and half from the data path
    control = [item for item in pool if item[2] == "control"]
    data = [item for item in pool if item[2] == "data"]
    half = args.count // 2
    drawn = shuffle(control, args.count - half, source) + shuffle(data, half, source)
    Path(source).unlink()

    # Number new rows after the highest id, because rows can leave the table
    start = max((int(row["id"].lstrip("M")) for row in rows), default=0) + 1
    for offset, (file, number, kind, text) in enumerate(drawn):
        name, new = mutate(text, start + offset)
        module = Path(file).stem
        unit, test = owner(module)
        rows.append({"id": f"M{start + offset:02d}", "file": file, "line": str(number),
                     "unit": unit, "kind": kind, "operator": name, "old": text.strip(),
                     "new": new, "test": test, "status": "", "waiver": ""})
        print(f"draw: M{start + offset:02d} {file}:{number} {kind} {name}")

    # Write the table
    out = ["\t".join(COLUMNS)] + ["\t".join(row[c] for c in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(out) + "\n")
    print(f"draw: wrote {len(rows)} rows to {TABLE.relative_to(REPO)}")


if __name__ == "__main__":
    main()
