"""Top-level tests of memory write errors, lost poison, quota changes and design review cases"""

import random
import sys
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV / "model"))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from ace_cache import State  # noqa: E402
from ace_defs import (  # noqa: E402
    IRQ_OVERFLOW, LINE_BYTES, REG_ECC_UNCORRECTABLE, REG_IRQ_STATUS, REG_PORT_FAULTS, REG_STATUS, RESP_OKAY,
    RESP_SLVERR, STATUS_DEGRADED, SYN_ALL_WAYS_POISONED, SYN_ECC_UNCORRECTABLE, SYN_MEM_WRITE_ERROR, SYN_POISON_READ,
    Txn, line_address, line_of, set_of, slice_of, tag_of,
)
from tb_top import FULL_STRB  # noqa: E402
from tb_top_flows import EvictionTimeoutPoisonTest, FlowTest, PortMonitor  # noqa: E402
from tb_top_more import filler  # noqa: E402
from zci_env import now  # noqa: E402

REG_QUOTA = 0x00C
REG_RD_INTERLEAVE_OFF = 0x024
QUOTA_RESET = 32
CHAN_AW = 1

# Cycles between the end of a QUOTA write's APB access and the value taking effect, either way
QUOTA_EFFECT = 4


async def failing_write_back(env, master, addr, awid=None):
    """WriteBack of a dirty line whose memory write is expected to fail; the writer's copy leaves the model."""
    key = line_of(addr)
    accepted = Event()
    master.update_accepted[key] = accepted
    data = master.cache.begin_write(key, Txn.WRITE_BACK)

    def complete(op):
        master.update_accepted.pop(key, None)
        master.cache.end_write(key)
        env.ref.entry(key).presence.discard(master.port)
    return await master.write(key, Txn.WRITE_BACK, data, awid=awid, on_complete=complete, accepted=accepted)


class ReviewTest(FlowTest):
    """Common steps: poison a line through a failed WriteBack, read a poisoned line, clear it."""

    cache_lines = 96
    check_channel = False

    async def poison_by_write_back(self, addr, writer=2):
        """Make a line dirty in a writer, fail its WriteBack in memory and check the error outcome."""
        env = self.env
        master = self.masters[writer]
        what = f"M{writer} WriteBack of 0x{addr:x} with a memory write error"
        await master.store(addr, self.rng.randbytes(LINE_BYTES))
        await env.quiesce()
        env.mem.fail_writes(addr)
        op = await failing_write_back(env, master, addr)
        await env.quiesce()
        failed = [key for key, _ in env.mem.failed_writes if key == line_of(addr)]
        self.expect(failed, f"{what}: memory saw no failing write of the line")
        self.expect(op.bresp == RESP_SLVERR, f"{what}: BRESP {op.bresp}, expected SLVERR")
        env.ref.memory_write_error(addr, True, env.mem.line(addr))
        entries = await self.take_syndromes({SYN_MEM_WRITE_ERROR})
        self.expect(any(e["code"] == SYN_MEM_WRITE_ERROR and e["addr"] == line_of(addr) and e["port"] == writer
                        and e["id"] == op.awid for e in entries),
                    f"{what}: no MEM_WRITE_ERROR naming M{writer}, AWID {op.awid} and the line, log {entries}")
        if self.check_channel:
            self.expect(any(e["code"] == SYN_MEM_WRITE_ERROR and e["chan"] == CHAN_AW for e in entries),
                        f"{what}: MEM_WRITE_ERROR logged on channels {[e['chan'] for e in entries]}, expected AW")
        entry = env.read_filter(addr)
        self.expect(entry is not None and entry.poison and not entry.presence,
                    f"{what}: filter entry {entry}, expected poisoned with no presence")
        return entries

    async def expect_poisoned(self, addr, what, reader=1, lite_index=0):
        """An ACE ReadShared and an ACE-Lite ReadOnce of the line both get SLVERR and log POISON_READ."""
        env = self.env
        master = self.masters[reader]
        lite = env.lite[lite_index]
        op = await master.read(line_of(addr), Txn.READ_SHARED, on_complete=filler(env, master, Txn.READ_SHARED))
        self.expect(op.resp == RESP_SLVERR, f"{what}: M{reader} ReadShared RRESP {op.resp}, expected SLVERR")
        resp, _, _, _ = await lite.read(line_of(addr), LINE_BYTES, Txn.READ_ONCE)
        self.expect(resp == RESP_SLVERR, f"{what}: port {lite.port} ReadOnce RRESP {resp}, expected SLVERR")
        entries = await self.take_syndromes({SYN_POISON_READ})
        for port in (reader, lite.port):
            self.expect(any(e["code"] == SYN_POISON_READ and e["port"] == port and e["addr"] == line_of(addr)
                            for e in entries), f"{what}: no POISON_READ for port {port}, log {entries}")

    async def clear_poison(self, addr, what, lite_index=1):
        """A full-line WriteLineUnique clears the poison, and the new data reads back."""
        env = self.env
        lite = env.lite[lite_index]
        payload = self.rng.randbytes(LINE_BYTES)
        resp = await self.lite_unique_write(lite, line_of(addr), payload, Txn.WRITE_LINE_UNIQUE)
        self.expect(resp == RESP_OKAY, f"{what}: clearing WriteLineUnique BRESP {resp}")
        await ClockCycles(env.dut.clk, 20)
        self.expect(env.mem.line(addr) == payload, f"{what}: memory does not hold the clearing WriteLineUnique's data")
        resp, data, _, _ = await lite.read(line_of(addr), LINE_BYTES, Txn.READ_ONCE)
        self.expect(resp == RESP_OKAY and data == payload, f"{what}: ReadOnce after the clearing write RRESP {resp}"
                    f", data {'correct' if data == payload else 'wrong'}")


# Memory write errors
@pyuvm.test()
class MemoryWriteErrorTest(ReviewTest):
    """A WriteBack and a back-invalidated dirty victim whose memory writes fail poison their lines."""

    timeout_us = 12000

    async def failed_victim(self, slice_index, number):
        env = self.env
        owner = self.masters[3]
        victim = line_address(slice_index, 0x150 + number, 0x130)
        what = f"dirty victim 0x{victim:x} of M3 with a memory write error"

        # Make M3 the dirty owner, then fail every memory write of the victim line
        await owner.store(victim, self.rng.randbytes(LINE_BYTES))
        await env.quiesce()
        before = env.mem.line(victim)
        env.mem.fail_writes(victim, -1)
        evicted = await EvictionTimeoutPoisonTest.evict_by_misses(self, owner, victim, number)
        self.expect(evicted, f"{what}: the victim was never chosen for eviction")
        await env.quiesce()
        env.mem.clear_write_errors()

        # Expect the dirty data written, failed, and the line poisoned with no presence
        seen = [record for record in owner.snoops if record.addr == victim]
        self.expect(seen and seen[-1].has_data and seen[-1].new_state == State.I,
                    f"{what}: M3 snoop records {seen}, expected the victim's dirty data taken by an invalidating snoop")
        failed = [cycle for key, cycle in env.mem.failed_writes if key == victim]
        self.expect(failed, f"{what}: no memory write of the victim was seen")
        self.expect(env.mem.line(victim) == before, f"{what}: memory changed by a failed write")
        env.ref.memory_write_error(victim, True, env.mem.line(victim))
        entries = await self.take_syndromes({SYN_MEM_WRITE_ERROR})
        logged = [e for e in entries if e["code"] == SYN_MEM_WRITE_ERROR and e["addr"] == victim]
        self.expect(logged, f"{what}: no MEM_WRITE_ERROR for the victim, log {entries}")
        entry = env.read_filter(victim)
        self.expect(entry is not None and entry.poison and not entry.presence,
                    f"{what}: filter entry {entry}, expected the victim re-installed poisoned with no presence")
        self.log(f"{what}: {len(failed)} failed memory write(s), syndromes "
                 f"{[(e['port'], e['chan'], hex(e['id'])) for e in logged]} as (port, channel, ID)")

        await self.expect_poisoned(victim, what)
        await self.clear_poison(victim, what)
        await env.check_quiescent()

    async def failed_write_back(self, slice_index, number):
        x = line_address(slice_index, 0x140 + number, 0x120)
        what = f"failed WriteBack of 0x{x:x}"
        await self.poison_by_write_back(x)
        await self.expect_poisoned(x, what)
        await self.clear_poison(x, what)
        await self.env.check_quiescent()
        self.log(f"{what}: SLVERR, poison, reads and clearing write done")

    async def body(self):
        self.monitor = PortMonitor(self.env.dut)
        await self.env.regs.syndromes()
        for slice_index in range(2):
            await self.failed_write_back(slice_index, slice_index)
        for slice_index in range(2):
            await self.failed_victim(slice_index, 2 + slice_index)
        self.monitor.task.cancel()


@pyuvm.test()
class MemoryWriteErrorChannelTest(MemoryWriteErrorTest):
    """The MEM_WRITE_ERROR of a failed WriteBack names channel AW."""

    check_channel = True

    async def body(self):
        await self.env.regs.syndromes()
        for slice_index in range(2):
            await self.failed_write_back(slice_index, 4 + slice_index)


@pyuvm.test()
class EvictionWriteErrorSetsTest(ReviewTest):
    """DR-12 with memory errors: misses into four full sets of one slice whose victims M3 holds dirty, with every
    memory write of M3's lines failing, so four evictions fail at once. Every failed victim write is logged, or
    dropped at a full log with IRQ_STATUS.OVERFLOW set, and counted in M3's fault counter either way."""

    cache_lines = 80
    timeout_us = 12000

    async def body(self):
        env = self.env
        m3 = self.masters[3]
        sets = [0x1E0 + k for k in range(4)]
        owned = [line_address(1, s, 0x190 + k) for s in sets for k in range(16)]
        misses = [line_address(1, s, 0x1A0) for s in sets]
        await env.regs.syndromes()

        # Fill four sets with lines M3 holds dirty, then fail every memory write of them
        for addr in owned:
            await m3.store(addr, self.rng.randbytes(LINE_BYTES))
        await env.quiesce()
        before = {addr: env.mem.line(addr) for addr in owned}
        for addr in owned:
            env.mem.fail_writes(addr, -1)
        self.log(f"M3 holds {len(owned)} dirty lines in sets {[hex(s) for s in sets]} of slice 1")

        # Clear OVERFLOW and note M3's fault count
        await env.regs.write(REG_IRQ_STATUS, IRQ_OVERFLOW)
        faults_before = await env.regs.read(REG_PORT_FAULTS + 4 * m3.port) & 0xFFFF
        failures_before = len(env.mem.failed_writes)

        # Miss in all four sets at once, emptying the syndrome log as the evictions fail
        self.collected = []
        self.collecting = True
        collector = cocotb.start_soon(self.collect())
        requesters = [self.masters[0], self.masters[1], self.masters[2], self.masters[0]]
        tasks = [cocotb.start_soon(m.read(addr, Txn.READ_SHARED, on_complete=filler(env, m, Txn.READ_SHARED)))
                 for m, addr in zip(requesters, misses)]
        results = [await task for task in tasks]
        await self.settle()
        self.collecting = False
        await collector
        entries = self.collected + await env.regs.syndromes()
        for entry in entries:
            self.expect(entry["code"] in (SYN_MEM_WRITE_ERROR, SYN_ALL_WAYS_POISONED), f"unexpected syndrome {entry}")
        for master, addr, op in zip(requesters, misses, results):
            text = f"M{master.port} miss 0x{addr:x}"
            self.expect(op.resp in (RESP_OKAY, RESP_SLVERR), f"{text}: RRESP {op.resp}")
            if op.resp == RESP_SLVERR:
                self.expect(any(e["code"] == SYN_ALL_WAYS_POISONED and e["port"] == master.port and e["addr"] == addr
                                for e in entries), f"{text}: SLVERR without ALL_WAYS_POISONED, log {entries}")
            self.log(f"{text}: RRESP {op.resp}")

        # Every line M3 lost had a failing memory write
        lost = [addr for addr in owned if not m3.cache.holds(addr)]
        failures = env.mem.failed_writes[failures_before:]
        failed = {key for key, _ in failures}
        victim_sets = {set_of(addr) for addr in lost}
        self.expect(victim_sets == set(sets), f"evictions in sets {sorted(victim_sets)}, expected all four")
        self.expect(set(lost) <= failed, f"lines lost without a failed memory write: "
                    f"{[hex(a) for a in sorted(set(lost) - failed)][:8]}")

        # Check the logged MEM_WRITE_ERROR fields
        errors = [e for e in entries if e["code"] == SYN_MEM_WRITE_ERROR]
        for entry in errors:
            self.expect(entry["port"] == m3.port and entry["chan"] == CHAN_AW and entry["id"] >> 6 & 1 == 1
                        and entry["addr"] in failed, f"MEM_WRITE_ERROR of a failed victim write: {entry}")

        # Account for every failed write in M3's fault count
        # The collector needs four APB accesses with a wait state each to pop an entry, which is slower than
        # four failing trackers raise events, so a full log drops some of them and sets IRQ_STATUS.OVERFLOW.
        raised = (await env.regs.read(REG_PORT_FAULTS + 4 * m3.port) & 0xFFFF) - faults_before
        overflow = bool(await env.regs.read(REG_IRQ_STATUS) & IRQ_OVERFLOW)
        others = sum(1 for e in entries if e["port"] == m3.port and e["code"] != SYN_MEM_WRITE_ERROR)
        extra = raised - len(failures) - others
        dropped = raised - len(errors) - others
        missing = set(lost) - {e["addr"] for e in errors}
        self.log(f"{len(lost)} of M3's lines evicted in sets {sorted(hex(s) for s in victim_sets)}, "
                 f"{len(failures)} failed memory writes, {raised} events counted for M3, {len(errors)} "
                 f"MEM_WRITE_ERROR logged, {dropped} dropped, IRQ_STATUS.OVERFLOW {int(overflow)}")
        self.expect(extra == 0 or overflow and extra > 0, f"M3 fault count rose by {raised} for {len(failures)} "
                    f"failed writes and {others} other logged events")
        self.expect(overflow or dropped == 0, f"{dropped} M3 events missing from the log without IRQ_STATUS.OVERFLOW")
        self.expect(len(missing) <= max(dropped, 0), f"failed victim writes neither logged nor dropped: "
                    f"{[hex(a) for a in sorted(missing)][:8]}")

        # Every lost line now reads SLVERR
        wrong = []
        for index, addr in enumerate(lost):
            self.expect(env.mem.line(addr) == before[addr], f"memory of lost 0x{addr:x} changed by a failed write")
            env.ref.lose_line(addr, env.mem.line(addr))
            resp, _, _, _ = await env.lite[index % 4].read(addr, LINE_BYTES, Txn.READ_ONCE)
            if resp != RESP_SLVERR:
                wrong.append((hex(addr), resp))
        self.expect(not wrong, f"{len(wrong)} reads of lines M3 lost did not get SLVERR: {wrong[:8]}")
        await self.take_syndromes({SYN_POISON_READ})
        env.mem.clear_write_errors()

    async def collect(self, period=32):
        # Stop by the flag, never by cancelling, because a cancelled APB read would hand its data to the next one
        while self.collecting:
            await ClockCycles(self.env.dut.clk, period)
            self.collected += await self.env.regs.syndromes()

    async def settle(self, window=400, limit=20000):
        """Wait until the chain of failed evictions has ended: no new snoop or memory write error for a while."""
        env = self.env
        start = now()
        while now() - start < limit:
            marks = (len(env.mem.failed_writes), sum(len(master.snoops) for master in self.masters))
            await env.quiesce()
            await ClockCycles(env.dut.clk, window)
            if marks == (len(env.mem.failed_writes), sum(len(master.snoops) for master in self.masters)):
                return
        self.expect(False, f"evictions still running {limit} cycles after the misses")


# Lost poisoned way
@pyuvm.test()
class LostPoisonedWayTest(ReviewTest):
    """A poisoned entry takes a double-bit error; every later miss in the degraded set rebuilds it poisoned."""

    timeout_us = 12000
    clear = False
    first_set = 0x170

    async def round(self, slice_index, number, first_lookup):
        env = self.env
        set_index = self.first_set + number
        p = line_address(slice_index, set_index, 0x150)
        q = line_address(slice_index, set_index, 0x151)
        lite = env.lite[number % 4]
        finder = "its own read" if first_lookup == p else f"a miss of 0x{q:x}"
        what = f"lost poisoned way of 0x{p:x}, first found by {finder}"
        await self.poison_by_write_back(p)

        # Break the poisoned entry with a double-bit error that clears its poison bit and changes its tag
        counted = await env.regs.read(REG_ECC_UNCORRECTABLE)
        broken = env.flip_filter_bits(p, [0, 10])
        broken_word = env.filter_word(slice_index, set_index, broken)

        # Look up the set first through the given line, from an ACE-Lite port
        mark = now()
        resp, _, _, _ = await lite.read(first_lookup, LINE_BYTES, Txn.READ_ONCE)
        await env.quiesce()
        self.expect(resp == RESP_SLVERR, f"{what}: first ReadOnce of 0x{first_lookup:x} in the set got RRESP {resp}, "
                    f"expected SLVERR because the lost way was poisoned")
        broadcast = sorted({port for _, port, _, _ in self.monitor.snoops(addr=first_lookup, after=mark)})
        self.expect(broadcast == [0, 1, 2, 3], f"{what}: the miss snooped ports {broadcast}, expected all four")
        self.expect(await env.regs.read(REG_ECC_UNCORRECTABLE) == counted + 1,
                    f"{what}: ECC_UNCORRECTABLE not counted once")
        status = await env.regs.read(REG_STATUS)
        self.expect(status & STATUS_DEGRADED, f"{what}: STATUS.DEGRADED not set, STATUS 0x{status:x}")
        entries = await self.take_syndromes({SYN_ECC_UNCORRECTABLE, SYN_POISON_READ})
        self.expect(any(e["code"] == SYN_ECC_UNCORRECTABLE for e in entries),
                    f"{what}: no ECC_UNCORRECTABLE syndrome, log {entries}")
        if first_lookup != p:
            env.ref.lose_line(q, env.mem.line(q))

        # Miss on the poisoned line in the degraded set from an ACE port: SLVERR and rebuilt poisoned
        mark = now()
        op = await self.masters[1].read(p, Txn.READ_SHARED, on_complete=filler(env, self.masters[1], Txn.READ_SHARED))
        await env.quiesce()
        self.expect(op.resp == RESP_SLVERR, f"{what}: M1 ReadShared of 0x{p:x} got RRESP {op.resp}, expected SLVERR")
        entries = await self.take_syndromes({SYN_POISON_READ, SYN_ECC_UNCORRECTABLE})
        entry = env.read_filter(p)
        self.expect(entry is not None and entry.poison, f"{what}: filter entry of 0x{p:x} after the reads is {entry}, "
                    f"expected poisoned")
        kept = env.filter_word(slice_index, set_index, broken) == broken_word
        self.log(f"{what}: reads answered SLVERR, entry {entry} in way {env.find_way(p)}, broken way {broken} "
                 f"{'still holds the broken word' if kept else 'rewritten'}, syndromes {[e['code'] for e in entries]}")

        await self.expect_poisoned(p, what, lite_index=(number + 1) % 4)
        if self.clear:
            mark = now()
            await self.clear_poison(p, what, lite_index=(number + 2) % 4)
            snooped = sorted({port for _, port, _, _ in self.monitor.snoops(addr=p, after=mark)})
            entries = await self.take_syndromes({SYN_POISON_READ})
            self.log(f"{what}: the clearing WriteLineUnique snooped ports {snooped}, entry afterwards "
                     f"{env.read_filter(p)}, syndromes {[(e['code'], e['port']) for e in entries]}")
            if first_lookup != p:
                await self.clear_poison(q, what, lite_index=(number + 3) % 4)
        await env.check_quiescent([p, q])

    async def body(self):
        self.monitor = PortMonitor(self.env.dut)
        await self.env.regs.syndromes()
        for slice_index in range(2):
            number = 2 * slice_index
            p = line_address(slice_index, self.first_set + number, 0x150)
            await self.round(slice_index, number, p)
            number += 1
            q = line_address(slice_index, self.first_set + number, 0x151)
            await self.round(slice_index, number, q)
        self.monitor.task.cancel()


@pyuvm.test()
class DegradedPoisonClearTest(LostPoisonedWayTest):
    """A full-line WriteLineUnique clears a poisoned line rebuilt in a degraded set."""

    clear = True
    first_set = 0x178


# Split burst with a poisoned piece
@pyuvm.test()
class PoisonedPieceTest(ReviewTest):
    """Multi-line ReadNoSnoop and WriteNoSnoop bursts whose pieces meet poisoned lines or fail in memory."""

    timeout_us = 10000

    def check_beats(self, what, base, beats, poisoned):
        """Each beat of a 16-beat read from base: SLVERR on a poisoned piece, else OKAY with the line's data."""
        self.expect(len(beats) == 16, f"{what}: {len(beats)} R beats, expected 16")
        for index, (value, resp) in enumerate(beats):
            key = line_of(base + 16 * index)
            if key in poisoned:
                self.expect(resp & 3 == RESP_SLVERR, f"{what}: beat {index} of poisoned 0x{key:x} RRESP {resp & 3}")
                continue
            data = value.to_bytes(16, "little")
            good = data == self.model_bytes(base + 16 * index, 16)
            self.expect(resp & 3 == RESP_OKAY and good, f"{what}: beat {index} of 0x{key:x} RRESP {resp & 3}, data "
                        f"{'correct' if good else 'wrong'}")

    async def lite_round(self, lite, base):
        env = self.env
        lines = [base + LINE_BYTES * k for k in range(4)]
        what = f"port {lite.port} 16-beat bursts over 0x{base:x}"
        poisoned = {lines[0], lines[2]}
        for key in sorted(poisoned):
            await self.poison_by_write_back(key)

        # Read all four lines in one burst
        raw, _, _ = await lite.raw_read(base, Txn.READ_NO_SNOOP, length=15)
        self.check_beats(what + " read", base, [(value, resp) for value, resp, _ in raw], poisoned)
        self.expect(raw and raw[-1][2] == 1 and not any(last for _, _, last in raw[:-1]),
                    f"{what}: RLAST not on the last beat only")
        entries = await self.take_syndromes({SYN_POISON_READ})
        logged = [e for e in entries if e["code"] == SYN_POISON_READ and e["port"] == lite.port]
        self.expect(logged, f"{what}: no POISON_READ for port {lite.port}, log {entries}")

        # Write from 16 bytes in: the first piece is partial and keeps its poison, the third is full and clears it
        payload = self.rng.randbytes(256)
        start = now()
        resp, _, end = await lite.write(base + 16, payload, awid=9)
        self.expect(resp == RESP_OKAY, f"{what}: WriteNoSnoop BRESP {resp}, expected OKAY (a partial write of a "
                    f"poisoned line is performed)")
        for key in range(base, base + 16 + 256, LINE_BYTES):
            low = max(base + 16, key) - (base + 16)
            high = min(base + 16 + 256, key + LINE_BYTES) - (base + 16)
            offset = max(base + 16, key) - key
            strb = ((1 << (high - low)) - 1) << offset
            line = bytes(offset) + payload[low:high]
            env.ref.lite_write(key, line + bytes(LINE_BYTES - len(line)), strb, start, end)
            if strb == FULL_STRB:
                env.ref.entry(key).poison = False
        self.expect(env.mem.line(lines[0])[16:] == payload[:48], f"{what}: the partial piece over poisoned "
                    f"0x{lines[0]:x} was not written to memory")

        # Read again: only the first line stays poisoned
        raw, _, _ = await lite.raw_read(base, Txn.READ_NO_SNOOP, length=15)
        self.check_beats(what + " read after the write", base, [(value, resp) for value, resp, _ in raw],
                         {lines[0]})
        await self.take_syndromes({SYN_POISON_READ})
        await self.clear_poison(lines[0], what)
        await env.check_quiescent(lines + [base + 4 * LINE_BYTES])
        self.log(f"{what}: reads and writes over poisoned pieces done")

    async def failed_piece_round(self, lite, base):
        env = self.env
        lines = [base + LINE_BYTES * k for k in range(4)]
        what = f"port {lite.port} 16-beat WriteNoSnoop over 0x{base:x} whose second piece fails in memory"
        before = env.mem.line(lines[1])
        env.mem.fail_writes(lines[1])
        payload = self.rng.randbytes(256)
        start = now()
        resp, _, end = await lite.write(base, payload, awid=10)
        self.expect(resp == RESP_SLVERR, f"{what}: BRESP {resp}, expected SLVERR as the worst of the pieces")
        self.expect([key for key, _ in env.mem.failed_writes if key == lines[1]], f"{what}: no failing memory write")
        for index, key in enumerate(lines):
            if key == lines[1]:
                # Take either filter outcome, because WriteNoSnoop data is not dirty data of a cache
                env.ref.entry(key).poison = None
                self.expect(env.mem.line(key) == before, f"{what}: memory of the failed piece changed")
                continue
            env.ref.lite_write(key, payload[index * LINE_BYTES:(index + 1) * LINE_BYTES], FULL_STRB, start, end)
            self.expect(env.mem.line(key) == env.ref.value(key), f"{what}: memory line 0x{key:x} after the write")
        entries = await self.take_syndromes({SYN_MEM_WRITE_ERROR})
        self.expect(any(e["code"] == SYN_MEM_WRITE_ERROR and e["port"] == lite.port and e["addr"] in (base, lines[1])
                        for e in entries), f"{what}: no MEM_WRITE_ERROR for port {lite.port}, log {entries}")
        resp, data, _, _ = await lite.read(lines[1], LINE_BYTES, Txn.READ_NO_SNOOP)
        self.expect(resp == RESP_SLVERR or data == before, f"{what}: read of the failed piece RRESP {resp} with data "
                    f"that memory never held")
        self.log(f"{what}: BRESP SLVERR, other pieces written, read of the failed line RRESP {resp}")
        await self.take_syndromes({SYN_POISON_READ})

        # Write the line whole, which leaves it clean in any case
        payload = self.rng.randbytes(LINE_BYTES)
        start = now()
        resp, _, end = await lite.write(lines[1], payload)
        self.expect(resp == RESP_OKAY, f"{what}: full-line rewrite BRESP {resp}")
        env.ref.lite_write(lines[1], payload, FULL_STRB, start, end)
        env.ref.entry(lines[1]).poison = False
        await env.check_quiescent(lines)

    async def ace_round(self, master, base):
        env = self.env
        what = f"M{master.port} four-line ReadNoSnoop over 0x{base:x}"
        poisoned = {base + LINE_BYTES}
        await self.poison_by_write_back(base + LINE_BYTES)
        op = await master.read(base, Txn.READ_NO_SNOOP, length=15)
        self.check_beats(what, base, op.beats, poisoned)
        entries = await self.take_syndromes({SYN_POISON_READ})
        self.expect(any(e["code"] == SYN_POISON_READ and e["port"] == master.port for e in entries),
                    f"{what}: no POISON_READ for M{master.port}, log {entries}")
        await self.clear_poison(base + LINE_BYTES, what)
        await env.check_quiescent([base + LINE_BYTES * k for k in range(4)])
        self.log(f"{what}: done")

    async def body(self):
        env = self.env
        await env.regs.syndromes()
        for lite in env.lite:
            await self.lite_round(lite, line_address(lite.index % 2, 0x180 + 8 * lite.index, 0x160))
        for port in (0, 1):
            await self.ace_round(self.masters[port], line_address(port, 0x1A0 + 8 * port, 0x161))
        for lite in env.lite[:2]:
            await self.failed_piece_round(lite, line_address(lite.index, 0x1B0 + 8 * lite.index, 0x162))


# Design review DR-2 and DR-8 at the top level
@pyuvm.test()
class SameIdWriteBackTest(ReviewTest):
    """DR-2: a WriteUnique and a WriteBack on one AWID, while the other master reads both lines on one ARID."""

    timeout_us = 6000
    wait_limit = 3000

    async def round(self, slice_index, number):
        env = self.env
        m0, m1 = self.masters[0], self.masters[1]
        x = line_address(slice_index, 0x1C0 + number, 0x170)
        y = line_address(slice_index, 0x1C8 + number, 0x171)
        what = f"DR-2 round in slice {slice_index}, X 0x{x:x}, Y 0x{y:x}"
        await m0.store(x, self.rng.randbytes(LINE_BYTES))
        await env.quiesce()
        mark = now()

        # Read X then Y on one ARID from M1, and hold M0's answer to the snoop of X
        m0.cr_delay = 60
        read_x = cocotb.start_soon(m1.read(x, Txn.READ_SHARED, arid=2, on_complete=filler(env, m1, Txn.READ_SHARED)))
        await ClockCycles(env.dut.clk, 2)
        read_y = cocotb.start_soon(m1.read(y, Txn.READ_SHARED, arid=2, on_complete=filler(env, m1, Txn.READ_SHARED)))
        while not (m0.snoop_busy and m0.snoop_line == x):
            await RisingEdge(env.dut.clk)
        await ClockCycles(env.dut.clk, 20)

        # Write Y, then write back X on the same AWID, both while the snoop of X is open
        write_y = cocotb.start_soon(m0.write_unique(y, Txn.WRITE_UNIQUE, self.rng.randbytes(LINE_BYTES)))
        await ClockCycles(env.dut.clk, 4)
        write_x = cocotb.start_soon(m0.write_back(x, Txn.WRITE_BACK, awid=0))
        tasks = (read_x, read_y, write_y, write_x)
        for _ in range(self.wait_limit):
            if all(task.done() for task in tasks):
                break
            await RisingEdge(env.dut.clk)
        self.expect(all(task.done() for task in tasks),
                    f"{what}: not finished {self.wait_limit} cycles after the WriteBack, done "
                    f"{[task.done() for task in tasks]} for read X, read Y, WriteUnique Y, WriteBack X")
        if not all(task.done() for task in tasks):
            env.dump_open()
            await env.dump_log()
            return
        m0.cr_delay = 0
        met = [r for r in m0.snoops if r.addr == x and r.t_ac >= mark]
        self.expect(met and met[-1].write_pending and met[-1].crresp == 0b01000,
                    f"{what}: the snoop of X did not meet the pending WriteBack, records {met}")
        ops = [task.result() for task in tasks]
        self.expect(ops[0].resp == RESP_OKAY and ops[1].resp == RESP_OKAY, f"{what}: read responses "
                    f"{ops[0].resp} and {ops[1].resp}")
        self.expect(ops[2].bresp == RESP_OKAY and ops[3].bresp == RESP_OKAY, f"{what}: write responses "
                    f"{ops[2].bresp} and {ops[3].bresp}")
        self.expect(ops[2].t_b <= ops[3].t_b, f"{what}: B of the WriteBack at {ops[3].t_b} before the B of the "
                    f"earlier WriteUnique at {ops[2].t_b} on the same AWID")
        self.expect(m1.cache.holds(x) and not m0.cache.holds(x), f"{what}: M1 holds X "
                    f"{m1.cache.state(x).value}, M0 {m0.cache.state(x).value}")

        # Check the case was reached: the WriteUnique was serialized behind M1's read of Y and snooped its copy
        snooped = [r.snoop.name for r in m1.snoops if r.addr == y and r.t_ac >= mark]
        self.expect(snooped == ["CLEAN_INVALID"], f"{what}: M1 saw snoops {snooped} of Y, expected the "
                    f"WriteUnique's CleanInvalid after its read")
        await env.check_quiescent([x, y])
        self.log(f"{what}: reads done at {ops[0].t_last} and {ops[1].t_last}, B at {ops[2].t_b} and {ops[3].t_b}")

    async def body(self):
        self.masters[0].write_ids = 1
        for slice_index in range(2):
            for number in range(2):
                await self.round(slice_index, 2 * slice_index + number)


@pyuvm.test()
class BypassWriteErrorTest(ReviewTest):
    """DR-8: a WriteBack that bypasses a waiting read gets SLVERR from memory; the read answers SLVERR."""

    timeout_us = 6000

    async def round(self, slice_index, number, hold):
        env = self.env
        m0, m1 = self.masters[0], self.masters[1]
        x = line_address(slice_index, 0x1D0 + number, 0x180)
        what = f"DR-8 round on 0x{x:x}, memory writes {'held' if hold else 'free'}"
        await m0.store(x, self.rng.randbytes(LINE_BYTES))
        await env.quiesce()
        before = env.mem.line(x)
        await env.regs.syndromes()
        mark = now()

        # Meet M1's read with M0's WriteBack, whose memory write fails
        env.mem.fail_writes(x)
        m0.cr_delay = 40
        read = cocotb.start_soon(m1.read(x, Txn.READ_SHARED, on_complete=filler(env, m1, Txn.READ_SHARED)))
        while not (m0.snoop_busy and m0.snoop_line == x):
            await RisingEdge(env.dut.clk)
        if hold:
            env.mem.hold_writes(slice_index, True)
        write = cocotb.start_soon(failing_write_back(env, m0, x))
        if hold:
            await ClockCycles(env.dut.clk, 150)
            env.mem.hold_writes(slice_index, False)
        op_read = await read
        op_write = await write
        await env.quiesce()
        m0.cr_delay = 0

        met = [r for r in m0.snoops if r.addr == x and r.t_ac >= mark]
        self.expect(met and met[-1].write_pending, f"{what}: the snoop did not meet the pending WriteBack, "
                    f"records {met}")
        self.expect(op_read.resp == RESP_SLVERR, f"{what}: M1 ReadShared RRESP {op_read.resp}, expected SLVERR")
        self.expect(op_write.bresp == RESP_SLVERR, f"{what}: WriteBack BRESP {op_write.bresp}, expected SLVERR")
        self.expect(env.mem.line(x) == before, f"{what}: memory changed by the failed write")
        env.ref.lose_line(x, env.mem.line(x), maybe={1})
        entries = await self.take_syndromes({SYN_MEM_WRITE_ERROR, SYN_POISON_READ})
        # Take either ID form, because the specification gives the slice and tracker form for a cancelled write
        self.expect(any(e["code"] == SYN_MEM_WRITE_ERROR and e["addr"] == x and e["port"] == 0
                        and e["id"] in (op_write.awid, slice_index << 6 | e["id"] & 0x3F) for e in entries),
                    f"{what}: no MEM_WRITE_ERROR naming M0 and the line, log {entries}")
        await self.expect_poisoned(x, what, reader=2)
        await self.clear_poison(x, what)
        await env.check_quiescent([x])
        self.log(f"{what}: read SLVERR, WriteBack SLVERR, line poisoned and cleared")

    async def body(self):
        number = 0
        for slice_index in range(2):
            for hold in (False, True):
                await self.round(slice_index, number, hold)
                number += 1


# Quota changes under traffic
def field(signal, index, width):
    """Field index of a packed array signal, or None when it is not resolved."""
    bits = str(signal.value)
    low = len(bits) - (index + 1) * width
    part = bits[low:low + width]
    return int(part, 2) if part and all(bit in "01" for bit in part) else None


class TrackerWatch:
    """Memory requests open per slice and tracker index, each owned by the port whose line it touches.

    The memory ID is the tracker index, so the open requests of a port are a lower bound of the trackers
    it holds. A request is granted after its AR or AW handshake at the port, and the last grant of a port
    leaves it at most at QUOTA, so at each new memory request the port's count in the slice must not
    exceed the largest QUOTA in force since that handshake.
    """

    def __init__(self, dut, owner):
        self.dut = dut
        self.owner = owner
        self.reads = [{}, {}]
        self.writes = [{}, {}]
        self.requested = {}
        self.quota = [(0, QUOTA_RESET)]
        self.violations = []
        self.checked = {}
        self.peaks = {}
        self.phase = "reset value"
        self.task = cocotb.start_soon(self.run())

    def set_quota(self, value):
        self.quota.append((now(), value))

    def limit(self, first, last):
        """Largest QUOTA in force from first to last, each value taken as in force QUOTA_EFFECT cycles either side
        of the writes that start and end it."""
        values = []
        for index, (start, value) in enumerate(self.quota):
            end = self.quota[index + 1][0] if index + 1 < len(self.quota) else last
            if start - QUOTA_EFFECT <= last and end + QUOTA_EFFECT >= first:
                values.append(value)
        return max(values)

    def held(self, slice_index, port):
        return len({tracker for table in (self.reads[slice_index], self.writes[slice_index])
                    for tracker, owner in table.items() if owner == port})

    async def run(self):
        dut = self.dut
        lites = [(getattr(dut, f"lite{index}_{channel}valid"), getattr(dut, f"lite{index}_{channel}ready"),
                  getattr(dut, f"lite{index}_{channel}addr")) for index in range(4) for channel in ("ar", "aw")]
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = now()
            for valid, ready, addr in lites:
                if int(valid.value) and int(ready.value):
                    self.requested[line_of(int(addr.value))] = cycle
            opened = []
            for slice_index in range(2):
                bit = 1 << slice_index
                if int(dut.mem_rvalid.value) & int(dut.mem_rready.value) & int(dut.mem_rlast.value) & bit:
                    self.reads[slice_index].pop(field(dut.mem_rid, slice_index, 6), None)
                if int(dut.mem_bvalid.value) & int(dut.mem_bready.value) & bit:
                    self.writes[slice_index].pop(field(dut.mem_bid, slice_index, 6), None)
                for kind, valid, ready, ident, addr, table in (
                        ("read", dut.mem_arvalid, dut.mem_arready, dut.mem_arid, dut.mem_araddr, self.reads),
                        ("write", dut.mem_awvalid, dut.mem_awready, dut.mem_awid, dut.mem_awaddr, self.writes)):
                    if int(valid.value) & int(ready.value) & bit:
                        line = field(addr, slice_index, 40)
                        port = self.owner(line)
                        tracker = field(ident, slice_index, 6)
                        table[slice_index][tracker] = port
                        if port is not None:
                            opened.append((slice_index, port, kind, line))
            for slice_index, port, kind, line in opened:
                count = self.held(slice_index, port)
                key = (self.phase, port, slice_index)
                self.peaks[key] = max(self.peaks.get(key, 0), count)
                since = self.requested.get(line, 0)
                limit = self.limit(since, cycle)
                self.checked[limit] = self.checked.get(limit, 0) + 1
                if count > limit:
                    self.violations.append((cycle, since, port, slice_index, count, limit, kind, hex(line)))


QUOTA_TAG = 0x900
QUOTA_PHASES = (("warm-up", QUOTA_RESET, 1500), ("lowered to 3", 3, 2500), ("raised to 12", 12, 2500),
                ("lowered to 1", 1, 2500), ("raised to 32", QUOTA_RESET, 1500))


@pyuvm.test()
class QuotaChangeTest(ReviewTest):
    """QUOTA lowered and raised while the four ACE-Lite ports keep reads and writes open in both slices."""

    mem_latency = 100
    timeout_us = 20000
    readers = 16
    writers = 8

    def owner(self, addr):
        if addr is None:
            return None
        port = tag_of(addr) - QUOTA_TAG
        return port if 4 <= port < 8 else None

    def lines(self, port, worker):
        return [line_address(k % 2, 0x200 + 16 * worker + k, QUOTA_TAG + port) for k in range(8)]

    async def reader(self, lite, worker):
        rng = random.Random(f"{self.seed}:{lite.port}:{worker}")
        lines = self.lines(lite.port, worker)
        while not self.stop:
            addr = rng.choice(lines)
            resp, data, start, end = await lite.read(addr, LINE_BYTES, Txn.READ_NO_SNOOP)
            self.expect(resp == RESP_OKAY and self.env.ref.read_window(addr, data, start, end),
                        f"port {lite.port} ReadNoSnoop 0x{addr:x} RRESP {resp}, data wrong or late")
            self.done.append((end, lite.port, "read"))

    async def writer(self, lite, worker):
        rng = random.Random(f"{self.seed}:{lite.port}:w{worker}")
        lines = self.lines(lite.port, self.readers + worker)
        while not self.stop:
            addr = rng.choice(lines)
            payload = rng.randbytes(LINE_BYTES)
            resp, start, end = await lite.write(addr, payload)
            self.expect(resp == RESP_OKAY, f"port {lite.port} WriteNoSnoop 0x{addr:x} BRESP {resp}")
            self.env.ref.lite_write(addr, payload, FULL_STRB, start, end)
            self.done.append((end, lite.port, "write"))

    async def body(self):
        env = self.env
        self.stop = False
        self.done = []
        watch = TrackerWatch(env.dut, self.owner)
        tasks = []
        for lite in env.lite:
            tasks += [cocotb.start_soon(self.reader(lite, worker)) for worker in range(self.readers)]
            tasks += [cocotb.start_soon(self.writer(lite, worker)) for worker in range(self.writers)]

        # Step QUOTA through its phases
        spans = {}
        for name, value, cycles in QUOTA_PHASES:
            if value != QUOTA_RESET or name != "warm-up":
                await env.regs.write(REG_QUOTA, value)
                watch.set_quota(value)
                self.expect(await env.regs.read(REG_QUOTA) == value, f"QUOTA does not read back {value}")
            watch.phase = name
            start = now()
            await ClockCycles(env.dut.clk, cycles)
            spans[name] = (start, now())
            self.log(f"QUOTA {name}: {len(self.done)} requests done so far, {len(watch.violations)} violations")
        self.stop = True
        for task in tasks:
            await task
        watch.task.cancel()

        # No port above its quota once a grant could have seen the value
        self.log(f"QUOTA written at cycles {[start for start, _ in watch.quota[1:]]}, memory requests checked "
                 f"against each limit {dict(sorted(watch.checked.items()))}")
        for value in (1, 3, 12):
            self.expect(watch.checked.get(value, 0) >= 20, f"only {watch.checked.get(value, 0)} memory requests were "
                        f"checked against QUOTA {value}")
        self.expect(not watch.violations, f"{len(watch.violations)} memory requests found their port above QUOTA "
                    f"in the slice, as (cycle, port handshake, port, slice, trackers, QUOTA, kind, line): "
                    f"{watch.violations[:12]}")

        # Each raise took effect
        for name, previous in (("raised to 12", 3), ("raised to 32", 1)):
            peak = max(count for (phase, _, _), count in watch.peaks.items() if phase == name)
            self.expect(peak > previous, f"QUOTA {name}: at most {peak} trackers per port and slice seen")
        self.log("phase          port  slice 0  slice 1")
        for name, _, _ in QUOTA_PHASES:
            for port in range(4, 8):
                self.log(f"{name:<14} {port:>4} {watch.peaks.get((name, port, 0), 0):>8} "
                         f"{watch.peaks.get((name, port, 1), 0):>8}")

        # Both queues of every port served at quota 1, where they compete only at quota openings
        low, high = spans["lowered to 1"]
        for port in range(4, 8):
            for kind in ("read", "write"):
                count = sum(1 for end, p, k in self.done if p == port and k == kind and low + 400 <= end <= high)
                self.expect(count >= 3, f"port {port} finished {count} {kind}s while QUOTA was 1")


# Design review DR-17 at the top level
class RBurstMonitor:
    """R beats of the ACE-Lite ports; with interleaving off, a burst's beats must leave back to back."""

    def __init__(self, dut, indices):
        self.dut = dut
        self.indices = indices
        self.interleaved = []
        self.bursts = 0
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        ports = [(index, getattr(dut, f"lite{index}_rvalid"), getattr(dut, f"lite{index}_rready"),
                  getattr(dut, f"lite{index}_rid"), getattr(dut, f"lite{index}_rlast")) for index in self.indices]
        current = {index: None for index in self.indices}
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            for index, valid, ready, ident, last in ports:
                if not (int(valid.value) and int(ready.value)):
                    continue
                rid = int(ident.value)
                if current[index] is not None and rid != current[index]:
                    self.interleaved.append((now(), 4 + index, current[index], rid))
                current[index] = None if int(last.value) else rid
                if int(last.value):
                    self.bursts += 1


@pyuvm.test()
class InterleaveOffQuotaTest(ReviewTest):
    """DR-17: two ACE-Lite ports with R interleaving off and QUOTA 2 mix split ReadNoSnoop bursts with line reads."""

    timeout_us = 10000
    workers = 6
    reads_per_worker = 18

    def split_line(self, port, number):
        return line_address(number % 2, 0x240 + 2 * (number % 8), 0x920 + port)

    async def worker(self, lite, worker, counts):
        rng = random.Random(f"{self.seed}:{lite.port}:{worker}")
        for number in range(self.reads_per_worker):
            if rng.random() < 0.4:
                addr = self.split_line(lite.port, rng.randrange(8)) + 16 * rng.randrange(4)
                length = 256 - (addr % LINE_BYTES)
                kind = "split"
            else:
                addr = line_address(1, 0x260 + rng.randrange(16), 0x930 + lite.port)
                length = LINE_BYTES
                kind = "line"
            resp, data, _, _ = await lite.read(addr, length, Txn.READ_NO_SNOOP, arid=worker)
            expected = b"".join(self.env.ref.value(key) for key in range(line_of(addr), addr + length, LINE_BYTES))
            expected = expected[addr - line_of(addr):addr - line_of(addr) + length]
            self.expect(resp == RESP_OKAY and data == expected, f"port {lite.port} {kind} ReadNoSnoop 0x{addr:x} of "
                        f"{length} bytes RRESP {resp}, data {'correct' if data == expected else 'wrong'}")
            counts[kind] = counts.get(kind, 0) + 1

    async def body(self):
        env = self.env
        await env.regs.write(REG_QUOTA, 2)
        await env.regs.write(REG_RD_INTERLEAVE_OFF, 0x30)
        monitor = RBurstMonitor(env.dut, (0, 1))
        counts = {}
        tasks = [cocotb.start_soon(self.worker(lite, worker, counts))
                 for lite in env.lite[:2] for worker in range(self.workers)]
        for task in tasks:
            await task
        monitor.task.cancel()
        self.expect(not monitor.interleaved, f"{len(monitor.interleaved)} R beats interleaved across IDs with "
                    f"interleaving off, first (cycle, port, burst ID, beat ID): {monitor.interleaved[:6]}")
        self.log(f"reads done {counts}, {monitor.bursts} R bursts seen, {len(monitor.interleaved)} interleaved beats")
        await env.regs.write(REG_QUOTA, QUOTA_RESET)
        await env.regs.write(REG_RD_INTERLEAVE_OFF, 0)
