"""Top-level exclusive access tests"""

import sys
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Event
from cocotbext.axi.axi_channels import AxiARTransaction

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV / "model"))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from ace_cache import State  # noqa: E402
from ace_defs import (  # noqa: E402
    BEAT_BYTES, CHAN_AR, CHAN_AW, LINE_BYTES, READ_ENCODING, RESP_DECERR, RESP_EXOKAY, RESP_OKAY, RESP_SLVERR,
    SYN_LOCK_NOT_ALLOWED, SYN_NOT_SUPPORTED, SYN_POISON_READ, Snoop, Txn, line_of,
)
from ace_master import BURST_INCR, BURST_WRAP  # noqa: E402
from ref_model import merge, random_line  # noqa: E402
from tb_top import ZciTest  # noqa: E402
from zci_env import now  # noqa: E402

# Keep ACE-Lite exclusive IDs at 0x80 and above, because the port's AXI master takes only lower read IDs
# once raw reads are in use
EXCL_ID = 0x80
RELEASE_LIMIT = 40000


def patched(value, offset, data):
    """Line value with bytes replaced from offset."""
    return merge(value, bytes(offset) + data + bytes(LINE_BYTES - offset - len(data)),
                 ((1 << len(data)) - 1) << offset)


async def lite_exclusive_read(env, lite, addr, ident, txn=Txn.READ_NO_SNOOP, nbytes=LINE_BYTES, check=True,
                              burst=BURST_INCR):
    """One exclusive AR of 16-byte beats from a 16-byte aligned address; returns (resps, data, start, end).

    With check set, the reference model takes the monitor, and every beat must be EXOKAY with data the
    line held during the read.
    """
    beats = (nbytes + BEAT_BYTES - 1) // BEAT_BYTES
    lite.raw_used = True
    op = {"beats": [], "done": Event()}
    lite.raw_reads.setdefault(ident, []).append(op)
    lite.serial += 1
    key = lite.serial
    start = now()
    lite.open[key] = (start, f"exclusive {txn.value} 0x{addr:x}")
    await lite.master.read_if.ar_channel.send(AxiARTransaction(
        arid=ident, araddr=addr, arlen=beats - 1, arsize=4, arburst=burst, arlock=1, arcache=0b0011, arprot=0,
        arqos=0, arregion=0, aruser=lite.read_user(READ_ENCODING[txn])))
    await op["done"].wait()
    lite.open.pop(key, None)
    end = now()
    resps = [resp for _, resp, _ in op["beats"]]
    data = b"".join(value.to_bytes(BEAT_BYTES, "little") for value, _, _ in op["beats"])
    if burst == BURST_WRAP:
        data = data[LINE_BYTES - addr % LINE_BYTES:] + data[:LINE_BYTES - addr % LINE_BYTES]
        addr = line_of(addr)
    if check:
        env.ref.exclusive_read(lite.port, ident, addr, txn, resps)
        if len(resps) != beats:
            env.ref.error(f"port {lite.port} exclusive {txn.value} 0x{addr:x} got {len(resps)} beats, "
                          f"expected {beats}")
        elif not env.ref.read_window(addr, data, start, end):
            env.ref.error(f"port {lite.port} exclusive {txn.value} 0x{addr:x} returned a value the line did "
                          f"not hold between cycles {start} and {end}")
    return resps, data, start, end


async def lite_exclusive_write(env, lite, addr, ident, data, txn=Txn.WRITE_NO_SNOOP, check=True):
    """One exclusive write inside a line; returns (BRESP, performed) with performed as the model takes it."""
    resp, start, end = await lite.write(addr, data, txn, awid=ident, lock=True)
    performed = None
    if check:
        performed = env.ref.exclusive_write(lite.port, ident, addr, txn, data, resp, start, end)
    return resp, performed


async def lite_exclusive_pair(env, lite, addr, ident, data, read_txn=Txn.READ_NO_SNOOP,
                              write_txn=Txn.WRITE_NO_SNOOP, strict=True):
    """Exclusive read then exclusive write of the same port, ID and line; returns the write's BRESP.

    strict predicts the outcome from the model's monitors. Without it, as in random traffic where
    other writers race the pair, either EXOKAY or OKAY is accepted, an EXOKAY write is recorded as
    performed and an OKAY write as not performed.
    """
    if strict:
        await lite_exclusive_read(env, lite, addr, ident, read_txn)
        resp, _ = await lite_exclusive_write(env, lite, addr, ident, data, write_txn)
        return resp

    # Accept either outcome and record only a passing write
    resps, data_read, start, end = await lite_exclusive_read(env, lite, addr, ident, read_txn, check=False)
    if any(r != RESP_EXOKAY for r in resps) or not env.ref.read_window(addr, data_read, start, end):
        env.ref.error(f"port {lite.port} exclusive {read_txn.value} 0x{addr:x}: RRESP {resps} or stale data")
    key = line_of(addr)
    offset = addr - key
    strb = ((1 << len(data)) - 1) << offset
    full_data = bytes(offset) + data + bytes(LINE_BYTES - offset - len(data))
    pending = env.ref.begin_unique_write(lite.port, key, write_txn, full_data, strb, now()) \
        if write_txn == Txn.WRITE_UNIQUE else None
    resp, start, end = await lite.write(addr, data, write_txn, awid=ident, lock=True)
    if resp not in (RESP_EXOKAY, RESP_OKAY):
        env.ref.error(f"port {lite.port} exclusive {write_txn.value} 0x{addr:x} got BRESP {resp}")
    if pending is not None:
        if resp == RESP_EXOKAY:
            env.ref.end_unique_write(key, pending, RESP_OKAY, end, strict=False)
        elif pending in env.ref.pending.get(key, []):
            env.ref.pending[key].remove(pending)
    elif resp == RESP_EXOKAY:
        env.ref.lite_write(key, full_data, strb, start, end)
    return resp


class ExclusiveTest(ZciTest):
    """Helpers shared by the exclusive tests."""

    async def check_syndrome(self, port, code, chan, ident, addr, what):
        entries = await self.env.regs.syndromes()
        match = [e for e in entries if e["code"] == code and e["port"] == port and e["chan"] == chan
                 and e["id"] == ident and e["addr"] == addr]
        self.expect(len(match) == 1 and len(entries) == 1,
                    f"{what}: expected exactly one syndrome code {code} port {port} chan {chan} id 0x{ident:x} "
                    f"addr 0x{addr:x}, log holds {entries}")

    def initial(self, addr):
        return random_line(self.env.seed, line_of(addr))

    def expect_memory(self, addr, value, what):
        seen = self.env.mem.line(addr)
        self.expect(seen == value, f"{what}: memory of 0x{line_of(addr):x} is {seen.hex()}, expected {value.hex()}")

    def snoops_of(self, master, addr, since):
        return [record.snoop for record in master.snoops if line_of(record.addr) == line_of(addr)
                and record.t_ac >= since]


# Exclusive CleanUnique race
@pyuvm.test()
class ExclusiveRaceTest(ExclusiveTest):
    """Two clusters holding a line Shared race exclusive CleanUniques; the loser reads again and stores last."""

    async def race(self, first, second, addr, fill):
        env = self.env
        masters = [self.masters[first], self.masters[second]]
        offsets = [0, 8]
        payloads = [self.rng.randbytes(16), self.rng.randbytes(16)]

        # Load the line exclusive in both clusters
        for master in masters:
            op = await master.exclusive_load(addr, fill)
            self.expect(op is not None and all(r & 3 == RESP_EXOKAY for _, r in op.beats),
                        f"M{master.port} exclusive {fill.value} 0x{addr:x} did not return EXOKAY")
        await ClockCycles(env.dut.clk, 10)
        states = [master.cache.state(addr) for master in masters]
        self.expect(states == [State.SC, State.SC], f"0x{addr:x} held {states} before the race, expected SC")

        # Race the exclusive stores
        start = now()
        tasks = [cocotb.start_soon(master.exclusive_store(addr + offset, payload, fill))
                 for master, offset, payload in zip(masters, offsets, payloads)]
        steps = [await task for task in tasks]
        self.log(f"race on 0x{addr:x}: M{first} {self.describe(steps[0])}, M{second} {self.describe(steps[1])}")

        # Check that exactly one first CleanUnique passed
        firsts = [step[0] for step in steps]
        passed = [index for index, (txn, resp) in enumerate(firsts)
                  if txn == Txn.CLEAN_UNIQUE and resp & 3 == RESP_EXOKAY]
        failed = [index for index, (txn, resp) in enumerate(firsts)
                  if txn == Txn.CLEAN_UNIQUE and resp == RESP_OKAY]
        if len(passed) != 1 or len(failed) != 1:
            self.expect(False, f"race on 0x{addr:x}: first CleanUniques returned {firsts}, expected one EXOKAY "
                        f"and one OKAY")
            return
        winner, loser = passed[0], failed[0]

        # Check the winner's single pass and the loser's retry
        self.expect(len(steps[winner]) == 1, f"winner M{masters[winner].port} took {steps[winner]}")
        retry = steps[loser][1:]
        self.expect(len(retry) == 2 and retry[0][0] == fill and retry[0][1] & 3 == RESP_EXOKAY
                    and retry[1] == (Txn.CLEAN_UNIQUE, retry[1][1]) and retry[1][1] & 3 == RESP_EXOKAY,
                    f"loser M{masters[loser].port} retried with {retry}, expected exclusive {fill.value} "
                    f"then an exclusive CleanUnique, both EXOKAY")

        # Check that the failing CleanUnique snooped nobody
        seen = self.snoops_of(masters[winner], addr, start)
        expected = [Snoop.READ_CLEAN if fill == Txn.READ_CLEAN else Snoop.READ_SHARED, Snoop.CLEAN_INVALID]
        self.expect(seen == expected, f"winner M{masters[winner].port} saw snoops {seen} after the race, "
                    f"expected {expected} from the loser's retry only")

        # Read both stores back from a third cluster, the loser's last
        value = self.initial(addr)
        for index in (winner, loser):
            value = patched(value, offsets[index], payloads[index])
        reader = self.masters[({0, 1, 2, 3} - {first, second}).pop()]
        data = await reader.load(addr)
        self.expect(data == value, f"0x{addr:x} reads {None if data is None else data.hex()} after the race, "
                    f"expected {value.hex()}")
        self.expect(env.ref.value(addr) == value, f"model value of 0x{addr:x} disagrees with the stores")
        for master in masters + [reader]:
            await master.evict(addr)
        self.expect_memory(addr, value, f"race on 0x{addr:x}")

    @staticmethod
    def describe(steps):
        return ", ".join("store" if txn is None else f"{txn.value} {resp & 3}" for txn, resp in steps)

    async def body(self):
        cases = [(0, 1, 0, Txn.READ_SHARED), (2, 3, 1, Txn.READ_CLEAN), (1, 3, 0, Txn.READ_CLEAN),
                 (2, 0, 1, Txn.READ_SHARED)]
        for number, (first, second, slice_index, fill) in enumerate(cases):
            await self.race(first, second, self.line(slice_index, number, set_index=0x51), fill)

        # Race once more with no retry, so the failing CleanUnique is seen in the filter
        addr = self.line(0, 10, set_index=0x51)
        pair = [self.masters[1], self.masters[2]]
        for master in pair:
            await master.exclusive_load(addr)
        await ClockCycles(self.env.dut.clk, 10)
        tasks = [cocotb.start_soon(master.exclusive_store(addr + 16 * index, self.rng.randbytes(4), attempts=1))
                 for index, master in enumerate(pair)]
        steps = [await task for task in tasks]
        passed = [master.port for master, step in zip(pair, steps)
                  if step[0][0] == Txn.CLEAN_UNIQUE and step[0][1] & 3 == RESP_EXOKAY]
        await ClockCycles(self.env.dut.clk, 20)
        entry = self.env.read_filter(addr)
        self.expect(len(passed) == 1 and entry is not None and entry.presence == set(passed) and entry.owner_unique,
                    f"after a race with no retry on 0x{addr:x} ({steps}), the filter holds {entry}, expected only "
                    f"the winner {passed} as owner-unique")

        # Store to an unshared line without a CleanUnique
        addr = self.line(1, 9, set_index=0x51)
        steps = await self.masters[3].exclusive_store(addr + 4, b"\x5A" * 4)
        self.expect([txn for txn, _ in steps] == [Txn.READ_SHARED, None] and steps[0][1] & 3 == RESP_EXOKAY,
                    f"M3 exclusive store to an unshared line took {steps}")
        await self.masters[3].evict(addr)
        self.expect_memory(addr, patched(self.initial(addr), 4, b"\x5A" * 4), "unshared exclusive store")


# ACE-Lite exclusive pairs
@pyuvm.test()
class LiteExclusivePairTest(ExclusiveTest):
    """ACE-Lite exclusive pairs pass undisturbed and fail, writing nothing, after a cluster's store."""

    async def undisturbed(self, lite, addr, ident, read_txn, write_txn, offset, size, holder=None):
        env = self.env
        data = self.rng.randbytes(size)
        before = env.ref.value(addr)
        resps, _, _, _ = await lite_exclusive_read(env, lite, addr, ident, read_txn)
        resp, _ = await lite_exclusive_write(env, lite, addr + offset, ident, data, write_txn)
        what = f"port {lite.port} {read_txn.value} and {write_txn.value} pair on 0x{addr:x}"
        self.expect(all(r == RESP_EXOKAY for r in resps) and resp == RESP_EXOKAY,
                    f"{what}: RRESP {resps}, BRESP {resp}, expected EXOKAY")
        self.expect_memory(addr, patched(before, offset, data), what)
        if holder is not None:
            self.expect(not holder.cache.holds(addr), f"{what}: M{holder.port} kept its copy")

    async def broken(self, lite, addr, ident, read_txn, write_txn, master):
        env = self.env
        memory = env.mem.line(addr)
        resps, _, _, _ = await lite_exclusive_read(env, lite, addr, ident, read_txn)

        # Store from the cluster, which takes the line unique
        store = self.rng.randbytes(8)
        await master.store(addr + 24, store)
        self.expect(master.cache.state(addr) == State.UD, f"M{master.port} holds 0x{addr:x} "
                    f"{master.cache.state(addr).value} after its store")
        start = now()
        resp, performed = await lite_exclusive_write(env, lite, addr, ident, self.rng.randbytes(LINE_BYTES),
                                                     write_txn)
        what = f"port {lite.port} {read_txn.value} and {write_txn.value} pair on 0x{addr:x} broken by M{master.port}"
        self.expect(all(r == RESP_EXOKAY for r in resps) and resp == RESP_OKAY,
                    f"{what}: RRESP {resps}, BRESP {resp}, expected EXOKAY then OKAY")
        self.expect(performed is False, f"{what}: the model took the write as performed")

        # Check that the failing write wrote and snooped nothing
        await ClockCycles(env.dut.clk, 50)
        self.expect_memory(addr, memory, f"{what}, after the failing write")
        self.expect(not self.snoops_of(master, addr, start) and master.cache.state(addr) == State.UD,
                    f"{what}: the failing write snooped M{master.port}")

        # Write the cluster's value back
        await master.evict(addr)
        self.expect_memory(addr, patched(memory, 24, store), f"{what}, after the WriteBack")

    async def body(self):
        env = self.env
        for lite in env.lite:
            master = self.masters[lite.index]
            other = self.masters[(lite.index + 1) % 4]
            for slice_index in range(2):
                base = 8 * lite.index + 4 * slice_index
                ident = EXCL_ID + 2 * lite.index + slice_index
                lines = [self.line(slice_index, base + k, set_index=0x52) for k in range(4)]

                # Run undisturbed pairs, one against a cluster's shared copy
                await self.undisturbed(lite, lines[0], ident, Txn.READ_NO_SNOOP, Txn.WRITE_NO_SNOOP, 0, LINE_BYTES)
                await other.load(lines[1])
                await self.undisturbed(lite, lines[1], ident, Txn.READ_ONCE, Txn.WRITE_UNIQUE, 32, 16,
                                       holder=other)

                # Break pairs with a cluster's store
                await self.broken(lite, lines[2], ident, Txn.READ_NO_SNOOP, Txn.WRITE_NO_SNOOP, master)
                await self.broken(lite, lines[3], ident, Txn.READ_ONCE, Txn.WRITE_UNIQUE, master)
            self.log(f"ACE-Lite port {lite.port} exclusive pairs done")


# Monitors all in use
@pyuvm.test()
class MonitorReplacementTest(ExclusiveTest):
    """A fifth exclusive read of a port replaces its oldest monitor in the slice and no other port's."""

    async def body(self):
        env = self.env
        owner, bystander = env.lite[0], env.lite[1]
        lines = [self.line(0, number, set_index=0x53) for number in range(8)]
        far = self.line(1, 0, set_index=0x53)

        # Fill the bystander's four monitors, one on the owner's first line
        for index, addr in enumerate([lines[0]] + lines[5:8]):
            await lite_exclusive_read(env, bystander, addr, EXCL_ID + index)

        # Set one owner monitor in slice 1 and five in slice 0
        await lite_exclusive_read(env, owner, far, EXCL_ID + 9)
        for index in range(5):
            await lite_exclusive_read(env, owner, lines[index], EXCL_ID + index, nbytes=16)

        # Write the oldest, which must fail and write nothing
        memory = env.mem.line(lines[0])
        resp, _ = await lite_exclusive_write(env, owner, lines[0], EXCL_ID, self.rng.randbytes(LINE_BYTES))
        self.expect(resp == RESP_OKAY, f"write of the replaced monitor got BRESP {resp}, expected OKAY")
        self.expect_memory(lines[0], memory, "write of the replaced monitor")

        # Write the bystander's lines, which must pass
        for index, addr in enumerate([lines[0]] + lines[5:8]):
            data = self.rng.randbytes(LINE_BYTES)
            resp, _ = await lite_exclusive_write(env, bystander, addr, EXCL_ID + index, data)
            self.expect(resp == RESP_EXOKAY, f"bystander write 0x{addr:x} got BRESP {resp}, expected EXOKAY")
            self.expect_memory(addr, data, f"bystander write 0x{addr:x}")

        # Write the owner's four later lines and its slice 1 line
        for index in range(1, 5):
            before = env.mem.line(lines[index])
            data = self.rng.randbytes(16)
            resp, _ = await lite_exclusive_write(env, owner, lines[index] + 16, EXCL_ID + index, data)
            self.expect(resp == RESP_EXOKAY, f"owner write {index} got BRESP {resp}, expected EXOKAY")
            self.expect_memory(lines[index], patched(before, 16, data), f"owner write {index}")
        resp, _ = await lite_exclusive_write(env, owner, far, EXCL_ID + 9, self.rng.randbytes(LINE_BYTES))
        self.expect(resp == RESP_EXOKAY, f"owner write in slice 1 got BRESP {resp}, expected EXOKAY")


# Exclusives over two lines
@pyuvm.test()
class ExclusiveCrossLineTest(ExclusiveTest):
    """Exclusives over two lines get SLVERR and NOT_SUPPORTED, set no monitor and write nothing."""

    async def body(self):
        env = self.env
        lite = env.lite[2]
        master = self.masters[1]
        lines = [self.line(0, number, set_index=0x54) for number in range(6)]
        await env.regs.syndromes()

        # Read two lines, and two beats across a line end, from ACE-Lite
        for addr, nbytes, ident in ((lines[0], 2 * LINE_BYTES, 0x90), (lines[0] + 48, 32, 0x91)):
            resps, _, _, _ = await lite_exclusive_read(env, lite, addr, ident, nbytes=nbytes, check=False)
            what = f"port {lite.port} exclusive ReadNoSnoop of {nbytes} bytes at 0x{addr:x}"
            self.expect(resps == [RESP_SLVERR] * (nbytes // BEAT_BYTES), f"{what}: RRESP {resps}")
            await self.check_syndrome(lite.port, SYN_NOT_SUPPORTED, CHAN_AR, ident, addr, what)

        # Read eight beats wrapping over two lines
        resps, _, _, _ = await lite_exclusive_read(env, lite, lines[2] + 16, 0x95, nbytes=2 * LINE_BYTES,
                                                   check=False, burst=BURST_WRAP)
        self.expect(resps == [RESP_SLVERR] * 8, f"exclusive WRAP read over two lines got RRESP {resps}")
        await self.check_syndrome(lite.port, SYN_NOT_SUPPORTED, CHAN_AR, 0x95, lines[2] + 16,
                                  "exclusive WRAP read over two lines")

        # Check that neither read set a monitor
        memory = env.mem.line(lines[0])
        resp, _ = await lite_exclusive_write(env, lite, lines[0], 0x90, self.rng.randbytes(LINE_BYTES))
        self.expect(resp == RESP_OKAY, f"write after the refused read got BRESP {resp}, expected OKAY")
        self.expect_memory(lines[0], memory, "write after the refused read")

        # Write over two lines from ACE-Lite
        before = [env.mem.line(lines[2]), env.mem.line(lines[2] + LINE_BYTES)]
        resp, _, _ = await lite.write(lines[2] + 32, self.rng.randbytes(64), Txn.WRITE_NO_SNOOP, awid=0x92,
                                      lock=True)
        self.expect(resp == RESP_SLVERR, f"port {lite.port} exclusive write over two lines got BRESP {resp}")
        await ClockCycles(env.dut.clk, 50)
        self.expect([env.mem.line(lines[2]), env.mem.line(lines[2] + LINE_BYTES)] == before,
                    "write over two lines reached memory")
        await self.check_syndrome(lite.port, SYN_NOT_SUPPORTED, CHAN_AW, 0x92, lines[2] + 32,
                                  "ACE-Lite exclusive write over two lines")

        # Read and write over two lines from ACE
        op = await master.read(lines[4], Txn.READ_NO_SNOOP, arid=5, length=7, lock=1)
        self.expect([r & 3 for _, r in op.beats] == [RESP_SLVERR] * 8, f"M1 exclusive read over two lines got "
                    f"RRESP {[r & 3 for _, r in op.beats]}")
        await self.check_syndrome(1, SYN_NOT_SUPPORTED, CHAN_AR, 5, lines[4], "ACE exclusive read over two lines")
        before = [env.mem.line(lines[4]), env.mem.line(lines[4] + LINE_BYTES)]
        op = await master.write(lines[4], Txn.WRITE_NO_SNOOP, self.rng.randbytes(2 * LINE_BYTES), awid=6,
                                length=7, lock=1)
        self.expect(op.bresp == RESP_SLVERR, f"M1 exclusive write over two lines got BRESP {op.bresp}")
        await ClockCycles(env.dut.clk, 50)
        self.expect([env.mem.line(lines[4]), env.mem.line(lines[4] + LINE_BYTES)] == before,
                    "M1 write over two lines reached memory")
        await self.check_syndrome(1, SYN_NOT_SUPPORTED, CHAN_AW, 6, lines[4], "ACE exclusive write over two lines")

        # Send AxLOCK on types without exclusives
        op = await master.read(lines[5], Txn.READ_UNIQUE, arid=7, lock=1)
        self.expect([r & 3 for _, r in op.beats] == [RESP_DECERR] * 4, "M1 exclusive ReadUnique not DECERR")
        await self.check_syndrome(1, SYN_LOCK_NOT_ALLOWED, CHAN_AR, 7, lines[5], "ACE exclusive ReadUnique")
        resp, _, _ = await lite.write(lines[5], self.rng.randbytes(LINE_BYTES), Txn.WRITE_LINE_UNIQUE, awid=0x93,
                                      lock=True)
        self.expect(resp == RESP_DECERR, f"port {lite.port} exclusive WriteLineUnique got BRESP {resp}")
        await self.check_syndrome(lite.port, SYN_LOCK_NOT_ALLOWED, CHAN_AW, 0x93, lines[5],
                                  "ACE-Lite exclusive WriteLineUnique")

        # Run a one-beat read at a line end and an ACE pair inside one line
        resps, _, _, _ = await lite_exclusive_read(env, lite, lines[1] + 48, 0x94, nbytes=16)
        self.expect(resps == [RESP_EXOKAY], f"one-beat exclusive read at a line end got {resps}")
        resps, _, _, _ = await lite_exclusive_read(env, lite, lines[3] + 32, 0x96, burst=BURST_WRAP)
        self.expect(resps == [RESP_EXOKAY] * 4, f"exclusive WRAP read inside a line got {resps}")
        await self.ace_pair(master, lines[1], 8)
        self.expect(not await env.regs.syndromes(), "a carried exclusive logged a syndrome")

    async def ace_pair(self, master, addr, ident):
        """Exclusive ReadNoSnoop and WriteNoSnoop of one line from an ACE port."""
        env = self.env
        op = await master.read(addr, Txn.READ_NO_SNOOP, arid=ident, lock=1)
        resps = [r & 3 for _, r in op.beats]
        env.ref.exclusive_read(master.port, ident, addr, Txn.READ_NO_SNOOP, resps)
        self.expect(op.line_data() == env.ref.value(addr), f"M{master.port} exclusive ReadNoSnoop data wrong")
        data = self.rng.randbytes(LINE_BYTES)
        start = now()
        op = await master.write(addr, Txn.WRITE_NO_SNOOP, data, awid=ident, lock=1)
        env.ref.exclusive_write(master.port, ident, addr, Txn.WRITE_NO_SNOOP, data, op.bresp, start, now())
        self.expect(op.bresp == RESP_EXOKAY, f"M{master.port} exclusive WriteNoSnoop got BRESP {op.bresp}")
        self.expect_memory(addr, data, f"M{master.port} exclusive WriteNoSnoop")


# Exclusive ReadOnce against a unique holder
@pyuvm.test()
class ExclusiveReadOnceTest(ExclusiveTest):
    """An exclusive ReadOnce snoops a UniqueClean holder with ReadShared, so its store needs a CleanUnique."""

    async def body(self):
        env = self.env
        for number, lite in enumerate(env.lite):
            master = self.masters[number]
            master.clean_unique = 1.0
            slice_index = number % 2
            ident = EXCL_ID + number
            for broken in (True, False):
                addr = self.line(slice_index, 2 * number + int(broken), set_index=0x55)
                what = f"port {lite.port} exclusive ReadOnce of 0x{addr:x} held UC by M{master.port}"

                # Load the line unique and clean in the holder
                await master.load(addr)
                self.expect(master.cache.state(addr) == State.UC, f"{what}: M{master.port} holds "
                            f"{master.cache.state(addr).value} before the read, expected UC")

                # Read exclusive from ACE-Lite, which snoops with ReadShared
                start = now()
                await lite_exclusive_read(env, lite, addr, ident, Txn.READ_ONCE)
                seen = self.snoops_of(master, addr, start)
                self.expect(seen == [Snoop.READ_SHARED], f"{what}: snoops {seen}, expected one ReadShared")
                self.expect(master.cache.state(addr) == State.SC, f"{what}: holder left in "
                            f"{master.cache.state(addr).value}, expected SC")
                env.ref.entry(addr).owner_unique = None
                memory = env.mem.line(addr)

                if broken:
                    # Store from the holder through a CleanUnique, which breaks the pair
                    upgrades = len(master.upgrades)
                    store = self.rng.randbytes(8)
                    await master.store(addr + 40, store)
                    self.expect(len(master.upgrades) == upgrades + 1 and master.upgrades[-1].won
                                and master.upgrades[-1].txn == Txn.CLEAN_UNIQUE,
                                f"{what}: the store did not go through one CleanUnique")
                    start = now()
                    resp, _ = await lite_exclusive_write(env, lite, addr, ident, self.rng.randbytes(16),
                                                         Txn.WRITE_UNIQUE)
                    self.expect(resp == RESP_OKAY, f"{what}: WriteUnique after the store got BRESP {resp}, "
                                f"expected OKAY")
                    await ClockCycles(env.dut.clk, 50)
                    self.expect(not self.snoops_of(master, addr, start), f"{what}: the failing write snooped")
                    self.expect_memory(addr, memory, f"{what}, after the failing write")
                    await master.evict(addr)
                    self.expect_memory(addr, patched(memory, 40, store), f"{what}, after the WriteBack")
                else:
                    # Finish the undisturbed pair, which invalidates the holder
                    data = self.rng.randbytes(16)
                    resp, _ = await lite_exclusive_write(env, lite, addr + 16, ident, data, Txn.WRITE_UNIQUE)
                    self.expect(resp == RESP_EXOKAY, f"{what}: undisturbed WriteUnique got BRESP {resp}")
                    self.expect(not master.cache.holds(addr), f"{what}: holder kept its copy")
                    self.expect_memory(addr, patched(memory, 16, data), f"{what}, after the WriteUnique")
            self.log(f"ACE-Lite port {lite.port} exclusive ReadOnce against M{master.port} done")


# Monitor clearing by other requests
FULL_LINE = (1 << LINE_BYTES) - 1


@pyuvm.test()
class MonitorClearTest(ExclusiveTest):
    """Each request type of another port either clears an ACE-Lite port's monitor of the line or leaves it."""

    async def lite_cmo(self, lite, addr, txn):
        beats, _, _ = await lite.raw_read(addr, txn)
        self.env.ref.maintenance(lite.port, addr, txn, beats[-1][1], now())

    async def lite_unique(self, lite, addr, txn, size):
        env = self.env
        data = self.rng.randbytes(size) + bytes(LINE_BYTES - size)
        write = env.ref.begin_unique_write(lite.port, addr, txn, data, (1 << size) - 1, now())
        resp, _, _ = await lite.write(addr, data[:size], txn)
        env.ref.end_unique_write(addr, write, resp, now())

    async def lite_no_snoop(self, lite, addr):
        data = self.rng.randbytes(LINE_BYTES)
        resp, start, end = await lite.write(addr, data)
        self.expect(resp == RESP_OKAY, f"port {lite.port} WriteNoSnoop got BRESP {resp}")
        self.env.ref.lite_write(addr, data, FULL_LINE, start, end)

    def cases(self, cluster, second, lite):
        """(name, set-up before the monitor, request after it, clears) for every request type."""
        rng = self.rng

        async def nothing(addr):
            pass

        async def upgrade(addr, attribute):
            setattr(cluster, attribute, 1.0)
            await cluster.store(addr, rng.randbytes(LINE_BYTES))
            setattr(cluster, attribute, 0.0)

        async def shared(addr):
            await cluster.load(addr)
            await second.load(addr)

        async def unique_clean(addr):
            await cluster.load(addr)

        async def dirty(addr):
            await cluster.store(addr + 8, rng.randbytes(8))

        return [
            ("ReadShared", nothing, lambda addr: cluster.load(addr, Txn.READ_SHARED), True),
            ("ReadClean", nothing, lambda addr: cluster.load(addr, Txn.READ_CLEAN), True),
            ("ReadNotSharedDirty", nothing, lambda addr: cluster.load(addr, Txn.READ_NOT_SHARED_DIRTY), True),
            ("ReadUnique", nothing, lambda addr: cluster.store(addr + 4, rng.randbytes(4)), True),
            ("CleanUnique", shared, lambda addr: upgrade(addr, "clean_unique"), True),
            ("MakeUnique", nothing, lambda addr: upgrade(addr, "make_unique"), True),
            ("MakeInvalid", nothing, lambda addr: self.lite_cmo(lite, addr, Txn.MAKE_INVALID), True),
            ("CleanShared", nothing, lambda addr: self.lite_cmo(lite, addr, Txn.CLEAN_SHARED), False),
            ("CleanInvalid", nothing, lambda addr: self.lite_cmo(lite, addr, Txn.CLEAN_INVALID), False),
            ("ReadOnce", nothing, lambda addr: lite.read(addr, LINE_BYTES, Txn.READ_ONCE), False),
            ("ReadNoSnoop", nothing, lambda addr: lite.read(addr, LINE_BYTES, Txn.READ_NO_SNOOP), False),
            ("WriteEvict", unique_clean, lambda addr: cluster.write_line(addr, Txn.WRITE_EVICT), False),
            ("Evict", shared, lambda addr: cluster.write_line(addr, Txn.EVICT), False),
            ("WriteBack", dirty, lambda addr: cluster.write_line(addr, Txn.WRITE_BACK), True),
            ("WriteClean", dirty, lambda addr: cluster.write_line(addr, Txn.WRITE_CLEAN), True),
            ("WriteNoSnoop", nothing, lambda addr: self.lite_no_snoop(lite, addr), True),
            ("WriteUnique", nothing, lambda addr: self.lite_unique(lite, addr, Txn.WRITE_UNIQUE, 16), True),
            ("WriteLineUnique", nothing,
             lambda addr: self.lite_unique(lite, addr, Txn.WRITE_LINE_UNIQUE, LINE_BYTES), True),
        ]

    async def body(self):
        env = self.env
        for number in range(18):
            cluster, second = self.masters[number % 4], self.masters[(number + 1) % 4]
            owner, other = env.lite[number % 4], env.lite[(number + 2) % 4]
            name, setup, request, clears = self.cases(cluster, second, other)[number]
            addr = self.line(number % 2, number, set_index=0x58)
            ident = EXCL_ID + number

            # Set the monitor between the set-up and the request
            await setup(addr)
            resps, _, _, _ = await lite_exclusive_read(env, owner, addr, ident, check=False)
            env.ref.exclusive_read(owner.port, ident, addr, Txn.READ_NO_SNOOP, resps)
            await request(addr)
            await ClockCycles(env.dut.clk, 10)
            if env.ref.monitors.holds(owner.port, ident, addr) == clears:
                self.expect(False, f"{name}: the model disagrees with the test on the monitor")

            # Write exclusive, which must pass only when the monitor was left
            resp, _ = await lite_exclusive_write(env, owner, addr, ident, self.rng.randbytes(LINE_BYTES),
                                                 Txn.WRITE_UNIQUE)
            expected = RESP_OKAY if clears else RESP_EXOKAY
            self.expect(resp == expected, f"{name} by another port: exclusive write got BRESP {resp}, expected "
                        f"{expected}")
            self.log(f"{name}: monitor {'cleared' if clears else 'kept'} as expected" if resp == expected
                     else f"{name}: wrong outcome")
            for master in (cluster, second):
                await master.evict(addr)


# Monitors across quarantine
@pyuvm.test()
class QuarantineMonitorTest(ExclusiveTest):
    """Quarantine keeps a port's monitors, and an exclusive read that returns an error still sets one."""

    timeout_us = 4000

    async def body(self):
        env = self.env
        cluster, reader, keeper = self.masters[0], env.lite[0], env.lite[1]
        kept, poisoned = self.line(0, 0, set_index=0x57), self.line(1, 0, set_index=0x57)

        # Set a monitor, and leave a dirty owner-unique copy in the cluster
        await lite_exclusive_read(env, keeper, kept, EXCL_ID)
        await cluster.store(poisoned + 8, self.rng.randbytes(8))
        await ClockCycles(env.dut.clk, 10)

        # Quarantine the cluster and the monitor's port, then reset the cluster
        mask = 1 << cluster.port | 1 << keeper.port
        await self.quarantine_ports(mask, 200)
        cluster.flush()

        # Read the poisoned line exclusive, which fails and still sets the monitor
        resps, _, _, _ = await lite_exclusive_read(env, reader, poisoned, EXCL_ID + 1, Txn.READ_ONCE, check=False)
        self.expect(resps == [RESP_SLVERR] * 4, f"exclusive ReadOnce of the poisoned line got {resps}")
        await self.check_syndrome(reader.port, SYN_POISON_READ, CHAN_AR, EXCL_ID + 1, poisoned,
                                  "exclusive ReadOnce of the poisoned line")
        env.ref.monitors.set(reader.port, EXCL_ID + 1, poisoned)
        data = self.rng.randbytes(LINE_BYTES)
        resp, _ = await lite_exclusive_write(env, reader, poisoned, EXCL_ID + 1, data, Txn.WRITE_UNIQUE)
        self.expect(resp == RESP_EXOKAY, f"full-line exclusive WriteUnique after the error read got BRESP {resp}")
        self.expect_memory(poisoned, data, "full-line exclusive WriteUnique of the poisoned line")
        resp, seen, _, _ = await reader.read(poisoned, LINE_BYTES, Txn.READ_ONCE)
        self.expect(resp == RESP_OKAY and seen == data, f"ReadOnce after the full-line write got {resp}")

        # Write from the quarantined port, which is answered locally and leaves the monitor
        memory = env.mem.line(kept)
        resp, _, _ = await keeper.write(kept, self.rng.randbytes(LINE_BYTES), Txn.WRITE_NO_SNOOP, awid=EXCL_ID,
                                        lock=True)
        self.expect(resp == RESP_SLVERR, f"exclusive write from the quarantined port got BRESP {resp}")
        await ClockCycles(env.dut.clk, 50)
        self.expect_memory(kept, memory, "exclusive write from the quarantined port")

        # Release both ports, then finish the kept pair
        taken = await self.release_ports(mask, RELEASE_LIMIT)
        if taken is not None:
            self.log(f"ports 0x{mask:02x} released after {taken} cycles")
        for entry in env.ref.filter.values():
            entry.presence.discard(cluster.port)
        late = self.rng.randbytes(LINE_BYTES)
        resp, _ = await lite_exclusive_write(env, keeper, kept, EXCL_ID, late)
        self.expect(resp == RESP_EXOKAY, f"exclusive write after the release got BRESP {resp}, expected EXOKAY")
        self.expect_memory(kept, late, "exclusive write after the release")
        seen = await cluster.load(poisoned)
        self.expect(seen == data, f"the released cluster read {None if seen is None else seen.hex()} from "
                    f"0x{poisoned:x}, expected {data.hex()}")


# Exclusive counters
COUNTER_ROUNDS = 6
COUNTER_BYTES = 4


def counter_of(data):
    return int.from_bytes(data[:COUNTER_BYTES], "little")


def bumped(data):
    """Counter at the start of data plus one, as the bytes to store."""
    return ((counter_of(data) + 1) % (1 << 8 * COUNTER_BYTES)).to_bytes(COUNTER_BYTES, "little")


@pyuvm.test()
class ExclusiveCounterTest(ExclusiveTest):
    """Clusters and ACE-Lite ports increment counters with exclusives, and no increment is lost or doubled.

    The clusters count on one line, the ACE-Lite ports with ReadNoSnoop and WriteNoSnoop on another, and
    then all eight ports on a third line, the ACE-Lite ports with ReadOnce and WriteUnique.
    """

    async def together(self):
        """Wait until all eight ports have finished their first counter, so that the third one races."""
        self.arrived += 1
        if self.arrived == 8:
            self.all_arrived.set()
        await self.all_arrived.wait()

    async def cluster(self, master, lines, fill, failed):
        for addr in lines:
            if addr == lines[-1]:
                await self.together()
            for _ in range(COUNTER_ROUNDS):
                steps = await master.exclusive_store(addr, bumped, fill, attempts=64)
                failed[addr] += sum(1 for txn, resp in steps if txn == Txn.CLEAN_UNIQUE and resp & 3 == RESP_OKAY)
                last_txn, last_resp = steps[-1]
                self.expect(last_txn is None or (last_txn == Txn.CLEAN_UNIQUE and last_resp & 3 == RESP_EXOKAY),
                            f"M{master.port} counter increment of 0x{addr:x} did not complete: {steps}")
                await ClockCycles(self.env.dut.clk, self.rng.randrange(8))

    async def increment(self, lite, addr, ident, read_txn, write_txn):
        """One exclusive pair that adds one to the counter; returns the write's BRESP."""
        env = self.env
        resps, data, start, end = await lite_exclusive_read(env, lite, addr, ident, read_txn, nbytes=16,
                                                            check=False)
        if resps != [RESP_EXOKAY] or not env.ref.read_window(addr, data, start, end):
            self.expect(False, f"port {lite.port} exclusive {read_txn.value} of counter 0x{addr:x} got {resps}, "
                        f"counter {counter_of(data)}")
        value = bumped(data) + bytes(LINE_BYTES - COUNTER_BYTES)
        strb = (1 << COUNTER_BYTES) - 1
        pending = env.ref.begin_unique_write(lite.port, addr, write_txn, value, strb, now()) \
            if write_txn == Txn.WRITE_UNIQUE else None
        resp, start, end = await lite.write(addr, value[:COUNTER_BYTES], write_txn, awid=ident, lock=True)

        # Record a passing write and forget a failing one
        if resp == RESP_EXOKAY and pending is not None:
            env.ref.end_unique_write(addr, pending, RESP_OKAY, end, strict=False)
        elif resp == RESP_EXOKAY:
            env.ref.lite_write(addr, value, strb, start, end)
        elif pending is not None and pending in env.ref.pending.get(addr, []):
            env.ref.pending[addr].remove(pending)
        self.expect(resp in (RESP_EXOKAY, RESP_OKAY), f"port {lite.port} exclusive {write_txn.value} of counter "
                    f"0x{addr:x} got BRESP {resp}")
        return resp

    async def lite_worker(self, lite, plan, ident, failed):
        for addr, read_txn, write_txn in plan:
            if addr == plan[-1][0]:
                await self.together()
            for _ in range(COUNTER_ROUNDS):
                for _ in range(64):
                    if await self.increment(lite, addr, ident, read_txn, write_txn) == RESP_EXOKAY:
                        break
                    failed[addr] += 1
                else:
                    self.expect(False, f"port {lite.port} increment of 0x{addr:x} failed 64 times")

    async def body(self):
        env = self.env
        shared, private, mixed = (self.line(0, 0, set_index=0x56), self.line(1, 0, set_index=0x56),
                                  self.line(1, 1, set_index=0x56))
        fills = [Txn.READ_SHARED, Txn.READ_CLEAN]
        plan = [(private, Txn.READ_NO_SNOOP, Txn.WRITE_NO_SNOOP), (mixed, Txn.READ_ONCE, Txn.WRITE_UNIQUE)]
        failed = {shared: 0, private: 0, mixed: 0}
        self.arrived = 0
        self.all_arrived = Event()

        # Increment the counters from all eight ports at once
        tasks = [cocotb.start_soon(self.cluster(master, [shared, mixed], fills[master.port % 2], failed))
                 for master in self.masters]
        tasks += [cocotb.start_soon(self.lite_worker(lite, plan, EXCL_ID + lite.index, failed)) for lite in env.lite]
        for task in tasks:
            await task
        self.log(f"failed exclusives while counting: clusters 0x{shared:x} {failed[shared]}, ACE-Lite "
                 f"0x{private:x} {failed[private]}, mixed 0x{mixed:x} {failed[mixed]}")
        self.expect(failed[shared] and failed[private] and failed[mixed],
                    f"a counter saw no failing exclusive, so the test did not race: {failed}")

        # Check that every increment landed exactly once
        for master in self.masters:
            for addr in (shared, mixed):
                await master.evict(addr)
        rounds = {shared: 4 * COUNTER_ROUNDS, private: 4 * COUNTER_ROUNDS, mixed: 8 * COUNTER_ROUNDS}
        for addr, total in rounds.items():
            expected = (counter_of(self.initial(addr)) + total) % (1 << 8 * COUNTER_BYTES)
            seen = counter_of(env.mem.line(addr))
            self.expect(seen == expected, f"counter at 0x{addr:x} is {seen}, expected {expected} after "
                        f"{total} increments")
