"""Top-level tests of the read-response path"""

import sys
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV / "model"))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from ace_cache import State  # noqa: E402
from ace_defs import LINE_BYTES, RESP_OKAY, RESP_SLVERR, Txn, line_address  # noqa: E402
from tb_top import ZciTest  # noqa: E402
from zci_env import now  # noqa: E402

BEAT_BYTES = 16
SYN_MEM_READ_ERROR = 20


class LiteRMonitor:
    """Every R beat of the ACE-Lite ports, with its cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.beats = {index: [] for index in range(4)}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = now()
            for index in range(4):
                prefix = f"lite{index}_r"
                if int(getattr(dut, prefix + "valid").value) and int(getattr(dut, prefix + "ready").value):
                    self.beats[index].append((cycle, int(getattr(dut, prefix + "resp").value),
                                              int(getattr(dut, prefix + "last").value),
                                              int(getattr(dut, prefix + "data").value)))

    def between(self, index, start, end):
        return [beat for beat in self.beats[index] if start <= beat[0] <= end]


def fail_beats(env, failing):
    """Make both memories answer a read of any beat address in failing with SLVERR."""
    for ram in env.mem.rams:
        original = ram.read_if._read

        async def read(address, length, original=original):
            if address in failing:
                raise OSError(f"memory error injected at 0x{address:x}")
            return await original(address, length)
        ram.read_if._read = read


@pyuvm.test()
class LateReadErrorTest(ZciTest):
    """A memory error on a read beat after the first returns SLVERR on that beat alone."""

    timeout_us = 3000

    async def read_case(self, monitor, lite, addr, length, txn, bad_beats):
        env = self.env
        what = f"{txn.value} of {length} bytes at 0x{addr:x} on port {lite.port}, memory error on beats {bad_beats}"
        image = bytes(env.mem.memory.read(addr, length))
        resp, data, start, end = await lite.read(addr, length, txn)
        beats = monitor.between(lite.index, start, end)
        self.expect(len(beats) == length // BEAT_BYTES, f"{what}: {len(beats)} R beats")
        for number, (cycle, rresp, rlast, rdata) in enumerate(beats):
            want = RESP_SLVERR if number in bad_beats else RESP_OKAY
            self.expect(rresp == want, f"{what}: beat {number} RRESP {rresp}, expected {want}")
            self.expect(rlast == int(number == len(beats) - 1), f"{what}: beat {number} RLAST {rlast}")
            if number not in bad_beats:
                good = int.from_bytes(image[number * BEAT_BYTES:(number + 1) * BEAT_BYTES], "little")
                self.expect(rdata == good, f"{what}: beat {number} returned wrong data")
        self.expect(resp == RESP_SLVERR, f"{what}: burst response {resp}")
        self.log(f"{what}: RRESP per beat {[b[1] for b in beats]} over cycles {beats[0][0]} to {beats[-1][0]}")
        return len(bad_beats) > 0

    async def body(self):
        env = self.env
        monitor = LiteRMonitor(env.dut)
        failing = set()
        fail_beats(env, failing)
        errors = 0
        number = 0

        # One line from each slice, the error on each later beat in turn
        for slice_index in range(2):
            for bad in (1, 2, 3):
                for txn in (Txn.READ_NO_SNOOP, Txn.READ_ONCE):
                    number += 1
                    lite = env.lite[number % 4]
                    addr = line_address(slice_index, 0x2C0 + number, 0x200 + number)
                    failing.add(addr + bad * BEAT_BYTES)
                    errors += await self.read_case(monitor, lite, addr, LINE_BYTES, txn, {bad})

        # A ReadNoSnoop over two lines with the error in the second line
        for slice_index in range(2):
            number += 1
            lite = env.lite[number % 4]
            addr = line_address(slice_index, 0x2E0 + number, 0x200 + number)
            failing.add(addr + LINE_BYTES + BEAT_BYTES)
            errors += await self.read_case(monitor, lite, addr, 2 * LINE_BYTES, Txn.READ_NO_SNOOP, {5})

        failing.clear()
        monitor.task.cancel()
        await ClockCycles(env.dut.clk, 50)

        # Every failed memory read is logged
        entries = await env.regs.syndromes()
        logged = [e for e in entries if e["code"] == SYN_MEM_READ_ERROR]
        self.log(f"{len(logged)} MEM_READ_ERROR entries for {errors} reads with an error")
        self.expect(len(logged) == errors and len(entries) == errors,
                    f"syndrome log holds {entries}, expected {errors} MEM_READ_ERROR entries")


class NoticeMonitor:
    """Read-data notices and completions at the ports, with their cycles."""

    NOTE_W = 10
    CPL_W = 20

    def __init__(self, dut):
        self.dut = dut
        self.notes = []
        self.cpls = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        top = self.dut.u_dut
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            cycle = now()
            valid = int(top.note_valid.value)
            word = int(top.note.value)
            for lane in range(4):
                if valid >> lane & 1:
                    note = word >> (self.NOTE_W * lane) & ((1 << self.NOTE_W) - 1)
                    self.notes.append((cycle, lane >> 1, note >> 7, note >> 2 & 0x1F, note & 3))
            valid = int(top.port_cpl_valid.value)
            word = int(top.port_cpl.value)
            for port in range(8):
                for slice_index in range(2):
                    if valid >> (2 * port + slice_index) & 1:
                        cpl = word >> (self.CPL_W * slice_index) & ((1 << self.CPL_W) - 1)
                        if not cpl >> 5 & 1:
                            self.cpls.append((cycle, slice_index, port, cpl >> 12 & 0x1F))

    def completion(self, port, start):
        """The first read completion of a port from cycle start, as (cycle, slice, slot)."""
        return next(((c, s, slot) for c, s, p, slot in self.cpls if p == port and c >= start), None)

    def notes_of(self, port, slot, start, end):
        return [n for n in self.notes if n[2] == port and n[3] == slot and start <= n[0] <= end]


@pyuvm.test()
class DirtyHitNoticeTest(ZciTest):
    """Dirty hits whose CD beats are written, and noticed, before the completion reaches the reader."""

    async def body(self):
        env = self.env
        monitor = NoticeMonitor(env.dut)
        number = 0
        for slice_index in range(2):
            for reader_port, owner_port in ((0, 1), (2, 3), (3, 0)):
                for txn in (Txn.READ_SHARED, Txn.READ_UNIQUE):
                    number += 1
                    owner, reader = self.masters[owner_port], self.masters[reader_port]
                    addr = line_address(slice_index, 0x31 + number, 0x300 + number)
                    await owner.store(addr + 16, self.rng.randbytes(8))

                    # Answer the snoop late and send CD after CR. The snoop result waits for the
                    # last CD beat, so all four notices must reach the reader before its completion.
                    owner.cr_delay, owner.cd_delay = 25, 6
                    start = now()
                    await reader.load(addr, txn)
                    owner.cr_delay = owner.cd_delay = 0
                    await ClockCycles(env.dut.clk, 5)

                    what = f"M{reader_port} {txn.value} of 0x{addr:x} dirty in M{owner_port}"
                    cpl = monitor.completion(reader_port, start)
                    if cpl is None:
                        self.expect(False, f"{what}: no completion seen")
                        continue
                    early = monitor.notes_of(reader_port, cpl[2], start, cpl[0])
                    late = monitor.notes_of(reader_port, cpl[2], cpl[0] + 1, now())
                    self.expect(sorted(n[4] for n in early) == [0, 1, 2, 3] and not late,
                                f"{what}: notices of beats {[n[4] for n in early]} before the completion at "
                                f"cycle {cpl[0]} and {[n[4] for n in late]} after it")
                    self.expect(reader.cache.state(addr) in (State.SD, State.UD, State.SC, State.UC),
                                f"{what}: reader left in {reader.cache.state(addr).value}")
                    self.log(f"{what}: four notices by cycle {max(n[0] for n in early) if early else None}, "
                             f"completion at cycle {cpl[0]}")
        monitor.task.cancel()


@pyuvm.test()
class SplitBothSlicesTest(ZciTest):
    """ReadNoSnoop bursts over four lines whose pieces in both slices return at the same time."""

    timeout_us = 3000

    async def split_read(self, lite, addr, length, results):
        env = self.env
        image = bytes(env.mem.memory.read(addr, length))
        resp, data, start, end = await lite.read(addr, length, Txn.READ_NO_SNOOP)
        what = f"port {lite.port} ReadNoSnoop of {length} bytes at 0x{addr:x}"
        self.expect(resp == RESP_OKAY, f"{what}: resp {resp}")
        self.expect(data == image, f"{what}: wrong data")
        results.append((lite.port, start, end))

    def check_pieces(self, monitor, port, start, end, alone):
        """The pieces of one burst are noticed in both slices, in one cycle when the burst runs alone."""
        notes = [n for n in monitor.notes if n[2] == port and start <= n[0] <= end]
        slots = {(n[1], n[3]) for n in notes}
        cycles = [{n[0] for n in notes if n[1] == s} for s in range(2)]
        together = len(cycles[0] & cycles[1])
        self.expect(all(cycles) and len(slots) >= 4,
                    f"port {port}: notices in {len(cycles[0])} and {len(cycles[1])} cycles of the two slices "
                    f"for {len(slots)} slots")
        if alone:
            self.expect(together > 0, f"port {port}: no cycle with notices of its burst from both slices")
        self.log(f"port {port}: {len(notes)} notices for {len(slots)} slots, {together} cycles with notices "
                 f"from both slices, read from cycle {start} to {end}")

    async def body(self):
        env = self.env
        monitor = NoticeMonitor(env.dut)

        # One burst at a time, four whole lines or five pieces from the middle of a line
        for number in range(8):
            lite = env.lite[number % 4]
            base = line_address(number % 2, 0x3A0 + number, 0x400 + number)
            addr = base if number < 4 else base + 0x30
            results = []
            await self.split_read(lite, addr, 4 * LINE_BYTES, results)
            await ClockCycles(env.dut.clk, 5)
            self.check_pieces(monitor, *results[0], alone=True)

        # All four ports at once, twice each
        results = []
        tasks = []
        for number in range(8):
            lite = env.lite[number % 4]
            base = line_address(number % 2, 0x3B0 + number, 0x480 + number)
            addr = base if number < 4 else base + 0x30
            tasks.append(cocotb.start_soon(self.split_read(lite, addr, 4 * LINE_BYTES, results)))
        for task in tasks:
            await task
        await ClockCycles(env.dut.clk, 5)
        monitor.task.cancel()
        for port, start, end in results:
            self.check_pieces(monitor, port, start, end, alone=False)


@pyuvm.test()
class BarrierAfterMissTest(ZciTest):
    """A synchronization barrier after a read that misses is answered only after the read's last beat."""

    async def body(self):
        env = self.env
        monitor = NoticeMonitor(env.dut)
        master = self.masters[0]
        for number, (txn, slice_index) in enumerate([(Txn.READ_NO_SNOOP, 0), (Txn.READ_ONCE, 1),
                                                     (Txn.READ_NO_SNOOP, 1), (Txn.READ_ONCE, 0)]):
            addr = line_address(slice_index, 0x3C0 + number, 0x500 + number)
            what = f"M0 {txn.value} of 0x{addr:x} then a synchronization barrier"

            # Hold R so the read's beats stay in the fabric long after its completion
            master.r.pause = True
            start = now()
            read = cocotb.start_soon(master.read(addr, txn, arid=1))
            await ClockCycles(env.dut.clk, 1)
            barrier = cocotb.start_soon(master.barrier(sync=True, arid=2, awid=2))
            await ClockCycles(env.dut.clk, 200)
            cpl = monitor.completion(0, start)
            self.expect(cpl is not None, f"{what}: the read did not complete in the fabric while R was held")
            self.expect(not barrier.done(), f"{what}: barrier answered while the read's beats were held")
            master.r.pause = False
            op = await read
            bar_read, bar_write = await barrier
            self.expect(op.resp == RESP_OKAY and env.ref.read_window(addr, op.line_data(), op.t_issue, op.t_last),
                        f"{what}: RRESP {op.resp} or a value the line did not hold")
            self.expect(bar_write.t_b is not None and bar_write.t_b > op.t_last and bar_read.t_last > op.t_last,
                        f"{what}: barrier B at {bar_write.t_b} and R at {bar_read.t_last}, read's last beat "
                        f"at {op.t_last}")
            self.log(f"{what}: completion at cycle {cpl[0] if cpl else None}, last beat at {op.t_last}, "
                     f"barrier B at {bar_write.t_b}, R at {bar_read.t_last}")
        monitor.task.cancel()
