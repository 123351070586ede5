"""Top-level tests of request types against line states"""

import sys
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV / "model"))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from ace_cache import SnoopPolicy, State  # noqa: E402
from ace_defs import (  # noqa: E402
    CHAN_AR, CHAN_AW, CHAN_CR, CR_IS_SHARED, LINE_BYTES, REG_ECC_UNCORRECTABLE, RESP_OKAY, RESP_SLVERR,
    SYN_ALL_WAYS_POISONED, SYN_CR_ERROR, SYN_ECC_UNCORRECTABLE, SYN_NARROW_COHERENT, SYN_POISON_READ,
    SYN_SNOOP_PROTOCOL,
    SYN_WRITE_TOO_LONG, Txn, line_address, line_of,
)
from tb_top import FULL_STRB  # noqa: E402
from tb_top_flows import CMO_TYPES, FlowTest  # noqa: E402
from zci_env import now  # noqa: E402

HOLDER_STATES = ("shared clean", "owner-unique clean", "owner-unique dirty")
POISONED_READS = (Txn.READ_CLEAN, Txn.READ_NOT_SHARED_DIRTY, Txn.READ_UNIQUE, Txn.READ_ONCE, Txn.READ_NO_SNOOP,
                  Txn.CLEAN_SHARED, Txn.CLEAN_INVALID, Txn.MAKE_INVALID)
RACE_STATES = ("miss", "owner-unique clean", "owner-unique dirty", "poisoned")


def strobes(offset, length):
    return ((1 << length) - 1) << offset


def placed(offset, data):
    """Bytes of a line with data at offset and zeros elsewhere."""
    return bytes(offset) + bytes(data) + bytes(LINE_BYTES - offset - len(data))


class BinsTest(FlowTest):
    """Common steps: give a line a state in the caches, poison a line, and check the bin that was met."""

    cache_lines = 96

    async def give_state(self, x, state, what):
        """Make M1, or M1 and M2, hold line x in the given state."""
        env = self.env
        m1, m2 = self.masters[1], self.masters[2]
        if state == "shared clean":
            await m1.load(x)
            await m2.load(x)
            expected = {1: State.SC, 2: State.SC}
        elif state == "owner-unique clean":
            await m1.load(x)
            expected = {1: State.UC}
        else:
            await m1.store(x, self.rng.randbytes(LINE_BYTES))
            expected = {1: State.UD}
        await env.quiesce()
        held = env.ref.holders(x)
        self.expect(held == expected, f"{what}: holders {held}, expected {expected}")
        self.expect_bin(x, state, what)
        return held

    def expect_bin(self, x, state, what):
        seen = self.env.fcov.line_state(x)
        self.expect(seen == state, f"{what}: the line is {seen} before the request, expected {state}")

    def snoop_count(self, x):
        return sum(1 for master in self.masters for record in master.snoops if record.addr == x)

    async def poison(self, x, owner, reader, what, settle=True):
        """Lose the owner's dirty copy to a CRRESP Error on the reader's ReadUnique, which poisons the line.

        Without settle, it waits a fixed time instead of for every master to be idle.
        """
        env = self.env
        await owner.store(x, self.rng.randbytes(LINE_BYTES))
        if settle:
            await env.quiesce()
        else:
            await ClockCycles(env.dut.clk, 100)
        policy = owner.cache.policy
        owner.cache.policy = SnoopPolicy(error_answers=True)
        op = await reader.read(x, Txn.READ_UNIQUE)
        owner.cache.policy = policy
        self.expect(op.resp == RESP_SLVERR, f"{what}: M{reader.port} ReadUnique against a CRRESP Error on a dirty "
                    f"copy got RRESP {op.resp}, expected SLVERR")
        entries = await self.take_syndromes({SYN_CR_ERROR, SYN_POISON_READ})
        self.expect(any(e["code"] == SYN_CR_ERROR and e["port"] == owner.port and e["addr"] == x for e in entries),
                    f"{what}: no CR_ERROR naming M{owner.port}, log {entries}")
        self.lose_line(x)

    async def break_word(self, z, what):
        """Flip two bits of the filter word of z and let M1 load it, which counts one uncorrectable error."""
        env = self.env
        await env.quiesce()
        before = await env.regs.read(REG_ECC_UNCORRECTABLE)
        env.flip_filter_bits(z, [2, 10])
        await self.masters[1].load(z)
        await env.quiesce()
        await self.expect_uncorrectable(before, what)

    async def expect_uncorrectable(self, before, what):
        """ECC_UNCORRECTABLE counted one more error since it read before, and the log holds its syndrome."""
        after = await self.env.regs.read(REG_ECC_UNCORRECTABLE)
        self.expect(after == before + 1, f"{what}: ECC_UNCORRECTABLE went from {before} to {after}")
        entries = await self.take_syndromes({SYN_ECC_UNCORRECTABLE})
        self.expect(any(e["code"] == SYN_ECC_UNCORRECTABLE for e in entries), f"{what}: log {entries}")

    async def body(self):
        """Run the test's round in each slice, after emptying the syndrome log."""
        await self.env.regs.syndromes()
        for slice_index in range(2):
            await self.round(slice_index)

    async def expect_no_way(self, z, what):
        """A ReadShared miss of z from M3 finds no way to allocate, is answered SLVERR and logged."""
        op = await self.masters[3].read(z, Txn.READ_SHARED)
        self.expect(op.resp == RESP_SLVERR, f"{what}: M3 ReadShared miss RRESP {op.resp}, expected SLVERR")
        entries = await self.take_syndromes({SYN_ALL_WAYS_POISONED})
        logged = [(e["code"], e["port"], e["addr"]) for e in entries]
        self.expect(logged == [(SYN_ALL_WAYS_POISONED, 3, z)],
                    f"{what}: log {entries}, expected one ALL_WAYS_POISONED naming port 3 and 0x{z:x}")

    async def ace_no_snoop_write(self, master, x, data, strb=FULL_STRB):
        start = now()
        op = await master.write(x, Txn.WRITE_NO_SNOOP, data, strb=None if strb == FULL_STRB else strb)
        return op.bresp, start, now()

    async def expect_poison_reads(self, x, counts, what):
        """Pop the log and check one POISON_READ of the line for each request each port sent."""
        entries = await self.take_syndromes({SYN_POISON_READ})
        for port, count in counts.items():
            logged = [e for e in entries if e["code"] == SYN_POISON_READ and e["port"] == port and e["addr"] == x]
            self.expect(len(logged) == count, f"{what}: {len(logged)} POISON_READ events of port {port}, expected "
                        f"{count}, log {entries}")


@pyuvm.test()
class CachedLineBinsTest(BinsTest):
    """Non-snooping and ReadOnce requests, ACE-Lite MakeInvalid and memory-update writes against cached lines."""

    timeout_us = 8000

    async def reads(self, x, state, what):
        """ReadOnce and ReadNoSnoop from M0, then MakeInvalid from an ACE-Lite port."""
        env = self.env
        m0 = self.masters[0]
        held = await self.give_state(x, state, what)

        # Read through the snoop, which leaves every holder as it was
        op = await m0.read(x, Txn.READ_ONCE)
        same = op.line_data() == env.ref.value(x)
        self.expect(op.resp == RESP_OKAY and same, f"{what}: M0 ReadOnce RRESP {op.resp}, data "
                    f"{'equal' if same else 'not equal'} to the latest value")
        self.expect(env.ref.holders(x) == held, f"{what}: holders {env.ref.holders(x)} after ReadOnce, "
                    f"expected {held}")

        # Read memory without a snoop, which is stale under a dirty copy
        await env.quiesce()
        memory = env.mem.line(x)
        snoops = self.snoop_count(x)
        op = await m0.read(x, Txn.READ_NO_SNOOP)
        same = op.line_data() == memory
        self.expect(op.resp == RESP_OKAY and same, f"{what}: M0 ReadNoSnoop RRESP {op.resp}, data "
                    f"{'equal' if same else 'not equal'} to memory")
        self.expect(self.snoop_count(x) == snoops, f"{what}: ReadNoSnoop snooped a holder")
        resp, data, _, _ = await env.lite[0].read(x, LINE_BYTES, Txn.READ_NO_SNOOP)
        self.expect(resp == RESP_OKAY and data == memory and self.snoop_count(x) == snoops,
                    f"{what}: port {env.lite[0].port} ReadNoSnoop RRESP {resp}, data "
                    f"{'equal' if data == memory else 'not equal'} to memory")

        # Invalidate every copy from an ACE-Lite port; a dirty copy is dropped
        self.expect_bin(x, state, what)
        await self.lite_cmo(env.lite[0], x, Txn.MAKE_INVALID)
        self.expect(not env.ref.holders(x), f"{what}: holders {env.ref.holders(x)} after MakeInvalid")
        self.log(f"{what}: ReadOnce, ReadNoSnoop and ACE-Lite MakeInvalid done")

    async def no_snoop_write(self, x, state, writer, what):
        """A WriteNoSnoop leaves the cached copies alone; they are then evicted, and a dirty one wins."""
        env = self.env
        held = await self.give_state(x, state, what)
        payload = self.rng.randbytes(LINE_BYTES)
        snoops = self.snoop_count(x)
        if writer is None:
            resp, start, end = await self.ace_no_snoop_write(self.masters[0], x, payload)
        else:
            resp, start, end = await writer.write(x, payload)
        self.expect(resp == RESP_OKAY, f"{what}: WriteNoSnoop BRESP {resp}")
        self.expect(env.mem.line(x) == payload, f"{what}: memory does not hold the WriteNoSnoop data at its B")
        self.expect(self.snoop_count(x) == snoops and env.ref.holders(x) == held,
                    f"{what}: WriteNoSnoop snooped or changed the holders {env.ref.holders(x)}")

        # Drop the stale copies: clean ones leave memory alone, a dirty one writes its own data back
        for port in held:
            await self.masters[port].evict(x)
        if state != "owner-unique dirty":
            env.ref.lite_write(x, payload, FULL_STRB, start, end)
        await env.quiesce()
        self.expect(env.mem.line(x) == env.ref.value(x), f"{what}: memory after the evictions is not the latest value")
        self.log(f"{what}: WriteNoSnoop done")

    async def memory_update(self, x, txn, state, what):
        env = self.env
        m1 = self.masters[1]
        await self.give_state(x, state, what)
        await m1.write_line(x, txn)
        await env.quiesce()
        expected = State.UC if txn == Txn.WRITE_CLEAN else State.I
        self.expect(m1.cache.state(x) == expected, f"{what}: M1 holds {m1.cache.state(x).value} after the write")
        self.expect(env.mem.line(x) == env.ref.value(x), f"{what}: memory is not the latest value")
        self.log(f"{what}: done")

    async def body(self):
        env = self.env
        number = 0
        for slice_index in range(2):
            x = line_address(slice_index, 0x300, 0x310)
            op = await self.masters[0].read(x, Txn.READ_ONCE)
            self.expect(op.resp == RESP_OKAY and op.line_data() == env.ref.value(x),
                        f"M0 ReadOnce of 0x{x:x} that no cache holds: RRESP {op.resp}")
            for state in HOLDER_STATES:
                for kind in ("reads", "ACE write", "ACE-Lite write"):
                    number += 1
                    x = line_address(slice_index, 0x300 + number, 0x310)
                    what = f"{kind} of 0x{x:x} ({state}, slice {slice_index})"
                    if kind == "reads":
                        await self.reads(x, state, what)
                    else:
                        writer = None if kind == "ACE write" else self.env.lite[1]
                        await self.no_snoop_write(x, state, writer, what)
            for txn, state in ((Txn.EVICT, "owner-unique clean"), (Txn.WRITE_EVICT, "owner-unique clean"),
                               (Txn.WRITE_CLEAN, "owner-unique dirty")):
                number += 1
                x = line_address(slice_index, 0x300 + number, 0x310)
                await self.memory_update(x, txn, state, f"M1 {txn.value} of 0x{x:x} ({state}, slice {slice_index})")


@pyuvm.test()
class PoisonedLineBinsTest(BinsTest):
    """Reads, cache maintenance and partial writes of a poisoned line from ACE and ACE-Lite ports."""

    timeout_us = 8000

    async def round(self, slice_index):
        env = self.env
        rng = self.rng
        m0, m1, m2, m3 = self.masters
        lite = env.lite[1]
        x = line_address(slice_index, 0x320, 0x330)
        what = f"poisoned 0x{x:x} in slice {slice_index}"
        await self.poison(x, m1, m2, what)
        self.expect_bin(x, "poisoned", what)

        # Read and maintain: each is answered SLVERR and logged
        for txn in POISONED_READS:
            op = await m0.read(x, txn)
            self.expect(op.resp == RESP_SLVERR, f"{what}: M0 {txn.value} RRESP {op.resp}, expected SLVERR")
        for txn in CMO_TYPES:
            await self.lite_cmo(lite, x, txn, expect_resp=RESP_SLVERR)
        resp, _, _, _ = await lite.read(x, LINE_BYTES, Txn.READ_NO_SNOOP)
        self.expect(resp == RESP_SLVERR, f"{what}: port {lite.port} ReadNoSnoop RRESP {resp}, expected SLVERR")
        await self.expect_poison_reads(x, {0: len(POISONED_READS), lite.port: len(CMO_TYPES) + 1}, what)

        # Write parts of the line from both kinds of port; each is performed and the poison stays
        self.expect_bin(x, "poisoned", what)
        data = placed(16, rng.randbytes(16))
        op = await m0.write_unique(x, Txn.WRITE_UNIQUE, data, strb=strobes(16, 16))
        self.expect(op.bresp == RESP_OKAY, f"{what}: M0 partial WriteUnique BRESP {op.bresp}")
        data = placed(32, rng.randbytes(16))
        resp, start, end = await self.ace_no_snoop_write(m0, x, data, strobes(32, 16))
        self.expect(resp == RESP_OKAY, f"{what}: M0 partial WriteNoSnoop BRESP {resp}")
        env.ref.lite_write(x, data, strobes(32, 16), start, end)
        resp = await self.lite_unique_write(lite, x + 48, rng.randbytes(8), Txn.WRITE_UNIQUE)
        self.expect(resp == RESP_OKAY, f"{what}: port {lite.port} partial WriteUnique BRESP {resp}")
        data = rng.randbytes(8)
        start = now()
        resp, _, end = await lite.write(x + 8, data)
        self.expect(resp == RESP_OKAY, f"{what}: port {lite.port} partial WriteNoSnoop BRESP {resp}")
        env.ref.lite_write(x, placed(8, data), strobes(8, 8), start, end)
        await env.quiesce()
        self.expect(env.mem.line(x) == env.ref.value(x), f"{what}: memory does not hold the four partial writes")
        self.expect(self.filter_poisoned(x), f"{what}: a partial write cleared the poison")
        op = await m3.read(x, Txn.READ_ONCE)
        self.expect(op.resp == RESP_SLVERR, f"{what}: ReadOnce after the partial writes RRESP {op.resp}")
        await self.expect_poison_reads(x, {3: 1}, what)

        # Clear the poison with a WriteLineUnique in one slice and a MakeUnique in the other, then read the line
        payload = rng.randbytes(LINE_BYTES)
        if slice_index == 0:
            op = await m0.write_unique(x, Txn.WRITE_LINE_UNIQUE, payload)
            self.expect(op.bresp == RESP_OKAY, f"{what}: WriteLineUnique BRESP {op.bresp}")
        else:
            m0.make_unique = 1.0
            self.expect(await m0.store(x, payload), f"{what}: MakeUnique store failed")
            m0.make_unique = 0.0
            self.expect(m0.upgrades[-1].txn == Txn.MAKE_UNIQUE, f"{what}: last upgrade {m0.upgrades[-1]}")
            await m0.evict(x)
        loaded = await m3.load(x)
        self.expect(loaded == payload, f"{what}: load after the WriteLineUnique returned "
                    f"{'no line' if loaded is None else 'other data'}")
        self.log(f"{what}: reads, maintenance, partial writes and the clearing write done")

    def filter_poisoned(self, x):
        entry = self.env.read_filter(x)
        return bool(entry and entry.poison)


@pyuvm.test()
class CleanUniqueBinsTest(BinsTest):
    """A CleanUnique held at the port while another master takes the line meets a miss, an owner or poison."""

    timeout_us = 8000

    async def race(self, slice_index, number, state):
        env = self.env
        rng = self.rng
        m0, m1, m2, _ = self.masters
        x = line_address(slice_index, 0x340 + number, 0x350)
        what = f"M0 CleanUnique of 0x{x:x} meeting {state}"
        await m0.load(x)
        await m1.load(x)
        await env.quiesce()
        self.expect(m0.cache.state(x) == State.SC and m1.cache.state(x) == State.SC,
                    f"{what}: states M0 {m0.cache.state(x).value} and M1 {m1.cache.state(x).value}, expected SC")

        # Issue M0's CleanUnique from SharedClean but keep ARVALID low
        m0.ar.pause = True
        result = {}

        def complete(op):
            result["resp"] = op.resp
            if op.resp == RESP_OKAY:
                result["won"] = env.ref.upgrade(m0.port, x, Txn.CLEAN_UNIQUE, op.rresp, None, now())
        task = cocotb.start_soon(m0.read(x, Txn.CLEAN_UNIQUE, on_complete=complete))
        await ClockCycles(env.dut.clk, 8)

        # Let M1 win the line, which invalidates M0's copy, then bring the line to the state
        m1.clean_unique = 1.0
        stored = await m1.store(x, rng.randbytes(16))
        m1.clean_unique = 0.0
        self.expect(stored and m1.cache.state(x) == State.UD and not m0.cache.holds(x),
                    f"{what}: M1 {m1.cache.state(x).value}, M0 {m0.cache.state(x).value} after M1's CleanUnique")
        if state == "owner-unique clean":
            await m1.write_line(x, Txn.WRITE_CLEAN)
        elif state == "miss":
            await m1.evict(x)
        elif state == "poisoned":
            await self.poison(x, m1, m2, what, settle=False)
        await ClockCycles(env.dut.clk, 100)
        self.expect_bin(x, state, what)

        # Release the CleanUnique
        mark = now()
        m0.ar.pause = False
        op = await task
        snooped = [record.snoop.name for record in m1.snoops if record.addr == x and record.t_ac >= mark]
        if state == "poisoned":
            self.expect(op.resp == RESP_SLVERR, f"{what}: RRESP {op.resp}, expected SLVERR")
            self.expect(not snooped, f"{what}: a CleanUnique of a poisoned line snooped M1 with {snooped}")
            await self.expect_poison_reads(x, {0: 1}, what)
        else:
            self.expect(op.resp == RESP_OKAY and result.get("won") is False,
                        f"{what}: RRESP {op.resp}, result {result}, expected OKAY for a requester without a copy")
            holder = state != "miss"
            self.expect(snooped == (["CLEAN_INVALID"] if holder else []), f"{what}: M1 saw snoops {snooped}")
            self.expect(not m1.cache.holds(x), f"{what}: M1 kept {m1.cache.state(x).value}")

            # Reissue the store with ReadUnique, as a master must after a lost CleanUnique
            stored = await m0.store(x, rng.randbytes(16))
            self.expect(stored and m0.cache.state(x) == State.UD, f"{what}: M0 {m0.cache.state(x).value} after "
                        f"its ReadUnique")
        await env.check_quiescent([x])
        self.log(f"{what}: RRESP {op.resp}, M1 saw {snooped}")

    async def body(self):
        await self.env.regs.syndromes()
        number = 0
        for slice_index in range(2):
            for state in RACE_STATES:
                number += 1
                await self.race(slice_index, number, state)


@pyuvm.test()
class DegradedSetBinsTest(BinsTest):
    """Every request type from ACE and ACE-Lite ports in a set whose filter word took a double-bit error."""

    timeout_us = 10000

    async def round(self, slice_index):
        env = self.env
        rng = self.rng
        m0, m1, m2, m3 = self.masters
        lite = env.lite[2]
        set_index = 0x360 + slice_index
        lines = [line_address(slice_index, set_index, 0x370 + number) for number in range(14)]
        z, y, w, read_clean, read_nsd, read_unique, ace_cmo, lite_cmo, make_unique, line_unique, unique, \
            no_snoop, lite_no_snoop, lite_unique = lines
        what = f"set 0x{set_index:x} of slice {slice_index}"

        # Hold lines of the set, then break the word of z: its presence bit and a tag bit
        await m0.store(z, rng.randbytes(LINE_BYTES))
        await m1.load(y)
        await m2.load(y)
        await m3.store(w, rng.randbytes(LINE_BYTES))
        await self.break_word(z, what)
        self.expect(m0.cache.state(z) == State.SD and m1.cache.state(z) == State.SC,
                    f"{what}: rebuilt z held M0 {m0.cache.state(z).value}, M1 {m1.cache.state(z).value}")
        self.expect_bin(no_snoop, "degraded set", what)

        # Reads and upgrades from an ACE port
        await m0.load(read_clean, Txn.READ_CLEAN)
        await m0.load(read_nsd, Txn.READ_NOT_SHARED_DIRTY)
        self.expect(await m0.store(read_unique, rng.randbytes(16)), f"{what}: M0 store by ReadUnique failed")
        op = await m0.read(y, Txn.READ_ONCE)
        self.expect(op.resp == RESP_OKAY and op.line_data() == env.ref.value(y), f"{what}: M0 ReadOnce RRESP {op.resp}")
        op = await m0.read(y, Txn.READ_NO_SNOOP)
        self.expect(op.resp == RESP_OKAY and op.line_data() == env.ref.value(y),
                    f"{what}: M0 ReadNoSnoop RRESP {op.resp}")
        m0.make_unique = 1.0
        self.expect(await m0.store(make_unique, rng.randbytes(LINE_BYTES)), f"{what}: M0 MakeUnique store failed")
        m0.make_unique = 0.0
        self.expect(m0.upgrades and m0.upgrades[-1].txn == Txn.MAKE_UNIQUE and m0.upgrades[-1].won,
                    f"{what}: no MakeUnique granted, records {m0.upgrades[-2:]}")
        m1.clean_unique = 1.0
        self.expect(await m1.store(y, rng.randbytes(16)), f"{what}: M1 CleanUnique store failed")
        m1.clean_unique = 0.0
        self.expect(m1.upgrades and m1.upgrades[-1].txn == Txn.CLEAN_UNIQUE and m1.upgrades[-1].won
                    and not m2.cache.holds(y), f"{what}: CleanUnique of y records {m1.upgrades[-1:]}, M2 "
                    f"{m2.cache.state(y).value}")

        # Cache maintenance from both kinds of port on a line another master holds
        for txn in CMO_TYPES:
            await m2.load(ace_cmo)
            op = await m0.maintain(ace_cmo, txn)
            self.expect(op.resp == RESP_OKAY, f"{what}: M0 {txn.value} RRESP {op.resp}")
            await m1.load(lite_cmo)
            await self.lite_cmo(lite, lite_cmo, txn)

        # Writes from an ACE port, whose misses in the degraded set leave M0 out of the rebuilt entries
        await m3.write_line(w, Txn.WRITE_CLEAN)
        op = await m0.write_unique(line_unique, Txn.WRITE_LINE_UNIQUE, rng.randbytes(LINE_BYTES))
        self.expect(op.bresp == RESP_OKAY, f"{what}: M0 WriteLineUnique BRESP {op.bresp}")
        op = await m0.write_unique(unique, Txn.WRITE_UNIQUE, placed(16, rng.randbytes(16)), strb=strobes(16, 16))
        self.expect(op.bresp == RESP_OKAY, f"{what}: M0 WriteUnique BRESP {op.bresp}")
        payload = rng.randbytes(LINE_BYTES)
        resp, start, end = await self.ace_no_snoop_write(m0, no_snoop, payload)
        self.expect(resp == RESP_OKAY, f"{what}: M0 WriteNoSnoop BRESP {resp}")
        env.ref.lite_write(no_snoop, payload, FULL_STRB, start, end)

        # Reads and writes from an ACE-Lite port
        resp, data, _, _ = await lite.read(z, LINE_BYTES, Txn.READ_NO_SNOOP)
        self.expect(resp == RESP_OKAY and data == env.ref.value(z),
                    f"{what}: port {lite.port} ReadNoSnoop RRESP {resp}")
        payload = rng.randbytes(LINE_BYTES)
        start = now()
        resp, _, end = await lite.write(lite_no_snoop, payload)
        self.expect(resp == RESP_OKAY, f"{what}: port {lite.port} WriteNoSnoop BRESP {resp}")
        env.ref.lite_write(lite_no_snoop, payload, FULL_STRB, start, end)
        resp = await self.lite_unique_write(lite, lite_unique + 16, rng.randbytes(16), Txn.WRITE_UNIQUE)
        self.expect(resp == RESP_OKAY, f"{what}: port {lite.port} WriteUnique BRESP {resp}")
        resp = await self.lite_unique_write(lite, lite_unique, rng.randbytes(LINE_BYTES), Txn.WRITE_LINE_UNIQUE)
        self.expect(resp == RESP_OKAY, f"{what}: port {lite.port} WriteLineUnique BRESP {resp}")
        resp, data, _, _ = await lite.read(y, LINE_BYTES, Txn.READ_ONCE)
        self.expect(resp == RESP_OKAY and data == env.ref.value(y), f"{what}: port {lite.port} ReadOnce RRESP {resp}")
        await env.check_quiescent(lines)
        self.log(f"{what}: every request type done in the degraded set")


@pyuvm.test()
class LocalAnswerCodesTest(BinsTest):
    """Narrow multi-beat ReadOnce and WriteUnique, and an ACE WriteNoSnoop over five lines, are answered SLVERR."""

    async def expect_logged(self, code, port, chan, ident, addr, what):
        entries = await self.env.regs.syndromes()
        wanted = (code, port, chan, ident, addr)
        got = [(e["code"], e["port"], e["chan"], e["id"], e["addr"]) for e in entries]
        self.expect(got == [wanted], f"{what}: log {got}, expected {[wanted]}")

    async def body(self):
        env = self.env
        m2 = self.masters[2]
        lite = env.lite[3]
        await env.regs.syndromes()
        for slice_index in range(2):
            x = line_address(slice_index, 0x3E0, 0x3F0)
            where = f"0x{x:x}"

            # Two beats of 8 bytes on a ReadOnce and a WriteUnique from an ACE port
            op = await m2.read(x, Txn.READ_ONCE, arid=5, length=1, size=3)
            self.expect(op.resp == RESP_SLVERR and len(op.beats) == 2,
                        f"M2 narrow ReadOnce {where}: {len(op.beats)} beats, RRESP {op.resp}")
            await self.expect_logged(SYN_NARROW_COHERENT, 2, CHAN_AR, 5, x, f"M2 narrow ReadOnce {where}")
            op = await m2.write(x, Txn.WRITE_UNIQUE, self.rng.randbytes(LINE_BYTES), awid=6, length=1, size=3)
            self.expect(op.bresp == RESP_SLVERR, f"M2 narrow WriteUnique {where}: BRESP {op.bresp}")
            await self.expect_logged(SYN_NARROW_COHERENT, 2, CHAN_AW, 6, x, f"M2 narrow WriteUnique {where}")

            # The same ReadOnce from an ACE-Lite port
            resp, _, _, _ = await lite.read(x, 16, Txn.READ_ONCE, arid=7, size=3)
            self.expect(resp == RESP_SLVERR, f"port {lite.port} narrow ReadOnce {where}: RRESP {resp}")
            await self.expect_logged(SYN_NARROW_COHERENT, lite.port, CHAN_AR, 7, x,
                                     f"port {lite.port} narrow ReadOnce {where}")

            # A WriteNoSnoop of 20 beats reaches five lines
            page = line_address(slice_index, 0x3E8, 0x3F0) & ~0xFFF
            op = await m2.write(page, Txn.WRITE_NO_SNOOP, self.rng.randbytes(5 * LINE_BYTES), awid=8, length=19)
            self.expect(op.bresp == RESP_SLVERR, f"M2 WriteNoSnoop of five lines at 0x{page:x}: BRESP {op.bresp}")
            await self.expect_logged(SYN_WRITE_TOO_LONG, 2, CHAN_AW, 8, page,
                                     f"M2 WriteNoSnoop of five lines at 0x{page:x}")
            self.log(f"slice {slice_index}: NARROW_COHERENT and WRITE_TOO_LONG answered and logged")


@pyuvm.test()
class SnoopProtocolCodeTest(BinsTest):
    """A holder answers IsShared to the snoop of a ReadUnique; it is logged and removed all the same."""

    async def round(self, x, dirty):
        env = self.env
        m0, m1 = self.masters[0], self.masters[1]
        what = f"IsShared from M1 on the ReadUnique snoop of {'dirty' if dirty else 'clean'} 0x{x:x}"
        if dirty:
            await m1.store(x, self.rng.randbytes(LINE_BYTES))
        else:
            await m1.load(x)
        await env.quiesce()

        # Add IsShared to M1's answer for this line only
        answer_snoop = m1.cache.snoop

        def shared_answer(addr, snoop):
            answer = answer_snoop(addr, snoop)
            if line_of(addr) == x:
                answer.crresp |= CR_IS_SHARED
            return answer
        m1.cache.snoop = shared_answer
        stored = await m0.store(x, self.rng.randbytes(16))
        m1.cache.snoop = answer_snoop
        self.expect(stored and m0.cache.state(x) == State.UD and not m1.cache.holds(x),
                    f"{what}: M0 {m0.cache.state(x).value}, M1 {m1.cache.state(x).value}")
        entries = await self.take_syndromes({SYN_SNOOP_PROTOCOL})
        logged = [(e["code"], e["port"], e["chan"], e["addr"]) for e in entries]
        self.expect(logged == [(SYN_SNOOP_PROTOCOL, 1, CHAN_CR, x)],
                    f"{what}: log {entries}, expected one SNOOP_PROTOCOL naming port 1 on CR")
        await env.check_quiescent([x])
        self.log(f"{what}: logged, M1 removed, M0 holds the line")

    async def body(self):
        await self.env.regs.syndromes()
        for slice_index in range(2):
            for dirty in (False, True):
                await self.round(line_address(slice_index, 0x3F0 + dirty, 0x3F8), dirty)


@pyuvm.test()
class AllWaysPoisonedTest(BinsTest):
    """A miss into a set whose sixteen ways are all poisoned is answered SLVERR and logged."""

    timeout_us = 8000

    async def round(self, slice_index):
        env = self.env
        m1, m2, m3 = self.masters[1], self.masters[2], self.masters[3]
        lite = env.lite[2]
        set_index = 0x3F8 + slice_index
        poisoned = [line_address(slice_index, set_index, 0x400 + number) for number in range(16)]
        z = line_address(slice_index, set_index, 0x420)
        what = f"set 0x{set_index:x} of slice {slice_index}"

        # Poison every way of the set
        for x in poisoned:
            await self.poison(x, m1, m2, f"{what}, 0x{x:x}")
        self.expect(all(self.env.read_filter(x) and self.env.read_filter(x).poison for x in poisoned),
                    f"{what}: not every line is poisoned in the filter")

        # Miss into the set, which finds no way to allocate
        await self.expect_no_way(z, what)

        # Clear one line with a WriteLineUnique, after which the miss takes that way
        payload = self.rng.randbytes(LINE_BYTES)
        resp = await self.lite_unique_write(lite, poisoned[0], payload, Txn.WRITE_LINE_UNIQUE)
        self.expect(resp == RESP_OKAY, f"{what}: WriteLineUnique BRESP {resp}")
        loaded = await m3.load(z)
        self.expect(loaded == env.ref.value(z), f"{what}: M3 load after the clear returned "
                    f"{'no line' if loaded is None else 'other data'}")
        self.log(f"{what}: sixteen poisoned ways, the miss answered SLVERR, then served after a clear")
