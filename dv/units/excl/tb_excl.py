"""Exclusive monitor table unit testbench"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

NUM_PORTS = 8
MON_PER_PORT = 4
ID_W = 8
LINE_ADDR_W = 34


class MonitorTable:
    """Expected monitors of one slice: per port, up to MON_PER_PORT (ID, line) pairs, oldest set first."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.entries = [[] for _ in range(NUM_PORTS)]

    def check(self, port, ident, line):
        return (ident, line) in self.entries[port]

    def valid(self):
        return [(port, ident, line) for port in range(NUM_PORTS) for ident, line in self.entries[port]]

    def clear(self, line):
        for port in range(NUM_PORTS):
            self.entries[port] = [entry for entry in self.entries[port] if entry[1] != line]

    def set(self, port, ident, line):
        """Reuse the same ID and line, else a free monitor, else replace the one set longest ago.

        Every set, a reuse included, makes its monitor the newest of the port.
        """
        entries = self.entries[port]
        if (ident, line) in entries:
            entries.remove((ident, line))
        elif len(entries) == MON_PER_PORT:
            entries.pop(0)
        entries.append((ident, line))

    def step(self, set_op=None, clear_line=None, bypass_line=None):
        """One clock edge: both clears are applied before a set of the same cycle."""
        if clear_line is not None:
            self.clear(clear_line)
        if bypass_line is not None:
            self.clear(bypass_line)
        if set_op is not None:
            self.set(*set_op)


class ExclBench:
    """Drives one operation per cycle and compares o_chk_pass with the model in every cycle."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.model = MonitorTable()
        self.rng = random.Random(seed)
        self.checks = 0
        self.errors = []
        self.cycle = 0

    async def start(self):
        # Hold reset from time zero, because the state before the first reset is random
        self.dut.i_rst_n.value = 0
        cocotb.start_soon(Clock(self.dut.i_clk, 2, unit="ns").start())
        await self.reset()

    def idle(self):
        dut = self.dut
        dut.i_set_valid.value = 0
        dut.i_set_port.value = 0
        dut.i_set_id.value = 0
        dut.i_set_line.value = 0
        dut.i_clr_valid.value = 0
        dut.i_clr_line.value = 0
        dut.i_bypass_clr_valid.value = 0
        dut.i_bypass_clr_line.value = 0
        dut.i_chk_port.value = 0
        dut.i_chk_id.value = 0
        dut.i_chk_line.value = 0

    async def reset(self, cycles=3):
        # Drive random set and clear requests in reset, which must be ignored
        dut = self.dut
        await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        for _ in range(cycles):
            dut.i_set_valid.value = 1
            dut.i_set_port.value = self.rng.randrange(NUM_PORTS)
            dut.i_set_id.value = self.rng.randrange(1 << ID_W)
            dut.i_set_line.value = self.rng.randrange(1 << LINE_ADDR_W)
            dut.i_clr_valid.value = 0
            dut.i_bypass_clr_valid.value = 0
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.idle()
        self.model.reset()

    async def cycle_op(self, set_op=None, clear_line=None, check=None, bypass_line=None):
        """Present one cycle of inputs, compare the check, then let the edge apply the update."""
        dut = self.dut
        dut.i_set_valid.value = int(set_op is not None)
        if set_op is not None:
            dut.i_set_port.value, dut.i_set_id.value, dut.i_set_line.value = set_op
        dut.i_clr_valid.value = int(clear_line is not None)
        if clear_line is not None:
            dut.i_clr_line.value = clear_line
        dut.i_bypass_clr_valid.value = int(bypass_line is not None)
        if bypass_line is not None:
            dut.i_bypass_clr_line.value = bypass_line
        if check is not None:
            dut.i_chk_port.value, dut.i_chk_id.value, dut.i_chk_line.value = check
        await ReadOnly()
        if check is not None:
            self.compare(check, int(dut.o_chk_pass.value))
        await RisingEdge(dut.i_clk)
        self.cycle += 1
        self.model.step(set_op, clear_line, bypass_line)
        self.idle()

    def compare(self, check, seen):
        self.checks += 1
        expected = int(self.model.check(*check))
        if seen != expected:
            port, ident, line = check
            text = (f"cycle {self.cycle}: check port {port} ID 0x{ident:x} line 0x{line:x} gave "
                    f"o_chk_pass {seen}, expected {expected}")
            self.errors.append(text)
            self.dut._log.error(text)

    async def check(self, port, ident, line):
        await self.cycle_op(check=(port, ident, line))

    async def expect(self, port, ident, line, expected, what):
        """Directed check whose expected value is stated by the test and must agree with the model."""
        assert self.model.check(port, ident, line) == expected, f"model disagrees with the test: {what}"
        await self.check(port, ident, line)

    async def fill(self, port, first_id, lines):
        """Set one monitor of a port per line, with IDs counting up from first_id."""
        for index, line in enumerate(lines):
            await self.cycle_op(set_op=(port, first_id + index, line))

    async def expect_filled(self, port, first_id, lines, expected, what):
        """Directed checks of the monitors that fill set."""
        for index, line in enumerate(lines):
            await self.expect(port, first_id + index, line, expected, what)

    async def sweep(self, extra=()):
        """Check every monitor the model holds, plus near misses of each and any extra triples."""
        triples = list(self.model.valid())
        for port, ident, line in list(triples):
            triples += [((port + 1) % NUM_PORTS, ident, line), (port, ident ^ 1, line), (port, ident, line ^ 1)]
        for triple in triples + list(extra):
            await self.check(*triple)

    def verdict(self, name):
        self.dut._log.info(f"{name}: {self.checks} checks over {self.cycle} cycles, {len(self.errors)} errors")
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


def lines_of(count, base=0x1234_5000):
    return [base + 2 * index for index in range(count)]


async def make_bench(dut, seed):
    bench = ExclBench(dut, seed)
    await bench.start()
    return bench


@cocotb.test()
async def set_and_check(dut):
    """A set passes the check of its own port, ID and line only, from the next cycle."""
    bench = await make_bench(dut, 1)
    line = 0x2_ABCD_EF01

    # Check in the cycle of the set, which still sees the old state
    await bench.cycle_op(set_op=(5, 0x3C, line), check=(5, 0x3C, line))
    await bench.expect(5, 0x3C, line, True, "set taken")
    await bench.expect(5, 0x3D, line, False, "other ID")
    await bench.expect(5, 0x3C, line + 1, False, "other line")
    await bench.expect(4, 0x3C, line, False, "other port")

    # Set the widest values of every field
    top = (NUM_PORTS - 1, (1 << ID_W) - 1, (1 << LINE_ADDR_W) - 1)
    await bench.cycle_op(set_op=top)
    await bench.expect(*top, True, "widest fields")
    await bench.expect(NUM_PORTS - 1, (1 << ID_W) - 1, (1 << LINE_ADDR_W) - 2, False, "line LSB")
    await bench.expect(NUM_PORTS - 1, (1 << ID_W) - 1, (1 << (LINE_ADDR_W - 1)) - 1, False, "line MSB")
    await bench.sweep()
    bench.verdict("set_and_check")


@cocotb.test()
async def reuse_same_id_and_line(dut):
    """A repeated set of the same ID and line takes no second entry."""
    bench = await make_bench(dut, 2)
    port = 2
    lines = lines_of(4)

    # Set the first line three times, then fill the other three entries
    for _ in range(3):
        await bench.cycle_op(set_op=(port, 7, lines[0]))
    for index in range(1, 4):
        await bench.cycle_op(set_op=(port, 7, lines[index]))
    for line in lines:
        await bench.expect(port, 7, line, True, "four distinct monitors after a reused set")

    # Reuse an entry in a full table, which replaces nothing
    await bench.cycle_op(set_op=(port, 7, lines[2]))
    for line in lines:
        await bench.expect(port, 7, line, True, "reuse in a full table")

    # Set the same line under another ID, which replaces the oldest
    await bench.cycle_op(set_op=(port, 8, lines[1]))
    await bench.expect(port, 8, lines[1], True, "same line, other ID")
    await bench.expect(port, 7, lines[0], False, "oldest replaced by the new ID")
    await bench.sweep()
    bench.verdict("reuse_same_id_and_line")


@cocotb.test()
async def free_entry_first(dut):
    """A set takes a free entry before it replaces one."""
    bench = await make_bench(dut, 3)
    port = 6
    lines = lines_of(6, 0x3_0000_0100)

    # Fill, free one entry with a clear, then set a new line
    await bench.fill(port, 0, lines[:4])
    await bench.cycle_op(clear_line=lines[2])
    await bench.expect(port, 2, lines[2], False, "cleared")
    await bench.cycle_op(set_op=(port, 9, lines[4]))
    for index in (0, 1, 3):
        await bench.expect(port, index, lines[index], True, "kept while a free entry existed")
    await bench.expect(port, 9, lines[4], True, "new set in the free entry")

    # Replace the oldest once the table is full again
    await bench.cycle_op(set_op=(port, 10, lines[5]))
    await bench.expect(port, 0, lines[0], False, "oldest replaced once the table was full")
    await bench.expect(port, 10, lines[5], True, "replacing set")
    await bench.sweep()
    bench.verdict("free_entry_first")


@cocotb.test()
async def replacement_in_turn(dut):
    """Sets into a full table replace the port's entries in turn, oldest first."""
    bench = await make_bench(dut, 4)
    port = 4
    lines = lines_of(13, 0x1_0000_0000)

    # Fill four entries, then step through three rounds of replacement
    await bench.fill(port, 0x80, lines[:4])
    for index in range(4, 13):
        await bench.cycle_op(set_op=(port, 0x80 + index, lines[index]))
        live = range(index - 3, index + 1)
        for older in range(index + 1):
            await bench.expect(port, 0x80 + older, lines[older], older in live,
                               f"after set {index}, line {older}")
    bench.verdict("replacement_in_turn")


@cocotb.test()
async def replace_oldest_after_refill(dut):
    """A monitor refilled through a free entry is the newest, and a reuse makes its monitor the newest."""
    bench = await make_bench(dut, 10)
    port, other = 1, 5
    lines = lines_of(7, 0x0_7700_0000)
    ids = [0x0A, 0x0B, 0x0C, 0x0D, 0x0E, 0x0F, 0x10]

    # Fill the port with (a,L1) to (d,L4)
    await bench.fill(port, ids[0], lines[:4])

    # Clear L1 as a write of another port does, then refill the free monitor with (e,L5)
    await bench.cycle_op(set_op=(other, 0x55, lines[6]), clear_line=lines[0])
    await bench.cycle_op(set_op=(port, ids[4], lines[4]))

    # Set (f,L6), which must replace (b,L2) and keep (e,L5)
    await bench.cycle_op(set_op=(port, ids[5], lines[5]))
    await bench.expect(port, ids[1], lines[1], False, "oldest (b,L2) replaced")
    for index in (2, 3, 4, 5):
        await bench.expect(port, ids[index], lines[index], True, f"monitor {index} kept")

    # Reuse (c,L3), then set (g,L1), which must replace (d,L4) rather than (c,L3)
    await bench.cycle_op(set_op=(port, ids[2], lines[2]))
    await bench.cycle_op(set_op=(port, ids[6], lines[0]))
    await bench.expect(port, ids[3], lines[3], False, "oldest (d,L4) replaced after the reuse of (c,L3)")
    for index in (2, 4, 5):
        await bench.expect(port, ids[index], lines[index], True, f"monitor {index} kept after the reuse")
    await bench.expect(port, ids[6], lines[0], True, "new monitor (g,L1)")
    await bench.expect(other, 0x55, lines[6], True, "other port untouched")
    await bench.sweep()
    bench.verdict("replace_oldest_after_refill")


@cocotb.test()
async def ports_isolated(dut):
    """Sets of one port never touch the entries of another port."""
    bench = await make_bench(dut, 5)
    lines = lines_of(4, 0x0_00F0_0000)

    # Fill every port with the same IDs and lines
    for port in range(NUM_PORTS):
        await bench.fill(port, 0, lines)

    # Churn port 3 through many replacements
    for index in range(20):
        await bench.cycle_op(set_op=(3, 0x40 + index, 0x0_0F00_0000 + index))
    for port in range(NUM_PORTS):
        await bench.expect_filled(port, 0, lines, port != 3, f"port {port} after port 3 churn")
    await bench.sweep()
    bench.verdict("ports_isolated")


@cocotb.test()
async def clear_every_port(dut):
    """A clear removes the line from every port and leaves other lines."""
    bench = await make_bench(dut, 6)
    target, other = 0x2_0000_0040, 0x2_0000_0042
    for port in range(NUM_PORTS):
        await bench.cycle_op(set_op=(port, port, target))
        await bench.cycle_op(set_op=(port, port + 1, target))
        await bench.cycle_op(set_op=(port, port, other))
    await bench.cycle_op(clear_line=target)
    for port in range(NUM_PORTS):
        await bench.expect(port, port, target, False, "cleared line")
        await bench.expect(port, port + 1, target, False, "cleared line, second ID")
        await bench.expect(port, port, other, True, "other line kept")

    # Clear a line nobody holds
    await bench.cycle_op(clear_line=0x2_0000_0044)
    await bench.sweep()
    bench.verdict("clear_every_port")


@cocotb.test()
async def clear_before_set(dut):
    """A clear and a set of the same line in one cycle leave the set's monitor valid."""
    bench = await make_bench(dut, 7)
    line = 0x1_1111_1110
    for port in range(3):
        await bench.cycle_op(set_op=(port, 0x11, line))

    # Clear and set the same line together
    await bench.cycle_op(set_op=(1, 0x22, line), clear_line=line)
    await bench.expect(1, 0x22, line, True, "set of the clear cycle")
    await bench.expect(1, 0x11, line, False, "older monitor of the setting port")
    await bench.expect(0, 0x11, line, False, "other port cleared")
    await bench.expect(2, 0x11, line, False, "other port cleared")

    # Clear and re-set the same monitor together
    await bench.cycle_op(set_op=(1, 0x22, line), clear_line=line)
    await bench.expect(1, 0x22, line, True, "re-set in the clear cycle")

    # Clear another line in the cycle of a set
    await bench.cycle_op(set_op=(0, 0x33, line + 2), clear_line=line)
    await bench.expect(0, 0x33, line + 2, True, "set beside a clear")
    await bench.expect(1, 0x22, line, False, "cleared beside a set")
    await bench.sweep()
    bench.verdict("clear_before_set")


@cocotb.test()
async def reset_clears(dut):
    """Reset clears every monitor and restarts the replacement order."""
    bench = await make_bench(dut, 8)
    lines = lines_of(6, 0x0_5555_0000)

    # Fill every port and replace one monitor of port 0
    for port in range(NUM_PORTS):
        await bench.fill(port, 0, lines[:4])
    await bench.cycle_op(set_op=(0, 9, lines[4]))
    await bench.reset()
    for port in range(NUM_PORTS):
        await bench.expect_filled(port, 0, lines[:4], False, "after reset")

    # Replace from the oldest again after reset
    await bench.fill(0, 0, lines[:5])
    await bench.expect(0, 0, lines[0], False, "oldest replaced after reset")
    for index in range(1, 5):
        await bench.expect(0, index, lines[index], True, "kept after reset")
    bench.verdict("reset_clears")


@cocotb.test()
async def random_operations(dut):
    """Random sets, clears and checks on a few IDs and lines, compared in every cycle."""
    bench = await make_bench(dut, 9)
    rng = bench.rng
    lines = [rng.randrange(1 << LINE_ADDR_W) for _ in range(6)]
    ids = [0, 1, 0x80, 0xFF]
    for step in range(20000):
        set_op = clear_line = bypass_line = None
        if rng.random() < 0.5:
            set_op = (rng.randrange(NUM_PORTS), rng.choice(ids), rng.choice(lines))
        if rng.random() < 0.12:
            clear_line = rng.choice(lines)
        if rng.random() < 0.06:
            bypass_line = rng.choice(lines)
        valid = bench.model.valid()
        if valid and rng.random() < 0.5:
            check = rng.choice(valid)
        else:
            check = (rng.randrange(NUM_PORTS), rng.choice(ids), rng.choice(lines))
        await bench.cycle_op(set_op, clear_line, check, bypass_line)
        if step % 5000 == 4999:
            dut._log.info(f"random_operations: {step + 1} cycles, {len(bench.model.valid())} monitors valid")
    await bench.sweep()
    bench.verdict("random_operations")


@cocotb.test()
async def two_clears_one_cycle(dut):
    """The bypass clear port clears its line in the same cycle as the decision clear."""
    bench = await make_bench(dut, 10)
    lines = lines_of(4)
    for port in (0, 3, 6):
        await bench.fill(port, 0x10, lines)

    # Clear two lines on the two ports together, then one line on both
    await bench.cycle_op(clear_line=lines[0], bypass_line=lines[1])
    for port in (0, 3, 6):
        await bench.expect(port, 0x10, lines[0], False, "decision clear")
        await bench.expect(port, 0x11, lines[1], False, "bypass clear")
        await bench.expect(port, 0x12, lines[2], True, "line of neither clear")
    await bench.cycle_op(clear_line=lines[2], bypass_line=lines[2])
    await bench.expect(3, 0x12, lines[2], False, "one line on both ports")

    # Clear alone on the bypass port, with a set of the same line taken after it
    await bench.cycle_op(set_op=(5, 0x20, lines[3]), bypass_line=lines[3])
    await bench.expect(5, 0x20, lines[3], True, "set after the bypass clear")
    await bench.expect(0, 0x13, lines[3], False, "bypass clear alone")
    await bench.sweep()
    bench.verdict("two_clears_one_cycle")
