"""Top-level tests of the port protocol rules"""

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

from tb_top_faults import (  # noqa: E402
    LOG_SLACK, REG_QUARANTINE, ContainedTraffic, FaultTest, describe, score,
)

from ace_cache import State  # noqa: E402
from ace_defs import (  # noqa: E402
    BEAT_BYTES, LINE_BEATS, LINE_BYTES, REG_VERSION, RESP_OKAY, RESP_SLVERR, RRESP_IS_SHARED, SYN_CR_ERROR,
    SYN_MEM_READ_ERROR, VERSION_RESET, Txn, line_address, line_of,
)
from fault_ace import CHAN_AR, CHAN_CD, CHAN_CR, SYN_LATE_SNOOP, SYN_POISON_READ, Fault  # noqa: E402
from tb_top import ZciTest  # noqa: E402
from tb_top_rpath import fail_beats  # noqa: E402
from zci_env import now  # noqa: E402

REG_QUOTA = 0x00C
REG_QOS_WEIGHT = 0x038
UNMAPPED = (0x02C, 0x03C, 0x0A8, 0x100, 0xFFC)
QUIET_CYCLES = 300


def port_prefix(port):
    return f"ace{port}" if port < 4 else f"lite{port - 4}"


def resume(channel):
    """Step that lets a paused channel take its handshakes again."""
    async def take():
        channel.pause = False
    return take


class ResponseLog:
    """R and B handshakes of every port with their cycle and payload, and what each port offers now."""

    def __init__(self, dut):
        self.dut = dut
        self.channels = {}
        for port in range(8):
            prefix = port_prefix(port)
            self.channels[(port, "R")] = [getattr(dut, f"{prefix}_{name}") for name in
                                          ("rvalid", "rready", "rid", "rdata", "rresp", "rlast")]
            self.channels[(port, "B")] = [getattr(dut, f"{prefix}_{name}") for name in
                                          ("bvalid", "bready", "bid", "bresp")]
        self.taken = {key: [] for key in self.channels}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            cycle = now()
            for key, (valid, ready, *payload) in self.channels.items():
                if int(valid.value) and int(ready.value):
                    self.taken[key].append((cycle, tuple(int(signal.value) for signal in payload)))

    def offered(self, port, channel):
        """Payload offered on the channel now, or None."""
        valid, _, *payload = self.channels[(port, channel)]
        return tuple(int(signal.value) for signal in payload) if int(valid.value) else None

    def since(self, port, channel, cycle):
        return [payload for at, payload in self.taken[(port, channel)] if at > cycle]


def show(payload):
    return "(" + ", ".join(hex(value) for value in payload) + ")" if payload else str(payload)


class ProtoFaultTest(FaultTest):
    """Fault tests of this file: the containment model, short timeouts and the syndrome collector."""

    async def wait_offered(self, log, port, channel, limit=2000):
        """Wait until the port offers a beat on the channel; return its payload or None."""
        for _ in range(limit):
            payload = log.offered(port, channel)
            if payload is not None:
                return payload
            await RisingEdge(self.clock)
        return None

    async def wait_idle(self, master, limit):
        for _ in range(limit):
            if not master.snoop_busy:
                return True
            await RisingEdge(self.clock)
        return False

    def other_syndromes(self, ports):
        """Syndromes of ports other than the given ones, which the healthy traffic must never log."""
        return [entry for entry in self.syndromes.entries if entry["port"] not in ports]


# R and B offered at a quarantine
@pyuvm.test()
class HeldResponseTest(ProtoFaultTest):
    """An R beat or B offered with RREADY or BREADY low stays offered through a software quarantine and an R
    acceptance timeout, the master then takes exactly that beat and nothing of the dropped responses, and
    the released port reads again while the other ports' traffic runs."""

    seed = 53
    cache_lines = 8
    timeout_us = 120000

    async def held_case(self, log, port, channel, what, quarantine, take):
        """Offer a beat, quarantine, check it stays, let the master take it; return True when all held."""
        payload = await self.wait_offered(log, port, channel)
        self.expect(payload is not None, f"{what}: port {port} never offered {channel}")
        if payload is None:
            return False
        mark = now()
        self.log(f"{what}: port {port} offers {channel} {show(payload)} at cycle {mark}")
        await quarantine()
        await ClockCycles(self.clock, 100)
        still = log.offered(port, channel)
        self.expect(still == payload, f"{what}: {channel} of port {port} offered {show(payload)} before the "
                    f"quarantine, {show(still)} 100 cycles after it, without a handshake")
        await take()
        await ClockCycles(self.clock, QUIET_CYCLES)
        taken = log.since(port, channel, mark)
        self.expect(taken == [payload], f"{what}: port {port} took {[show(p) for p in taken]} on {channel} after "
                    f"the quarantine, expected exactly the offered {show(payload)}")
        self.log(f"{what}: {channel} offered {show(payload)}, {show(still)} 100 cycles after the quarantine, "
                 f"{len(taken)} handshake(s) since")
        return taken == [payload]

    async def software_quarantine(self, port):
        await self.regs.write(REG_QUARANTINE, 1 << port)
        entered = await self.wait_quarantine(port, 200)
        self.expect(entered is not None, f"writing QUARANTINE bit {port} did not quarantine the port")

    async def held_by_software(self, log, master, channel, what, tasks, take):
        """Hold a response through a software quarantine, then reset the master and release its port."""
        port = master.port
        await self.held_case(log, port, channel, what, lambda: self.software_quarantine(port), take)
        master.master_reset()
        for task in tasks:
            await task
        await self.release(port)

    async def ace_cases(self, log, victim, lines):
        port = victim.port

        # Offer the first beat of two reads with RREADY low
        read_lines = [line_address(index, 0x3D0, 0x4C0 + index) for index in range(2)]
        victim.r.pause = True
        reads = [cocotb.start_soon(victim.read(addr, Txn.READ_ONCE, arid=1 + index))
                 for index, addr in enumerate(read_lines)]
        await self.held_by_software(log, victim, "R", "ACE software quarantine", reads, resume(victim.r))

        # Offer the first B of two writes with BREADY low
        victim.b.pause = True
        write_lines = [line_address(index, 0x3D1, 0x4C2 + index) for index in range(2)]
        writes = [cocotb.start_soon(victim.write(addr, Txn.WRITE_NO_SNOOP, self.rng.randbytes(LINE_BYTES),
                                                 awid=1 + index)) for index, addr in enumerate(write_lines)]
        await self.held_by_software(log, victim, "B", "ACE software quarantine", writes, resume(victim.b))

        # Time out R acceptance, then let the reset master take the held beat
        probe = line_address(0, 0x3D2, 0x4C4)
        fault, read = await victim.r_not_accepted(probe, 12, txn=Txn.READ_ONCE, timeout=self.timeout_cycles)

        async def timeout_quarantine():
            await self.expect_logged(fault, "ACE R acceptance timeout: ")
            entered = await self.wait_quarantine(port, self.timeout_cycles + LOG_SLACK)
            self.expect(entered is not None, f"port {port} not quarantined after {fault.describe()}")

        async def reset_master():
            victim.master_reset()
        await self.held_case(log, port, "R", "ACE R acceptance timeout", timeout_quarantine, reset_master)
        self.expect(victim.held_taken and victim.held_taken[-1][0] == "r",
                    f"the reset M{port} did not take the R beat offered at its reset, {victim.held_taken}")
        await read
        self.ref.release(port)
        await self.release(port)

        # Read again from the released port
        for index in range(2):
            fresh = line_address(index, 0x3D3, 0x4C6 + index)
            lines.append(fresh)
            op = await self.read_line(victim, fresh)
            self.expect(op.resp == RESP_OKAY and victim.cache.holds(fresh),
                        f"released port {port} ReadShared of 0x{fresh:x} got RRESP {op.resp}")
            op = await victim.read(fresh + BEAT_BYTES, Txn.READ_ONCE, length=0)
            self.expect(op.resp == RESP_OKAY and op.beats[0][0].to_bytes(BEAT_BYTES, "little")
                        == self.ref.value(fresh)[BEAT_BYTES:2 * BEAT_BYTES],
                        f"released port {port} ReadOnce of 0x{fresh + BEAT_BYTES:x} got RRESP {op.resp} or wrong "
                        f"data")
        self.log(f"ACE port {port}: reads complete after the release")

    async def lite_cases(self, log, faulty, lines):
        port = faulty.port
        agent = faulty.agent
        read_if, write_if = agent.master.read_if, agent.master.write_if

        # Offer the first beat of two reads with RREADY low
        read_if.r_channel.pause = True
        reads = [cocotb.start_soon(agent.read(line_address(index, 0x3E0, 0x4D0 + index), LINE_BYTES,
                                              Txn.READ_NO_SNOOP, arid=1 + index)) for index in range(2)]
        await self.held_by_software(log, faulty, "R", "ACE-Lite software quarantine", reads,
                                    resume(read_if.r_channel))

        # Offer the first B of two writes with BREADY low
        write_if.b_channel.pause = True
        writes = [cocotb.start_soon(agent.write(line_address(index, 0x3E1, 0x4D2 + index),
                                                self.rng.randbytes(LINE_BYTES), Txn.WRITE_NO_SNOOP, awid=1 + index))
                  for index in range(2)]
        await self.held_by_software(log, faulty, "B", "ACE-Lite software quarantine", writes,
                                    resume(write_if.b_channel))

        # Time out R acceptance, then let the reset master take the held beat
        probe = line_address(1, 0x3E2, 0x4D4)
        fault, read = await faulty.r_not_accepted(probe, 0x12, timeout=self.timeout_cycles)

        async def timeout_quarantine():
            await self.expect_logged(fault, "ACE-Lite R acceptance timeout: ")
            entered = await self.wait_quarantine(port, self.timeout_cycles + LOG_SLACK)
            self.expect(entered is not None, f"port {port} not quarantined after {fault.describe()}")

        async def reset_master():
            faulty.master_reset()
        await self.held_case(log, port, "R", "ACE-Lite R acceptance timeout", timeout_quarantine,
                             reset_master)
        self.expect(agent.held_taken and agent.held_taken[-1][0] == "R",
                    f"the reset port {port} master did not take the R beat offered at its reset, {agent.held_taken}")
        await read
        await self.release(port)

        # Read again from the released port
        for index in range(2):
            fresh = line_address(index, 0x3E3, 0x4D6 + index)
            lines.append(fresh)
            resp, data, start, end = await agent.read(fresh, LINE_BYTES, Txn.READ_NO_SNOOP)
            self.expect(resp == RESP_OKAY and self.ref.read_window(fresh, data, start, end),
                        f"released port {port} ReadNoSnoop of 0x{fresh:x} got resp {resp} or wrong data")
        self.log(f"ACE-Lite port {port}: reads complete after the release")

    async def body(self):
        await self.setup()
        env = self.env
        log = ResponseLog(env.dut)
        victim = self.masters[2]
        faulty = self.lite_faults[1]
        victims = {victim.port, faulty.port}
        self.ref.faulty = set(victims)

        # Run healthy traffic on the other six ports
        coherent = [line_address(s, 0x3F0 + t, 0x4E0) for s in range(2) for t in range(4)]
        private = [line_address(s, 0x3F8, 0x4E8 + t) for s in range(2) for t in range(2)]
        lines = coherent + private
        traffic = ContainedTraffic(self, coherent, private, random.Random(self.rng.random()))
        others = [cocotb.start_soon(traffic.ace(m, 60)) for m in self.masters if m is not victim]
        others += [cocotb.start_soon(traffic.lite(agent, 40)) for agent in env.lite if agent.port != faulty.port]

        await self.ace_cases(log, victim, lines)
        await self.lite_cases(log, faulty, lines)
        for task in others:
            await task
        log.task.cancel()
        self.log(f"healthy traffic: {traffic.counts}")
        await self.finish(lines)
        for entry in self.other_syndromes(victims):
            self.expect(False, f"syndrome of a healthy port: {describe(entry)}")


# Late CR and CD
@pyuvm.test()
class LateSnoopTest(ProtoFaultTest):
    """A CR and CD line, or a CD line alone, sent after the snoop timeout are absorbed and logged as
    LATE_SNOOP, and the next snoop to the port is answered by its own CR."""

    timeout_us = 8000
    CASES = ("cr", "cd")
    ALL_CASES = ("cr", "cd", "reset")

    async def late_case(self, kind, index, faults, lines):
        env = self.env
        m0, faulty = self.masters[0], self.masters[3]
        port = faulty.port
        x = line_address(index % 2, 0x260 + index, 0x480 + index)
        z = line_address(1 - index % 2, 0x268 + index, 0x488 + index)
        lines += [x, z]
        what = {"cr": "CR and CD line after the timeout", "cd": "CD line after the timeout",
                "reset": "CR owed across the master reset, sent after the release"}[kind]

        # Time out the snoop of the only dirty copy
        await faulty.store(x, self.rng.randbytes(LINE_BYTES))
        self.ref.expose([x])
        late_delay = self.snoop_timeout + 150
        if kind == "cr":
            faulty.arm_late_answer(late_delay)
        elif kind == "cd":
            faulty.arm_late_cd(late_delay)
        else:
            faulty.arm_drop_cr()
        count = len(faulty.faults)
        op = await self.read_line(m0, x)
        self.expect(len(faulty.faults) > count, f"{what}: M{port} was never snooped for 0x{x:x}")
        self.expect(op.resp == RESP_SLVERR, f"{what}: M0 read of 0x{x:x}, whose dirty copy timed out, got RRESP "
                    f"{op.resp}")
        timeout = faulty.faults[-1]
        timeout.timeout = self.snoop_timeout
        faults.append(timeout)
        await self.expect_logged(timeout, f"{what}: ")
        entered = await self.wait_quarantine(port, LOG_SLACK)
        self.expect(entered is not None, f"{what}: port {port} not quarantined after {timeout.describe()}")

        # Let the late answer arrive while the port is quarantined
        if kind in ("cr", "cd"):
            self.expect(await self.wait_idle(faulty, late_delay + 200), f"{what}: M{port} never sent its answer")
            late = Fault(what, SYN_LATE_SNOOP, port, CHAN_CR if kind == "cr" else CHAN_CD, 0, 0, now() - 20)
            faults.append(late)
            await self.expect_logged(late, f"{what}: ")
            faulty.master_reset()
            owed = len(faulty.owed_sent)
        else:
            owed = len(faulty.owed_sent)
            faulty.master_reset(hold_owed=True)
        self.ref.release(port)
        await self.release(port)

        # Send the owed CR only now, after the release
        if kind == "reset":
            faulty.send_owed()
            for _ in range(200):
                if len(faulty.owed_sent) > owed:
                    break
                await RisingEdge(self.clock)
            self.expect(len(faulty.owed_sent) > owed and faulty.owed_sent[-1][0] == 1,
                        f"{what}: the reset M{port} did not send exactly one owed CR, {faulty.owed_sent[owed:]}")
            late = Fault(what, SYN_LATE_SNOOP, port, CHAN_CR, 0, 0, now())
            faults.append(late)
            await ClockCycles(self.clock, 50)
            await self.expect_logged(late, f"{what}: ")
        else:
            self.expect(len(faulty.owed_sent) == owed, f"{what}: M{port} owed answers after a complete late answer")

        # Check that the next snoop to the port takes its own CR and CD
        await faulty.store(z, self.rng.randbytes(LINE_BYTES))
        mark = len(faulty.snoops)
        op = await self.read_line(m0, z)
        answers = [record for record in faulty.snoops[mark:] if record.addr == z]
        self.expect(op.resp == RESP_OKAY, f"{what}: M0 read of 0x{z:x}, dirty in the released M{port}, got RRESP "
                    f"{op.resp}")
        self.expect(len(answers) == 1 and answers[0].has_data, f"{what}: M{port} answered {answers} for 0x{z:x}")
        self.expect(m0.cache.holds(z) and m0.cache.data(z) == self.ref.value(z),
                    f"{what}: M0 does not hold the latest data of 0x{z:x}")
        self.expect(faulty.cache.state(z) in (State.SC, State.SD, State.I),
                    f"{what}: M{port} left in {faulty.cache.state(z).value} after the snoop of 0x{z:x}")

        # Stop here when the port never takes the master's own CR, because that snoop then never ends
        if not await self.wait_idle(faulty, self.snoop_timeout):
            raise AssertionError(f"{what}: the CR of M{port} for the snoop of 0x{z:x} was never taken, "
                                 f"{len(self.env.ref.errors)} errors before, first: {self.env.ref.errors[:1]}")
        await faulty.evict(z)
        await ClockCycles(self.clock, 100)
        self.log(f"{what}: M0 read of 0x{z:x} got RRESP {op.resp}, M{port} answered {len(answers)} snoop(s) of it")

    async def body(self):
        await self.setup()
        port = self.masters[3].port
        self.ref.faulty = {port}
        faults = []
        lines = []
        for kind in self.CASES:
            await self.late_case(kind, self.ALL_CASES.index(kind), faults, lines)
        await self.finish(lines)

        # Check every expected syndrome once, and nothing else
        misses, rest = score(faults, self.syndromes.entries)
        for fault in misses:
            self.expect(False, f"not logged: {fault.describe()}")
        poisoned = {(port, key) for port, key, _ in self.ref.failed_reads}
        rest = [entry for entry in rest if not (entry["code"] == SYN_POISON_READ
                                                and (entry["port"], line_of(entry["addr"])) in poisoned)]
        for entry in rest:
            self.expect(False, f"unexpected syndrome: {describe(entry)}")
        self.log(f"{len(faults) - len(misses)} of {len(faults)} expected syndromes logged, {len(rest)} others")


# CR owed across a master reset
@pyuvm.test()
class LateSnoopResetTest(LateSnoopTest):
    """A CR owed across a master reset and sent after the release is absorbed and logged as LATE_SNOOP, and
    the next snoop to the port is answered by its own CR."""

    CASES = ("reset",)


# Read completion state
class MemoryReadLog:
    """Cycle of the last memory R beat of every line read at either memory port."""

    def __init__(self, dut):
        self.dut = dut
        self.last_beat = {}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        ports = [[getattr(dut, f"mem{s}_{name}") for name in ("arvalid", "arready", "arid", "araddr", "rvalid",
                                                                "rready", "rid", "rlast")] for s in range(2)]
        addresses = {}
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            for index, (arvalid, arready, arid, araddr, rvalid, rready, rid, rlast) in enumerate(ports):
                if int(arvalid.value) and int(arready.value):
                    addresses[(index, int(arid.value))] = line_of(int(araddr.value))
                if int(rvalid.value) and int(rready.value) and int(rlast.value):
                    key = addresses.get((index, int(rid.value)))
                    if key is not None:
                        self.last_beat[key] = now()


@pyuvm.test()
class ReadErrorCompletionTest(ZciTest):
    """A memory error on the first beat of a line, on a miss and behind a clean holder's CRRESP Error with
    data, returns SLVERR on that beat only and the line's RRESP[3:2] on every beat."""

    timeout_us = 20000

    async def read_case(self, failing, reader, addr, holders, expected):
        """Read with an error on the first memory beat; return the syndromes the read must log."""
        env = self.env
        image = env.mem.line(addr)
        failing.add(addr)
        if isinstance(reader, int):
            lite = env.lite[reader - 4]
            beats, _, _ = await lite.raw_read(addr, Txn.READ_ONCE, arid=0x90)
            taken = self.responses.taken[(reader, "R")]
            first = taken[-len(beats)][0] if beats and len(taken) >= len(beats) else None
            beats = [(data, resp) for data, resp, _ in beats]
            what, ident, port = f"port {reader} ReadOnce 0x{addr:x}", 0x90, reader
        else:
            master, txn = reader
            op = await master.read(addr, txn, arid=5)
            beats = op.beats
            first = op.t_first
            what, ident, port = f"M{master.port} {txn.value} 0x{addr:x}", 5, master.port
            entry = self.env.ref.entry(addr)
            entry.maybe.add(master.port)
            entry.owner_unique = None
        failing.discard(addr)
        what += f" with holders {holders}" if holders else " missing every cache"

        resps = [resp for _, resp in beats]
        self.expect(len(beats) == LINE_BEATS, f"{what}: {len(beats)} R beats")
        for number, (data, resp) in enumerate(beats):
            want = (RESP_SLVERR if number == 0 else RESP_OKAY) | expected
            self.expect(resp == want, f"{what}: beat {number} RRESP 0x{resp:x}, expected 0x{want:x}")
            if number:
                good = int.from_bytes(image[number * BEAT_BYTES:(number + 1) * BEAT_BYTES], "little")
                self.expect(data == good, f"{what}: beat {number} returned wrong data")
        last = self.memory.last_beat.get(addr)
        self.log(f"{what}: RRESP per beat {[hex(r) for r in resps]}, expected {hex(RESP_SLVERR | expected)} then "
                 f"{hex(expected)}; first R beat at cycle {first}, last memory beat at cycle {last}")
        return [(SYN_MEM_READ_ERROR, port, CHAN_AR, ident, addr)]

    async def check_syndromes(self, expected):
        """Each memory error and CRRESP Error of one read logged once, and nothing else."""
        await ClockCycles(self.env.dut.clk, 50)
        entries = await self.env.regs.syndromes()
        for code, port, chan, ident, addr in expected:
            found = [e for e in entries if (e["code"], e["port"], e["chan"]) == (code, port, chan)
                     and line_of(e["addr"]) == addr and (ident is None or e["id"] == ident)]
            self.expect(len(found) == 1, f"{len(found)} syndromes code {code} port {port} chan {chan} for 0x{addr:x}")
            for entry in found:
                entries.remove(entry)
        for entry in entries:
            self.expect(False, f"unexpected syndrome code {entry['code']} port {entry['port']} chan {entry['chan']} "
                        f"id 0x{entry['id']:x} addr 0x{entry['addr']:x}")

    async def body(self):
        env = self.env
        m0, m1, m2, _ = self.masters
        failing = set()
        fail_beats(env, failing)
        self.memory = MemoryReadLog(env.dut)
        self.responses = ResponseLog(env.dut)
        number = 0
        for slice_index in range(2):
            for case in ("miss", "error with data"):
                for reader in ((m0, Txn.READ_SHARED), (m0, Txn.READ_ONCE), 4 + slice_index):
                    number += 1
                    addr = line_address(slice_index, 0x2A0 + number, 0x520 + number)
                    holders = []
                    shared = 0
                    expected = []
                    if case == "error with data":
                        # Share the clean line in M1 and M2, and let M1 answer Error with data the fabric must not use
                        await m1.load(addr)
                        await m2.load(addr)
                        m1.arm_cr_error(data=True)
                        holders = ["M1 CRRESP Error with data", "M2 IsShared"]
                        shared = RRESP_IS_SHARED if not isinstance(reader, int) and reader[1] == Txn.READ_SHARED \
                            else 0
                        expected.append((SYN_CR_ERROR, m1.port, CHAN_CR, None, addr))
                    expected += await self.read_case(failing, reader, addr, holders, shared)
                    if case == "error with data":
                        self.expect(not m1.cr_error_armed, f"M1 was not snooped for 0x{addr:x}")
                    await self.check_syndromes(expected)
        self.memory.task.cancel()
        self.responses.task.cancel()


# ACE write streams
@pyuvm.test()
class WriteBackStreamTest(ZciTest):
    """WriteBacks of distinct lines in both slices from one ACE port keep its W channel busy."""

    seed = 7
    mem_latency = 100
    cache_lines = 1024
    timeout_us = 20000
    line_count = 640
    window = 2000
    target = 0.90

    async def count_busy(self, port, stats):
        dut = self.env.dut
        valid, ready = getattr(dut, f"ace{port}_wvalid"), getattr(dut, f"ace{port}_wready")
        while stats["start"] is None:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(valid.value) and int(ready.value):
                stats["start"] = now() + 50
        while now() < stats["start"]:
            await RisingEdge(dut.clk)
        for cycle in range(1, self.window + 1):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(valid.value) and int(ready.value):
                stats["busy"] += 1
            elif int(valid.value):
                stats["stalled"] += 1
            if cycle % 500 == 0:
                self.log(f"W channel of port {port}: {stats['busy']} busy cycles of {cycle} "
                         f"({stats['busy'] / cycle:.1%}), {stats['stalled']} with WREADY low")

    async def body(self):
        master = self.masters[0]
        lines = [line_address(number % 2, 0x100 + number // 2, 0x600) for number in range(self.line_count)]

        # Take every line unique and dirty without reading memory
        master.make_unique = 1.0
        payloads = {addr: self.rng.randbytes(LINE_BYTES) for addr in lines}
        for first in range(0, len(lines), 16):
            tasks = [cocotb.start_soon(master.store(addr, payloads[addr])) for addr in lines[first:first + 16]]
            for task in tasks:
                self.expect(await task, "MakeUnique store failed")
        self.expect(all(master.cache.state(addr) == State.UD for addr in lines), "lines not all UD after the stores")
        self.log(f"{len(lines)} dirty lines in M0 at cycle {now()}")

        # Stream the WriteBacks and count the busy cycles of W
        stats = {"start": None, "busy": 0, "stalled": 0}
        counter = cocotb.start_soon(self.count_busy(master.port, stats))
        tasks = [cocotb.start_soon(master.write_back(addr, Txn.WRITE_BACK)) for addr in lines]
        for task in tasks:
            op = await task
            self.expect(op.bresp == RESP_OKAY, f"WriteBack 0x{op.addr:x} got BRESP {op.bresp}")
        await counter
        share = stats["busy"] / self.window
        self.log(f"W channel of port {master.port} busy {share:.1%} of {self.window} cycles from cycle "
                 f"{stats['start']}, target {self.target:.0%}")
        self.expect(share >= self.target, f"W channel busy {share:.1%} of {self.window} cycles, below "
                    f"{self.target:.0%}")

        # Compare every line in memory
        await ClockCycles(self.env.dut.clk, 100)
        wrong = [addr for addr in lines if self.env.mem.line(addr) != payloads[addr]]
        self.expect(not wrong, f"{len(wrong)} lines with wrong memory data, first 0x{wrong[0]:x}" if wrong else "")


# APB wait state
class ApbMonitor:
    """Every APB transfer: the access-phase cycles until PREADY and PRDATA and PSLVERR in each of them."""

    def __init__(self, dut):
        self.dut = dut
        self.transfers = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        cycles = []
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not (int(dut.apb_psel.value) and int(dut.apb_penable.value)):
                cycles = []
                continue
            ready = int(dut.apb_pready.value)
            cycles.append((ready, int(dut.apb_prdata.value), int(dut.apb_pslverr.value)))
            if ready:
                self.transfers.append({"addr": int(dut.apb_paddr.value), "write": int(dut.apb_pwrite.value),
                                       "cycles": cycles, "cycle": now()})
                cycles = []


@pyuvm.test()
class ApbWaitStateTest(ZciTest):
    """Every APB access phase has PREADY low in its first cycle and high in its second, and a read returns
    PRDATA and PSLVERR of the PREADY cycle."""

    async def body(self):
        env = self.env
        monitor = ApbMonitor(env.dut)
        regs = env.regs

        # Access mapped registers
        version = await regs.read(REG_VERSION)
        self.expect(version == VERSION_RESET, f"VERSION reads 0x{version:08x}")
        await regs.write(REG_QUOTA, 20)
        quota = await regs.read(REG_QUOTA)
        self.expect(quota == 20, f"QUOTA reads {quota} after writing 20")
        await regs.write(REG_QUOTA, 32)
        weight = await regs.read(REG_QOS_WEIGHT)
        results = [(REG_VERSION, version, 0), (REG_QUOTA, quota, 0), (REG_QOS_WEIGHT, weight, 0)]

        # Read unmapped addresses, which answer PSLVERR
        for addr in UNMAPPED:
            value = await regs.read(addr, error_expected=True)
            results.append((addr, value, 1))
        await ClockCycles(env.dut.clk, 4)
        monitor.task.cancel()

        # Check PREADY low in the first access cycle and high in the second
        for transfer in monitor.transfers:
            readies = [ready for ready, _, _ in transfer["cycles"]]
            self.expect(readies == [0, 1], f"APB {'write' if transfer['write'] else 'read'} of 0x{transfer['addr']:03x}"
                        f" at cycle {transfer['cycle']}: PREADY per access cycle {readies}, expected [0, 1]")

        # Check that a read returns PRDATA and PSLVERR of the PREADY cycle
        reads = [t for t in monitor.transfers if not t["write"]]
        self.expect(len(reads) == len(results), f"{len(reads)} APB reads seen, {len(results)} made")
        for transfer, (addr, value, error) in zip(reads, results):
            _, prdata, pslverr = transfer["cycles"][-1]
            self.expect(transfer["addr"] == addr, f"APB read of 0x{transfer['addr']:03x} seen, 0x{addr:03x} made")
            self.expect(pslverr == error, f"APB read of 0x{addr:03x}: PSLVERR {pslverr} in the PREADY cycle, "
                        f"expected {error}")
            if not error:
                self.expect(prdata == value, f"APB read of 0x{addr:03x}: the register agent returned 0x{value:08x}, "
                            f"PRDATA in the PREADY cycle is 0x{prdata:08x}")
            self.log(f"APB read of 0x{addr:03x}: access cycles {[(r, hex(d), e) for r, d, e in transfer['cycles']]}")
        self.log(f"{len(monitor.transfers)} APB transfers checked")
