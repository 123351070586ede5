"""Top-level tests of the fabric"""

import random
import sys
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Lock, ReadOnly, RisingEdge, with_timeout
from pyuvm import uvm_test

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV / "model"))
sys.path.insert(0, str(DV / "tb"))

from ace_cache import SnoopPolicy, State  # noqa: E402
from ace_defs import (  # noqa: E402
    CARRIED, CHAN_AR, CHAN_AW, CR_IS_SHARED, LINE_BYTES, READ_ENCODING, REG_QUARANTINE, REG_RELEASE, RESP_DECERR,
    RESP_EXOKAY, RESP_OKAY, RESP_SLVERR, SYN_BAD_SIZE_LEN, SYN_FIXED_BURST, SYN_ILLEGAL_ENCODING, SYN_LINE_CROSS, SYN_NOT_SUPPORTED,
    SYN_TYPE_NOT_ALLOWED, Txn, line_address,
)
from ace_master import BURST_FIXED, BURST_INCR  # noqa: E402
from zci_env import ZciEnv, now  # noqa: E402

FULL_STRB = (1 << LINE_BYTES) - 1
MISS_TARGET = 18
DIRTY_HIT_TARGET = 22


class ZciTest(uvm_test):
    """Start the fabric, run the body under a watchdog, then check the quiescent state."""

    seed = 1
    mem_latency = 20
    cache_lines = 64
    timeout_us = 2000
    env_class = ZciEnv

    def build_phase(self):
        self.env = self.env_class("env", self)
        self.env.seed = self.seed
        self.env.mem_latency = self.mem_latency
        self.env.cache_lines = self.cache_lines
        self.rng = random.Random(self.seed)

    async def run_phase(self):
        self.raise_objection()
        env = self.env
        await env.start()
        self.log(f"fabric ready at cycle {now()}")
        await with_timeout(self.body(), self.timeout_us, "us")
        await env.check_quiescent()
        self.log(f"done at cycle {now()}, {env.ref.checks} model checks")
        self.drop_objection()

    async def body(self):
        raise NotImplementedError

    def log(self, text):
        self.logger.info(text)

    def expect(self, condition, text):
        if not condition:
            self.env.scoreboard.error(text)

    def randomize(self, rng, port_busy, memory_busy, keep_on_share):
        """Random backpressure on every port and on memory, and random snoop answers and delays in every ACE master."""
        env = self.env
        for agent in env.ace + env.lite:
            agent.backpressure(rng, busy=port_busy)
        env.mem.backpressure(rng, busy=memory_busy)
        for master in self.masters:
            master.cache.policy = SnoopPolicy(keep_on_share=keep_on_share, pass_dirty=0.5, clean_data=0.5)
            master.wrap_fills = 0.5
            random_delays(master, random.Random(rng.random()))

    async def quarantine_ports(self, mask, limit):
        """Write QUARANTINE and wait until every port of the mask is quarantined."""
        await self.env.regs.write(REG_QUARANTINE, mask)
        start = now()
        while await self.env.regs.read(REG_QUARANTINE) & mask != mask:
            if now() - start > limit:
                self.expect(False, f"QUARANTINE did not take 0x{mask:02x} within {limit} cycles")
                return
            await ClockCycles(self.env.dut.clk, 8)

    async def release_ports(self, mask, limit):
        """Write RELEASE and wait until no port of the mask is quarantined; return the cycles it took."""
        await self.env.regs.write(REG_RELEASE, mask)
        start = now()
        while await self.env.regs.read(REG_QUARANTINE) & mask:
            if now() - start > limit:
                self.expect(False, f"ports 0x{mask:02x} still quarantined {limit} cycles after RELEASE")
                return None
            await ClockCycles(self.env.dut.clk, 32)
        return now() - start

    @property
    def masters(self):
        return self.env.masters

    def line(self, slice_index, number, set_index=0x41):
        """A distinct line in the given slice, spread over tags."""
        return line_address(slice_index, set_index, 0x100 + number)


def directed_ports_and_slices():
    for port in range(4):
        for slice_index in range(2):
            yield port, slice_index


# Directed coherent flows
@pyuvm.test()
class ReadSharedTest(ZciTest):
    """ReadShared miss, clean hit and dirty hit on every ACE port and both slices."""

    async def body(self):
        number = 0
        for port, slice_index in directed_ports_and_slices():
            other = (port + 1) % 4
            owner, reader = self.masters[port], self.masters[other]

            # Read a line no cache holds
            number += 1
            addr = self.line(slice_index, number)
            await owner.load(addr)
            self.expect(owner.cache.state(addr) == State.UC, f"M{port} ReadShared miss 0x{addr:x} "
                        f"left {owner.cache.state(addr).value}, expected UC")

            # Hit the clean copy
            await reader.load(addr)
            self.expect(owner.cache.state(addr) == State.SC and reader.cache.state(addr) == State.SC,
                        f"clean hit 0x{addr:x}: M{port} {owner.cache.state(addr).value}, "
                        f"M{other} {reader.cache.state(addr).value}")

            # Hit a dirty copy
            number += 1
            addr = self.line(slice_index, number)
            await owner.store(addr + 8, self.rng.randbytes(8))
            await reader.load(addr)
            self.expect(reader.cache.state(addr) == State.SC,
                        f"dirty hit 0x{addr:x}: reader M{other} {reader.cache.state(addr).value}")
            self.log(f"ReadShared M{port} slice {slice_index}: miss, clean hit and dirty hit done")


@pyuvm.test()
class ReadUniqueTest(ZciTest):
    """ReadUnique against sharers and against a dirty owner, every ACE port and both slices."""

    async def body(self):
        number = 0
        for port, slice_index in directed_ports_and_slices():
            writer = self.masters[port]
            sharers = [self.masters[(port + k) % 4] for k in (1, 2)]

            # Invalidate two sharers
            number += 1
            addr = self.line(slice_index, number)
            for sharer in sharers:
                await sharer.load(addr)
            await writer.store(addr, self.rng.randbytes(16))
            self.expect(all(not s.cache.holds(addr) for s in sharers), f"sharers of 0x{addr:x} kept a copy")
            self.expect(writer.cache.state(addr) == State.UD, f"M{port} not UD after ReadUnique")

            # Take the line from a dirty owner
            owner = sharers[0]
            number += 1
            addr = self.line(slice_index, number)
            await owner.store(addr + 32, self.rng.randbytes(16))
            await writer.store(addr + 40, self.rng.randbytes(4))
            self.expect(not owner.cache.holds(addr), f"dirty owner kept 0x{addr:x}")
            self.log(f"ReadUnique M{port} slice {slice_index}: against sharers and a dirty owner done")


@pyuvm.test()
class WriteBackTest(ZciTest):
    """WriteBack, WriteClean, WriteEvict and Evict on every ACE port and both slices."""

    async def body(self):
        number = 0
        for port, slice_index in directed_ports_and_slices():
            master = self.masters[port]

            # Write back a dirty line
            number += 1
            addr = self.line(slice_index, number)
            await master.store(addr, self.rng.randbytes(64))
            await master.evict(addr)
            self.expect(not master.cache.holds(addr), "line kept after WriteBack")
            self.expect(self.env.mem.line(addr) == self.env.ref.value(addr), f"memory 0x{addr:x} "
                        f"not updated by WriteBack")

            # Clean a dirty line and keep it
            number += 1
            addr = self.line(slice_index, number)
            await master.store(addr + 16, self.rng.randbytes(16))
            await master.clean(addr)
            self.expect(master.cache.state(addr) == State.UC, "WriteClean did not leave UC")
            self.expect(self.env.mem.line(addr) == self.env.ref.value(addr), "memory not updated by WriteClean")

            # Evict a unique clean line with data, then a shared one without
            number += 1
            addr = self.line(slice_index, number)
            await master.load(addr)
            await master.write_line(addr, Txn.WRITE_EVICT)
            await master.load(addr)
            await self.masters[(port + 1) % 4].load(addr)
            await master.write_line(addr, Txn.EVICT)
            self.log(f"memory-update writes M{port} slice {slice_index} done")
        await self.env.check_quiescent()


# ACE-Lite traffic
@pyuvm.test()
class LiteTest(ZciTest):
    """ReadNoSnoop, ReadOnce and WriteNoSnoop from every ACE-Lite port."""

    async def body(self):
        env = self.env
        number = 0
        for lite in env.lite:
            for slice_index in range(2):
                number += 1

                # Read a line and one beat without snooping
                addr = self.line(slice_index, number, set_index=0x200)
                resp, data, _, _ = await lite.read(addr, 64, Txn.READ_NO_SNOOP)
                self.expect(resp == RESP_OKAY and data == env.ref.value(addr),
                            f"port {lite.port} ReadNoSnoop 0x{addr:x} resp {resp} or data wrong")
                resp, data, _, _ = await lite.read(addr + 16, 16, Txn.READ_NO_SNOOP)
                self.expect(resp == RESP_OKAY and data == env.ref.value(addr)[16:32],
                            f"port {lite.port} one-beat ReadNoSnoop 0x{addr + 16:x} wrong")

                # Write part of the line, then all of it, and read back
                payload = self.rng.randbytes(20)
                start = now()
                resp, _, end = await lite.write(addr + 4, payload)
                strb = ((1 << 20) - 1) << 4
                env.ref.lite_write(addr, bytes(4) + payload + bytes(40), strb, start, end)
                self.expect(resp == RESP_OKAY, f"port {lite.port} WriteNoSnoop resp {resp}")
                resp, data, _, _ = await lite.read(addr, 64, Txn.READ_NO_SNOOP)
                self.expect(data == env.ref.value(addr), f"port {lite.port} read-back of 0x{addr:x} wrong")
                payload = self.rng.randbytes(64)
                start = now()
                resp, _, end = await lite.write(addr, payload)
                env.ref.lite_write(addr, payload, FULL_STRB, start, end)
                self.expect(env.mem.line(addr) == payload, f"memory 0x{addr:x} after full WriteNoSnoop")

                # Read once a line an ACE master holds dirty
                owner = self.masters[number % 4]
                addr = self.line(slice_index, number, set_index=0x201)
                await owner.store(addr + 48, self.rng.randbytes(16))
                resp, data, _, _ = await lite.read(addr, 64, Txn.READ_ONCE)
                self.expect(resp == RESP_OKAY and data == env.ref.value(addr),
                            f"port {lite.port} ReadOnce of dirty 0x{addr:x} returned stale data")

                # Read once a shared line and a line no cache holds
                await self.masters[(number + 1) % 4].load(addr)
                resp, data, _, _ = await lite.read(addr + 32, 32, Txn.READ_ONCE)
                self.expect(data == env.ref.value(addr)[32:], f"ReadOnce of shared 0x{addr:x} wrong")
                addr = self.line(slice_index, number, set_index=0x202)
                resp, data, _, _ = await lite.read(addr, 64, Txn.READ_ONCE)
                self.expect(data == env.ref.value(addr), f"ReadOnce miss 0x{addr:x} wrong")
            self.log(f"ACE-Lite port {lite.port} directed reads and writes done")


# Local answers
@pyuvm.test()
class ErrorResponseTest(ZciTest):
    """Exclusives over two lines get SLVERR, illegal requests DECERR, with the right beat count and a syndrome."""

    async def check_syndrome(self, port, code, chan, ident, addr, what):
        entries = await self.env.regs.syndromes()
        match = [e for e in entries if e["code"] == code and e["port"] == port and e["chan"] == chan
                 and e["id"] == ident and e["addr"] == addr]
        self.expect(len(match) == 1, f"{what}: expected one syndrome code {code} port {port} chan {chan} "
                    f"id {ident} addr 0x{addr:x}, log holds {entries}")

    async def ace_read(self, port, txn, addr, ident, code, resp, encoding=None, lock=0, length=3,
                       burst=BURST_INCR):
        master = self.masters[port]
        before = self.env.mem.line(addr)
        op = await master.read(addr, txn, arid=ident, length=length, encoding=encoding, lock=lock, burst=burst)
        what = f"M{port} {txn.value if encoding is None else 'encoding ' + str(encoding)} 0x{addr:x}"
        self.expect(all(r & 3 == resp for _, r in op.beats), f"{what}: RRESP {[hex(r) for _, r in op.beats]}, "
                    f"expected {resp}")
        self.expect(len(op.beats) == op.beats_expected, f"{what}: {len(op.beats)} beats")
        self.expect(self.env.mem.line(addr) == before, f"{what}: memory changed")
        await self.check_syndrome(port, code, CHAN_AR, ident, addr, what)

    async def ace_write(self, port, txn, addr, ident, code, resp, encoding=None, lock=0, length=3, wbeats=None):
        master = self.masters[port]
        before = self.env.mem.line(addr)
        op = await master.write(addr, txn, self.rng.randbytes(64), awid=ident, length=length, encoding=encoding,
                                lock=lock, wbeats=length + 1 if wbeats is None else wbeats)
        what = f"M{port} {txn.value if encoding is None else 'encoding ' + str(encoding)} write 0x{addr:x}"
        self.expect(op.bresp == resp, f"{what}: BRESP {op.bresp}, expected {resp}")
        await ClockCycles(self.env.dut.clk, 50)
        self.expect(self.env.mem.line(addr) == before, f"{what}: memory changed")
        await self.check_syndrome(port, code, CHAN_AW, ident, addr, what)

    async def body(self):
        await self.env.regs.syndromes()
        for port in range(4):
            addr = self.line(port % 2, port, set_index=0x300)

            # Send exclusives that reach past their line
            await self.ace_read(port, Txn.READ_NO_SNOOP, addr + 48, 11, SYN_NOT_SUPPORTED, RESP_SLVERR, lock=1)
            await self.ace_write(port, Txn.WRITE_NO_SNOOP, addr + 32, 18, SYN_NOT_SUPPORTED, RESP_SLVERR, lock=1)

            # Send bursts that break the line rules
            await self.ace_read(port, Txn.READ_SHARED, addr + 16, 19, SYN_LINE_CROSS, RESP_DECERR)
            await self.ace_read(port, Txn.READ_UNIQUE, addr, 20, SYN_BAD_SIZE_LEN, RESP_DECERR, length=1)
            await self.ace_read(port, Txn.READ_NO_SNOOP, addr, 21, SYN_FIXED_BURST, RESP_SLVERR, burst=BURST_FIXED)

            # Send illegal encodings
            await self.ace_read(port, Txn.READ_ONCE, addr, 13, SYN_ILLEGAL_ENCODING, RESP_DECERR,
                                encoding=(0, 0b0100, 0b01))
            await self.ace_read(port, Txn.READ_SHARED, addr, 14, SYN_ILLEGAL_ENCODING, RESP_DECERR,
                                encoding=(0, 0b0001, 0b11))
            await self.ace_write(port, Txn.WRITE_NO_SNOOP, addr, 15, SYN_ILLEGAL_ENCODING, RESP_DECERR,
                                 encoding=(0, 0b110, 0b01))
            self.log(f"ACE port {port} local answers checked")

        for lite in self.env.lite:
            addr = self.line(lite.index % 2, 8 + lite.index, set_index=0x301)

            # Send types not allowed on ACE-Lite, an exclusive and an illegal encoding
            cases = [
                (Txn.READ_SHARED, None, False, RESP_DECERR, SYN_TYPE_NOT_ALLOWED, 64),
                (Txn.READ_UNIQUE, None, False, RESP_DECERR, SYN_TYPE_NOT_ALLOWED, 64),
                (Txn.READ_ONCE, (0, 0b0101, 0b01), False, RESP_DECERR, SYN_ILLEGAL_ENCODING, 64),
            ]
            for index, (txn, encoding, lock, resp, code, length) in enumerate(cases):
                ident = 0x80 + index
                got, data, _, _ = await lite.read(addr, length, txn, arid=ident, encoding=encoding, lock=lock)
                what = f"port {lite.port} {txn.value} {encoding}"
                self.expect(got == resp, f"{what}: RRESP {got}, expected {resp}")
                self.expect(len(data) == length, f"{what}: {len(data)} bytes")
                await self.check_syndrome(lite.port, code, CHAN_AR, ident, addr, what)

            # Send an exclusive that reaches past its line
            ident = 0x88
            got, data, _, _ = await lite.read(addr + 48, 32, Txn.READ_NO_SNOOP, arid=ident, lock=True)
            what = f"port {lite.port} exclusive ReadNoSnoop over two lines"
            self.expect(got == RESP_SLVERR, f"{what}: RRESP {got}, expected {RESP_SLVERR}")
            self.expect(len(data) == 32, f"{what}: {len(data)} bytes")
            await self.check_syndrome(lite.port, SYN_NOT_SUPPORTED, CHAN_AR, ident, addr + 48, what)

            # Send a type not allowed on ACE-Lite
            for index, (txn, code, resp) in enumerate([(Txn.WRITE_BACK, SYN_TYPE_NOT_ALLOWED, RESP_DECERR)]):
                ident = 0x90 + index
                before = self.env.mem.line(addr)
                got, _, _ = await lite.write(addr, self.rng.randbytes(64), txn, awid=ident)
                self.expect(got == resp, f"port {lite.port} {txn.value}: BRESP {got}, expected {resp}")
                await ClockCycles(self.env.dut.clk, 50)
                self.expect(self.env.mem.line(addr) == before, f"port {lite.port} {txn.value} reached memory")
                await self.check_syndrome(lite.port, code, CHAN_AW, ident, addr, f"port {lite.port} {txn.value}")
            self.log(f"ACE-Lite port {lite.port} local answers checked")


# Random traffic
class RandomTraffic:
    """Random loads, stores and evictions on the ACE ports and ReadOnce and non-snooping traffic on ACE-Lite."""

    def __init__(self, test, coherent, private, rng):
        self.test = test
        self.env = test.env
        self.coherent = coherent
        self.private = private
        self.rng = rng
        self.stop = False
        self.counts = {}

        # Shares of barriers, DVM messages and exclusive pairs mixed into the traffic, none by default
        self.barriers = 0.0
        self.dvm = 0.0
        self.exclusives = 0.0
        self.dvm_locks = {}

    def count(self, what):
        self.counts[what] = self.counts.get(what, 0) + 1

    async def mixed(self, master, rng):
        """Issue a barrier, a DVM message or an exclusive store when the mix asks for one; True when it did."""
        if not (self.barriers or self.dvm or self.exclusives):
            return False
        draw = rng.random()
        if draw < self.barriers:
            sync = rng.random() < 0.5
            read, write = await master.barrier(sync=sync)
            if not read.flushed and not write.flushed:
                self.test.expect(read.rresp == 0 and write.bresp == RESP_OKAY,
                                 f"M{master.port} barrier RRESP 0x{read.rresp:x}, BRESP {write.bresp}")
            self.count("synchronization barrier" if sync else "memory barrier")
        elif draw < self.barriers + self.dvm:
            await self.dvm_message(master, rng)
        elif draw < self.barriers + self.dvm + self.exclusives:
            addr = rng.choice(self.coherent)
            offset = rng.randrange(LINE_BYTES)
            await master.exclusive_store(addr + offset, rng.randbytes(rng.randint(1, LINE_BYTES - offset)),
                                         rng.choice([Txn.READ_SHARED, Txn.READ_CLEAN]))
            self.count("exclusive store")
        else:
            return False
        return True

    async def dvm_message(self, master, rng):
        """One DVM message, Sync or two-part message; the master model checks the responses."""

        # Keep the DVM messages of one master apart, so that the two parts of a message stay adjacent
        async with self.dvm_locks.setdefault(master.port, Lock()):
            kind = rng.random()
            if kind < 0.2:
                await master.dvm_sync(arid=rng.randrange(16))
                self.count("DVM Sync")
                return
            addr = rng.randrange(1 << 20) << 20 | rng.choice([0b000, 0b001, 0b010, 0b011, 0b110]) << 12 | \
                rng.randrange(1 << 8) << 4
            addr2 = rng.randrange(1 << 20) << 20 | rng.randrange(1 << 8) << 4 if kind < 0.5 else None
            await master.dvm_message(addr, addr2, arid=rng.randrange(16))
            self.count("DVM message" if addr2 is None else "two-part DVM message")

    async def lite_mixed(self, lite, rng):
        """Issue an exclusive pair from an ACE-Lite port when the mix asks for one; True when it did."""
        if not (self.exclusives and rng.random() < self.exclusives):
            return False
        from tb_top_excl import lite_exclusive_pair

        # Start the pair at the line address, because its exclusive read always fetches a whole line
        data = rng.randbytes(rng.choice([16, 32, LINE_BYTES]))
        ident = 0x80 + rng.randrange(0x80)
        if rng.random() < 0.5:
            resp = await lite_exclusive_pair(self.env, lite, rng.choice(self.coherent), ident, data,
                                             Txn.READ_ONCE, Txn.WRITE_UNIQUE, strict=False)
        else:
            resp = await lite_exclusive_pair(self.env, lite, rng.choice(self.private), ident, data, strict=False)
        self.count(f"exclusive pair {'EXOKAY' if resp == RESP_EXOKAY else 'OKAY'}")
        return True

    async def ace_steps(self, master, operations):
        """Steps of an ACE master's random run that mixed() left over, each with the run's rng, a line and a roll."""
        rng = random.Random(self.rng.random())
        for _ in range(operations):
            if self.stop:
                return
            if await self.mixed(master, rng):
                continue
            yield rng, rng.choice(self.coherent), rng.random()

    async def ace(self, master, operations):
        async for rng, addr, action in self.ace_steps(master, operations):
            if action < 0.4:
                await master.load(addr, rng.choice([Txn.READ_SHARED, Txn.READ_SHARED, Txn.READ_CLEAN,
                                                    Txn.READ_NOT_SHARED_DIRTY]))
                self.count("load")
            elif action < 0.75:
                offset = rng.randrange(LINE_BYTES)
                await master.store(addr + offset, rng.randbytes(rng.randint(1, LINE_BYTES - offset)))
                self.count("store")
            elif action < 0.85:
                await master.clean(addr)
                self.count("clean")
            else:
                await master.evict(addr)
                self.count("evict")

    async def lite(self, lite, operations):
        rng = random.Random(self.rng.random())
        for _ in range(operations):
            if self.stop:
                return
            if await self.lite_mixed(lite, rng):
                continue
            action = rng.random()
            if action < 0.5:
                addr = rng.choice(self.coherent)
                offset = rng.choice([0, 16, 32, 48])
                size = rng.choice([16, LINE_BYTES - offset])
                resp, data, start, end = await lite.read(addr + offset, size, Txn.READ_ONCE)
                if resp is None:
                    continue
                self.test.expect(resp == RESP_OKAY, f"port {lite.port} ReadOnce 0x{addr:x} resp {resp}")
                if not self.env.ref.read_window(addr + offset, data, start, end):
                    self.test.expect(False, f"port {lite.port} ReadOnce 0x{addr + offset:x} returned a value "
                                     f"the line did not hold between cycles {start} and {end}")
                self.count("ReadOnce")
            elif action < 0.75:
                addr = rng.choice(self.private)
                resp, data, start, end = await lite.read(addr, LINE_BYTES, Txn.READ_NO_SNOOP)
                if resp is None:
                    continue
                if not self.env.ref.read_window(addr, data, start, end):
                    self.test.expect(False, f"port {lite.port} ReadNoSnoop 0x{addr:x} returned a value the "
                                     f"line did not hold between cycles {start} and {end}")
                self.count("ReadNoSnoop")
            else:
                addr = rng.choice(self.private)
                payload = rng.randbytes(LINE_BYTES)
                resp, start, end = await lite.write(addr, payload)
                if resp is None:
                    continue
                self.env.ref.lite_write(addr, payload, FULL_STRB, start, end)
                self.count("WriteNoSnoop")


def random_delays(master, rng):
    master.cr_delay = lambda: rng.choice([0, 0, 1, 3, 12])
    master.cd_delay = lambda: rng.choice([0, 0, 2, 7])
    master.rack_delay = lambda: rng.choice([0, 0, 1, 5, 20])
    master.wack_delay = lambda: rng.choice([0, 1, 9])


@pyuvm.test()
class RandomTest(ZciTest):
    """All eight ports on a few lines with random backpressure, delays and snoop answers."""

    seed = 11
    cache_lines = 4
    timeout_us = 8000

    async def body(self):
        env = self.env
        rng = self.rng
        coherent = [line_address(s, 0x11 + (t % 2), 0x40 + t) for s in range(2) for t in range(4)]
        private = [line_address(s, 0x600, 0x80 + t) for s in range(2) for t in range(2)]
        self.randomize(rng, port_busy=0.25, memory_busy=0.2, keep_on_share=0.6)
        traffic = RandomTraffic(self, coherent, private, rng)
        tasks = [cocotb.start_soon(traffic.ace(master, 150)) for master in self.masters]
        tasks += [cocotb.start_soon(traffic.lite(lite, 80)) for lite in env.lite]
        for task in tasks:
            await task
        self.log(f"random traffic done: {traffic.counts}")


@pyuvm.test()
class FixedWriteIdTest(ZciTest):
    """Concurrent traffic where every ACE master uses one AWID for all its writes, with a 100-cycle memory."""

    seed = 401
    mem_latency = 100
    cache_lines = 3
    timeout_us = 20000

    async def body(self):
        env = self.env
        rng = self.rng
        env.scoreboard.lifetime_limit = 10000
        coherent = [line_address(s, 0x11 + t % 2, 0x40 + t) for s in range(2) for t in range(4)]
        private = [line_address(s, 0x600, 0x80 + t) for s in range(2) for t in range(2)]
        self.randomize(rng, port_busy=0.3, memory_busy=0.3, keep_on_share=0.5)
        for master in self.masters:
            master.write_ids = 1
        traffic = RandomTraffic(self, coherent, private, rng)
        tasks = [cocotb.start_soon(traffic.ace(master, 120)) for master in self.masters for _ in range(6)]
        tasks += [cocotb.start_soon(traffic.lite(lite, 120)) for lite in env.lite for _ in range(2)]
        for task in tasks:
            await task
        self.log(f"fixed-AWID traffic done: {traffic.counts}")


# Reset
@pyuvm.test()
class ResetTest(ZciTest):
    """Reset in mid-traffic, readies low through reset and init, an access in the first cycle after init."""

    seed = 5
    cache_lines = 4
    timeout_us = 8000

    async def body(self):
        env = self.env
        rng = self.rng
        coherent = [line_address(s, 0x21, 0x50 + t) for s in range(2) for t in range(3)]
        private = [line_address(s, 0x610, 0x90 + t) for s in range(2) for t in range(2)]

        for round_index in range(2):
            traffic = RandomTraffic(self, coherent, private, random.Random(rng.random()))
            tasks = [cocotb.start_soon(traffic.ace(master, 1000)) for master in self.masters]
            tasks += [cocotb.start_soon(traffic.lite(lite, 1000)) for lite in env.lite]
            await ClockCycles(env.dut.clk, 300 + 200 * round_index)

            # Reset with traffic open, then queue an AR that waits through init
            traffic.stop = True
            self.log(f"reset {round_index} at cycle {now()} with {sum(len(m.outstanding()) for m in self.masters)} "
                     f"ACE transactions open")
            for task in tasks:
                task.cancel()
            env.begin_reset()
            await ClockCycles(env.dut.clk, 10)
            self.expect(all(task.done() for task in tasks), "traffic tasks still running in reset")
            env.ref.resync(env.mem.line)
            early = self.line(round_index, 40 + round_index, set_index=0x22)
            probe = Probe(env.dut)
            first = cocotb.start_soon(self.masters[round_index].load(early))
            await ClockCycles(env.dut.clk, 10)
            await env.end_reset()
            await first
            accepted = probe.first(f"ace{round_index}.ar", 0)
            probe.task.cancel()
            self.expect(accepted is not None and env.status_zero_cycle < accepted <= env.init_done_cycle + 2,
                        f"AR waiting through init accepted at cycle {accepted}, STATUS read INIT_DONE = 0 at "
                        f"{env.status_zero_cycle} and 1 at {env.init_done_cycle}")
            self.log(f"first AR after reset {round_index} accepted at cycle {accepted}, "
                     f"INIT_DONE seen at {env.init_done_cycle}")

            # Run traffic again after reset
            traffic = RandomTraffic(self, coherent, private, random.Random(rng.random()))
            tasks = [cocotb.start_soon(traffic.ace(master, 40)) for master in self.masters]
            tasks += [cocotb.start_soon(traffic.lite(lite, 20)) for lite in env.lite]
            for task in tasks:
                await task
            await env.check_quiescent()


# Design review cases
@pyuvm.test()
class CrossedIdTest(ZciTest):
    """Crossed same-ID pairs across the slices, on reads with RACK and on writes with WACK."""

    timeout_us = 4000

    async def body(self):
        m1, m2 = self.masters[1], self.masters[2]
        for round_index in range(16):
            a = line_address(0, 0x30 + round_index, 0x200)
            b = line_address(1, 0x30 + round_index, 0x201)
            m1.rack_delay = m2.rack_delay = round_index * 3
            skew = round_index % 4

            # Read A then B on ID 5 from M1, and B then A on ID 7 from M2
            async def pair(master, first, second, ident, delay):
                await ClockCycles(self.env.dut.clk, delay + 1)
                tasks = [cocotb.start_soon(master.read(first, Txn.READ_SHARED, arid=ident,
                                                       on_complete=self.filler(master, Txn.READ_SHARED))),
                         cocotb.start_soon(master.read(second, Txn.READ_SHARED, arid=ident,
                                                       on_complete=self.filler(master, Txn.READ_SHARED)))]
                for task in tasks:
                    await task
            one = cocotb.start_soon(pair(m1, a, b, 5, 0))
            two = cocotb.start_soon(pair(m2, b, a, 7, skew))
            await one
            await two

            # Write back crossed pairs of dirty lines, one AWID per master
            c = line_address(0, 0x50 + round_index, 0x202)
            d = line_address(1, 0x50 + round_index, 0x203)
            e = line_address(0, 0x60 + round_index, 0x204)
            f = line_address(1, 0x60 + round_index, 0x205)
            for master, lines in ((m1, (c, d)), (m2, (f, e))):
                for addr in lines:
                    await master.store(addr, self.rng.randbytes(8))
            m1.wack_delay = m2.wack_delay = round_index * 3
            one = cocotb.start_soon(self.writebacks(m1, (c, d), 5))
            two = cocotb.start_soon(self.writebacks(m2, (f, e), 7))
            await one
            await two
            self.log(f"crossed-ID round {round_index} done")

    def filler(self, master, txn):
        def complete(op):
            if op.resp == RESP_OKAY and not master.cache.holds(op.addr):
                self.env.ref.fill(master.port, op.addr, txn, op.rresp, op.line_data(), now(), op.t_issue)
        return complete

    async def writebacks(self, master, lines, ident):
        tasks = [cocotb.start_soon(master.write_back(addr, Txn.WRITE_BACK, awid=ident)) for addr in lines]
        for task in tasks:
            await task


@pyuvm.test()
class WriteBackSnoopTest(ZciTest):
    """A write then a WriteBack on one AWID, and another master's ReadShared snooping the pending WriteBack."""

    async def body(self):
        env = self.env
        m0, m1 = self.masters[0], self.masters[1]
        for slice_index in range(2):
            for variant in (Txn.WRITE_BACK, Txn.WRITE_CLEAN):
                x = self.line(slice_index, 60 + (variant == Txn.WRITE_CLEAN), set_index=0x40)
                y = self.line(1 - slice_index, 62, set_index=0x600)
                await m0.store(x, self.rng.randbytes(32))

                # Hold memory writes, and issue the write to Y first on the shared AWID
                env.mem.hold_writes(0, True)
                env.mem.hold_writes(1, True)
                payload = self.rng.randbytes(64)
                start = now()
                write_y = cocotb.start_soon(m0.write(y, Txn.WRITE_NO_SNOOP, payload, awid=3))

                # Start the WriteBack while M0 sits on the snoop of M1's ReadShared
                m0.cr_delay = 40
                m0.wack_delay = 30
                read_x = cocotb.start_soon(m1.load(x))
                while not (m0.snoop_busy and m0.snoop_line == x):
                    await RisingEdge(env.dut.clk)
                write_x = cocotb.start_soon(m0.write_back(x, variant, awid=3))
                await ClockCycles(env.dut.clk, 200)
                met = [r for r in m0.snoops if r.addr == x and r.write_pending]
                self.expect(met and met[-1].crresp == 0b01000,
                            f"{variant.value} 0x{x:x}: the snoop did not meet the pending write")
                env.mem.hold_writes(0, False)
                env.mem.hold_writes(1, False)
                await write_y
                env.ref.lite_write(y, payload, FULL_STRB, start, now())
                await write_x
                await read_x
                m0.cr_delay = m0.wack_delay = 0
                self.expect(m1.cache.holds(x), f"M1 got no copy of 0x{x:x}")
                if variant == Txn.WRITE_BACK:
                    self.expect(not m0.cache.holds(x), "writer kept the line after WriteBack")
                await env.check_quiescent()
                self.log(f"{variant.value} against a ReadShared snoop, slice {slice_index} done")


@pyuvm.test()
class WriteEvictSnoopTest(ZciTest):
    """Snoops of four types meet a pending WriteEvict, which leaves the writer invalid and memory as it was."""

    cr_delay = 40
    snoop_limit = 2000

    async def request(self, reader, txn, x):
        """Issue the snooping request and return (resp, data or None, RRESP[3:2] or None)."""
        if reader.port >= len(self.masters):
            if txn == Txn.READ_ONCE:
                resp, data, _, _ = await reader.read(x, LINE_BYTES, txn)
                return resp, data, None
            beats, _, _ = await reader.raw_read(x, txn)
            resp = max((beat[1] & 3 for beat in beats), default=None)
            if resp == RESP_OKAY:
                self.env.ref.maintenance(reader.port, x, txn, beats[-1][1], now())
            return resp, None, None
        data = await reader.load(x, txn)
        return (RESP_OKAY if data is not None else None), data, reader.cache.state(x)

    async def cr_times(self, port, times):
        """Note the cycle of every CR handshake at the port."""
        valid, ready = getattr(self.env.dut, f"ace{port}_crvalid"), getattr(self.env.dut, f"ace{port}_crready")
        while True:
            await RisingEdge(self.env.dut.clk)
            await ReadOnly()
            if int(valid.value) and int(ready.value):
                times.append(now())

    async def body(self):
        env = self.env
        writer, reader = self.masters[0], self.masters[1]
        cases = [(reader, Txn.READ_SHARED), (reader, Txn.READ_UNIQUE), (env.lite[0], Txn.READ_ONCE),
                 (env.lite[1], Txn.CLEAN_INVALID)]
        cr_seen = []
        cocotb.start_soon(self.cr_times(writer.port, cr_seen))
        number = 0
        for slice_index in range(2):
            for requester, txn in cases:
                number += 1
                x = self.line(slice_index, 80 + number, set_index=0x48)
                what = f"port {requester.port} {txn.value} of 0x{x:x} against M0's pending WriteEvict"

                # Leave the line UniqueClean in the writer alone
                await writer.load(x)
                self.expect(writer.cache.state(x) == State.UC,
                            f"{what}: writer holds {writer.cache.state(x).value}, expected UC")
                value = env.ref.value(x)
                mark = now()

                # Start the WriteEvict while the snoop waits for the writer's CR
                writer.cr_delay = self.cr_delay
                request = cocotb.start_soon(self.request(requester, txn, x))
                for _ in range(self.snoop_limit):
                    if writer.snoop_busy and writer.snoop_line == x:
                        break
                    await RisingEdge(env.dut.clk)
                self.expect(writer.snoop_busy and writer.snoop_line == x, f"{what}: the writer was never snooped")
                evict = cocotb.start_soon(writer.write_back(x, Txn.WRITE_EVICT))
                resp, data, state = await request
                write = await evict
                writer.cr_delay = 0
                await env.quiesce()

                # Check the write-pending answer, and that the B came after its CR
                records = [r for r in writer.snoops if r.addr == x and r.t_ac >= mark]
                self.expect(len(records) == 1 and records[0].write_pending and records[0].crresp == CR_IS_SHARED
                            and not records[0].has_data,
                            f"{what}: expected one write-pending answer IsShared without data, records {records}")
                cr = [cycle for cycle in cr_seen if cycle >= mark]
                self.expect(write is not None and write.bresp == RESP_OKAY,
                            f"{what}: WriteEvict BRESP {None if write is None else write.bresp}")
                self.expect(write is not None and cr and write.t_b > cr[0],
                            f"{what}: WriteEvict B at {None if write is None else write.t_b}, CR at {cr[:1]}")
                self.expect(not writer.cache.holds(x), f"{what}: the writer still holds the line")

                # Check the request against memory, which the WriteEvict left unchanged
                self.expect(resp == RESP_OKAY, f"{what}: response {resp}, expected OKAY")
                if txn == Txn.READ_ONCE:
                    self.expect(data == value, f"{what}: ReadOnce returned stale data")
                if requester is reader:
                    self.expect(state == State.UC, f"{what}: reader holds {state.value}, expected UC, because "
                                f"no other holder is kept")
                self.expect(env.mem.line(x) == value, f"{what}: memory changed")

                # Check that only a filling reader is left in the filter, owner-unique
                entry = env.read_filter(x)
                if requester is reader:
                    self.expect(entry is not None and entry.presence == {reader.port} and entry.owner_unique
                                and not entry.poison, f"{what}: filter entry {entry}, expected M1 alone and "
                                f"owner-unique")
                else:
                    self.expect(entry is None or not (entry.presence or entry.poison),
                                f"{what}: filter entry {entry}, expected no holder")
                await env.check_quiescent([x])
                self.log(f"{what}: done")


@pyuvm.test()
class WriteCleanOpenBTest(ZciTest):
    """Snoops meet a WriteClean whose memory write is done but whose B is still held by the writer."""

    async def body(self):
        env = self.env
        self.env.scoreboard.lifetime_limit = 5000
        writer, reader = self.masters[3], self.masters[2]
        for slice_index in range(2):
            for with_read_once in (False, True):
                x = self.line(slice_index, 100 + with_read_once, set_index=0x4A)
                await writer.store(x, self.rng.randbytes(64))

                # Hold the writer's BREADY so the WriteClean stays open after its memory write
                writer.b.pause = True
                clean = cocotb.start_soon(writer.write_back(x, Txn.WRITE_CLEAN))
                await ClockCycles(env.dut.clk, 150)
                if with_read_once:
                    resp, data, _, _ = await env.lite[0].read(x, LINE_BYTES, Txn.READ_ONCE)
                    self.expect(resp == RESP_OKAY and data == env.ref.value(x),
                                f"ReadOnce of 0x{x:x} against the open WriteClean returned {resp} or stale data")
                read = cocotb.start_soon(reader.load(x))
                await ClockCycles(env.dut.clk, 150)
                writer.b.pause = False
                await clean
                await read
                met = [r for r in writer.snoops if r.addr == x and r.write_pending]
                self.log(f"slice {slice_index}, ReadOnce first {with_read_once}: {len(met)} snoop(s) met the "
                         f"open WriteClean")
                self.expect(reader.cache.holds(x), f"reader got no copy of 0x{x:x}")
                self.expect(writer.cache.state(x) == State.SC,
                            f"writer left in {writer.cache.state(x).value}, expected SC")


@pyuvm.test()
class HeldMemoryWriteTest(ZciTest):
    """A dirty line shared while memory writes are held; a later ReadNoSnoop must see the new data."""

    async def body(self):
        env = self.env
        for slice_index in range(2):
            for keep in (True, False):
                owner, reader = self.masters[0], self.masters[2]
                x = self.line(slice_index, 70 + keep, set_index=0x44)
                owner.cache.policy = SnoopPolicy(keep_on_share=1.0 if keep else 0.0, pass_dirty=0.0)
                await owner.store(x, self.rng.randbytes(64))

                env.mem.hold_writes(slice_index, True)
                load = cocotb.start_soon(reader.load(x))
                for _ in range(300):
                    if load.done():
                        break
                    await RisingEdge(env.dut.clk)
                early = load.done()
                await ClockCycles(env.dut.clk, 5)
                read = cocotb.start_soon(env.lite[slice_index].read(x, LINE_BYTES, Txn.READ_NO_SNOOP))
                await ClockCycles(env.dut.clk, 200)
                env.mem.hold_writes(slice_index, False)
                await load
                resp, data, _, _ = await read
                self.expect(reader.cache.holds(x), "reader got no copy")
                self.expect(resp == RESP_OKAY and data == env.ref.value(x),
                            f"ReadNoSnoop after the shared dirty hit on 0x{x:x} returned old memory data "
                            f"(owner {'kept' if keep else 'dropped'} its copy)")
                if not early:
                    self.log("the ReadShared data waited for the held memory write, so the read was not after RACK")
                self.log(f"held memory write, slice {slice_index}, owner keeps {keep}: done")


# Latency
class Probe:
    """Cycle-accurate handshake times at the ports, sampled after every rising edge."""

    def __init__(self, dut):
        self.dut = dut
        self.events = []
        self.task = cocotb.start_soon(self.run())

    def bit(self, name, index=None):
        value = int(getattr(self.dut, name).value)
        return value >> index & 1 if index is not None else value

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = now()
            for port in range(4):
                p = f"ace{port}_"
                if self.bit(p + "arvalid") and self.bit(p + "arready"):
                    self.events.append((cycle, f"ace{port}.ar"))
                if self.bit(p + "rvalid"):
                    self.events.append((cycle, f"ace{port}.rvalid"))
                if self.bit(p + "acvalid") and self.bit(p + "acready"):
                    self.events.append((cycle, f"ace{port}.ac"))
                if self.bit(p + "crvalid") and self.bit(p + "crready"):
                    self.events.append((cycle, f"ace{port}.cr"))
                if self.bit(p + "cdvalid") and self.bit(p + "cdready"):
                    self.events.append((cycle, f"ace{port}.cd"))
            for s in range(2):
                if self.bit("mem_arvalid", s) and self.bit("mem_arready", s):
                    self.events.append((cycle, f"mem{s}.ar"))
                if self.bit("mem_rvalid", s):
                    self.events.append((cycle, f"mem{s}.rvalid"))

    def first(self, name, after):
        return next((cycle for cycle, event in self.events if event == name and cycle >= after), None)


@pyuvm.test()
class LatencyTest(ZciTest):
    """Miss and dirty-hit latency on an idle fabric against the targets."""

    async def body(self):
        env = self.env
        probe = Probe(env.dut)
        results = []
        for slice_index in range(2):
            for port in range(4):
                requester = self.masters[port]
                other = self.masters[(port + 2) % 4]

                # Measure a miss
                addr = self.line(slice_index, 80 + port, set_index=0x48)
                mark = now()
                await requester.load(addr)
                await ClockCycles(env.dut.clk, 20)
                t_ar = probe.first(f"ace{port}.ar", mark)
                t_r = probe.first(f"ace{port}.rvalid", t_ar or mark)
                t_mar = probe.first(f"mem{slice_index}.ar", t_ar or mark)
                t_mr = probe.first(f"mem{slice_index}.rvalid", t_mar or mark)
                if None in (t_ar, t_r, t_mar, t_mr):
                    self.expect(False, f"miss on port {port}, slice {slice_index}: a handshake was not seen")
                    continue
                memory = t_mr - t_mar
                miss = t_r - t_ar
                results.append(("miss", port, slice_index, miss, memory, MISS_TARGET + memory))

                # Measure a dirty hit in another cluster
                addr = self.line(slice_index, 90 + port, set_index=0x49)
                await other.store(addr, self.rng.randbytes(8))
                other.cr_delay, other.cd_delay = 3, 5
                await ClockCycles(env.dut.clk, 20)
                mark = now()
                await requester.load(addr)
                await ClockCycles(env.dut.clk, 20)
                other.cr_delay = other.cd_delay = 0
                t_ar = probe.first(f"ace{port}.ar", mark)
                t_r = probe.first(f"ace{port}.rvalid", t_ar or mark)
                t_ac = probe.first(f"ace{other.port}.ac", t_ar or mark)
                t_cr = probe.first(f"ace{other.port}.cr", t_ac or mark)
                t_cd = probe.first(f"ace{other.port}.cd", t_ac or mark)
                if None in (t_ar, t_r, t_ac, t_cr, t_cd):
                    self.expect(False, f"dirty hit on port {port}, slice {slice_index}: a handshake was not seen")
                    continue
                snooped = max(t_cr, t_cd) - t_ac
                hit = t_r - t_ar
                results.append(("dirty hit", port, slice_index, hit, snooped, DIRTY_HIT_TARGET + snooped))
        probe.task.cancel()

        self.log("latency      port slice  cycles  L or d  limit")
        for kind, port, slice_index, measured, extra, limit in results:
            self.log(f"{kind:<12} {port:>4} {slice_index:>5} {measured:>7} {extra:>7} {limit:>6}")
            self.expect(measured <= limit, f"{kind} latency on port {port}, slice {slice_index}: {measured} "
                        f"cycles, limit {limit}")
