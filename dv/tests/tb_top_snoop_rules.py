"""Top-level tests of the snoop answer rules"""

import sys
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV / "model"))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from tb_top_faults import (  # noqa: E402
    LOG_SLACK, POLICY_RESET, REG_POLICY, REG_PORT_FAULTS, REG_QUARANTINE, AcWatch, FaultTest, describe,
)

from ace_cache import State  # noqa: E402
from ace_defs import (  # noqa: E402
    BEAT_BYTES, CHAN_AR, CHAN_CD, CHAN_CR, CR_DATA_TRANSFER, CR_IS_SHARED, CR_PASS_DIRTY, CR_WAS_UNIQUE,
    LINE_BEATS, LINE_BYTES, RESP_OKAY, RESP_SLVERR, SYN_LATE_SNOOP, SYN_POISON_READ, SYN_SNOOP_PROTOCOL,
    SYN_SNOOP_TIMEOUT, Txn, line_address, line_of,
)
from ace_master import SnoopScript  # noqa: E402
from fault_ace import Fault  # noqa: E402
from zci_env import now  # noqa: E402

SETTLE = 200
SCRIPT_LIMIT = 3000
DATA_ANSWER = CR_DATA_TRANSFER | CR_PASS_DIRTY | CR_IS_SHARED | CR_WAS_UNIQUE
KEEP_DIRTY_ANSWER = CR_DATA_TRANSFER | CR_IS_SHARED | CR_WAS_UNIQUE
CLEAN_ANSWER = CR_IS_SHARED | CR_WAS_UNIQUE


def beats_of(line):
    return [int.from_bytes(line[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES], "little") for beat in range(LINE_BEATS)]


class SnoopPins:
    """Handshakes of one ACE port's AC, CR, CD and B, and the first cycle in which each AC, CR, CD beat and AW
    is offered."""

    def __init__(self, dut, port):
        names = ("acvalid", "acready", "acaddr", "crvalid", "crready", "crresp", "cdvalid", "cdready", "cddata",
                 "cdlast", "awvalid", "awready", "awaddr", "awsnoop", "bvalid", "bready", "bid", "bresp")
        self.signals = {name: getattr(dut, f"ace{port}_{name}") for name in names}
        self.clock = dut.clk
        self.ac_offered = []
        self.ac = []
        self.cr_offered = []
        self.cr = []
        self.cd_offered = []
        self.cd = []
        self.aw_offered = []
        self.b = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        held = {"ac": False, "cr": False, "cd": False, "aw": False}
        while True:
            # Count each value at the edge that samples it, as the master model does
            await RisingEdge(self.clock)
            await ReadOnly()
            cycle = now() + 1
            value = {name: int(signal.value) for name, signal in self.signals.items()}
            payloads = {"ac": (value["acaddr"],), "cr": (value["crresp"],), "cd": (value["cddata"], value["cdlast"]),
                        "aw": (line_of(value["awaddr"]), value["awsnoop"])}
            for channel, offered in (("ac", self.ac_offered), ("cr", self.cr_offered), ("cd", self.cd_offered),
                                     ("aw", self.aw_offered)):
                valid, ready = value[f"{channel}valid"], value[f"{channel}ready"]
                if valid and not held[channel]:
                    offered.append((cycle, *payloads[channel]))
                held[channel] = bool(valid and not ready)
            if value["acvalid"] and value["acready"]:
                self.ac.append((cycle, value["acaddr"]))
            if value["crvalid"] and value["crready"]:
                self.cr.append((cycle, value["crresp"]))
            if value["cdvalid"] and value["cdready"]:
                self.cd.append((cycle, value["cddata"], value["cdlast"]))
            if value["bvalid"] and value["bready"]:
                self.b.append((cycle, value["bid"], value["bresp"]))

    def after(self, records, cycle):
        return [record for record in records if record[0] >= cycle]


class SnoopRuleTest(FaultTest):
    """Snoop rule cases: scripted answers, pin records and an exact syndrome check per case."""

    def read_data(self, beats):
        return b"".join(data.to_bytes(BEAT_BYTES, "little") for data, _, _ in beats)

    async def lite_read(self, lite, addr, txn=Txn.READ_ONCE, arid=None):
        """Read a whole line from an ACE-Lite port; return (data, RRESP per beat, start, end)."""
        beats, start, end = await lite.raw_read(line_of(addr), txn, arid=arid)
        return self.read_data(beats), [resp & 3 for _, resp, _ in beats], start, end

    async def wait_script(self, script, what):
        for _ in range(SCRIPT_LIMIT + 500):
            if script.done.is_set():
                return True
            await RisingEdge(self.clock)
        self.expect(False, f"{what}: the scripted snoop answer did not end")
        return False

    async def new_entries(self, mark):
        """Entries the collector took since mark, once the log has had time to settle."""
        await ClockCycles(self.clock, SETTLE)
        return self.syndromes.entries[mark:]

    def check_log(self, what, entries, expected):
        """Each expected event logged exactly once, and nothing else."""
        rest = list(entries)
        for fault in expected:
            found = next((entry for entry in rest if fault.matches(entry)), None)
            if found is None:
                self.expect(False, f"{what}: not logged: {fault.describe()}, log holds "
                            f"{[describe(entry) for entry in entries]}")
                continue
            rest.remove(found)
        for entry in rest:
            self.expect(False, f"{what}: unexpected syndrome {describe(entry)}")
        return [describe(entry) for entry in entries]

    async def port_faults(self, port):
        """Read and clear a port's fault count."""
        count = await self.regs.read(REG_PORT_FAULTS + 4 * port) & 0xFFFF
        await self.regs.write(REG_PORT_FAULTS + 4 * port, 0)
        return count

    async def check_faults(self, what, counts):
        for port in range(8):
            count = await self.port_faults(port)
            want = counts.get(port, 0)
            self.expect(count == want, f"{what}: PORT_FAULTS{port} reads {count}, expected {want}")

    async def quarantined(self):
        return await self.regs.read(REG_QUARANTINE) & 0xFF

    async def recover(self, master, lines):
        """Reset a quarantined port's master and release the port; its lines are poisoned."""
        self.ref.expose(lines)
        master.master_reset()
        self.ref.release(master.port)
        return await self.release(master.port)

    def event(self, what, code, port, chan, ident, addr):
        return Fault(what, code, port, chan, ident, addr, now())


# Data answer with a memory-update write started between AC and CR
@pyuvm.test()
class DataCrWriteTest(SnoopRuleTest):
    """An ACE port answers a ReadOnce snoop with its line (DataTransfer) and starts a WriteEvict, WriteBack or
    WriteClean of that line between its AC and CR handshakes: the reader gets the line, memory holds it and
    the write completes as the write table gives."""

    timeout_us = 20000
    cr_at = 12
    cases = [(Txn.WRITE_EVICT, 2), (Txn.WRITE_EVICT, 3), (Txn.WRITE_EVICT, 6), (Txn.WRITE_EVICT, 11),
             (Txn.WRITE_BACK, 2), (Txn.WRITE_BACK, 6), (Txn.WRITE_BACK, 11),
             (Txn.WRITE_CLEAN, 2), (Txn.WRITE_CLEAN, 6), (Txn.WRITE_CLEAN, 11)]

    async def case(self, number, txn, offset, pins):
        env = self.env
        owner, lite = self.masters[1], env.lite[0]
        x = line_address(number % 2, 0x1C0 + number, 0x5A0 + number)
        self.lines.append(x)
        what = f"{txn.value} AW at a+{offset}, data CR at a+{self.cr_at}, 0x{x:x}"

        # Make the line dirty in the owner
        stored = await owner.store(x, self.rng.randbytes(LINE_BYTES))
        self.expect(stored and owner.cache.state(x) == State.UD, f"{what}: owner holds {owner.cache.state(x).value}")
        value = self.ref.value(x)
        before = env.mem.line(x)
        self.expect(before != value, f"{what}: memory already holds the dirty data")

        # Pass the dirty data for a WriteEvict, keep it for a WriteBack or WriteClean
        if txn == Txn.WRITE_EVICT:
            script = SnoopScript(x, crresp=DATA_ANSWER, state=State.UC, cr_at=self.cr_at, write=(txn, offset))
        else:
            script = SnoopScript(x, crresp=KEEP_DIRTY_ANSWER, state=State.UD, cr_at=self.cr_at, write=(txn, offset))
        owner.script_snoop(script)
        mark = len(self.syndromes.entries)
        start = now()
        data, resps, _, _ = await self.lite_read(lite, x, arid=0x30 + number)
        await self.wait_script(script, what)
        write = await script.write_task if script.write_task else None
        await env.quiesce()

        # Check that the stimulus came at the intended cycles
        a = script.t_ac
        ac = [cycle for cycle, addr in pins.after(pins.ac, start) if addr == x]
        aw = [cycle for cycle, addr, _ in pins.after(pins.aw_offered, start) if addr == x]
        offers = [cycle for cycle, _ in pins.after(pins.cr_offered, start)]
        if ac[:1] != [a] or aw[:1] != [a + offset] or offers[:1] != [a + self.cr_at]:
            raise AssertionError(f"{what}: testbench placed AC {ac[:1]}, AW {[c - a for c in aw[:1]]} and CR "
                                 f"{[c - a for c in offers[:1]]} cycles after cycle {a}")
        cr = [cycle for cycle, _ in pins.after(pins.cr, start)]
        b = [cycle for cycle, _, _ in pins.after(pins.b, start)]

        # Check the reader, memory, the write and the filter
        got = "the owner's line" if data == value else "the old memory data" if data == before else "other data"
        self.expect(resps == [RESP_OKAY] * LINE_BEATS and data == value,
                    f"{what}: reader got RRESP {resps} and {got}, expected OKAY and the owner's line")
        memory = env.mem.line(x)
        held = "the owner's line" if memory == value else "the old data" if memory == before else "other data"
        self.expect(memory == value, f"{what}: memory holds {held}, expected the owner's line")
        self.expect(write is not None and write.bresp == RESP_OKAY,
                    f"{txn.value} 0x{x:x} BRESP {None if write is None else write.bresp}")
        self.expect(b and cr and b[0] > cr[0], f"{what}: B at cycle {b[:1]}, CR handshake at {cr[:1]}")
        entry = env.read_filter(x)
        if txn == Txn.WRITE_CLEAN:
            self.expect(owner.cache.state(x) == State.UC, f"{what}: owner left in {owner.cache.state(x).value}")
            self.expect(entry is not None and entry.presence == {owner.port} and entry.owner_unique
                        and not entry.poison, f"{what}: filter entry {entry}, expected the owner alone, owner-unique")
        else:
            self.expect(not owner.cache.holds(x), f"{what}: owner still holds the line")
            self.expect(entry is None or not (entry.presence or entry.poison),
                        f"{what}: filter entry {entry}, expected no holder and no poison")
        self.check_log(what, await self.new_entries(mark), [])
        await self.check_faults(what, {})
        self.expect(not await self.quarantined(), f"{what}: a port is quarantined")
        self.log(f"{what}: reader got RRESP {resps} and {got}, memory holds {held}, B {write.bresp if write else None}"
                 f" at a+{b[0] - a if b else None}")

    async def body(self):
        await self.setup()
        self.lines = []
        pins = SnoopPins(self.env.dut, self.masters[1].port)
        for number, (txn, offset) in enumerate(self.cases):
            await self.case(number, txn, offset, pins)
        pins.task.cancel()
        await self.finish(self.lines)


# Stray CD line after a CR without DataTransfer
@pyuvm.test()
class StrayCdLineTest(SnoopRuleTest):
    """A faulty master sends a CD line under a CR without DataTransfer: the line is taken and dropped without
    a syndrome, and the port's next data snoop carries its own line to the reader and memory."""

    timeout_us = 20000
    gap = 50

    async def case(self, number, pins):
        env = self.env
        holder, lite = self.masters[2], env.lite[1]
        x = line_address(number, 0x1D0 + number, 0x5B0 + number)
        y = line_address(1 - number, 0x1D8 + number, 0x5B8 + number)
        self.lines += [x, y]
        what = f"round {number}, stray line after the snoop of 0x{x:x}, then the snoop of 0x{y:x}"

        # Hold one line clean and one dirty
        await holder.load(x)
        await holder.store(y, self.rng.randbytes(LINE_BYTES))
        self.expect(holder.cache.state(x) == State.UC and holder.cache.state(y) == State.UD,
                    f"{what}: holder holds {holder.cache.state(x).value} and {holder.cache.state(y).value}")
        x_value, y_value = self.ref.value(x), self.ref.value(y)
        mark = len(self.syndromes.entries)

        # Answer IsShared and WasUnique without data, and send the line on CD all the same
        stray = SnoopScript(x, crresp=CLEAN_ANSWER, state=State.UC, data=x_value, cr_at=2, cd_at=[4, 5, 6, 7])
        holder.script_snoop(stray)
        start = now()
        data, resps, _, _ = await self.lite_read(lite, x)
        self.expect(resps == [RESP_OKAY] * LINE_BEATS and data == x_value,
                    f"{what}: ReadOnce of 0x{x:x} got RRESP {resps} or wrong data")
        if stray.t_ac is None:
            raise AssertionError(f"{what}: port {holder.port} was not snooped for 0x{x:x}")
        while now() < stray.t_ac + 4 + self.gap:
            await RisingEdge(self.clock)
        taken = pins.after(pins.cd, start)
        self.expect(len(taken) == LINE_BEATS, f"{what}: {len(taken)} stray CD beats taken {self.gap} cycles after "
                    f"the first was offered, expected {LINE_BEATS}")

        # Snoop the dirty line once no snoop is open at the port
        self.expect(not holder.snoop_busy, f"{what}: a snoop is still open at port {holder.port}")
        script = SnoopScript(y, crresp=DATA_ANSWER, state=State.UC)
        holder.script_snoop(script)
        second = now()
        data, resps, _, _ = await self.lite_read(lite, y)
        await self.wait_script(script, what)
        await env.quiesce()
        y_beats = [value for _, value, _ in pins.after(pins.cd, second)]
        stray_beats = beats_of(x_value)
        got = "Y's line" if data == y_value else "the stray X bytes" if data == x_value else "other data"
        self.expect(resps == [RESP_OKAY] * LINE_BEATS and data == y_value,
                    f"{what}: ReadOnce of 0x{y:x} got RRESP {resps} and {got}, expected OKAY and Y's line")
        self.expect(y_beats == beats_of(y_value), f"{what}: CD beats taken for the snoop of 0x{y:x} are "
                    f"{'the stray line' if y_beats == stray_beats else [hex(v) for v in y_beats]}")
        self.expect(env.mem.line(y) == y_value, f"{what}: memory of 0x{y:x} does not hold Y's line")
        self.expect(env.mem.line(x) == x_value, f"{what}: memory of 0x{x:x} changed")
        self.expect(not script.stuck, f"{what}: Y's own CD line was left on CD")

        # Check the holder's copies and that nothing was logged
        for addr in (x, y):
            entry = env.read_filter(addr)
            self.expect(holder.cache.state(addr) == State.UC, f"{what}: holder left 0x{addr:x} in "
                        f"{holder.cache.state(addr).value}")
            self.expect(entry is not None and entry.presence == {holder.port} and entry.owner_unique
                        and not entry.poison, f"{what}: filter entry of 0x{addr:x} is {entry}")
        self.check_log(what, await self.new_entries(mark), [])
        await self.check_faults(what, {})
        self.expect(not await self.quarantined(), f"{what}: a port is quarantined")
        self.log(f"{what}: {len(taken)} stray beats taken in {self.gap} cycles, reader of Y got {got}")

    async def body(self):
        await self.setup()
        self.lines = []
        pins = SnoopPins(self.env.dut, self.masters[2].port)
        for number in range(2):
            await self.case(number, pins)
        pins.task.cancel()
        await self.finish(self.lines)


# IsShared from several ports on one invalidating snoop
@pyuvm.test()
class SnoopProtocolPortsTest(SnoopRuleTest):
    """Every holder that answers IsShared to the snoops of one ACE-Lite CleanInvalid logs its own
    SNOOP_PROTOCOL, counted in its PORT_FAULTS, and is removed all the same."""

    timeout_us = 20000
    rounds = [(0, (1, 2)), (1, (1, 2)), (0, (0, 1, 3))]

    async def case(self, number, slice_index, holders):
        env = self.env
        lite = env.lite[0]
        x = line_address(slice_index, 0x1E0 + number, 0x5C0 + number)
        self.lines.append(x)
        what = f"CleanInvalid of 0x{x:x} with IsShared from ports {holders}"

        # Share the clean line among the holders
        for port in holders:
            await self.masters[port].load(x)
        states = [self.masters[port].cache.state(x) for port in holders]
        self.expect(states == [State.SC] * len(holders), f"{what}: holders in {[s.value for s in states]}")
        await self.check_faults(f"{what}, before", {})
        mark = len(self.syndromes.entries)
        before = env.mem.line(x)

        # Answer IsShared with no write pending from every holder
        scripts = [self.masters[port].script_snoop(SnoopScript(x, extra=CR_IS_SHARED)) for port in holders]
        beats, _, end = await lite.raw_read(x, Txn.CLEAN_INVALID)
        resps = [resp & 3 for _, resp, _ in beats]
        self.expect(resps == [RESP_OKAY], f"{what}: RRESP {resps}, expected one OKAY beat")
        if resps == [RESP_OKAY]:
            self.ref.maintenance(lite.port, x, Txn.CLEAN_INVALID, beats[0][1], end)
        for script in scripts:
            await self.wait_script(script, what)
            self.expect(script.t_ac is not None, f"{what}: a holder was not snooped")

        # Check one event per port, each counted, and every holder removed
        expected = [self.event(what, SYN_SNOOP_PROTOCOL, port, CHAN_CR, None, x) for port in holders]
        entries = await self.new_entries(mark)
        seen = self.check_log(what, entries, expected)
        idents = {entry["id"] for entry in entries if entry["code"] == SYN_SNOOP_PROTOCOL}
        self.expect(len(idents) <= 1, f"{what}: the events name different trackers {sorted(idents)}")
        await self.check_faults(what, {port: 1 for port in holders})
        entry = env.read_filter(x)
        self.expect(entry is None or not (entry.presence or entry.poison), f"{what}: filter entry {entry}")
        self.expect(env.mem.line(x) == before, f"{what}: memory changed")
        self.expect(not await self.quarantined(), f"{what}: a port is quarantined")
        self.log(f"{what}: log {seen}")

    async def body(self):
        await self.setup()
        self.lines = []
        for number, (slice_index, holders) in enumerate(self.rounds):
            await self.case(number, slice_index, holders)
        await self.finish(self.lines)


# Owner-unique line of a port out of snoops
@pyuvm.test()
class OutOfSnoopsPoisonTest(SnoopRuleTest):
    """With SNOOP_TIMEOUT only logged, a port whose snoop timed out stays out of snoops, and a read of a line
    that it holds owner-unique gets SLVERR and logs POISON_READ."""

    timeout_us = 20000
    snoop_timeout = 40

    async def body(self):
        await self.setup()
        env = self.env
        m0, m1, m2, m3 = self.masters
        lite = env.lite[0]
        await self.regs.write(REG_POLICY, POLICY_RESET & ~(1 << SYN_SNOOP_TIMEOUT))
        u = line_address(0, 0x1F0, 0x5D0)
        v = line_address(1, 0x1F1, 0x5D1)
        lines = [u, v]

        # Hold U unique clean in port 1, and V shared clean with port 2
        await m1.load(u)
        await m1.load(v)
        await m2.load(v)
        self.expect(m1.cache.state(u) == State.UC and m1.cache.state(v) == State.SC
                    and m2.cache.state(v) == State.SC, "set-up states wrong")
        u_memory = env.mem.line(u)
        mark = len(self.syndromes.entries)

        # Port 3 reads V unique and port 1 never answers
        m1.arm_drop_cr()
        await m3.load(v, Txn.READ_UNIQUE)
        self.expect(m3.cache.state(v) == State.UC and not m2.cache.holds(v),
                    f"M3 holds {m3.cache.state(v).value} of 0x{v:x} and M2 {m2.cache.state(v).value}")
        timeout = m1.faults[-1] if m1.faults else None
        if timeout is None:
            raise AssertionError(f"M1 was never snooped for 0x{v:x}")
        timeout.timeout = self.snoop_timeout
        await self.expect_logged(timeout, "ReadUnique of V: ")
        await ClockCycles(self.clock, LOG_SLACK)
        self.expect(not await self.quarantined(), "port 1 quarantined with SNOOP_TIMEOUT only logged")
        self.ref.silenced.add(m1.port)
        self.ref.expose([u])
        watch = AcWatch(env.dut, m1.port)
        watch.start = now()

        # Read U from an ACE-Lite port and from ACE port 0
        data, resps, _, _ = await self.lite_read(lite, u, arid=0x48)
        self.expect(resps == [RESP_SLVERR] * LINE_BEATS, f"port 4 ReadOnce of 0x{u:x} got RRESP {resps}, "
                    f"expected SLVERR on every beat")
        op = await self.read_line(m0, u, arid=5)
        self.expect(op.resp == RESP_SLVERR, f"M0 ReadShared of 0x{u:x} got RRESP 0x{op.rresp:x}, expected SLVERR")
        self.expect(not watch.seen, f"port 1 snooped at {watch.seen} while out of snoops")
        expected = [self.event("SNOOP_TIMEOUT of port 1", SYN_SNOOP_TIMEOUT, m1.port, CHAN_CR, None, v),
                    self.event("port 4 read of U", SYN_POISON_READ, lite.port, CHAN_AR, 0x48, u),
                    self.event("port 0 read of U", SYN_POISON_READ, m0.port, CHAN_AR, 5, u)]
        seen = self.check_log("reads of U", await self.new_entries(mark), expected)
        await self.check_faults("reads of U", {m1.port: 1, lite.port: 1, m0.port: 1})
        self.expect(env.mem.line(u) == u_memory, f"memory of 0x{u:x} changed")
        self.expect(not await self.quarantined(), "a port is quarantined")
        self.log(f"port 4 ReadOnce of U got RRESP {resps}, M0 ReadShared RRESP 0x{op.rresp:x}, log {seen}")
        watch.stop()

        # Quarantine and release port 1, which poisons U for good
        mark = len(self.syndromes.entries)
        await self.regs.write(REG_QUARANTINE, 1 << m1.port)
        self.expect(await self.wait_quarantine(m1.port, 200) is not None, "writing QUARANTINE did not take port 1")
        m1.master_reset()
        self.ref.silenced.discard(m1.port)
        self.ref.release(m1.port)
        await self.release(m1.port)
        await self.regs.write(REG_POLICY, POLICY_RESET)
        self.expect(self.filter_poisoned(u), f"0x{u:x} not poisoned after the release of port 1")
        self.check_log("release of port 1", await self.new_entries(mark), [])
        await self.finish(lines)


# Snoop timeout boundary
@pyuvm.test()
class SnoopTimeoutBoundaryTest(SnoopRuleTest):
    """SNOOP_TIMEOUT = 36 counted from the AC handshake: a CR or last CD beat 36 cycles after it is on time
    and 37 cycles after it times out, also after ACREADY was held low, and an AC never taken times out as a
    missing CR."""

    timeout_us = 60000
    snoop_timeout = 36
    hold = 20

    async def step(self, sweep, number, offset, pins, hold=0):
        env = self.env
        snooped, lite = self.masters[2], env.lite[0]
        x = line_address(number % 2, 0x100 + number, 0x5E0 + number)
        self.lines.append(x)
        late = offset > self.snoop_timeout
        data_sweep = sweep == "CD"
        what = f"{sweep} {offset} cycles after the AC handshake" + (f", ACREADY low {hold} cycles" if hold else "")

        # Hold the line dirty for the data sweep, clean otherwise
        if data_sweep:
            await snooped.store(x, self.rng.randbytes(LINE_BYTES))
            script = SnoopScript(x, crresp=DATA_ANSWER, state=State.UC, cr_at=2, cd_at=[2, 3, 4, offset])
        else:
            await snooped.load(x)
            script = SnoopScript(x, crresp=CLEAN_ANSWER, state=State.UC, cr_at=offset)
        self.expect(snooped.cache.state(x) == (State.UD if data_sweep else State.UC),
                    f"{what}: snooped port holds {snooped.cache.state(x).value}")
        value = self.ref.value(x)
        if late:
            self.ref.expose([x])
        snooped.script_snoop(script)
        mark = len(self.syndromes.entries)

        # Hold ACREADY low from the first cycle the AC is offered
        start = now()
        if hold:
            snooped.ac.pause = True
        read = cocotb.start_soon(self.lite_read(lite, x))
        if hold:
            offered = await self.offered(pins, start, x)
            while now() < offered + hold - 2:
                await RisingEdge(self.clock)
            await FallingEdge(self.clock)
            snooped.ac.pause = False
        data, resps, _, end = await read
        await self.wait_script(script, what)

        # Check that the answer came at the intended cycle
        a = script.t_ac
        ac = [cycle for cycle, addr in pins.after(pins.ac, start) if addr == x]
        offers = [cycle for cycle, addr in pins.after(pins.ac_offered, start) if addr == x]
        placed = pins.after(pins.cd_offered, start)[-1:] if data_sweep else pins.after(pins.cr_offered, start)[:1]
        if ac[:1] != [a] or not placed or placed[0][0] != a + offset or (hold and offers[:1] != [a - hold]):
            raise AssertionError(f"{what}: testbench placed AC offer {offers[:1]}, AC handshake {ac[:1]}, "
                                 f"answer {placed[:1]}, script AC cycle {a}")
        taken = pins.after(pins.cd if data_sweep else pins.cr, start)
        last = taken[-1][0] - a if taken else None

        # Check the outcome the boundary gives
        chan = CHAN_CD if data_sweep else CHAN_CR
        if late:
            expected = [self.event(what, SYN_SNOOP_TIMEOUT, snooped.port, chan, None, x),
                        self.event(what, SYN_LATE_SNOOP, snooped.port, chan, 0, 0)]
            self.expect(resps == [RESP_SLVERR] * LINE_BEATS, f"{what}: reader got RRESP {resps}, expected SLVERR "
                        f"for the timed-out owner-unique line")
        else:
            expected = []
            self.expect(resps == [RESP_OKAY] * LINE_BEATS and data == value,
                        f"{what}: reader got RRESP {resps} or wrong data, expected OKAY and the line")
        quarantine = await self.wait_quarantine(snooped.port, LOG_SLACK) if late else None
        if not late:
            await ClockCycles(self.clock, SETTLE)
        entries = await self.new_entries(mark)
        seen = self.check_log(what, entries, expected)
        await self.check_faults(what, {snooped.port: len(expected)})
        in_quarantine = await self.quarantined()
        self.expect(in_quarantine == (1 << snooped.port if late else 0),
                    f"{what}: QUARANTINE reads 0x{in_quarantine:02x}")
        self.log(f"{what}: last {sweep} handshake at a+{last}, reader RRESP {resps}, QUARANTINE "
                 f"0x{in_quarantine:02x}, log {seen}")

        # Release a quarantined port, or give the line back
        if in_quarantine >> snooped.port & 1:
            await self.recover(snooped, [x])
            if late:
                entry = env.read_filter(x)
                self.expect(entry is not None and entry.poison and snooped.port not in entry.presence,
                            f"{what}: filter entry {entry}, expected poisoned without port {snooped.port}")
            self.check_log(f"{what}, release", await self.new_entries(len(self.syndromes.entries)), [])
        else:
            if data_sweep:
                self.expect(env.mem.line(x) == value, f"{what}: memory does not hold the passed dirty line")
            await snooped.evict(x)
        return quarantine

    async def offered(self, pins, start, x):
        for _ in range(2000):
            found = [cycle for cycle, addr in pins.after(pins.ac_offered, start) if addr == x]
            if found:
                return found[0]
            await RisingEdge(self.clock)
        raise AssertionError(f"no AC offered for 0x{x:x}")

    async def never_taken(self, number, pins):
        """The snooped master never takes its AC, which times out as a missing CR."""
        env = self.env
        snooped, lite = self.masters[2], env.lite[0]
        x = line_address(number % 2, 0x100 + number, 0x5E0 + number)
        self.lines.append(x)
        what = "AC never taken"
        await snooped.load(x)
        self.ref.expose([x])
        mark = len(self.syndromes.entries)
        snooped.ac.pause = True
        start = now()
        data, resps, _, end = await self.lite_read(lite, x)
        offers = [cycle for cycle, addr in pins.after(pins.ac_offered, start) if addr == x]
        self.expect(resps == [RESP_SLVERR] * LINE_BEATS, f"{what}: reader got RRESP {resps}, expected SLVERR")
        self.expect(offers and end > offers[0] + self.snoop_timeout,
                    f"{what}: reader answered at cycle {end}, AC offered at {offers[:1]}")
        quarantine = await self.wait_quarantine(snooped.port, LOG_SLACK)
        self.expect(quarantine is not None, f"{what}: port {snooped.port} not quarantined")

        # Reset the master, which then takes the AC and answers it late
        snooped.master_reset()
        await ClockCycles(self.clock, 10)
        snooped.ac.pause = False
        await ClockCycles(self.clock, 100)
        self.ref.release(snooped.port)
        await self.release(snooped.port)
        expected = [self.event(what, SYN_SNOOP_TIMEOUT, snooped.port, CHAN_CR, None, x),
                    self.event(what, SYN_LATE_SNOOP, snooped.port, CHAN_CR, 0, 0)]
        seen = self.check_log(what, await self.new_entries(mark), expected)
        await self.check_faults(what, {snooped.port: len(expected)})
        entry = env.read_filter(x)
        self.expect(entry is not None and entry.poison and snooped.port not in entry.presence,
                    f"{what}: filter entry {entry}, expected poisoned without port {snooped.port}")
        self.log(f"{what}: AC offered at {offers[:1]}, reader answered at {end} with RRESP {resps}, log {seen}")

    async def body(self):
        await self.setup()
        self.lines = []
        pins = SnoopPins(self.env.dut, self.masters[2].port)
        number = 0
        sweeps = [("CR", range(33, 38), 0), ("CD", range(29, 38), 0), ("CR", range(33, 38), self.hold)]
        for sweep, offsets, hold in sweeps:
            for offset in offsets:
                await self.step(sweep, number, offset, pins, hold)
                number += 1
        await self.never_taken(number, pins)
        pins.task.cancel()
        await self.finish(self.lines)
