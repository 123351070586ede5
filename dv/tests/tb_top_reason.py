"""Top-level tests of behaviour found by reasoning"""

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
    POLICY_RESET, REG_POLICY, REG_QUARANTINE, REG_RELEASE, RELEASE_LIMIT, AcWatch, ContainedTraffic,
    describe, score,
)
from tb_top_proto import ProtoFaultTest, ResponseLog, show  # noqa: E402
from tb_top_more import filler  # noqa: E402
from tb_top_review import ReviewTest  # noqa: E402

from ace_defs import (  # noqa: E402
    IRQ_OVERFLOW, LINE_BEATS, LINE_BYTES, NUM_SLICES, REG_ACK_TIMEOUT, REG_DEGRADED_CLEAR, REG_IRQ_STATUS, REG_STATUS,
    REG_SYN_ADDR_HI, REG_SYN_ADDR_LO, REG_SYN_COUNT, REG_SYN_INFO, REG_SYN_POP, RESP_DECERR, RESP_OKAY, RESP_SLVERR,
    STATUS_DEGRADED, SYN_BAR_PROTOCOL, SYN_ECC_UNCORRECTABLE, SYN_MEM_WRITE_ERROR, SYN_TYPE_NOT_ALLOWED, Txn,
    line_address, line_of,
)
from fault_ace import CHAN_CD, CHAN_CR, SYN_LATE_SNOOP, SYN_POISON_READ, SYN_SNOOP_TIMEOUT, Fault  # noqa: E402
from fault_lite import FaultLite  # noqa: E402
from tb_top import FULL_STRB, ZciTest  # noqa: E402
from zci_env import now  # noqa: E402

LOCAL_LIMIT = 2000
HOLD_WINDOW = 3000
LONE_HALVES = 4
CLEAR_WALK_WAIT = 6000
MEM_ADDR_BITS = 40


class ReasonTest(ProtoFaultTest):
    """Common steps: polled register bits and answers that must come within a bound."""

    async def register_bit(self, reg, port):
        return await self.regs.read(reg) >> port & 1

    async def within(self, task, limit):
        """Wait up to limit cycles for a task; return its result, or None when it has not ended."""
        for _ in range(limit):
            if task.done():
                return task.result()
            await RisingEdge(self.clock)
        return None

    async def quarantine(self, port, what):
        await self.regs.write(REG_QUARANTINE, 1 << port)
        entered = await self.wait_quarantine(port, 200)
        self.expect(entered is not None, f"{what}: writing QUARANTINE bit {port} did not quarantine the port")
        return entered

    async def healthy_traffic(self, faulty_port, number):
        """Random traffic of every other port on fresh lines; return the tasks and the traffic counts."""
        env = self.env
        coherent = [line_address(s, 0x280 + 8 * number + t, 0x500 + number) for s in range(2) for t in range(4)]
        private = [line_address(s, 0x2D8 + number, 0x508 + t) for s in range(2) for t in range(2)]
        self.lines += coherent + private
        traffic = ContainedTraffic(self, coherent, private, random.Random(self.rng.random()))
        tasks = [cocotb.start_soon(traffic.ace(m, 40)) for m in self.masters if m.port != faulty_port]
        tasks += [cocotb.start_soon(traffic.lite(agent, 24)) for agent in env.lite if agent.port != faulty_port]
        return tasks, traffic

    def check_healthy_syndromes(self, faulty_ports):
        """Healthy ports may log only POISON_READ of a line that a fault poisoned."""
        poisoned = {(port, key) for port, key, _ in self.ref.failed_reads}
        for entry in self.syndromes.entries:
            if entry["port"] in faulty_ports:
                continue
            if entry["code"] == SYN_POISON_READ and (entry["port"], line_of(entry["addr"])) in poisoned:
                continue
            self.expect(False, f"syndrome of a healthy port: {describe(entry)}")


# Late snoop answer while the timeout is only logged
@pyuvm.test()
class LateSnoopLoggedTest(ReasonTest):
    """With SNOOP_TIMEOUT cleared in POLICY, M3 answers a snoop after its timeout: the port stays out of
    quarantine and out of snoops, the late CR or CD line is absorbed and logged as LATE_SNOOP, the line's next
    reader gets the value the specification gives, and after a release the port's snoops take its own answers."""

    timeout_us = 20000

    async def out_of_snoops(self, watch, shared, what):
        """Store from M1 to a line that M3 shares with M2; M3 must not be snooped for it."""
        m1, m2, faulty = self.masters[1], self.masters[2], self.masters[3]
        mark = len(watch.seen)
        stored = await m1.store(shared, self.rng.randbytes(LINE_BYTES))
        self.expect(stored, f"{what}: M1 could not store to 0x{shared:x}")
        self.expect(len(watch.seen) == mark, f"{what}: port {faulty.port} snooped at {watch.seen[mark:]} after its "
                    f"snoop timed out, with the timeout only logged")
        self.expect(not m2.cache.holds(shared), f"{what}: M2 kept 0x{shared:x} after M1's store")

    async def late_case(self, kind, index, faults):
        m0, m1, m2, faulty = self.masters
        port = faulty.port
        what = {"cr": "CR and CD line after the timeout", "cd": "CD line after the timeout",
                "clean": "CR after the timeout on a shared line"}[kind]
        x = line_address(index % 2, 0x2C0 + index, 0x4A0 + index)
        shared = line_address(1 - index % 2, 0x2C8 + index, 0x4A8 + index)
        self.lines += [x, shared]

        # Share one line between M2 and M3, and give M3 the line to snoop
        await m2.load(shared)
        await faulty.load(shared)
        late_delay = self.snoop_timeout + 150
        if kind == "clean":
            await m2.load(x)
            await faulty.load(x)
            faulty.arm_late_answer(late_delay, data=False)
        else:
            await faulty.store(x, self.rng.randbytes(LINE_BYTES))
            self.ref.expose([x])
            if kind == "cr":
                faulty.arm_late_answer(late_delay)
            else:
                faulty.arm_late_cd(late_delay)

        # Snoop M3 from M0 and let the snoop time out
        watch = AcWatch(self.env.dut, port)
        count = len(faulty.faults)
        if kind == "clean":
            stored = await m0.store(x, self.rng.randbytes(16))
            self.expect(stored, f"{what}: M0 store to 0x{x:x} failed")
        else:
            op = await self.read_line(m0, x)
            self.expect(op.resp == RESP_SLVERR, f"{what}: M0 read of 0x{x:x}, whose only dirty copy timed out, got "
                        f"RRESP {op.resp}, expected SLVERR")
        if len(faulty.faults) == count:
            raise AssertionError(f"{what}: M{port} was never snooped for 0x{x:x}")
        timeout = faulty.faults[-1]
        timeout.timeout = self.snoop_timeout
        faults.append(timeout)
        await self.expect_logged(timeout, f"{what}: ")
        self.ref.silenced.add(port)
        watch.start = now()
        self.expect(not await self.register_bit(REG_QUARANTINE, port),
                    f"{what}: port {port} quarantined with SNOOP_TIMEOUT cleared in POLICY")
        self.log(f"{what}: {timeout.describe()} logged, port {port} not quarantined")

        # Let the late answer arrive, then check it was absorbed and logged
        sent = await self.wait_idle(faulty, late_delay + 200)
        if not sent:
            raise AssertionError(f"{what}: M{port} never sent its late answer")
        late = Fault(what, SYN_LATE_SNOOP, port, CHAN_CD if kind == "cd" else CHAN_CR, 0, 0, now() - 20)
        faults.append(late)
        logged = await self.expect_logged(late, f"{what}: ")
        self.log(f"{what}: late answer sent by cycle {now()}, LATE_SNOOP {'logged' if logged else 'not logged'}")

        # Check the line's next reader and that the port stays out of snoops
        if kind == "clean":
            op = await self.read_line(m1, x)
            self.expect(op.resp == RESP_OKAY and op.line_data() == self.ref.value(x),
                        f"{what}: M1 read of 0x{x:x} after M0's store got RRESP {op.resp} or not M0's data")
        else:
            op = await self.read_line(m1, x)
            self.expect(op.resp == RESP_SLVERR, f"{what}: M1 read of the poisoned 0x{x:x} got RRESP {op.resp}")
            payload = self.rng.randbytes(LINE_BYTES)
            resp = await self.lite_full_write(self.env.lite[index % 4], x, payload)
            self.expect(resp == RESP_OKAY, f"{what}: full-line WriteNoSnoop of 0x{x:x} got BRESP {resp}")
            self.ref.cleared(x)
            op = await self.read_line(m1, x)
            self.expect(op.resp == RESP_OKAY and op.line_data() == payload,
                        f"{what}: M1 read of 0x{x:x} after the full-line write got RRESP {op.resp} or old data")
        await self.out_of_snoops(watch, shared, what)
        watch.stop()

        # Quarantine and release the port, so that it is snooped again
        await self.quarantine(port, what)
        faulty.master_reset()
        self.ref.silenced.discard(port)
        self.ref.release(port)
        cycles = await self.release(port)
        self.log(f"{what}: port {port} quarantined by register and released in {cycles} cycles")

        # The next snoop of the port takes the master's own answer
        z = line_address(index % 2, 0x2D0 + index, 0x4B0 + index)
        self.lines.append(z)
        await faulty.store(z, self.rng.randbytes(LINE_BYTES))
        mark = len(faulty.snoops)
        op = await self.read_line(m0, z)
        answers = [record for record in faulty.snoops[mark:] if record.addr == z]
        self.expect(op.resp == RESP_OKAY and op.line_data() == self.ref.value(z),
                    f"{what}: M0 read of 0x{z:x}, dirty in the released M{port}, got RRESP {op.resp} or wrong data")
        self.expect(len(answers) == 1 and answers[0].has_data, f"{what}: M{port} answered {answers} for 0x{z:x}")
        if not await self.wait_idle(faulty, self.snoop_timeout):
            raise AssertionError(f"{what}: the CR of M{port} for the snoop of 0x{z:x} was never taken")
        await faulty.evict(z)
        self.log(f"{what}: after the release M{port} answered the snoop of 0x{z:x} with its own CR and CD")

    async def body(self):
        await self.setup()
        await self.regs.write(REG_POLICY, POLICY_RESET & ~(1 << SYN_SNOOP_TIMEOUT))
        port = self.masters[3].port
        self.ref.faulty = {port}
        self.lines = []
        faults = []
        for index, kind in enumerate(("cr", "cd", "clean")):
            await self.late_case(kind, index, faults)
        await self.regs.write(REG_POLICY, POLICY_RESET)
        await self.finish(self.lines)

        # Check every expected syndrome once, and nothing else but reads of poisoned lines
        misses, rest = score(faults, self.syndromes.entries)
        for fault in misses:
            self.expect(False, f"not logged: {fault.describe()}")
        poisoned = {(reader, key) for reader, key, _ in self.ref.failed_reads}
        for entry in rest:
            if entry["code"] == SYN_POISON_READ and (entry["port"], line_of(entry["addr"])) in poisoned:
                continue
            self.expect(False, f"unexpected syndrome: {describe(entry)}")
        self.log(f"{len(faults) - len(misses)} of {len(faults)} expected syndromes logged")


# A held response that the master never takes
@pyuvm.test()
class HeldResponseContainmentTest(ReasonTest):
    """ACE port 2 holds an R beat and ACE-Lite port 5 a B that their masters never take, through a software
    quarantine and the master's reset. The other channel still gets its local answer, a request of the reset
    master on the held channel gets its local answer only after the held beat, the release waits for that
    answer, and the other seven ports run their traffic to the end meanwhile."""

    seed = 61
    cache_lines = 8
    timeout_us = 200000

    async def hold_and_release(self, log, port, channel, payload, later, take, what):
        """Write RELEASE with the beat held and a later local answer behind it, and run the other ports.

        The port cannot withdraw the held beat, so the later answer and with it the release must wait.
        """
        await self.regs.write(REG_RELEASE, 1 << port)
        tasks, traffic = await self.healthy_traffic(port, port)
        start = now()
        for task in tasks:
            await task
        finished = now()
        await ClockCycles(self.clock, max(0, HOLD_WINDOW - (finished - start)))
        still = log.offered(port, channel)
        quarantined = await self.register_bit(REG_QUARANTINE, port)
        pending = await self.register_bit(REG_RELEASE, port)
        self.expect(still == payload, f"{what}: {channel} offered {show(payload)} at the quarantine, {show(still)} "
                    f"after the other ports' traffic")
        self.expect(not later.done(), f"{what}: the reset master's request was answered while the {channel} it "
                    f"never took was still offered")
        self.expect(quarantined and pending, f"{what}: QUARANTINE bit {quarantined}, RELEASE bit {pending} with a "
                    f"local answer owed behind the held {channel}, expected the release to wait")
        self.log(f"{what}: healthy traffic {traffic.counts} finished in {finished - start} cycles while the port held "
                 f"{channel} {show(payload)}, QUARANTINE bit {quarantined}, RELEASE bit {pending}")

        # Let the master take the beat; the local answer and the release follow
        taken_from = now()
        take()
        answer = await self.within(later, LOCAL_LIMIT)
        self.expect(answer is not None, f"{what}: no local answer {LOCAL_LIMIT} cycles after the master took the "
                    f"held {channel}")
        released = False
        while not released and now() - taken_from <= RELEASE_LIMIT:
            released = not await self.register_bit(REG_QUARANTINE, port)
            if not released:
                await ClockCycles(self.clock, 32)
        cycles = now() - taken_from
        self.expect(released, f"{what}: port {port} still quarantined {RELEASE_LIMIT} cycles after "
                    f"its master took the {channel}")
        taken = log.since(port, channel, taken_from - 1)
        self.expect(taken[:1] == [payload], f"{what}: the master took {[show(p) for p in taken]} on {channel}, "
                    f"expected the held {show(payload)} first")
        self.log(f"{what}: released {cycles} cycles after the master took the {channel}")
        return answer

    async def ace_case(self, log):
        victim, m0 = self.masters[2], self.masters[0]
        port = victim.port
        what = f"ACE port {port} holding R"

        # Share a line with M0, then offer the first beat of a read with RREADY low
        shared = line_address(0, 0x3C0, 0x510)
        self.lines.append(shared)
        await m0.load(shared)
        await victim.load(shared)
        victim.r.pause = True
        await ClockCycles(self.clock, 20)
        held_line = line_address(1, 0x3C1, 0x511)
        self.lines.append(held_line)
        read = cocotb.start_soon(victim.read(held_line, Txn.READ_ONCE, arid=1))
        payload = await self.wait_offered(log, port, "R")
        if payload is None or payload[0] != 1:
            raise AssertionError(f"{what}: port {port} offered {show(payload)}, not the first beat of read ID 1")
        self.ref.silenced.add(port)
        await self.quarantine(port, what)

        # A write still gets its local B while the R channel is held
        dropped = line_address(0, 0x3C2, 0x512)
        self.lines.append(dropped)
        self.ref.value(dropped)
        write = cocotb.start_soon(victim.write(dropped, Txn.WRITE_NO_SNOOP, self.rng.randbytes(LINE_BYTES), awid=2))
        op = await self.within(write, LOCAL_LIMIT)
        self.expect(op is not None and op.bresp == RESP_SLVERR,
                    f"{what}: WriteNoSnoop in quarantine got {op.bresp if op else 'no B'} within {LOCAL_LIMIT} cycles, "
                    f"expected a local SLVERR")

        # Another port takes the shared line without snooping the quarantined one
        stored = await m0.store(shared, self.rng.randbytes(LINE_BYTES))
        self.expect(stored, f"{what}: M0 could not store to 0x{shared:x} while port {port} was quarantined")

        # Reset the master, which still never takes the beat, and read again on the held channel
        victim.master_reset()
        victim.r.pause = True
        await read
        later = cocotb.start_soon(victim.read(line_address(1, 0x3C4, 0x514), Txn.READ_NO_SNOOP, arid=3))

        def take():
            victim.r.pause = False

        op = await self.hold_and_release(log, port, "R", payload, later, take, what)
        if op is not None:
            self.expect([resp & 3 for _, resp in op.beats] == [RESP_SLVERR] * LINE_BEATS,
                        f"{what}: the reset master's ReadNoSnoop got {[hex(r) for _, r in op.beats]}, expected "
                        f"{LINE_BEATS} local SLVERR beats")
        self.expect(victim.held_taken and victim.held_taken[-1][0] == "r",
                    f"{what}: the reset master did not take the held beat, {victim.held_taken}")
        self.ref.silenced.discard(port)
        self.ref.release(port)

        # Read again from the released port
        fresh = line_address(1, 0x3C3, 0x513)
        self.lines.append(fresh)
        op = await self.read_line(victim, fresh)
        self.expect(op.resp == RESP_OKAY, f"{what}: ReadShared of 0x{fresh:x} after the release got RRESP {op.resp}")

    async def lite_case(self, log):
        faulty = self.lite_faults[1]
        agent = faulty.agent
        port = faulty.port
        what = f"ACE-Lite port {port} holding B"
        write_if = agent.master.write_if

        # Offer the B of a write with BREADY low
        write_if.b_channel.pause = True
        await ClockCycles(self.clock, 20)
        held_line = line_address(0, 0x3D0, 0x518)
        self.lines.append(held_line)
        data = self.rng.randbytes(LINE_BYTES)
        start = now()
        write = cocotb.start_soon(agent.write(held_line, data, Txn.WRITE_NO_SNOOP, awid=3))
        payload = await self.wait_offered(log, port, "B")
        if payload is None or payload[0] != 3:
            raise AssertionError(f"{what}: port {port} offered {show(payload)}, not the B of write ID 3")
        self.expect(payload[1] == RESP_OKAY, f"{what}: the held B has BRESP {payload[1]}")
        self.ref.lite_write(held_line, data, FULL_STRB, start, now())
        await self.quarantine(port, what)

        # A read still gets its local answer while the B channel is held
        read = cocotb.start_soon(agent.read(line_address(1, 0x3D1, 0x519), LINE_BYTES, Txn.READ_NO_SNOOP, arid=4))
        result = await self.within(read, LOCAL_LIMIT)
        resp = result[0] if result else None
        self.expect(resp == RESP_SLVERR, f"{what}: ReadNoSnoop in quarantine got {resp} within {LOCAL_LIMIT} "
                    f"cycles, expected a local SLVERR")

        # Reset the master, which still never takes the B, and write again on the held channel
        faulty.master_reset()
        write_if.b_channel.pause = True
        write.cancel()
        dropped = line_address(1, 0x3D3, 0x51B)
        self.lines.append(dropped)
        self.ref.value(dropped)
        later = cocotb.start_soon(agent.write(dropped, self.rng.randbytes(LINE_BYTES), Txn.WRITE_NO_SNOOP, awid=5))

        def take():
            write_if.b_channel.pause = False

        result = await self.hold_and_release(log, port, "B", payload, later, take, what)
        if result is not None:
            self.expect(result[0] == RESP_SLVERR, f"{what}: the reset master's WriteNoSnoop got BRESP {result[0]}, "
                        f"expected a local SLVERR")
        self.expect(agent.held_taken and agent.held_taken[-1][0] == "B",
                    f"{what}: the reset master did not take the held B, {agent.held_taken}")

        # Write and read again from the released port
        fresh = line_address(1, 0x3D2, 0x51A)
        self.lines.append(fresh)
        data = self.rng.randbytes(LINE_BYTES)
        resp = await self.lite_full_write(agent, fresh, data)
        self.expect(resp == RESP_OKAY, f"{what}: WriteNoSnoop of 0x{fresh:x} after the release got BRESP {resp}")
        resp, got, _, _ = await agent.read(fresh, LINE_BYTES, Txn.READ_NO_SNOOP)
        self.expect(resp == RESP_OKAY and got == data, f"{what}: ReadNoSnoop of 0x{fresh:x} after the release got "
                    f"{resp} or wrong data")

    async def body(self):
        await self.setup()
        log = ResponseLog(self.env.dut)
        faulty_ports = {self.masters[2].port, self.lite_faults[1].port}
        self.ref.faulty = set(faulty_ports)
        self.lines = []
        await self.ace_case(log)
        await self.lite_case(log)
        log.task.cancel()
        await self.finish(self.lines)
        self.check_healthy_syndromes(faulty_ports)


# Lone barrier halves without a pairing timeout
class ArHalfCount:
    """AR barrier halves taken at one port, and the cycles with ARVALID high and ARREADY low."""

    def __init__(self, dut, port):
        prefix = f"ace{port}" if port < 4 else f"lite{port - 4}"
        self.valid = getattr(dut, f"{prefix}_arvalid")
        self.ready = getattr(dut, f"{prefix}_arready")
        self.bar = getattr(dut, f"{prefix}_arbar", None)
        self.user = getattr(dut, f"{prefix}_aruser", None) if self.bar is None else None
        self.clock = dut.clk
        self.halves = 0
        self.taken = 0
        self.stalled = 0
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.clock)
            await ReadOnly()
            if not int(self.valid.value):
                continue
            if not int(self.ready.value):
                self.stalled += 1
                continue
            self.taken += 1
            bar = int(self.bar.value) if self.bar is not None else int(self.user.value) >> 6 & 3
            self.halves += bar & 1


@pyuvm.test()
class LoneBarrierHalvesTest(ReasonTest):
    """With ACK_TIMEOUT = 0, ACE port 1 and ACE-Lite port 6 each send four lone AR barrier halves: that port's
    AR channel stops while its AW channel, the other ports and their barriers carry on, nothing is logged or
    quarantined, and a software quarantine drops the halves, answers the later reads locally and lets the
    released port pair new barriers afresh."""

    seed = 67
    timeout_us = 100000

    def lone_half(self, agent, ident):
        if hasattr(agent, "raw_read"):
            return cocotb.start_soon(agent.raw_read(0, Txn.READ_BARRIER, arid=ident, length=0,
                                                    encoding=(0b01, 0, 0b01)))
        return cocotb.start_soon(agent.read(0, Txn.READ_BARRIER, arid=ident, length=0, encoding=(0b01, 0, 0b01)))

    def later_read(self, agent, addr, ident):
        if hasattr(agent, "raw_read"):
            return cocotb.start_soon(agent.read(addr, LINE_BYTES, Txn.READ_NO_SNOOP, arid=ident))
        return cocotb.start_soon(agent.read(addr, Txn.READ_NO_SNOOP, arid=ident))

    @staticmethod
    def read_resps(result):
        if result is None:
            return None
        if isinstance(result, tuple):
            return [result[0]] if result[0] is not None else None
        return [resp & 3 for _, resp in result.beats]

    async def write_line(self, agent, addr, ident):
        payload = self.rng.randbytes(LINE_BYTES)
        start = now()
        if hasattr(agent, "raw_read"):
            resp, _, end = await agent.write(addr, payload, Txn.WRITE_NO_SNOOP, awid=ident)
        else:
            op = await agent.write(addr, Txn.WRITE_NO_SNOOP, payload, awid=ident)
            resp, end = op.bresp, op.t_b
        if resp == RESP_OKAY:
            self.ref.lite_write(addr, payload, FULL_STRB, start, end)
        return resp

    async def lite_barrier(self, lite, ident, sync):
        """Both halves of a barrier from an ACE-Lite port; return (RRESP, BRESP)."""
        from tb_top_bar import lite_raw_write
        bar = 0b11 if sync else 0b01
        read = cocotb.start_soon(lite.raw_read(0, Txn.READ_BARRIER, arid=ident, length=0, encoding=(bar, 0, 0b01)))
        bresp = await lite_raw_write(self.clock, lite, ident, lite.write_user((bar, 0, 0b01)))
        beats, _, _ = await read
        return [resp & 3 for _, resp, _ in beats], bresp

    async def other_barriers(self, faulty_port, rounds):
        """Barriers of every other port, each answered OKAY on both halves."""
        env = self.env
        done = 0
        for number in range(rounds):
            sync = number % 2 == 1
            tasks = [cocotb.start_soon(m.barrier(sync=sync, arid=5, awid=5)) for m in self.masters
                     if m.port != faulty_port]
            for task in tasks:
                read, write = await task
                self.expect(read.rresp & 3 == RESP_OKAY and write.bresp == RESP_OKAY,
                            f"barrier of a healthy ACE port: RRESP 0x{read.rresp:x}, BRESP {write.bresp}")
                done += 1
            for lite in env.lite:
                if lite.port == faulty_port:
                    continue
                rresps, bresp = await self.lite_barrier(lite, 0x60 + number, sync)
                self.expect(rresps == [RESP_OKAY] and bresp == RESP_OKAY,
                            f"barrier of healthy port {lite.port}: R {rresps}, BRESP {bresp}")
                done += 1
        return done

    async def lone_case(self, agent, port, number):
        env = self.env
        what = f"port {port} with {LONE_HALVES} lone AR halves"
        count = ArHalfCount(env.dut, port)

        # Send the lone halves and wait until the port has taken all of them
        halves = [self.lone_half(agent, 8 + k) for k in range(LONE_HALVES)]
        for _ in range(500):
            if count.halves >= LONE_HALVES:
                break
            await RisingEdge(self.clock)
        if count.halves < LONE_HALVES:
            raise AssertionError(f"{what}: only {count.halves} halves taken")

        # Later reads of the port stop at its AR channel
        later_lines = [line_address(k % 2, 0x3E0 + number, 0x520 + k) for k in range(3)]
        self.lines += later_lines
        for addr in later_lines:
            self.ref.value(addr)
        later = [self.later_read(agent, addr, 0x10 + k) for k, addr in enumerate(later_lines)]

        # Its AW channel, the other ports and their barriers carry on
        tasks, traffic = await self.healthy_traffic(port, number + 8)
        own_line = line_address(number % 2, 0x3E8 + number, 0x528)
        self.lines.append(own_line)
        resp = await self.within(cocotb.start_soon(self.write_line(agent, own_line, 0x20)), LOCAL_LIMIT)
        self.expect(resp == RESP_OKAY, f"{what}: WriteNoSnoop of 0x{own_line:x} got {resp} within {LOCAL_LIMIT} "
                    f"cycles while the AR channel was stopped")
        barriers = await self.other_barriers(port, 3)
        for task in tasks:
            await task
        await ClockCycles(self.clock, 500)
        self.expect(not any(half.done() for half in halves), f"{what}: a lone half was answered with ACK_TIMEOUT = 0")
        self.expect(not any(read.done() for read in later), f"{what}: a later read was answered while "
                    f"{LONE_HALVES} halves were pending")
        self.expect(count.stalled > 0 and int(count.valid.value) and not int(count.ready.value),
                    f"{what}: ARREADY not held low behind the lone halves ({count.taken} ARs taken)")
        self.expect(not await self.register_bit(REG_QUARANTINE, port), f"{what}: port quarantined without a "
                    f"quarantining event")
        logged = self.syndromes.find(lambda entry: entry["port"] == port)
        self.expect(not logged, f"{what}: lone halves without a timeout logged {[describe(e) for e in logged]}")
        self.log(f"{what}: {count.taken} ARs taken, AR stalled {count.stalled} cycles, own write BRESP {resp}, "
                 f"{barriers} barriers of other ports done, healthy traffic {traffic.counts}")

        # Quarantine drops the halves and answers the later reads locally
        await self.quarantine(port, what)
        results = []
        for read in later:
            results.append(self.read_resps(await self.within(read, LOCAL_LIMIT)))
        expected = [[RESP_SLVERR] * LINE_BEATS, [RESP_SLVERR]]
        self.expect(all(result in expected for result in results),
                    f"{what}: later reads got {results} after the quarantine, expected local SLVERR answers")
        await ClockCycles(self.clock, 200)
        self.expect(not any(half.done() for half in halves), f"{what}: a lone half was answered after the quarantine, "
                    f"whose response must be dropped")
        count.task.cancel()

        # Reset the master, release, and pair new barriers
        if hasattr(agent, "raw_read"):
            self.lite_faults[port - 4].master_reset()
        else:
            agent.master_reset()
        for half in halves:
            half.cancel()
        self.ref.release(port)
        cycles = await self.release(port)
        for number_after, sync in enumerate((False, True)):
            ident = 0x30 + number_after
            if hasattr(agent, "raw_read"):
                rresps, bresp = await self.lite_barrier(agent, ident, sync)
            else:
                read, write = await agent.barrier(sync=sync, arid=ident, awid=ident)
                rresps, bresp = [resp & 3 for _, resp in read.beats], write.bresp
            self.expect(rresps == [RESP_OKAY] and bresp == RESP_OKAY,
                        f"{what}: barrier {number_after} after the release got R {rresps}, BRESP {bresp}")
        resp = await self.write_line(agent, own_line, 0x21)
        self.expect(resp == RESP_OKAY, f"{what}: WriteNoSnoop after the release got BRESP {resp}")
        self.log(f"{what}: released in {cycles} cycles, new barriers paired afresh")

    async def body(self):
        await self.setup()
        env = self.env
        await self.regs.write(REG_ACK_TIMEOUT, 0)
        self.lines = []
        cases = [(self.masters[1], 1), (env.lite[2], env.lite[2].port)]
        self.ref.faulty = {port for _, port in cases}
        for number, (agent, port) in enumerate(cases):
            await self.lone_case(agent, port, number)
        await self.regs.write(REG_ACK_TIMEOUT, self.timeout_cycles)
        await self.finish(self.lines)
        bar = self.syndromes.find(lambda entry: entry["code"] == SYN_BAR_PROTOCOL)
        self.expect(not bar, f"BAR_PROTOCOL logged with ACK_TIMEOUT = 0: {[describe(e) for e in bar]}")
        self.check_healthy_syndromes(self.ref.faulty)


# Snoop timeout of a requester named by a degraded rebuild
@pyuvm.test()
class DegradedRequesterTimeoutTest(ReasonTest):
    """A CleanShared from M3 that misses in a degraded set names M3 owner-unique in the rebuilt entry although
    it holds no copy. A later read of the line from M1 snoops M3, which does not answer: the snoop times out,
    the read gets SLVERR, the line stays poisoned until a full-line write and M3 is quarantined."""

    timeout_us = 20000

    async def body(self):
        await self.setup()
        env = self.env
        m0, m1, m2, faulty = self.masters
        port = faulty.port
        self.ref.faulty = {port}
        lines = []
        faults = []
        for slice_index in range(2):
            set_index = 0x2F0 + slice_index
            z = line_address(slice_index, set_index, 0x540)
            x = line_address(slice_index, set_index, 0x541)
            lines += [z, x]
            what = f"M{port} CleanShared of 0x{x:x} in degraded set 0x{set_index:x} of slice {slice_index}"

            # Break the filter word of a dirty line: a presence bit and a tag bit
            await m0.store(z, self.rng.randbytes(LINE_BYTES))
            await env.quiesce()
            env.flip_filter_bits(z, [2, 10])
            await m1.load(z)
            await env.quiesce()
            broken = self.syndromes.find(lambda e: e["code"] == SYN_ECC_UNCORRECTABLE and line_of(e["addr"]) == z)
            for _ in range(8):
                if broken:
                    break
                await ClockCycles(self.clock, 64)
                broken = self.syndromes.find(lambda e: e["code"] == SYN_ECC_UNCORRECTABLE
                                             and line_of(e["addr"]) == z)
            if not broken:
                raise AssertionError(f"{what}: the set was not made degraded, log {self.syndromes.entries[-4:]}")

            # Send the CleanShared of a line that no cache holds
            self.expect(not any(m.cache.holds(x) for m in self.masters), f"{what}: 0x{x:x} is cached")
            op = await faulty.maintain(x, Txn.CLEAN_SHARED)
            self.expect(op.resp == RESP_OKAY, f"{what}: RRESP {op.resp}")
            await env.quiesce()
            entry = env.read_filter(x)
            self.expect(entry is not None and entry.presence == {port} and entry.owner_unique,
                        f"{what}: rebuilt entry {entry}, expected M{port} alone and owner-unique")
            self.ref.expose([x])

            # Read the line from M1, whose snoop of M3 gets no answer
            faulty.arm_drop_cr()
            count = len(faulty.faults)
            op = await self.read_line(m1, x)
            if len(faulty.faults) == count:
                raise AssertionError(f"{what}: M1's read of 0x{x:x} never snooped M{port}")
            timeout = faulty.faults[-1]
            timeout.timeout = self.snoop_timeout
            faults.append(timeout)
            self.expect(op.resp == RESP_SLVERR, f"{what}: M1 read after the snoop timeout got RRESP {op.resp}, "
                        f"expected SLVERR for the poisoned line")
            await self.expect_logged(timeout, f"{what}: ")
            entered = await self.wait_quarantine(port, self.snoop_timeout + 600)
            self.expect(entered is not None, f"{what}: port {port} not quarantined after {timeout.describe()}")
            op = await self.read_line(m2, x)
            self.expect(op.resp == RESP_SLVERR, f"{what}: M2 read of the poisoned 0x{x:x} got RRESP {op.resp}")
            self.log(f"{what}: M{port} named owner-unique without a copy, its snoop timeout poisoned the line and "
                     f"quarantined the port at cycle {entered}")

            # Release the port, then clear the poison with a full-line write
            faulty.master_reset()
            self.ref.release(port)
            cycles = await self.release(port)
            self.expect(self.filter_poisoned(x), f"{what}: 0x{x:x} not poisoned in the filter after the walk")
            payload = self.rng.randbytes(LINE_BYTES)
            resp = await self.lite_full_write(env.lite[slice_index], x, payload)
            self.expect(resp == RESP_OKAY, f"{what}: full-line WriteNoSnoop of 0x{x:x} got BRESP {resp}")
            self.ref.cleared(x)
            op = await self.read_line(m2, x)
            self.expect(op.resp == RESP_OKAY and op.line_data() == payload,
                        f"{what}: M2 read after the full-line write got RRESP {op.resp} or old data")
            self.log(f"{what}: released in {cycles} cycles, the full-line write cleared the poison")
        await self.finish(lines)

        # Only the timeouts, the set breaks and reads of the poisoned lines may be logged
        misses, rest = score(faults, self.syndromes.entries)
        for fault in misses:
            self.expect(False, f"not logged: {fault.describe()}")
        poisoned = {(reader, key) for reader, key, _ in self.ref.failed_reads}
        for entry in rest:
            if entry["code"] == SYN_ECC_UNCORRECTABLE:
                continue
            if entry["code"] == SYN_POISON_READ and (entry["port"], line_of(entry["addr"])) in poisoned:
                continue
            self.expect(False, f"unexpected syndrome: {describe(entry)}")


# Request bins against a quarantining event dropped at a full log
@pyuvm.test()
class QuarantineBinsTest(ZciTest):
    """A quarantining event from ACE-Lite port 5 is dropped at a full log while a drain of the log is under way
    that began at a count below 15. The port's next ReadOnce is answered locally with SLVERR, so the functional
    coverage must not count it in a request bin, although no read of the log shows the quarantine."""

    timeout_us = 10000
    filler = (0, 0b0100, 0b01)

    async def fill(self, master, count, first_id):
        """Illegal ARs from an ACE port, each logged once as ILLEGAL_ENCODING and never sampled in a bin."""
        for number in range(count):
            op = await master.read(line_address(0, 0x3F0, 0x560 + number), Txn.READ_SHARED, arid=first_id + number,
                                   encoding=self.filler)
            self.expect(op.resp == RESP_DECERR, f"illegal AR {number} of M{master.port} got RRESP {op.resp}")
        await ClockCycles(self.env.dut.clk, 50)

    async def pop(self, count):
        """Pop count entries the way a test reads the log: SYN_INFO, SYN_ADDR_LO, SYN_ADDR_HI, then SYN_POP."""
        regs = self.env.regs
        codes = []
        for _ in range(count):
            codes.append(await regs.read(REG_SYN_INFO) & 0x1F)
            await regs.read(REG_SYN_ADDR_LO)
            await regs.read(REG_SYN_ADDR_HI)
            await regs.write(REG_SYN_POP, 0)
        return codes

    async def body(self):
        env = self.env
        regs = env.regs
        m0, m1 = self.masters[0], self.masters[1]
        lite = env.lite[1]
        port = lite.port
        await regs.write(REG_POLICY, POLICY_RESET | 1 << SYN_TYPE_NOT_ALLOWED)
        self.expect(await regs.read(REG_SYN_COUNT) == 0, "syndrome log not empty at the start")

        # Start a drain at a count of 10
        await self.fill(m0, 10, 0)
        count = await regs.read(REG_SYN_COUNT) & 0x1F
        if count != 10:
            raise AssertionError(f"SYN_COUNT reads {count} after 10 illegal ARs")
        self.log(f"drain started at cycle {now()} with 10 entries")

        # Fill the log, then drop the quarantining event of port 5
        await self.fill(m1, 6, 0)
        dvm = cocotb.start_soon(lite.raw_read(0, Txn.DVM_MESSAGE, arid=0x10, length=0))
        for _ in range(300):
            if dvm.done():
                break
            await RisingEdge(env.dut.clk)

        # The quarantine that the DVM message starts may drop its own DECERR answer
        if dvm.done():
            beats = [resp & 3 for _, resp, _ in dvm.result()[0]]
            self.expect(beats == [RESP_DECERR], f"DVM message of port {port} got {beats}, expected one DECERR beat")
        self.log(f"DVM message of port {port} {'answered' if dvm.done() else 'not answered'} by cycle {now()}")

        # Read a line from the quarantined port
        before = set(env.fcov.requests)
        addr = line_address(1, 0x3F1, 0x570)
        resp, _, _, _ = await lite.read(addr, LINE_BYTES, Txn.READ_ONCE, arid=0x11)
        self.expect(resp == RESP_SLVERR, f"ReadOnce of 0x{addr:x} from port {port} got {resp}, expected the "
                    f"local SLVERR of a quarantined port")

        # Finish the drain, then read the rest of the log
        first = await self.pop(10)
        rest_count = await regs.read(REG_SYN_COUNT) & 0x1F
        rest = await self.pop(rest_count)
        added = set(env.fcov.requests) - before
        self.log(f"log drained: {len(first)} entries, then {rest_count} more; bins added since the ReadOnce {added}")

        # Check the scenario: the event was dropped and the port quarantined
        self.expect(SYN_TYPE_NOT_ALLOWED not in first + rest, f"the TYPE_NOT_ALLOWED event of port {port} reached "
                    f"the log, codes {first + rest}")
        self.expect(rest_count == 6, f"{rest_count} entries left after the first drain, expected 6")
        overflow = await regs.read(REG_IRQ_STATUS) & IRQ_OVERFLOW
        quarantined = await regs.read(REG_QUARANTINE) >> port & 1
        self.expect(overflow and quarantined, f"IRQ_STATUS.OVERFLOW {overflow >> 1}, QUARANTINE bit {quarantined}, "
                    f"expected the dropped event to have quarantined port {port}")
        self.expect(not added, f"the local SLVERR answer of quarantined port {port} was counted in {added}")

        # Reset the master, release the port and restore the log and POLICY
        FaultLite(lite, env.dut.clk, now).master_reset()
        dvm.cancel()
        await regs.write(REG_IRQ_STATUS, IRQ_OVERFLOW)
        await regs.write(REG_RELEASE, 1 << port)
        for _ in range(100):
            if not await regs.read(REG_QUARANTINE) >> port & 1:
                break
            await ClockCycles(env.dut.clk, 32)
        else:
            self.expect(False, f"port {port} still quarantined after RELEASE")
        await regs.write(REG_POLICY, POLICY_RESET)


# Degraded flag cleared over a way that broke after the flush
@pyuvm.test()
class DegradedClearWindowTest(ZciTest):
    """After the caches are flushed, M0 takes a line dirty and its filter word breaks. Misses from M1 then degrade
    the set until one of them is allocated into the broken way, and DEGRADED_CLEAR is written. A lookup found the
    broken word before that clear, so the set must stay degraded through its walk, and a read of the line from M2
    still snoops M0 and gets its data. After a second flush, no lookup has found a broken word since the first
    walk read the set, so a second clear leaves no set degraded."""

    timeout_us = 20000
    slice_index = 1
    set_index = 0x3F4
    spare_lines = 24

    async def broken_word_left(self, way, injected):
        await self.env.quiesce()
        return self.env.filter_word(self.slice_index, self.set_index, way) == injected

    async def body(self):
        env = self.env
        regs = env.regs
        m0, m1, m2 = self.masters[0], self.masters[1], self.masters[2]
        lost = line_address(self.slice_index, self.set_index, 0x580)
        self.expect(not await regs.read(REG_STATUS) & STATUS_DEGRADED, "a set is degraded at the start")

        # Take the line dirty in M0 after the flush, then break its word: a presence bit and a tag bit
        self.expect(await m0.store(lost, self.rng.randbytes(LINE_BYTES)), f"M0 store to 0x{lost:x} failed")
        await env.quiesce()
        way = env.flip_filter_bits(lost, [3, 10])
        injected = env.filter_word(self.slice_index, self.set_index, way)
        self.log(f"word of 0x{lost:x} broken in way {way} of set 0x{self.set_index:x}, slice {self.slice_index}")

        # Miss into the set from M1 until a miss takes the broken way
        taken = None
        for number in range(self.spare_lines):
            spare = line_address(self.slice_index, self.set_index, 0x590 + number)
            await m1.load(spare)
            if not await self.broken_word_left(way, injected):
                taken = number + 1
                break
        if taken is None:
            raise AssertionError(f"{self.spare_lines} misses into set 0x{self.set_index:x} left the broken way "
                                 f"{way} unwritten")
        status = await regs.read(REG_STATUS)
        self.expect(status & STATUS_DEGRADED, f"STATUS 0x{status:x} after a lookup found the broken word")
        self.log(f"miss {taken} from M1 took the broken way {way}, STATUS.DEGRADED {status >> 1 & 1}")

        # Clear the degraded sets and wait for the walk
        await regs.write(REG_DEGRADED_CLEAR, 1)
        await ClockCycles(env.dut.clk, CLEAR_WALK_WAIT)
        status = await regs.read(REG_STATUS)
        self.log(f"STATUS.DEGRADED {status >> 1 & 1} {CLEAR_WALK_WAIT} cycles after DEGRADED_CLEAR")

        # The line's only current copy is still in M0, so the set must stay degraded and its reader snoop M0
        self.expect(status & STATUS_DEGRADED, f"STATUS.DEGRADED clear after the first walk, although a lookup found "
                    f"the broken word before DEGRADED_CLEAR was written and M0 still holds 0x{lost:x} dirty")
        mark = len(m0.snoops)
        await m2.load(lost)
        snooped = [record for record in m0.snoops[mark:] if record.addr == lost]
        self.expect(snooped, f"M2 read of 0x{lost:x} did not snoop M0, which holds it dirty")
        self.expect(m2.cache.data(lost) == env.ref.value(lost), f"M2 read of 0x{lost:x} returned stale data")
        self.log(f"M2 read of 0x{lost:x}: {len(snooped)} snoop(s) of M0")

        # Flush every ACE cache and clear again, which must leave no set degraded
        for master in self.masters:
            for addr in list(master.cache.lines):
                await master.evict(addr)
        await env.quiesce()
        await regs.write(REG_DEGRADED_CLEAR, 1)
        await ClockCycles(env.dut.clk, CLEAR_WALK_WAIT)
        status = await regs.read(REG_STATUS)
        self.log(f"STATUS.DEGRADED {status >> 1 & 1} {CLEAR_WALK_WAIT} cycles after the second DEGRADED_CLEAR")
        self.expect(not status & STATUS_DEGRADED, f"STATUS 0x{status:x} after the second clear walk, although no "
                    f"lookup found a broken word after the first walk read set 0x{self.set_index:x}")

        # Leave the filter check to the lines that kept an entry, and take the set breaks from the log
        for entry in await regs.syndromes():
            self.expect(entry["code"] == SYN_ECC_UNCORRECTABLE, f"unexpected syndrome code {entry['code']} port "
                        f"{entry['port']} addr 0x{entry['addr']:x}")


# Requests that miss in a set whose lost way held poison
class MemoryReads:
    """Lines of the memory ARs that the fabric issues, ahead of the latency stage."""

    def __init__(self, dut):
        self.dut = dut
        self.lines = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            valid, ready = int(dut.mem_arvalid.value), int(dut.mem_arready.value)
            if not valid & ready:
                continue
            addrs = int(dut.mem_araddr.value)
            for slice_index in range(NUM_SLICES):
                if valid >> slice_index & ready >> slice_index & 1:
                    self.lines.append(line_of(addrs >> (MEM_ADDR_BITS * slice_index) & (1 << MEM_ADDR_BITS) - 1))

    def count(self, addr):
        return self.lines.count(line_of(addr))


def syndrome_text(entries):
    return [f"code {e['code']} port {e['port']} chan {e['chan']} id 0x{e['id']:x} addr 0x{e['addr']:x}"
            for e in entries]


LOST_SET_LINES = ("poisoned", "written_back", "write_back_miss", "evict_miss", "maintained", "no_snoop_read",
                  "line_unique", "unique", "made_unique", "no_snoop_write", "failed_no_snoop_write",
                  "partial_no_snoop", "partial_unique")
HALF_LINE = LINE_BYTES // 2
HALF_STRB = (1 << HALF_LINE) - 1


@pyuvm.test()
class LostPoisonedSetTest(ReviewTest):
    """A poisoned filter word breaks, and every request kind then misses in its set in each slice. Reads and
    maintenance are answered SLVERR without POISON_READ and rebuild the line poisoned, a ReadNoSnoop reads no
    memory, full-line writes and MakeUnique leave the line readable with their data, and partial writes,
    memory updates and evictions leave it possibly poisoned. A line written back by its last holder before
    the break is answered SLVERR in the same way."""

    timeout_us = 30000

    def snoop_marks(self):
        return [len(master.snoops) for master in self.masters]

    def snooped(self, addr, marks):
        """Ports of the ACE masters that took a snoop of the line since the marks."""
        return {master.port for master, mark in zip(self.masters, marks)
                if any(record.addr == line_of(addr) for record in master.snoops[mark:])}

    def expect_broadcast(self, addr, marks, requester, what):
        expected = {master.port for master in self.masters} - {requester}
        seen = self.snooped(addr, marks)
        self.expect(seen >= expected, f"{what}: snoops of ports {sorted(seen)}, expected every ACE port "
                    f"{sorted(expected)}")

    def expect_no_snoop(self, addr, marks, what):
        seen = self.snooped(addr, marks)
        self.expect(not seen, f"{what}: snooped ports {sorted(seen)}, expected no snoop")

    async def expect_no_syndrome(self, what):
        entries = await self.env.regs.syndromes()
        self.expect(not entries, f"{what}: logged {syndrome_text(entries)}, expected nothing")

    async def expect_poison_read(self, addr, what):
        """The line has a poisoned entry: a ReadOnce is answered SLVERR and logs POISON_READ."""
        env = self.env
        lite = env.lite[0]
        entry = env.read_filter(addr)
        self.expect(entry is not None and entry.poison, f"{what}: filter entry {entry}, expected poisoned")
        resp, _, _, _ = await lite.read(addr, LINE_BYTES, Txn.READ_ONCE)
        self.expect(resp == RESP_SLVERR, f"{what}: port {lite.port} ReadOnce of the poisoned entry got {resp}")
        entries = await self.take_syndromes({SYN_POISON_READ})
        self.expect(any(e["code"] == SYN_POISON_READ and e["port"] == lite.port and e["addr"] == addr
                        for e in entries), f"{what}: no POISON_READ of port {lite.port}, log {entries}")

    async def rebuilt_poisoned(self, addr, what):
        """The line has no entry: an ACE ReadShared snoops every other ACE port, is answered SLVERR without
        POISON_READ and rebuilds the line poisoned over what memory holds."""
        env = self.env
        m1 = self.masters[1]
        env.ref.lose_line(addr, env.mem.line(addr))
        marks = self.snoop_marks()
        op = await m1.read(addr, Txn.READ_SHARED, on_complete=filler(env, m1, Txn.READ_SHARED))
        await env.quiesce()
        self.expect(op.resp == RESP_SLVERR, f"{what}: M1 ReadShared got RRESP {op.resp}, expected SLVERR")
        self.expect_broadcast(addr, marks, m1.port, f"{what}: M1 ReadShared")
        await self.expect_no_syndrome(f"{what}: M1 ReadShared that missed")
        await self.expect_poison_read(addr, f"{what}, after the rebuild")

    async def reads_back(self, addr, payload, what, no_snoop=True):
        """The line was cleared: reads from an ACE-Lite port and an ACE port are answered OKAY with the data."""
        env = self.env
        lite, m2 = env.lite[0], self.masters[2]
        self.expect(env.ref.value(addr) == payload, f"{what}: the model does not hold the written data")
        if no_snoop:
            self.expect(env.mem.line(addr) == payload, f"{what}: memory does not hold the written data")
            resp, data, _, _ = await lite.read(addr, LINE_BYTES, Txn.READ_NO_SNOOP)
            self.expect(resp == RESP_OKAY and data == payload, f"{what}: ReadNoSnoop got {resp}, data "
                        f"{'written' if data == payload else 'not the written data'}")
        resp, data, _, _ = await lite.read(addr, LINE_BYTES, Txn.READ_ONCE)
        self.expect(resp == RESP_OKAY and data == payload, f"{what}: ReadOnce got {resp}, data "
                    f"{'written' if data == payload else 'not the written data'}")
        loaded = await m2.load(addr)
        self.expect(loaded == payload, f"{what}: M2 ReadShared did not fill the written data")
        await self.expect_no_syndrome(f"{what}: reads after the clearing request")

    async def break_poisoned_way(self, slice_index, line, what):
        """Poison a line, break its filter word and look it up with a ReadOnce."""
        env = self.env
        lite = env.lite[2]
        poisoned = line["poisoned"]
        await self.poison_by_write_back(poisoned)
        way = env.flip_filter_bits(poisoned, [0, 10])
        marks = self.snoop_marks()
        resp, _, _, _ = await lite.read(poisoned, LINE_BYTES, Txn.READ_ONCE)
        await env.quiesce()
        self.expect(resp == RESP_SLVERR, f"{what}: ReadOnce of the broken line got {resp}, expected SLVERR")
        self.expect_broadcast(poisoned, marks, lite.port, f"{what}: ReadOnce of the broken line")
        status = await env.regs.read(REG_STATUS)
        if not status & STATUS_DEGRADED:
            raise AssertionError(f"{what}: STATUS 0x{status:x}, the set was not made degraded")
        entries = await env.regs.syndromes()
        broken = [e for e in entries if e["code"] == SYN_ECC_UNCORRECTABLE]
        self.expect(len(broken) == 1 and len(entries) == 1 and broken[0]["addr"] == poisoned
                    and broken[0]["port"] == 0 and broken[0]["id"] & 0xF == way,
                    f"{what}: log {syndrome_text(entries)}, expected exactly one ECC_UNCORRECTABLE "
                    f"of 0x{poisoned:x}, way {way}, and no POISON_READ")
        await self.expect_poison_read(poisoned, f"{what}, broken line after its rebuild")
        self.log(f"{what}: poisoned way {way} of 0x{poisoned:x} broken, set degraded")

    async def memory_updates(self, line, what):
        """A WriteBack and an Evict that miss, and a WriteBack that hit before the break."""
        env = self.env
        m0, m3 = self.masters[0], self.masters[3]
        for addr, master, txn in ((line["write_back_miss"], m3, Txn.WRITE_BACK),
                                  (line["evict_miss"], m0, Txn.EVICT),
                                  (line["written_back"], m3, Txn.WRITE_BACK)):
            step = f"{what}, M{master.port} {txn.value} of 0x{addr:x}"
            marks = self.snoop_marks()
            await master.write_line(addr, txn)
            await env.quiesce()
            self.expect(not master.cache.holds(addr), f"{step}: the master still holds the line")
            self.expect_no_snoop(addr, marks, step)
            self.expect(env.read_filter(addr) is None, f"{step}: entry {env.read_filter(addr)}, expected none")
            self.expect(env.mem.line(addr) == env.ref.value(addr), f"{step}: memory is not current")
            await self.expect_no_syndrome(step)
            await self.rebuilt_poisoned(addr, step)

    async def maintenance(self, line, what):
        env = self.env
        lite = env.lite[1]
        addr = line["maintained"]
        step = f"{what}, port {lite.port} CleanInvalid of 0x{addr:x}"
        env.ref.lose_line(addr, env.mem.line(addr))
        marks = self.snoop_marks()
        await self.lite_cmo(lite, addr, Txn.CLEAN_INVALID, expect_resp=RESP_SLVERR)
        await env.quiesce()
        self.expect_broadcast(addr, marks, lite.port, step)
        await self.expect_no_syndrome(step)
        await self.expect_poison_read(addr, f"{step}, after the rebuild")

    async def no_snoop_read(self, line, reads, what):
        env = self.env
        lite = env.lite[1]
        addr = line["no_snoop_read"]
        step = f"{what}, port {lite.port} ReadNoSnoop of 0x{addr:x}"
        marks, before = self.snoop_marks(), reads.count(addr)
        resp, _, _, _ = await lite.read(addr, LINE_BYTES, Txn.READ_NO_SNOOP)
        await env.quiesce()
        self.expect(resp == RESP_SLVERR, f"{step}: got {resp}, expected SLVERR")
        self.expect(reads.count(addr) == before, f"{step}: {reads.count(addr) - before} memory read(s) of the "
                    f"line, expected none")
        self.expect_no_snoop(addr, marks, step)
        self.expect(env.read_filter(addr) is None, f"{step}: entry {env.read_filter(addr)}, expected none")
        await self.expect_no_syndrome(step)
        await self.rebuilt_poisoned(addr, f"{step}, line left possibly poisoned")

    async def full_line_writes(self, line, what):
        """WriteLineUnique, full-line WriteUnique, MakeUnique and full-line WriteNoSnoop each clear the line."""
        env = self.env
        lite, m1 = env.lite[3], self.masters[1]

        # Write a whole line from an ACE-Lite port and from an ACE port
        for addr, requester, txn in ((line["line_unique"], lite.port, Txn.WRITE_LINE_UNIQUE),
                                     (line["unique"], m1.port, Txn.WRITE_UNIQUE)):
            step = f"{what}, {self.what(requester)} {txn.value} of 0x{addr:x}"
            payload = self.rng.randbytes(LINE_BYTES)
            marks = self.snoop_marks()
            if requester == lite.port:
                resp = await self.lite_unique_write(lite, addr, payload, txn)
            else:
                resp = (await m1.write_unique(addr, txn, payload)).bresp
            await env.quiesce()
            self.expect(resp == RESP_OKAY, f"{step}: got BRESP {resp}, expected OKAY")
            self.expect_broadcast(addr, marks, requester, step)
            await self.reads_back(addr, payload, step)

        # Claim a whole line with MakeUnique, which leaves M1 its only holder
        addr = line["made_unique"]
        step = f"{what}, M1 MakeUnique of 0x{addr:x}"
        payload = self.rng.randbytes(LINE_BYTES)
        marks = self.snoop_marks()
        m1.make_unique = 1.0
        stored = await m1.store(addr, payload)
        m1.make_unique = 0.0
        await env.quiesce()
        self.expect(stored and m1.upgrades and m1.upgrades[-1].txn == Txn.MAKE_UNIQUE
                    and m1.upgrades[-1].addr == addr, f"{step}: the store did not complete through MakeUnique")
        self.expect_broadcast(addr, marks, m1.port, step)
        entry = env.read_filter(addr)
        self.expect(entry is not None and entry.presence == {m1.port} and entry.owner_unique and not entry.poison,
                    f"{step}: entry {entry}, expected M1 alone, owner-unique and not poisoned")
        await self.reads_back(addr, payload, step, no_snoop=False)

        # Write a whole line with WriteNoSnoop, which broadcasts MakeInvalid before it leaves its entry
        addr = line["no_snoop_write"]
        step = f"{what}, port {lite.port} full-line WriteNoSnoop of 0x{addr:x}"
        payload = self.rng.randbytes(LINE_BYTES)
        marks = self.snoop_marks()
        resp, start, end = await lite.write(addr, payload, Txn.WRITE_NO_SNOOP)
        env.ref.lite_write(addr, payload, FULL_STRB, start, end)
        await env.quiesce()
        self.expect(resp == RESP_OKAY, f"{step}: got BRESP {resp}, expected OKAY")
        self.expect_broadcast(addr, marks, lite.port, step)
        await self.reads_back(addr, payload, step)

    async def failed_full_line_write(self, line, what):
        """A full-line WriteNoSnoop whose memory write fails leaves the line poisoned."""
        env = self.env
        lite = env.lite[3]
        addr = line["failed_no_snoop_write"]
        step = f"{what}, port {lite.port} full-line WriteNoSnoop of 0x{addr:x} with a memory write error"
        before = env.mem.line(addr)
        env.mem.fail_writes(addr)
        resp, _, _ = await lite.write(addr, self.rng.randbytes(LINE_BYTES), Txn.WRITE_NO_SNOOP)
        await env.quiesce()
        self.expect(resp == RESP_SLVERR, f"{step}: got BRESP {resp}, expected SLVERR")
        self.expect(env.mem.line(addr) == before, f"{step}: memory changed")
        entries = await self.take_syndromes({SYN_MEM_WRITE_ERROR})
        self.expect(any(e["code"] == SYN_MEM_WRITE_ERROR and e["port"] == lite.port and e["addr"] == addr
                        for e in entries), f"{step}: no MEM_WRITE_ERROR of port {lite.port}, log {entries}")

        # Take either a poisoned entry or none as poisoned, so the first read may or may not log POISON_READ
        env.ref.lose_line(addr, env.mem.line(addr))
        resp, _, _, _ = await env.lite[0].read(addr, LINE_BYTES, Txn.READ_ONCE)
        await env.quiesce()
        self.expect(resp == RESP_SLVERR, f"{step}: ReadOnce after the failed write got {resp}, expected SLVERR")
        await self.take_syndromes({SYN_POISON_READ})
        await self.expect_poison_read(addr, f"{step}, second read")

    async def partial_writes(self, line, what):
        env = self.env
        lite = env.lite[3]

        # A partial WriteNoSnoop reaches memory and leaves the line possibly poisoned
        addr = line["partial_no_snoop"]
        step = f"{what}, port {lite.port} partial WriteNoSnoop of 0x{addr:x}"
        half = self.rng.randbytes(HALF_LINE)
        expected = half + env.mem.line(addr)[HALF_LINE:]
        marks = self.snoop_marks()
        resp, start, end = await lite.write(addr, half, Txn.WRITE_NO_SNOOP)
        env.ref.lite_write(addr, half + bytes(HALF_LINE), HALF_STRB, start, end)
        await env.quiesce()
        self.expect(resp == RESP_OKAY, f"{step}: got BRESP {resp}, expected OKAY")
        self.expect(env.mem.line(addr) == expected, f"{step}: memory does not hold the merged line")
        self.expect_no_snoop(addr, marks, step)
        self.expect(env.read_filter(addr) is None, f"{step}: entry {env.read_filter(addr)}, expected none")
        await self.expect_no_syndrome(step)
        await self.rebuilt_poisoned(addr, step)

        # A partial WriteUnique is snooped, reaches memory and rebuilds the line poisoned
        addr = line["partial_unique"]
        step = f"{what}, port {lite.port} partial WriteUnique of 0x{addr:x}"
        half = self.rng.randbytes(HALF_LINE)
        expected = half + env.mem.line(addr)[HALF_LINE:]
        marks = self.snoop_marks()
        resp, start, end = await lite.write(addr, half, Txn.WRITE_UNIQUE)
        await env.quiesce()
        # Expect OKAY, as the interface specification gives for a partial WriteUnique in its table
        # of misses in a set whose lost way held poison (Transactions, Outcome at the ports)
        self.expect(resp == RESP_OKAY, f"{step}: got BRESP {resp}, expected OKAY")
        self.expect(env.mem.line(addr) == expected, f"{step}: memory does not hold the merged line")
        self.expect_broadcast(addr, marks, lite.port, step)
        await self.expect_no_syndrome(step)
        env.ref.lose_line(addr, env.mem.line(addr))
        await self.expect_poison_read(addr, f"{step}, after the write")

    async def round(self, slice_index, reads):
        env = self.env
        m0, m3 = self.masters[0], self.masters[3]
        set_index = 0x3F8 + slice_index
        line = {name: line_address(slice_index, set_index, 0x5A0 + number)
                for number, name in enumerate(LOST_SET_LINES)}
        what = f"set 0x{set_index:x} of slice {slice_index}"

        # Cache lines for the memory updates, then break the poisoned way
        await m0.load(line["evict_miss"])
        for name in ("written_back", "write_back_miss"):
            self.expect(await m3.store(line[name], self.rng.randbytes(LINE_BYTES)),
                        f"{what}: M3 store to 0x{line[name]:x} failed")
        await env.quiesce()
        await self.break_poisoned_way(slice_index, line, what)

        # Break the words of the lines that will miss on their memory updates
        env.flip_filter_bits(line["write_back_miss"], [5, 11])
        env.flip_filter_bits(line["evict_miss"], [2, 11])

        # Send every request kind into the set
        await self.memory_updates(line, what)
        await self.maintenance(line, what)
        await self.no_snoop_read(line, reads, what)
        await self.full_line_writes(line, what)
        await self.failed_full_line_write(line, what)
        await self.partial_writes(line, what)
        self.log(f"{what}: every request kind checked")
        await env.check_quiescent(list(line.values()))

    async def body(self):
        await self.env.regs.syndromes()
        reads = MemoryReads(self.env.dut)
        for slice_index in range(NUM_SLICES):
            await self.round(slice_index, reads)
        reads.task.cancel()
