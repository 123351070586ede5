"""Top-level tests of the coherent flows"""

import random
import sys
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV / "model"))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from ace_cache import SnoopPolicy, State  # noqa: E402
from ace_defs import (  # noqa: E402
    CHAN_CR, IRQ_ECC_UNCORRECTABLE, LINE_BYTES, REG_DEGRADED_CLEAR, REG_ECC_CORRECTED,
    REG_ECC_UNCORRECTABLE, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_POLICY, REG_QUARANTINE, REG_RELEASE, REG_SNOOP_TIMEOUT,
    REG_STATUS, RESP_OKAY,
    RESP_SLVERR, STATUS_DEGRADED, SYN_ALL_WAYS_POISONED, SYN_CR_ERROR,
    SYN_ECC_UNCORRECTABLE, SYN_POISON_READ, SYN_SNOOP_TIMEOUT, Snoop, Txn,
    line_address, line_of, set_of, slice_of,
)
from ref_model import FilterEntry, Version  # noqa: E402
from tb_top import FULL_STRB, RandomTraffic, ZciTest  # noqa: E402
from tb_top_more import filler, wait_until  # noqa: E402
from zci_env import now  # noqa: E402

CMO_TYPES = (Txn.CLEAN_SHARED, Txn.CLEAN_INVALID, Txn.MAKE_INVALID)
POLICY_RESET = 0x0047_3800
DEGRADED_CLEAR_LIMIT = 5000
RELEASE_LIMIT = 20000


class PortMonitor:
    """AR and AC handshakes of every ACE port, sampled after each rising edge."""

    def __init__(self, dut):
        self.dut = dut
        self.ar = []
        self.ac = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        ports = [(port, {name: getattr(dut, f"ace{port}_{name}") for name in (
            "arvalid", "arready", "araddr", "arsnoop", "acvalid", "acready", "acaddr", "acsnoop")})
            for port in range(4)]
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = now()
            for port, sig in ports:
                if int(sig["arvalid"].value) and int(sig["arready"].value):
                    self.ar.append((cycle, port, int(sig["arsnoop"].value), line_of(int(sig["araddr"].value))))
                if int(sig["acvalid"].value) and int(sig["acready"].value):
                    self.ac.append((cycle, port, int(sig["acsnoop"].value), int(sig["acaddr"].value)))

    def snoops(self, port=None, addr=None, after=0):
        return [(cycle, p, code, a) for cycle, p, code, a in self.ac
                if cycle >= after and (port is None or p == port) and (addr is None or a == line_of(addr))]

    def reads(self, port, addr, snoop, after=0):
        return [cycle for cycle, p, code, a in self.ar if cycle >= after and p == port and a == line_of(addr)
                and code == snoop]


class FlowTest(ZciTest):
    """Common steps of the flow tests."""

    def what(self, port):
        return f"M{port}" if port < 4 else f"port {port}"

    def model_bytes(self, addr, length):
        """Bytes from addr on that the reference model holds, across lines."""
        data = b""
        for key in range(line_of(addr), addr + length, LINE_BYTES):
            data += self.env.ref.value(key)
        offset = addr - line_of(addr)
        return data[offset:offset + length]

    async def take_syndromes(self, allowed):
        """Pop the log and flag any code outside allowed."""
        entries = await self.env.regs.syndromes()
        for entry in entries:
            self.expect(entry["code"] in allowed, f"unexpected syndrome code {entry['code']} port {entry['port']} "
                        f"chan {entry['chan']} id 0x{entry['id']:x} addr 0x{entry['addr']:x}")
        return entries

    async def lite_cmo(self, lite, addr, txn, strict=True, expect_resp=RESP_OKAY):
        """Cache maintenance from an ACE-Lite port, one R beat for a four-beat AR."""
        beats, start, end = await lite.raw_read(line_of(addr), txn)
        self.expect(len(beats) == 1 and beats[0][2] == 1, f"port {lite.port} {txn.value} 0x{addr:x}: "
                    f"{len(beats)} R beats, expected one with RLAST")
        resp = max((beat[1] & 3 for beat in beats), default=None)
        if expect_resp == RESP_OKAY:
            self.env.ref.maintenance(lite.port, addr, txn, resp if resp is not None else 3, end, strict=strict)
        else:
            self.expect(resp == expect_resp, f"port {lite.port} {txn.value} 0x{addr:x}: RRESP {resp}")
        return resp

    async def lite_unique_write(self, lite, addr, data, txn, strict=True):
        """WriteUnique or WriteLineUnique from an ACE-Lite port, tracked in the model."""
        key = line_of(addr)
        offset = addr - key
        strb = ((1 << len(data)) - 1) << offset
        line = bytes(offset) + bytes(data) + bytes(LINE_BYTES - offset - len(data))
        write = self.env.ref.begin_unique_write(lite.port, key, txn, line, strb, now())
        resp, _, end = await lite.write(addr, data, txn)
        self.env.ref.end_unique_write(key, write, resp if resp is not None else 3, end, strict)
        return resp

    def lose_line(self, addr, data_lost=True):
        """Record a line whose only copy was lost to a fault: poisoned, no holder, memory value."""
        env = self.env
        key = line_of(addr)
        for cache in env.ref.caches.values():
            cache.drop(key)
        if data_lost:
            env.ref.golden[key] = bytes(env.mem.line(key))
            env.ref.versions[key] = [Version(-1, -1, env.ref.golden[key])]
        env.ref.filter[key] = FilterEntry(set(), None, True)


# CleanUnique race and the message model counterexamples
@pyuvm.test()
class CleanUniqueRaceTest(FlowTest):
    """Two clusters issue CleanUnique on one Shared line at once; the loser completes and reissues ReadUnique."""

    timeout_us = 8000

    async def race(self, x, pair, hold):
        env = self.env
        monitor = self.monitor
        what = f"0x{x:x} M{pair[0].port} and M{pair[1].port}, memory writes held {hold}"
        for master in pair:
            master.clean_unique = 1.0
            await master.load(x)
        self.expect(all(m.cache.state(x) == State.SC for m in pair),
                    f"{what}: states {[m.cache.state(x).value for m in pair]} before the race, expected SC")

        # Store from both at once, optionally holding the winner's dirty data out of memory
        mark = now()
        if hold:
            env.mem.hold_writes(slice_of(x), True)
        stores = [cocotb.start_soon(m.store(x + 8 * k, self.rng.randbytes(8))) for k, m in enumerate(pair)]
        if hold:
            await ClockCycles(env.dut.clk, 400)
            env.mem.hold_writes(slice_of(x), False)
        results = [await task for task in stores]
        self.expect(all(results), f"{what}: store results {results}")

        # Check one winner and one loser, each CleanUnique answered OKAY with RRESP[3:2] = 00
        records = {m.port: [u for u in m.upgrades if u.addr == x and u.t_issue >= mark] for m in pair}
        for port, ups in records.items():
            self.expect(len(ups) == 1 and ups[0].txn == Txn.CLEAN_UNIQUE and ups[0].rresp == RESP_OKAY,
                        f"{what}: M{port} CleanUnique records {ups}")
        winners = [m for m in pair if records[m.port] and records[m.port][0].won]
        losers = [m for m in pair if records[m.port] and not records[m.port][0].won]
        self.expect(len(winners) == 1 and len(losers) == 1,
                    f"{what}: {len(winners)} CleanUnique winners and {len(losers)} losers")
        if len(winners) != 1 or len(losers) != 1:
            return
        winner, loser = winners[0], losers[0]
        lost = records[loser.port][0]

        # Check the snoops: the loser invalidated by CleanInvalid, the winner's dirty copy taken by the loser's
        to_loser = [r for r in loser.snoops if r.addr == x and r.t_ac >= mark]
        to_winner = [r for r in winner.snoops if r.addr == x and r.t_ac >= mark]
        self.expect(any(r.snoop == Snoop.CLEAN_INVALID and r.old_state == State.SC for r in to_loser),
                    f"{what}: loser M{loser.port} saw no CleanInvalid on its Shared copy: {to_loser}")
        self.expect(any(r.snoop == Snoop.CLEAN_INVALID and r.has_data for r in to_winner),
                    f"{what}: winner M{winner.port} gave no dirty data to the loser's CleanUnique: {to_winner}")

        # Check the reissued ReadUnique after the lost CleanUnique
        reissued = monitor.reads(loser.port, x, Snoop.READ_UNIQUE, lost.t_last or mark)
        self.expect(bool(reissued), f"{what}: loser M{loser.port} issued no ReadUnique after its CleanUnique "
                    f"finished at cycle {lost.t_last}")
        self.expect(loser.cache.state(x) == State.UD and not winner.cache.holds(x),
                    f"{what}: loser {loser.cache.state(x).value}, winner {winner.cache.state(x).value}")
        self.log(f"{what}: M{winner.port} won, M{loser.port} lost at cycle {lost.t_last} and reissued ReadUnique "
                 f"at cycle {reissued[0] if reissued else None}")
        for master in pair:
            master.clean_unique = 0.0
        await env.check_quiescent([x])

    async def body(self):
        self.monitor = PortMonitor(self.env.dut)
        number = 0
        for slice_index in range(2):
            for pair in ((0, 1), (2, 3), (3, 0)):
                for hold in (False, True):
                    number += 1
                    x = self.line(slice_index, number, set_index=0x0C1)
                    await self.race(x, [self.masters[p] for p in pair], hold)
        self.monitor.task.cancel()


@pyuvm.test()
class CleanOnShareUpgradeTest(FlowTest):
    """Counterexample M4: a clean-on-share memory write, then CleanUnique, store and WriteBack of the owner."""

    timeout_us = 6000

    async def body(self):
        env = self.env
        m0, m1 = self.masters[0], self.masters[1]
        m1.clean_unique = 1.0
        for slice_index in range(2):
            for pass_dirty in (0.0, 1.0):
                x = self.line(slice_index, 10 + int(pass_dirty), set_index=0x0C2)
                what = f"0x{x:x} slice {slice_index}, PassDirty {pass_dirty}"
                m1.cache.policy = SnoopPolicy(keep_on_share=1.0, pass_dirty=pass_dirty)
                await m1.store(x, self.rng.randbytes(LINE_BYTES))

                # Share the dirty line with memory writes held
                env.mem.hold_writes(slice_index, True)
                load = cocotb.start_soon(m0.read(x, Txn.READ_SHARED, on_complete=filler(env, m0, Txn.READ_SHARED)))
                await wait_until(env.dut.clk, load.done, 400)

                # Upgrade and store while the clean-on-share write is still held
                store = cocotb.start_soon(m1.store(x + 24, self.rng.randbytes(8)))
                await ClockCycles(env.dut.clk, 300)
                early = store.done()
                self.expect(not early, f"{what}: M1's CleanUnique finished while the memory write of the "
                            f"ReadShared it follows was held")
                env.mem.hold_writes(slice_index, False)
                await load
                self.expect(await store, f"{what}: M1's store failed")
                self.expect(m1.cache.state(x) == State.UD and not m0.cache.holds(x),
                            f"{what}: M1 {m1.cache.state(x).value}, M0 {m0.cache.state(x).value} after CleanUnique")

                # Write back with memory writes held again, so both writes queue at memory
                env.mem.hold_writes(slice_index, True)
                evict = cocotb.start_soon(m1.evict(x))
                await ClockCycles(env.dut.clk, 100)
                env.mem.hold_writes(slice_index, False)
                await evict
                await ClockCycles(env.dut.clk, 50)
                self.expect(env.mem.line(x) == env.ref.value(x), f"{what}: memory does not hold the stored line "
                            f"after the WriteBack")
                self.log(f"{what}: CleanUnique, store and WriteBack done")
                await env.check_quiescent([x])


# Back-invalidation against the owner's WriteBack
@pyuvm.test()
class BackInvalidationWriteBackTest(FlowTest):
    """A miss evicts a line whose owner writes it back around the eviction's CleanInvalid."""

    timeout_us = 10000

    async def write_back_if_held(self, owner, addr):
        if owner.cache.state(addr) in (State.UD, State.SD):
            await owner.write_back(addr, Txn.WRITE_BACK)

    async def round(self, slice_index, number, skew):
        env = self.env
        reader, owner = self.masters[0], self.masters[1]
        set_index = 0x150 + number
        lines = [line_address(slice_index, set_index, 0x200 + k) for k in range(16)]
        miss = line_address(slice_index, set_index, 0x300)
        what = f"set 0x{set_index:x} slice {slice_index}, " + \
            ("WriteBack after the CleanInvalid" if skew is None else f"WriteBacks {skew} cycles after the miss")

        # Fill all 16 ways with dirty lines of the owner
        for addr in lines:
            await owner.store(addr, self.rng.randbytes(LINE_BYTES))
        owner.cr_delay = 40
        mark = now()
        read = cocotb.start_soon(reader.load(miss))

        # Write back the victim while its CleanInvalid is open, or every line after a skew
        if skew is None:
            snooped = await wait_until(env.dut.clk, lambda: owner.snoop_busy and owner.snoop_line in lines, 3000)
            self.expect(snooped, f"{what}: no back-invalidation reached M1")
            writes = [cocotb.start_soon(self.write_back_if_held(owner, owner.snoop_line))] if snooped else []
        else:
            await ClockCycles(env.dut.clk, skew)
            writes = [cocotb.start_soon(self.write_back_if_held(owner, addr)) for addr in lines]
        for task in writes:
            await task
        self.expect(await read is not None, f"{what}: M0's miss got no line")
        owner.cr_delay = 0

        back = [r for r in owner.snoops if r.t_ac >= mark and r.snoop == Snoop.CLEAN_INVALID]
        met = [r for r in back if r.write_pending]
        self.log(f"{what}: {len(back)} back-invalidation snoop(s), {len(met)} met a pending WriteBack")
        self.met += len(met)
        if skew is None:
            self.expect(bool(met), f"{what}: the CleanInvalid did not meet the pending WriteBack")

        # Write back what is left, so memory is checked for every line
        for addr in lines:
            await owner.evict(addr)
        await env.check_quiescent(lines + [miss])

    async def body(self):
        self.met = 0
        number = 0
        for slice_index in range(2):
            for skew in (None, 0, 2, 5, 9, 14):
                number += 1
                await self.round(slice_index, number, skew)
        self.log(f"{self.met} back-invalidations met a pending WriteBack")


# MakeUnique against a dirty copy
@pyuvm.test()
class MakeUniqueDirtyTest(FlowTest):
    """MakeUnique meets dirty and clean copies, which are invalidated without data and never reach memory."""

    timeout_us = 6000

    async def prepare(self, setup, x):
        m0, m1, m2 = self.masters[0], self.masters[1], self.masters[2]
        m1.cache.policy = SnoopPolicy(keep_on_share=1.0, pass_dirty=0.0)
        if setup == "dirty owner":
            await m1.store(x, self.rng.randbytes(LINE_BYTES))
        elif setup == "dirty shared":
            await m1.store(x + 4, self.rng.randbytes(20))
            await m2.load(x)
        elif setup == "clean sharers":
            await m1.load(x)
            await m2.load(x)
        elif setup == "own shared copy":
            await m1.store(x + 40, self.rng.randbytes(8))
            await m0.load(x)

    async def body(self):
        env = self.env
        m0 = self.masters[0]
        others = self.masters[1:]
        number = 0
        for slice_index in range(2):
            for setup in ("dirty owner", "dirty shared", "clean sharers", "own shared copy", "no copy"):
                number += 1
                x = self.line(slice_index, number, set_index=0x0C3)
                what = f"MakeUnique 0x{x:x} slice {slice_index}, {setup}"
                await self.prepare(setup, x)
                await env.quiesce()
                before = env.mem.line(x)
                held = {m.port: m.cache.state(x) for m in others if m.cache.holds(x)}

                # Store a whole line through MakeUnique
                mark = now()
                m0.make_unique = 1.0
                m0.clean_unique = 0.0
                payload = self.rng.randbytes(LINE_BYTES)
                stored = await m0.store(x, payload)
                m0.make_unique = 0.0
                ups = [u for u in m0.upgrades if u.addr == x and u.t_issue >= mark]
                self.expect(stored and len(ups) == 1 and ups[0].txn == Txn.MAKE_UNIQUE and ups[0].rresp == RESP_OKAY,
                            f"{what}: store {stored}, upgrade records {ups}")
                self.expect(m0.cache.state(x) == State.UD and m0.cache.data(x) == payload,
                            f"{what}: M0 left {m0.cache.state(x).value}")

                # Check that every other copy saw MakeInvalid and sent no data
                for port in held:
                    seen = [r for r in self.masters[port].snoops if r.addr == x and r.t_ac >= mark]
                    self.expect(len(seen) == 1 and seen[0].snoop == Snoop.MAKE_INVALID and not seen[0].has_data,
                                f"{what}: M{port} snoops {seen}")
                    self.expect(not self.masters[port].cache.holds(x), f"{what}: M{port} kept a copy")

                # Check that the dropped data never reaches memory
                await ClockCycles(env.dut.clk, 100)
                self.expect(env.mem.line(x) == before, f"{what}: memory changed after MakeUnique")
                await env.check_quiescent([x])
                self.expect(env.mem.line(x) == before, f"{what}: memory changed before the WriteBack")
                await m0.evict(x)
                self.expect(env.mem.line(x) == payload, f"{what}: memory after M0's WriteBack")
                self.log(f"{what}: holders {[(p, s.value) for p, s in held.items()]} dropped, memory unchanged")


# CleanShared from a unique owner, then quarantine (message model M5)
@pyuvm.test()
class CleanSharedOwnerTest(FlowTest):
    """An owner's own CleanShared keeps it owner-unique, so its later silent store is poisoned at quarantine."""

    timeout_us = 4000

    async def body(self):
        env = self.env
        m1 = self.masters[1]
        await env.regs.syndromes()
        for slice_index, owner in ((0, self.masters[2]), (1, self.masters[3])):
            x = self.line(slice_index, 5, set_index=0x0C9)
            what = f"M{owner.port} CleanShared of its own UniqueClean line 0x{x:x}"

            # Take the line UniqueClean, clean it with CleanShared and store silently
            await owner.load(x)
            self.expect(owner.cache.state(x) == State.UC, f"{what}: load left {owner.cache.state(x).value}")
            mark = now()
            op = await owner.maintain(x, Txn.CLEAN_SHARED)
            self.expect(op.resp == RESP_OKAY and len(op.beats) == 1, f"{what}: RRESP 0x{op.rresp:x}")
            await env.quiesce()
            entry = env.read_filter(x)
            self.expect(entry is not None and entry.presence == {owner.port} and entry.owner_unique,
                        f"{what}: filter entry {entry} after CleanShared, expected owner-unique M{owner.port}")
            self.expect(owner.cache.state(x) == State.UC, f"{what}: CleanShared changed the requester's state")
            self.expect(not [r for r in owner.snoops if r.addr == x and r.t_ac >= mark], f"{what}: owner snooped")
            await owner.store(x, self.rng.randbytes(LINE_BYTES))
            self.expect(owner.cache.state(x) == State.UD, f"{what}: store left {owner.cache.state(x).value}")

            # Quarantine the owner; its dirty data is lost and the line must read SLVERR
            await env.regs.write(REG_QUARANTINE, 1 << owner.port)
            await ClockCycles(env.dut.clk, 50)
            quarantined = await env.regs.read(REG_QUARANTINE)
            self.expect(quarantined >> owner.port & 1, f"{what}: QUARANTINE reads 0x{quarantined:x}")
            owner.flush()
            self.lose_line(x)
            op = await m1.read(x, Txn.READ_SHARED, on_complete=filler(env, m1, Txn.READ_SHARED))
            self.expect(op.resp == RESP_SLVERR, f"{what}: M1 ReadShared after the quarantine RRESP {op.resp}, "
                        f"expected SLVERR")
            entries = await self.take_syndromes({SYN_POISON_READ})
            self.expect(any(e["code"] == SYN_POISON_READ and e["port"] == 1 and e["addr"] == x for e in entries),
                        f"{what}: no POISON_READ for M1, log {entries}")

            # Release the owner, which waits for the walker to write the poison into the array
            await env.regs.write(REG_RELEASE, 1 << owner.port)
            start = now()
            while (await env.regs.read(REG_QUARANTINE)) >> owner.port & 1 and now() - start < RELEASE_LIMIT:
                await ClockCycles(env.dut.clk, 16)
            self.expect(now() - start < RELEASE_LIMIT, f"{what}: M{owner.port} not released after {RELEASE_LIMIT} "
                        f"cycles")
            self.log(f"{what}: owner-unique kept, store poisoned at quarantine, released after {now() - start} "
                     f"cycles")


# Eviction snoop timeout and poison
@pyuvm.test()
class EvictionTimeoutPoisonTest(FlowTest):
    """An eviction snoop times out on an owner-unique victim; reads get SLVERR until a full-line write."""

    timeout_us = 10000
    snoop_timeout = 200

    async def evict_by_misses(self, owner, victim, number):
        """Load lines of the victim's set from M0 until the owner loses the victim's entry."""
        env = self.env
        m0 = self.masters[0]
        mark = now()
        for k in range(40):
            addr = line_address(slice_of(victim), set_of(victim), 0x800 + 64 * number + k)
            loaded = await m0.load(addr)
            self.expect(loaded is not None, f"miss 0x{addr:x} that evicts from the victim's set got no line")
            await ClockCycles(env.dut.clk, 4)
            entry = env.read_filter(victim)
            if self.monitor.snoops(owner.port, victim, mark) or entry is None or owner.port not in entry.presence:
                return True
        return False

    async def round(self, slice_index, number, owner, clear, first_timeout):
        env = self.env
        rng = self.rng
        m1 = self.masters[1]
        lite = env.lite[number % 4]
        victim = line_address(slice_index, 0x0C4 + number, 0x100)
        what = f"victim 0x{victim:x} of M{owner.port}, cleared by {clear}"

        # Make the owner the owner-unique holder, then silence it
        await owner.store(victim, rng.randbytes(LINE_BYTES))
        await env.quiesce()
        owner.respond_to_snoops = False
        evicted = await self.evict_by_misses(owner, victim, number)
        self.expect(evicted, f"{what}: the victim was never chosen for eviction")
        await ClockCycles(env.dut.clk, self.snoop_timeout + 100)
        self.lose_line(victim)

        # Check the timeout syndrome, logged when the port first times out
        entries = await self.take_syndromes({SYN_SNOOP_TIMEOUT})
        logged = any(e["code"] == SYN_SNOOP_TIMEOUT and e["port"] == owner.port and e["addr"] == victim
                     and e["chan"] == CHAN_CR for e in entries)
        self.expect(logged or not first_timeout,
                    f"{what}: no SNOOP_TIMEOUT for M{owner.port} and the victim, log {entries}")

        # Read the poisoned line from an ACE and an ACE-Lite port
        op = await m1.read(victim, Txn.READ_SHARED, on_complete=filler(env, m1, Txn.READ_SHARED))
        self.expect(op.resp == RESP_SLVERR, f"{what}: M1 ReadShared of the poisoned victim RRESP {op.resp}")
        resp, _, _, _ = await lite.read(victim, LINE_BYTES, Txn.READ_ONCE)
        self.expect(resp == RESP_SLVERR, f"{what}: port {lite.port} ReadOnce of the poisoned victim RRESP {resp}")
        entries = await self.take_syndromes({SYN_POISON_READ})
        for port in (1, lite.port):
            self.expect(any(e["code"] == SYN_POISON_READ and e["port"] == port and e["addr"] == victim
                            for e in entries), f"{what}: no POISON_READ for port {port}, log {entries}")

        # Write part of the line, which is performed and keeps the poison
        partial = rng.randbytes(16)
        start = now()
        resp, _, end = await lite.write(victim + 16, partial)
        self.expect(resp == RESP_OKAY, f"{what}: partial WriteNoSnoop BRESP {resp}")
        env.ref.lite_write(victim, bytes(16) + partial + bytes(32), 0xFFFF << 16, start, end)
        op = await m1.read(victim, Txn.READ_SHARED, on_complete=filler(env, m1, Txn.READ_SHARED))
        self.expect(op.resp == RESP_SLVERR, f"{what}: read after a partial write RRESP {op.resp}, expected SLVERR")
        await self.take_syndromes({SYN_POISON_READ})
        await ClockCycles(env.dut.clk, 20)
        self.expect(env.mem.line(victim)[16:32] == partial, f"{what}: the partial write was not performed")

        # Clear the poison with a full-line write
        payload = rng.randbytes(LINE_BYTES)
        if clear == "WriteLineUnique":
            resp = await self.lite_unique_write(lite, victim, payload, Txn.WRITE_LINE_UNIQUE)
            self.expect(resp == RESP_OKAY, f"{what}: WriteLineUnique BRESP {resp}")
        elif clear == "MakeUnique":
            m1.make_unique = 1.0
            self.expect(await m1.store(victim, payload), f"{what}: MakeUnique store failed")
            m1.make_unique = 0.0
            await m1.evict(victim)
        else:
            start = now()
            resp, _, end = await lite.write(victim, payload)
            self.expect(resp == RESP_OKAY, f"{what}: full WriteNoSnoop BRESP {resp}")
            env.ref.lite_write(victim, payload, FULL_STRB, start, end)
            env.ref.entry(victim).poison = False
        resp, data, _, _ = await lite.read(victim, LINE_BYTES, Txn.READ_ONCE)
        self.expect(resp == RESP_OKAY and data == payload, f"{what}: ReadOnce after the clearing write RRESP {resp}")
        loaded = await m1.load(victim)
        self.expect(loaded == payload, f"{what}: load after the clearing write returned "
                    f"{'no line' if loaded is None else 'other data'}")
        self.log(f"{what}: timeout, reads, partial write and clearing write done")
        await env.check_quiescent()

    async def body(self):
        env = self.env
        self.monitor = PortMonitor(env.dut)
        await env.regs.syndromes()
        await env.regs.write(REG_SNOOP_TIMEOUT, self.snoop_timeout)

        # Keep the silent ports out of quarantine, so only the failed eviction poisons the victim
        await env.regs.write(REG_POLICY, POLICY_RESET & ~(1 << SYN_SNOOP_TIMEOUT))
        await self.round(0, 1, self.masters[3], "WriteLineUnique", True)
        await self.round(1, 2, self.masters[2], "MakeUnique", True)

        # Port 3 has timed out already, so its victim is counted as not holding at once
        await self.round(1, 3, self.masters[3], "WriteNoSnoop", False)
        quarantined = await env.regs.read(REG_QUARANTINE)
        self.expect(quarantined == 0, f"QUARANTINE reads 0x{quarantined:x} with SNOOP_TIMEOUT cleared in POLICY")
        self.monitor.task.cancel()


# CRRESP Error on every snoop while four sets are full
@pyuvm.test()
class CrErrorEvictionTest(FlowTest):
    """Port 3 answers every snoop with Error while misses fill four full sets it owns, in one slice."""

    cache_lines = 80
    timeout_us = 10000

    async def body(self):
        env = self.env
        rng = self.rng
        m3 = self.masters[3]
        sets = [0x0D0 + k for k in range(4)]
        owned = [line_address(1, s, 0x400 + k) for s in sets for k in range(16)]
        misses = [line_address(1, s, 0x500) for s in sets]
        await env.regs.syndromes()

        # Fill four sets with lines port 3 owns dirty
        for addr in owned:
            await m3.store(addr, rng.randbytes(LINE_BYTES))
        await env.quiesce()
        self.log(f"port 3 owns {len(owned)} dirty lines in sets {[hex(s) for s in sets]} of slice 1")

        # Answer Error from now on, and miss in all four sets at once
        m3.cache.policy = SnoopPolicy(error_answers=True)
        requesters = [self.masters[0], self.masters[1], self.masters[2], self.masters[0]]
        tasks = [cocotb.start_soon(m.read(addr, Txn.READ_SHARED, on_complete=filler(env, m, Txn.READ_SHARED)))
                 for m, addr in zip(requesters, misses)]
        results = [await task for task in tasks]
        await env.quiesce()
        entries = await self.take_syndromes({SYN_CR_ERROR, SYN_ALL_WAYS_POISONED})
        errors = [e for e in entries if e["code"] == SYN_CR_ERROR]
        self.expect(all(e["port"] == 3 and e["chan"] == CHAN_CR for e in errors),
                    f"CR_ERROR naming another port or channel: {errors}")
        victim_sets = {set_of(e["addr"]) for e in errors if e["addr"] in owned}
        self.expect(victim_sets == set(sets), f"CR_ERROR victims in sets {sorted(victim_sets)}, expected all four")
        for master, addr, op in zip(requesters, misses, results):
            text = f"M{master.port} miss 0x{addr:x}"
            self.expect(op.resp in (RESP_OKAY, RESP_SLVERR), f"{text}: RRESP {op.resp}")
            if op.resp == RESP_SLVERR:
                self.expect(any(e["code"] == SYN_ALL_WAYS_POISONED and e["port"] == master.port and e["addr"] == addr
                                for e in entries), f"{text}: SLVERR without ALL_WAYS_POISONED, log {entries}")
            self.log(f"{text}: RRESP {op.resp}")
        self.log(f"{len(errors)} CR_ERROR events over {len(victim_sets)} sets, syndrome codes "
                 f"{sorted({e['code'] for e in entries})}")

        # Every line port 3 held dirty is lost, so every read of it gets SLVERR
        failed = []
        for index, addr in enumerate(owned):
            resp, _, _, _ = await env.lite[index % 4].read(addr, LINE_BYTES, Txn.READ_ONCE)
            if resp != RESP_SLVERR:
                failed.append((hex(addr), resp))
        self.expect(not failed, f"{len(failed)} reads of lines lost by port 3 did not get SLVERR: {failed[:8]}")
        await self.take_syndromes({SYN_CR_ERROR, SYN_POISON_READ})
        for addr in owned:
            self.lose_line(addr)
            env.ref.filter[addr].maybe = {3}


# Filter ECC
@pyuvm.test()
class FilterEccTest(FlowTest):
    """A correctable filter error is corrected and scrubbed; an uncorrectable one degrades its set and is rebuilt."""

    timeout_us = 8000

    async def correctable(self, slice_index, bit):
        env = self.env
        m0, m1, m2 = self.masters[0], self.masters[1], self.masters[2]
        set_index = 0x0E0 + slice_index
        x = line_address(slice_index, set_index, 0x10 + bit)
        y = line_address(slice_index, set_index, 0x40 + bit)
        what = f"single-bit error at bit {bit} of 0x{y:x}'s entry"
        await m0.load(x)
        await m2.store(y, self.rng.randbytes(LINE_BYTES))
        await env.quiesce()
        before = await env.regs.read(REG_ECC_CORRECTED)
        way = env.find_way(y)
        clean_word = env.filter_word(slice_index, set_index, way)

        # Look up the set through another line, so only the scrub rewrites y's way
        env.flip_filter_bits(y, [bit])
        await m1.load(x)
        await env.quiesce()
        after = await env.regs.read(REG_ECC_CORRECTED)
        word = env.filter_word(slice_index, set_index, way)
        self.expect(after == before + 1, f"{what}: ECC_CORRECTED went from {before} to {after}")
        self.expect(word == clean_word, f"{what}: stored word 0x{word:010x} after the lookup, expected the "
                    f"scrubbed word 0x{clean_word:010x}")
        # Expect the count only, because a correctable error is never logged
        entries = await self.take_syndromes(set())
        self.expect(not entries, f"{what}: correctable error logged, log {entries}")

        # Look up the corrupted line itself
        env.flip_filter_bits(y, [bit])
        await m1.load(y)
        await env.quiesce()
        self.expect(await env.regs.read(REG_ECC_CORRECTED) == after + 1, f"{what}: second error not counted")
        await self.take_syndromes(set())
        self.log(f"{what}: lookups and counter checks done")
        await env.check_quiescent([x, y])

    async def uncorrectable(self, slice_index):
        env = self.env
        m0, m1 = self.masters[0], self.masters[1]
        set_index = 0x0E8 + slice_index
        z = line_address(slice_index, set_index, 0x20)
        w = line_address(slice_index, set_index, 0x21)
        what = f"double-bit error in 0x{z:x}'s entry"
        await env.regs.write(REG_IRQ_ENABLE, IRQ_ECC_UNCORRECTABLE)
        await m0.store(z, self.rng.randbytes(LINE_BYTES))
        await env.quiesce()
        before = await env.regs.read(REG_ECC_UNCORRECTABLE)

        # Drop M0's presence bit and one tag bit, so the entry can only be rebuilt by broadcast
        env.flip_filter_bits(z, [2, 10])
        mark = now()
        await m1.load(z)
        await env.quiesce()
        self.expect(await env.regs.read(REG_ECC_UNCORRECTABLE) == before + 1, f"{what}: ECC_UNCORRECTABLE not counted")
        status = await env.regs.read(REG_STATUS)
        irq = await env.regs.read(REG_IRQ_STATUS)
        self.expect(status & STATUS_DEGRADED, f"{what}: STATUS.DEGRADED not set, STATUS 0x{status:x}")
        self.expect(irq & IRQ_ECC_UNCORRECTABLE and int(env.dut.irq.value),
                    f"{what}: IRQ_STATUS 0x{irq:x}, o_irq {int(env.dut.irq.value)}")
        broadcast = sorted({p for _, p, _, _ in self.monitor.snoops(addr=z, after=mark)})
        self.expect(broadcast == [0, 2, 3], f"{what}: snoops went to ports {broadcast}, expected a broadcast "
                    f"to 0, 2 and 3")
        entries = await self.take_syndromes({SYN_ECC_UNCORRECTABLE})
        self.expect(any(e["code"] == SYN_ECC_UNCORRECTABLE and e["port"] == 0 for e in entries),
                    f"{what}: no ECC_UNCORRECTABLE syndrome, log {entries}")

        # Miss on a line no cache holds in the degraded set
        mark = now()
        await m1.load(w)
        await env.quiesce()
        broadcast = sorted({p for _, p, _, _ in self.monitor.snoops(addr=w, after=mark)})
        self.expect(broadcast == [0, 2, 3], f"miss 0x{w:x} in the degraded set snooped ports {broadcast}")
        self.log(f"{what}: degraded-set checks of two lines done")
        await env.check_quiescent([z, w])

        # Flush every cache, then clear the degraded sets and the interrupt
        for master in self.masters:
            for addr in list(master.cache.lines):
                await master.evict(addr)
        await env.quiesce()

        # The lookup found the broken word before the clear, so the first walk keeps the set degraded
        await env.regs.write(REG_DEGRADED_CLEAR, 1)
        await ClockCycles(env.dut.clk, DEGRADED_CLEAR_LIMIT)
        status = await env.regs.read(REG_STATUS)
        self.expect(status & STATUS_DEGRADED, f"{what}: the first DEGRADED_CLEAR after the lookup that found the "
                    f"broken word cleared STATUS.DEGRADED")
        self.log(f"STATUS.DEGRADED read 0x{status & STATUS_DEGRADED:x} {DEGRADED_CLEAR_LIMIT} cycles after the "
                 f"first DEGRADED_CLEAR")

        # Nothing was cached since the flush, so the second clear clears every set
        await env.regs.write(REG_DEGRADED_CLEAR, 1)
        start = now()
        status = await env.regs.read(REG_STATUS)
        while status & STATUS_DEGRADED and now() - start < DEGRADED_CLEAR_LIMIT:
            await ClockCycles(env.dut.clk, 50)
            status = await env.regs.read(REG_STATUS)
        self.expect(not status & STATUS_DEGRADED, f"STATUS.DEGRADED still set {now() - start} cycles after "
                    f"DEGRADED_CLEAR: 0x{status:x}")
        self.log(f"STATUS.DEGRADED read 0x{status & STATUS_DEGRADED:x} {now() - start} cycles after DEGRADED_CLEAR")
        await env.regs.write(REG_IRQ_STATUS, IRQ_ECC_UNCORRECTABLE)
        await ClockCycles(env.dut.clk, 5)
        self.expect(not int(env.dut.irq.value), "o_irq still high after IRQ_STATUS was cleared")

        # Check the cleared set behaves normally again
        mark = now()
        await m1.load(w)
        await env.quiesce()
        targets = sorted({p for _, p, _, _ in self.monitor.snoops(addr=w, after=mark)})
        self.expect(not targets, f"miss 0x{w:x} after DEGRADED_CLEAR still snooped ports {targets}")

    async def body(self):
        self.monitor = PortMonitor(self.env.dut)
        await self.env.regs.syndromes()
        for slice_index in range(2):
            for bit in (3, 17, 30):
                await self.correctable(slice_index, bit)
        for slice_index in range(2):
            await self.uncorrectable(slice_index)
        self.monitor.task.cancel()


# Multi-line non-snooping bursts
@pyuvm.test()
class NoSnoopBurstTest(FlowTest):
    """ReadNoSnoop and WriteNoSnoop of 16 beats across both slices, same-ID order held."""

    timeout_us = 6000

    async def lite_round(self, lite, base, offset):
        env = self.env
        addr = base + offset
        what = f"port {lite.port} 16-beat burst at 0x{addr:x}"

        # Read 16 beats and a single line on one ID, then a second ID in between
        first = cocotb.start_soon(lite.read(addr, 256, Txn.READ_NO_SNOOP, arid=5))
        second = cocotb.start_soon(lite.read(base + 0x400, LINE_BYTES, Txn.READ_NO_SNOOP, arid=5))
        third = cocotb.start_soon(lite.read(base + 0x440, 32, Txn.READ_NO_SNOOP, arid=6))
        for task, start, length in ((first, addr, 256), (second, base + 0x400, 64), (third, base + 0x440, 32)):
            resp, data, _, _ = await task
            self.expect(resp == RESP_OKAY and data == self.model_bytes(start, length),
                        f"{what}: read of {length} bytes at 0x{start:x} RRESP {resp}, data "
                        f"{'correct' if data == self.model_bytes(start, length) else 'wrong'}")

        # Write 16 beats and check every line in memory
        payload = self.rng.randbytes(256)
        start = now()
        resp, _, end = await lite.write(addr, payload, awid=7)
        self.expect(resp == RESP_OKAY, f"{what}: WriteNoSnoop BRESP {resp}")
        for key in range(line_of(addr), addr + 256, LINE_BYTES) if resp == RESP_OKAY else ():
            low = max(addr, key) - addr
            high = min(addr + 256, key + LINE_BYTES) - addr
            strb = ((1 << (high - low)) - 1) << (max(addr, key) - key)
            line = bytes(max(addr, key) - key) + payload[low:high]
            env.ref.lite_write(key, line + bytes(LINE_BYTES - len(line)), strb, start, end)
            self.expect(env.mem.line(key) == env.ref.value(key), f"{what}: memory line 0x{key:x} after the write")
        slices = {slice_of(key) for key in range(line_of(addr), addr + 256, LINE_BYTES)}
        self.log(f"{what}: read and written over slices {sorted(slices)}")

    async def ace_round(self, master, base):
        env = self.env
        what = f"M{master.port} four-line burst at 0x{base:x}"
        op = await master.read(base, Txn.READ_NO_SNOOP, length=15)
        got = op.data()
        data = bytes(got.get(base + index, 0) for index in range(256))
        self.expect(op.resp == RESP_OKAY and len(op.beats) == 16 and data == self.model_bytes(base, 256),
                    f"{what}: ReadNoSnoop RRESP {op.resp}, {len(op.beats)} beats, data "
                    f"{'correct' if data == self.model_bytes(base, 256) else 'wrong'}")
        payload = self.rng.randbytes(256)
        start = now()
        op = await master.write(base, Txn.WRITE_NO_SNOOP, payload, length=15)
        self.expect(op.bresp == RESP_OKAY, f"{what}: WriteNoSnoop BRESP {op.bresp}")
        for index, key in enumerate(range(base, base + 256, LINE_BYTES) if op.bresp == RESP_OKAY else ()):
            env.ref.lite_write(key, payload[index * 64:index * 64 + 64], FULL_STRB, start, op.t_b)
            self.expect(env.mem.line(key) == env.ref.value(key), f"{what}: memory line 0x{key:x} after the write")
        self.log(f"{what}: read and written")

    async def body(self):
        env = self.env
        for lite in env.lite:
            base = line_address(lite.index % 2, 0x0F0 + 8 * lite.index, 0x30)
            await self.lite_round(lite, base, 0)
            await self.lite_round(lite, base + 0x1000, 16 * (lite.index + 1))
        for master in self.masters:
            await self.ace_round(master, line_address(master.port % 2, 0x0F8 + master.port, 0x31))


# Each new type alone
SETUPS = ("none", "clean sharers", "dirty owner", "dirty shared")


@pyuvm.test()
class NewTypesTest(FlowTest):
    """Every new type alone from ACE and ACE-Lite ports, with and without other holders and dirty data."""

    timeout_us = 20000

    async def prepare(self, setup, x, requester=None):
        m1, m2 = self.masters[1], self.masters[2]
        m1.cache.policy = SnoopPolicy(keep_on_share=1.0, pass_dirty=0.0)
        if setup == "clean sharers":
            await m1.load(x)
            await m2.load(x)
        elif setup == "dirty owner":
            await m1.store(x + 8, self.rng.randbytes(24))
        elif setup == "dirty shared":
            await m1.store(x + 32, self.rng.randbytes(16))
            await m2.load(x)
        if requester is not None:
            await requester.load(x)

            # Share the line once and drop the other copy, so that a lone requester holds it Shared
            if setup == "none":
                await m2.load(x)
                await m2.evict(x)
        await self.env.quiesce()
        return {m.port: m.cache.state(x) for m in (m1, m2) if m.cache.holds(x)}

    async def case(self, number, txn, setup, port, partial=False):
        env = self.env
        slice_index = number % 2
        x = self.line(slice_index, number, set_index=0x0F4)
        what = f"{self.what(port)} {txn.value}{' partial' if partial else ''} 0x{x:x}, {setup}"
        requester = self.masters[port] if port < 4 else None
        upgrade = txn in (Txn.CLEAN_UNIQUE, Txn.MAKE_UNIQUE)
        needs_copy = txn == Txn.CLEAN_UNIQUE
        held = await self.prepare(setup, x, requester if needs_copy else None)
        mark = now()

        # Issue the transaction
        if upgrade:
            requester.clean_unique = 1.0 if needs_copy else 0.0
            requester.make_unique = 1.0 if not needs_copy else 0.0
            data = self.rng.randbytes(LINE_BYTES) if not needs_copy else self.rng.randbytes(8)
            ok = await requester.store(x, data)
            requester.clean_unique = requester.make_unique = 0.0
            ups = [u for u in requester.upgrades if u.addr == x and u.t_issue >= mark]
            self.expect(ok and len(ups) == 1 and ups[0].txn == txn and ups[0].won,
                        f"{what}: store {ok}, records {ups}")
            self.expect(requester.cache.state(x) == State.UD, f"{what}: requester {requester.cache.state(x).value}")
        elif txn in CMO_TYPES:
            if requester is not None:
                op = await requester.maintain(x, txn)
                self.expect(op.resp == RESP_OKAY and len(op.beats) == 1, f"{what}: RRESP 0x{op.rresp:x}, "
                            f"{len(op.beats)} beats")
            else:
                await self.lite_cmo(self.env.lite[port - 4], x, txn)
        else:
            offset, length = (20, 24) if partial else (0, LINE_BYTES)
            payload = self.rng.randbytes(length)
            if requester is not None:
                strb = ((1 << length) - 1) << offset
                line = bytes(offset) + payload + bytes(LINE_BYTES - offset - length)
                op = await requester.write_unique(x, txn, line, strb=strb if partial else None)
                self.expect(op.bresp == RESP_OKAY, f"{what}: BRESP {op.bresp}")
            else:
                resp = await self.lite_unique_write(self.env.lite[port - 4], x + offset, payload, txn)
                self.expect(resp == RESP_OKAY, f"{what}: BRESP {resp}")

        # Check the snoops the holders saw against the type's snoop
        expected_snoop = {
            Txn.CLEAN_UNIQUE: Snoop.CLEAN_INVALID, Txn.MAKE_UNIQUE: Snoop.MAKE_INVALID,
            Txn.CLEAN_SHARED: Snoop.CLEAN_SHARED, Txn.CLEAN_INVALID: Snoop.CLEAN_INVALID,
            Txn.MAKE_INVALID: Snoop.MAKE_INVALID, Txn.WRITE_UNIQUE: Snoop.CLEAN_INVALID,
            Txn.WRITE_LINE_UNIQUE: Snoop.MAKE_INVALID}[txn]
        for holder in held:
            if holder == port:
                continue
            seen = [r.snoop for r in self.masters[holder].snoops if r.addr == x and r.t_ac >= mark]
            self.expect(seen == [expected_snoop], f"{what}: M{holder} saw snoops {seen}, expected "
                        f"{expected_snoop.name}")
        if requester is not None:
            own = [r for r in requester.snoops if r.addr == x and r.t_ac >= mark]
            self.expect(not own, f"{what}: the requester was snooped")
        await env.check_quiescent([x])
        self.log(f"{what}: holders before {[(p, s.value) for p, s in held.items()]}, after "
                 f"{[(m.port, m.cache.state(x).value) for m in self.masters if m.cache.holds(x)]}")

    async def body(self):
        number = 0
        for setup in SETUPS:
            for txn in (Txn.CLEAN_UNIQUE, Txn.MAKE_UNIQUE):
                number += 1
                await self.case(number, txn, setup, 0)
            for txn in CMO_TYPES + (Txn.WRITE_UNIQUE, Txn.WRITE_LINE_UNIQUE):
                for port in (0, 4 + number % 4):
                    number += 1
                    await self.case(number, txn, setup, port)
            for port in (3, 5):
                number += 1
                await self.case(number, Txn.WRITE_UNIQUE, setup, port, partial=True)


# Random traffic over every type
class FlowTraffic(RandomTraffic):
    """Random traffic of every carried type on a few shared lines."""

    async def ace(self, master, operations):
        async for rng, addr, action in self.ace_steps(master, operations):
            if action < 0.3:
                await master.load(addr, rng.choice([Txn.READ_SHARED, Txn.READ_CLEAN, Txn.READ_NOT_SHARED_DIRTY]))
                self.count("load")
            elif action < 0.6:
                if rng.random() < 0.3:
                    await master.store(addr, rng.randbytes(LINE_BYTES))
                    self.count("line store")
                else:
                    offset = rng.randrange(LINE_BYTES)
                    await master.store(addr + offset, rng.randbytes(rng.randint(1, LINE_BYTES - offset)))
                    self.count("store")
            elif action < 0.7:
                txn = rng.choice(CMO_TYPES)
                op = await master.maintain(addr, txn, strict=False)
                if op is not None and not op.flushed:
                    self.test.expect(op.resp == RESP_OKAY, f"M{master.port} {txn.value} 0x{addr:x} RRESP {op.resp}")
                self.count(txn.value)
            elif action < 0.78:
                txn = rng.choice([Txn.WRITE_UNIQUE, Txn.WRITE_LINE_UNIQUE])
                offset, length = (0, LINE_BYTES) if txn == Txn.WRITE_LINE_UNIQUE else \
                    rng.choice([(0, LINE_BYTES), (16, 16), (4, 40)])
                strb = ((1 << length) - 1) << offset
                await master.write_unique(addr, txn, rng.randbytes(LINE_BYTES), strb=strb, strict=False)
                self.count(txn.value)
            elif action < 0.86:
                await master.clean(addr)
                self.count("clean")
            elif action < 0.94:
                await master.evict(addr)
                self.count("evict")
            else:
                base = rng.choice(self.private)
                if rng.random() < 0.5:
                    op = await master.read(base, Txn.READ_NO_SNOOP, length=7)
                    if not op.flushed:
                        got = op.data()
                        for key in (base, base + LINE_BYTES):
                            data = bytes(got.get(key + index, 0) for index in range(LINE_BYTES))
                            if op.resp != RESP_OKAY or not self.env.ref.read_window(key, data, op.t_issue, op.t_last):
                                self.test.expect(False, f"M{master.port} ReadNoSnoop 0x{key:x} RRESP {op.resp} "
                                                 f"or a value the line did not hold")
                    self.count("ReadNoSnoop")
                else:
                    payload = rng.randbytes(2 * LINE_BYTES)
                    start = now()
                    op = await master.write(base, Txn.WRITE_NO_SNOOP, payload, length=7)
                    if not op.flushed:
                        self.test.expect(op.bresp == RESP_OKAY, f"M{master.port} WriteNoSnoop BRESP {op.bresp}")
                        for index, key in enumerate((base, base + LINE_BYTES) if op.bresp == RESP_OKAY else ()):
                            self.env.ref.lite_write(key, payload[index * 64:index * 64 + 64], FULL_STRB, start,
                                                    op.t_b)
                    self.count("WriteNoSnoop")

    async def lite(self, lite, operations):
        rng = random.Random(self.rng.random())
        test = self.test
        for _ in range(operations):
            if self.stop:
                return
            if await self.lite_mixed(lite, rng):
                continue
            addr = rng.choice(self.coherent)
            action = rng.random()
            if action < 0.35:
                offset = rng.choice([0, 16, 32, 48])
                size = rng.choice([16, LINE_BYTES - offset])
                resp, data, start, end = await lite.read(addr + offset, size, Txn.READ_ONCE)
                if resp is None:
                    continue
                test.expect(resp == RESP_OKAY, f"port {lite.port} ReadOnce 0x{addr:x} resp {resp}")
                if not self.env.ref.read_window(addr + offset, data, start, end):
                    test.expect(False, f"port {lite.port} ReadOnce 0x{addr + offset:x} returned a value the line "
                                f"did not hold between cycles {start} and {end}, "
                                f"{self.env.ref.describe(addr + offset, data)}")
                self.count("ReadOnce")
            elif action < 0.5:
                txn = rng.choice([Txn.CLEAN_SHARED, Txn.CLEAN_INVALID])
                beats, _, end = await lite.raw_read(addr, txn)
                if beats:
                    test.expect(len(beats) == 1 and beats[0][1] & 3 == RESP_OKAY,
                                f"port {lite.port} {txn.value} 0x{addr:x}: beats {beats}")
                    self.env.ref.maintenance(lite.port, addr, txn, beats[0][1] & 3, end, strict=False)
                self.count(txn.value)
            elif action < 0.7:
                txn = rng.choice([Txn.WRITE_UNIQUE, Txn.WRITE_LINE_UNIQUE])
                offset, length = (0, LINE_BYTES) if txn == Txn.WRITE_LINE_UNIQUE else \
                    rng.choice([(0, LINE_BYTES), (16, 32), (8, 8)])
                payload = rng.randbytes(length)
                strb = ((1 << length) - 1) << offset
                line = bytes(offset) + payload + bytes(LINE_BYTES - offset - length)
                write = self.env.ref.begin_unique_write(lite.port, addr, txn, line, strb, now())
                resp, _, end = await lite.write(addr + offset, payload, txn)
                if resp is None:
                    continue
                self.env.ref.end_unique_write(addr, write, resp, end, strict=False)
                self.count(txn.value)
            elif action < 0.85:
                base = rng.choice(self.private) + rng.choice([0, 16, 48])
                length = rng.choice([64, 128, 256])
                resp, data, start, end = await lite.read(base, length, Txn.READ_NO_SNOOP)
                if resp is None:
                    continue
                test.expect(resp == RESP_OKAY, f"port {lite.port} ReadNoSnoop 0x{base:x} resp {resp}")
                for key in range(line_of(base), base + length, LINE_BYTES):
                    low, high = max(base, key), min(base + length, key + LINE_BYTES)
                    if not self.env.ref.read_window(low, data[low - base:high - base], start, end):
                        test.expect(False, f"port {lite.port} ReadNoSnoop of {length} bytes at 0x{base:x} returned "
                                    f"a value line 0x{key:x} did not hold")
                self.count("ReadNoSnoop burst")
            else:
                base = rng.choice(self.private)
                length = rng.choice([64, 128])
                payload = rng.randbytes(length)
                resp, start, end = await lite.write(base, payload)
                if resp is None:
                    continue
                test.expect(resp == RESP_OKAY, f"port {lite.port} WriteNoSnoop of {length} bytes BRESP {resp}")
                for index in range(length // LINE_BYTES if resp == RESP_OKAY else 0):
                    self.env.ref.lite_write(base + index * LINE_BYTES, payload[index * 64:index * 64 + 64],
                                            FULL_STRB, start, end)
                self.count("WriteNoSnoop burst")


class RandomFlowBase(FlowTest):
    cache_lines = 4
    timeout_us = 12000

    def configure(self):
        rng = self.rng
        self.coherent = [line_address(s, 0x0A1 + t % 2, 0x70 + t) for s in range(2) for t in range(3)]
        self.private = [line_address(0, 0x0A8, 0xB0 + 2 * t) for t in range(3)]
        self.randomize(rng, port_busy=0.25, memory_busy=0.2, keep_on_share=0.6)
        for master in self.masters:
            master.clean_unique = 0.6
            master.make_unique = 0.6

    def report(self, traffic):
        self.log(f"random traffic done: {traffic.counts}")
        upgrades = [u for m in self.masters for u in m.upgrades]
        lost = sum(1 for u in upgrades if u.txn == Txn.CLEAN_UNIQUE and not u.won)
        self.log(f"{len(upgrades)} upgrades, {lost} CleanUnique lost and reissued as ReadUnique")
        missing = [t.value for t in (Txn.CLEAN_SHARED, Txn.CLEAN_INVALID, Txn.MAKE_INVALID, Txn.WRITE_UNIQUE,
                                     Txn.WRITE_LINE_UNIQUE) if not traffic.counts.get(t.value)]
        self.expect(not missing, f"random traffic never issued {missing}")
        kinds = {u.txn for u in upgrades}
        self.expect(kinds == {Txn.CLEAN_UNIQUE, Txn.MAKE_UNIQUE}, f"random traffic issued upgrades {kinds}")


@pyuvm.test()
class RandomFlowTest(RandomFlowBase):
    """All eight ports on six lines with every type, backpressure, delays and random snoop answers."""

    seed = 31

    async def body(self):
        self.configure()
        traffic = FlowTraffic(self, self.coherent, self.private, self.rng)
        tasks = [cocotb.start_soon(traffic.ace(master, 150)) for master in self.masters]
        tasks += [cocotb.start_soon(traffic.lite(lite, 80)) for lite in self.env.lite]
        for task in tasks:
            await task
        self.report(traffic)


@pyuvm.test()
class RandomFlowResetTest(RandomFlowBase):
    """Random traffic of every type with two resets under traffic."""

    seed = 37

    async def body(self):
        env = self.env
        self.configure()
        for round_index in range(3):
            traffic = FlowTraffic(self, self.coherent, self.private, random.Random(self.rng.random()))
            tasks = [cocotb.start_soon(traffic.ace(master, 1000 if round_index < 2 else 60))
                     for master in self.masters]
            tasks += [cocotb.start_soon(traffic.lite(lite, 1000 if round_index < 2 else 30)) for lite in env.lite]
            if round_index == 2:
                for task in tasks:
                    await task
                self.report(traffic)
                break

            # Reset with traffic open
            await ClockCycles(env.dut.clk, 400 + 300 * round_index)
            traffic.stop = True
            self.log(f"reset {round_index} at cycle {now()}: {traffic.counts}")
            for task in tasks:
                task.cancel()
            env.begin_reset()
            await ClockCycles(env.dut.clk, 10)
            env.ref.resync(env.mem.line)
            await env.end_reset()
