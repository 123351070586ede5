"""Top-level tests of a WriteClean completed ahead of a snoop of its line"""

import sys
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV / "model"))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from ace_cache import State  # noqa: E402
from ace_defs import (  # noqa: E402
    LINE_BYTES, RESP_OKAY, RESP_SLVERR, RRESP_IS_SHARED, SYN_POISON_READ, Snoop, Txn,
    line_address, line_of,
)
from tb_top_flows import RELEASE_LIMIT, FlowTest  # noqa: E402
from tb_top_more import wait_until  # noqa: E402
from zci_env import now  # noqa: E402

QUARANTINE_LIMIT = 200
SNOOP_LIMIT = 2000
CR_DELAY = 40
MEMORY_HOLD = 100

SNOOP_OF = {Txn.READ_ONCE: Snoop.READ_ONCE, Txn.CLEAN_SHARED: Snoop.CLEAN_SHARED}


@pyuvm.test()
class WriteCleanReadOnceTest(FlowTest):
    """A ReadOnce or CleanShared that meets a pending WriteClean leaves the writer owner-unique, so a
    quarantine of the writer's port poisons the line."""

    timeout_us = 8000
    cache_lines = 96

    async def request(self, reader, x, txn):
        """Issue the snooping request and return (resp, data, IsShared)."""
        if txn == Txn.CLEAN_SHARED:
            op = await reader.maintain(x, txn)
            return op.resp, None, bool(op.rresp & RRESP_IS_SHARED)
        if reader.port >= 4:
            resp, data, _, _ = await reader.read(x, LINE_BYTES, txn)
            return resp, data, False
        op = await reader.read(x, txn)
        return op.resp, op.line_data(), bool(op.rresp & RRESP_IS_SHARED)

    async def round(self, slice_index, number, reader, txn):
        env = self.env
        writer = self.masters[0]
        x = line_address(slice_index, 0x1E0 + number, 0x190 + number)
        what = f"{self.what(reader.port)} {txn.value} of 0x{x:x} against M0's pending WriteClean"

        # Leave the line UniqueDirty in the writer
        await writer.store(x, self.rng.randbytes(LINE_BYTES))
        await env.quiesce()
        self.expect(writer.cache.state(x) == State.UD, f"{what}: writer holds {writer.cache.state(x)}, expected UD")
        stored = env.ref.value(x)
        mark = now()

        # Start the WriteClean while the snoop waits for the writer's CR, and hold its memory write
        writer.cr_delay = CR_DELAY
        request = cocotb.start_soon(self.request(reader, x, txn))
        met = await wait_until(env.dut.clk, lambda: writer.snoop_busy and writer.snoop_line == x, SNOOP_LIMIT)
        self.expect(met, f"{what}: the writer was never snooped")
        env.mem.hold_writes(slice_index, True)
        clean = cocotb.start_soon(writer.write_back(x, Txn.WRITE_CLEAN))
        await ClockCycles(env.dut.clk, MEMORY_HOLD)
        env.mem.hold_writes(slice_index, False)
        resp, data, shared = await request
        write = await clean
        writer.cr_delay = 0
        await env.quiesce()

        # Check the answer, the writer's copy and the filter entry
        records = [r for r in writer.snoops if r.addr == x and r.t_ac >= mark]
        self.expect(records and records[-1].write_pending and records[-1].snoop == SNOOP_OF[txn],
                    f"{what}: the snoop did not meet the pending WriteClean, records {records}")
        self.expect(write is not None and write.bresp == RESP_OKAY,
                    f"{what}: WriteClean BRESP {None if write is None else write.bresp}")
        self.expect(resp == RESP_OKAY, f"{what}: RRESP {resp}, expected OKAY")
        if txn == Txn.READ_ONCE:
            self.expect(data == stored, f"{what}: ReadOnce data is not the WriteClean data")
        else:
            self.expect(shared, f"{what}: CleanShared returned IsShared 0 while the writer keeps its copy")
        self.expect(env.mem.line(x) == stored, f"{what}: memory does not hold the WriteClean data")
        self.expect(writer.cache.state(x) == State.UC, f"{what}: writer holds {writer.cache.state(x)}, "
                    f"expected UC")
        entry = env.read_filter(x)
        self.expect(entry is not None and entry.presence == {writer.port} and entry.owner_unique
                    and not entry.poison, f"{what}: filter entry {entry}, expected M0 alone and owner-unique")
        env.ref.check_filter(x, entry)

        # Quarantine the writer's port, whose owner-unique line must then read as poisoned
        mask = 1 << writer.port
        await self.quarantine_ports(mask, QUARANTINE_LIMIT)
        writer.flush()
        probe = env.lite[(reader.port + 1) % len(env.lite)]
        resp, _, _, _ = await probe.read(x, LINE_BYTES, Txn.READ_ONCE)
        self.expect(resp == RESP_SLVERR, f"{what}: port {probe.port} ReadOnce after the quarantine got RRESP "
                    f"{resp}, expected SLVERR")
        entries = await self.take_syndromes({SYN_POISON_READ})
        self.expect(any(e["code"] == SYN_POISON_READ and e["port"] == probe.port and e["addr"] == x
                        for e in entries), f"{what}: no POISON_READ for port {probe.port}, log {entries}")

        # Clear the poison with a whole-line write and release the port
        payload = self.rng.randbytes(LINE_BYTES)
        resp = await self.lite_unique_write(probe, x, payload, Txn.WRITE_LINE_UNIQUE)
        self.expect(resp == RESP_OKAY, f"{what}: clearing WriteLineUnique BRESP {resp}")
        await self.release_ports(mask, RELEASE_LIMIT)
        for line in env.ref.filter.values():
            line.presence.discard(writer.port)
        resp, data, _, _ = await probe.read(x, LINE_BYTES, Txn.READ_ONCE)
        self.expect(resp == RESP_OKAY and data == payload, f"{what}: ReadOnce after the clearing write got RRESP "
                    f"{resp}, data {'correct' if data == payload else 'wrong'}")
        await env.check_quiescent([x])
        self.log(f"{what}: round done, {len(env.ref.errors)} model errors so far")

    async def body(self):
        env = self.env
        rounds = [(env.lite[0], Txn.READ_ONCE), (self.masters[1], Txn.READ_ONCE),
                  (self.masters[2], Txn.CLEAN_SHARED)]
        number = 0
        for slice_index in range(2):
            for reader, txn in rounds:
                await self.round(slice_index, number, reader, txn)
                number += 1
