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
