"""Top-level tests of the functional bins left by the other tests"""

import sys
from pathlib import Path

import pyuvm

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV / "model"))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from ace_cache import DIRTY, SnoopPolicy, State  # noqa: E402
from ace_defs import (  # noqa: E402
    LINE_BYTES, REG_ECC_UNCORRECTABLE, RESP_OKAY, RESP_SLVERR, SYN_ALL_WAYS_POISONED, SYN_CR_ERROR,
    SYN_ECC_UNCORRECTABLE, Txn, line_address, line_of,
)
from ref_model import FilterEntry  # noqa: E402
from tb_top_bins import HOLDER_STATES, BinsTest, placed, strobes  # noqa: E402
from tb_top_flows import CMO_TYPES  # noqa: E402


@pyuvm.test()
class MaintenanceBinsTest(BinsTest):
    """CleanShared, CleanInvalid and MakeInvalid from an ACE port against lines other caches hold."""

    timeout_us = 8000

    async def round(self, x, state, txn, what):
        env = self.env
        m0 = self.masters[0]
        held = await self.give_state(x, state, what)
        dirty = [port for port in held if self.masters[port].cache.state(x) in DIRTY]
        before = env.ref.value(x)

        # Issue the maintenance from a port that holds no copy
        self.expect_bin(x, state, what)
        op = await m0.maintain(x, txn)
        self.expect(op.resp == RESP_OKAY, f"{what}: RRESP {op.resp}, expected OKAY")
        await env.quiesce()

        # Check the holders and memory that the type leaves
        after = env.ref.holders(x)
        if txn == Txn.CLEAN_SHARED:
            self.expect(set(after) == set(held), f"{what}: holders {after}, expected {sorted(held)} to stay")
            self.expect(all(self.masters[port].cache.state(x) not in DIRTY for port in after),
                        f"{what}: a dirty copy stayed, holders {after}")
        else:
            self.expect(not after, f"{what}: holders {after} after the invalidation")
        if txn != Txn.MAKE_INVALID or not dirty:
            self.expect(env.mem.line(x) == before, f"{what}: memory does not hold the latest value")
        await env.check_quiescent([x])
        self.log(f"{what}: RRESP {op.resp}, holders {held} became {after}")

    async def body(self):
        await self.env.regs.syndromes()
        number = 0
        for slice_index in range(2):
            for state in HOLDER_STATES:
                for txn in CMO_TYPES:
                    number += 1
                    x = line_address(slice_index, 0x200 + number, 0x210)
                    await self.round(x, state, txn, f"M0 {txn.value} of 0x{x:x} ({state}, slice {slice_index})")


@pyuvm.test()
class SnoopErrorDatalessTest(BinsTest):
    """CRRESP Error on a dirty copy, answered to the snoop of a maintenance or a partial WriteUnique, poisons the
    line and answers the requester SLVERR."""

    timeout_us = 6000

    async def round(self, x, txn, what):
        env = self.env
        m0, m1, m3 = self.masters[0], self.masters[1], self.masters[3]
        lite = env.lite[0]
        await m1.store(x, self.rng.randbytes(LINE_BYTES))
        await env.quiesce()

        # Answer the snoop with Error from the only dirty copy
        policy = m1.cache.policy
        m1.cache.policy = SnoopPolicy(error_answers=True)
        if txn == Txn.WRITE_UNIQUE:
            op = await m0.write(x, txn, placed(16, self.rng.randbytes(16)), strb=strobes(16, 16))
            resp = op.bresp
        else:
            op = await m0.read(x, txn)
            resp = op.resp
        m1.cache.policy = policy
        self.expect(resp == RESP_SLVERR, f"{what}: response {resp}, expected SLVERR")
        self.expect(not m1.cache.holds(x), f"{what}: M1 kept {m1.cache.state(x).value} after its Error answer")

        # Check the log and the poison, then clear the line with a whole-line write
        entries = await self.take_syndromes({SYN_CR_ERROR})
        logged = [(e["code"], e["port"], e["addr"]) for e in entries]
        self.expect(logged == [(SYN_CR_ERROR, m1.port, x)], f"{what}: log {entries}, expected one CR_ERROR of M1")
        self.lose_line(x)
        entry = env.read_filter(x)
        self.expect(bool(entry and entry.poison), f"{what}: the line is not poisoned in the filter")
        payload = self.rng.randbytes(LINE_BYTES)
        resp = await self.lite_unique_write(lite, x, payload, Txn.WRITE_LINE_UNIQUE)
        self.expect(resp == RESP_OKAY, f"{what}: clearing WriteLineUnique BRESP {resp}")
        loaded = await m3.load(x)
        self.expect(loaded == payload, f"{what}: M3 load after the clear returned "
                    f"{'no line' if loaded is None else 'other data'}")
        await env.check_quiescent([x])
        self.log(f"{what}: SLVERR, CR_ERROR logged and the line poisoned until the clear")

    async def body(self):
        await self.env.regs.syndromes()
        number = 0
        for slice_index in range(2):
            for txn in CMO_TYPES + (Txn.WRITE_UNIQUE,):
                number += 1
                x = line_address(slice_index, 0x2C0 + number, 0x2D0)
                await self.round(x, txn, f"M0 {txn.value} of 0x{x:x} against an Error answer, slice {slice_index}")


@pyuvm.test()
class PoisonedSharedReadTest(BinsTest):
    """ReadShared from an ACE port and ReadOnce from an ACE-Lite port of a poisoned line are answered SLVERR."""

    timeout_us = 4000

    async def body(self):
        env = self.env
        m0, m1, m2, m3 = self.masters
        lite = env.lite[1]
        await env.regs.syndromes()
        for slice_index in range(2):
            x = line_address(slice_index, 0x240, 0x250)
            what = f"poisoned 0x{x:x} in slice {slice_index}"
            await self.poison(x, m1, m2, what)

            # Read the line as a sharer would, then once from an ACE-Lite port
            self.expect_bin(x, "poisoned", what)
            op = await m0.read(x, Txn.READ_SHARED)
            self.expect(op.resp == RESP_SLVERR, f"{what}: M0 ReadShared RRESP {op.resp}, expected SLVERR")
            self.expect(not m0.cache.holds(x), f"{what}: M0 holds {m0.cache.state(x).value} after SLVERR")
            resp, _, _, _ = await lite.read(x, LINE_BYTES, Txn.READ_ONCE)
            self.expect(resp == RESP_SLVERR, f"{what}: port {lite.port} ReadOnce RRESP {resp}, expected SLVERR")
            await self.expect_poison_reads(x, {0: 1, lite.port: 1}, what)

            # Clear the poison with a whole-line write, after which a ReadShared is served
            payload = self.rng.randbytes(LINE_BYTES)
            resp = await self.lite_unique_write(lite, x, payload, Txn.WRITE_LINE_UNIQUE)
            self.expect(resp == RESP_OKAY, f"{what}: WriteLineUnique BRESP {resp}")
            loaded = await m3.load(x)
            self.expect(loaded == payload, f"{what}: M3 load after the clear returned "
                        f"{'no line' if loaded is None else 'other data'}")
            self.log(f"{what}: ReadShared and ReadOnce answered SLVERR and logged, then cleared")


class DegradedTest(BinsTest):
    """Common step: make a set degraded by a double-bit error in the word of a dirty line."""

    async def degrade(self, z, what):
        # Break the word of the line: its presence bit and a tag bit
        await self.masters[0].store(z, self.rng.randbytes(LINE_BYTES))
        await self.break_word(z, what)


@pyuvm.test()
class DegradedWriteBinsTest(DegradedTest):
    """Evict, WriteEvict and WriteBack of lines in a set whose filter word took a double-bit error."""

    timeout_us = 6000

    async def round(self, slice_index):
        env = self.env
        rng = self.rng
        _, m1, m2, m3 = self.masters
        lite = env.lite[2]
        set_index = 0x260 + slice_index
        z, evicted, write_evicted, written_back = [line_address(slice_index, set_index, 0x270 + number)
                                                   for number in range(4)]
        what = f"set 0x{set_index:x} of slice {slice_index}"

        await self.degrade(z, what)

        # Fill the lines in the degraded set, then write each back with its own type
        await m1.load(evicted)
        await m2.load(write_evicted)
        self.expect(await m3.store(written_back, rng.randbytes(LINE_BYTES)), f"{what}: M3 store failed")
        await env.quiesce()
        for master, x, state in ((m1, evicted, State.UC), (m2, write_evicted, State.UC), (m3, written_back, State.UD)):
            self.expect(master.cache.state(x) == state, f"{what}: M{master.port} holds "
                        f"{master.cache.state(x).value} of 0x{x:x}, expected {state.value}")
            self.expect_bin(x, "degraded set", what)
        for master, x, txn in ((m1, evicted, Txn.EVICT), (m2, write_evicted, Txn.WRITE_EVICT),
                               (m3, written_back, Txn.WRITE_BACK)):
            await master.write_line(x, txn)
            await env.quiesce()
            self.expect(not master.cache.holds(x), f"{what}: M{master.port} still holds 0x{x:x} after {txn.value}")
            self.expect(env.mem.line(x) == env.ref.value(x), f"{what}: memory after {txn.value} of 0x{x:x} is "
                        f"not the latest value")

        # Check the filter and memory after the writes
        await env.check_quiescent([z, evicted, write_evicted, written_back])

        # Read every line back from an ACE-Lite port
        for x in (evicted, write_evicted, written_back):
            resp, data, _, _ = await lite.read(x, LINE_BYTES, Txn.READ_ONCE)
            self.expect(resp == RESP_OKAY and data == env.ref.value(x),
                        f"{what}: port {lite.port} ReadOnce of 0x{x:x} RRESP {resp}")
        self.log(f"{what}: Evict, WriteEvict and WriteBack done in the degraded set")


@pyuvm.test()
class DegradedMissRequesterTest(DegradedTest):
    """A ReadOnce, CleanInvalid or MakeInvalid from an ACE port that misses in a degraded set leaves the requester out
    of the rebuilt entry, and a CleanShared names it, owner-unique when no other port kept a copy."""

    timeout_us = 6000

    async def unique_holder(self, slice_index):
        env = self.env
        m0, m1 = self.masters[0], self.masters[1]
        set_index = 0x2A4 + slice_index
        u = line_address(slice_index, set_index, 0x2D0)
        what = f"M0 CleanShared of 0x{u:x} held UniqueClean in degraded set 0x{set_index:x} of slice {slice_index}"

        # Hold the line UniqueClean in M0, then break its word: M0's presence bit and a tag bit
        await m0.load(u)
        await env.quiesce()
        self.expect(m0.cache.state(u) == State.UC, f"{what}: M0 holds {m0.cache.state(u).value} before the request")
        before = await env.regs.read(REG_ECC_UNCORRECTABLE)
        env.flip_filter_bits(u, [2, 10])

        # Send the CleanShared from the holder, whose miss rebuilds the entry with M0 owner-unique
        self.expect_bin(u, "degraded set", what)
        op = await m0.maintain(u, Txn.CLEAN_SHARED)
        self.expect(op.resp == RESP_OKAY, f"{what}: RRESP {op.resp}")
        await env.quiesce()
        await self.expect_uncorrectable(before, what)
        self.expect(m0.cache.state(u) == State.UC, f"{what}: M0 holds {m0.cache.state(u).value} after it")
        await env.check_quiescent([u])

        # Store silently in M0, then read the line from M1, which must get the stored data
        payload = self.rng.randbytes(LINE_BYTES)
        self.expect(await m0.store(u, payload), f"{what}: M0 store failed")
        loaded = await m1.load(u)
        self.expect(loaded == env.ref.value(u), f"{what}: M1 load after the store returned "
                    f"{'no line' if loaded is None else 'other data'}")
        await env.check_quiescent([u])
        self.log(f"{what}: done")

    async def body(self):
        env = self.env
        m0, m1 = self.masters[0], self.masters[1]
        await env.regs.syndromes()
        for slice_index in range(2):
            set_index = 0x2A0 + slice_index
            z = line_address(slice_index, set_index, 0x2B0)
            await self.degrade(z, f"set 0x{set_index:x} of slice {slice_index}")
            for number, txn in enumerate((Txn.READ_ONCE,) + CMO_TYPES):
                x = line_address(slice_index, set_index, 0x2C0 + number)
                what = f"M0 {txn.value} of 0x{x:x} in degraded set 0x{set_index:x} of slice {slice_index}"

                # Send a request that no cache holds, after which the rebuilt entry must name no holder
                self.expect_bin(x, "degraded set", what)
                if txn == Txn.READ_ONCE:
                    op = await m0.read(x, txn)
                    self.expect(op.resp == RESP_OKAY and op.line_data() == env.ref.value(x),
                                f"{what}: RRESP {op.resp}")
                else:
                    op = await m0.maintain(x, txn)
                    self.expect(op.resp == RESP_OKAY, f"{what}: RRESP {op.resp}")

                # Expect M0 named after a CleanShared, because the rebuild cannot tell it from a master with a
                # clean copy
                if txn == Txn.CLEAN_SHARED:
                    env.ref.entry(x).presence.add(m0.port)
                await env.check_quiescent([x])

                # Fill the line in another cache, which must get it unique
                await m1.load(x)
                self.expect(m1.cache.state(x) == State.UC, f"{what}: M1 load after it left "
                            f"{m1.cache.state(x).value}")
                self.log(f"{what}: done")
            await env.check_quiescent([z])
            await self.unique_holder(slice_index)


@pyuvm.test()
class DegradedAllPoisonedTest(BinsTest):
    """A miss in a degraded set whose sixteen ways are all poisoned is answered SLVERR and logged."""

    timeout_us = 8000

    async def body(self):
        env = self.env
        m1, m2, m3 = self.masters[1], self.masters[2], self.masters[3]
        await env.regs.syndromes()
        slice_index, set_index = 1, 0x2E0
        poisoned = [line_address(slice_index, set_index, 0x2F0 + number) for number in range(16)]
        z = line_address(slice_index, set_index, 0x310)
        what = f"set 0x{set_index:x} of slice {slice_index}"

        # Poison every way of the set, then break the word of one of them
        for x in poisoned:
            await self.poison(x, m1, m2, f"{what}, 0x{x:x}")
        before = await env.regs.read(REG_ECC_UNCORRECTABLE)
        env.flip_filter_bits(poisoned[0], [2, 10])

        # Read the broken line. Its own way is poisoned, so the rebuild finds no way either.
        op = await m3.read(poisoned[0], Txn.READ_SHARED)
        self.expect(op.resp == RESP_SLVERR, f"{what}: M3 ReadShared of the broken line RRESP {op.resp}")
        after = await env.regs.read(REG_ECC_UNCORRECTABLE)
        self.expect(after == before + 1, f"{what}: ECC_UNCORRECTABLE went from {before} to {after}")
        entries = await self.take_syndromes({SYN_ECC_UNCORRECTABLE, SYN_ALL_WAYS_POISONED})
        logged = sorted((e["code"], e["port"], e["addr"]) for e in entries)
        expected = [(SYN_ECC_UNCORRECTABLE, 0, poisoned[0]), (SYN_ALL_WAYS_POISONED, 3, poisoned[0])]
        self.expect(logged == expected, f"{what}: log {entries}, expected {expected}")

        # Leave the poison of the broken line unchecked, because its set keeps it and the model does not
        env.ref.filter[line_of(poisoned[0])] = FilterEntry(set(), None, None)

        # Miss into the degraded set, which finds no way to allocate
        self.expect_bin(z, "degraded set", what)
        await self.expect_no_way(z, what)
        self.log(f"{what}: degraded with every way poisoned, the miss answered SLVERR and logged")
