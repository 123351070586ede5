"""Top-level tests of waits caused by the port itself"""

import sys
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV / "model"))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from ace_defs import (  # noqa: E402
    NUM_ACE, NUM_SLICES, REG_ACK_TIMEOUT, REG_PORT_FAULTS, REG_QUARANTINE, REG_WDATA_TIMEOUT, RESP_OKAY, Txn,
)
from ace_master import BURST_INCR  # noqa: E402
from tb_top_bar import LiteBarrierBase, lite_raw_write, line_spans  # noqa: E402
from tb_top_dvm import DvmTest  # noqa: E402
from tb_top_faults import describe  # noqa: E402
from tb_top_more import wait_until  # noqa: E402
from zci_env import now  # noqa: E402

TIMEOUT_RESET = 4096
MEMORY_BARRIER = 0b01
SYNC_BARRIER = 0b11
INNER = 0b01


def port_prefix(port):
    return f"ace{port}" if port < NUM_ACE else f"lite{port - NUM_ACE}"


class WriteBeatCount:
    """W beats taken on a channel, and cycles in which WREADY is low under an offered beat."""

    def __init__(self, dut, prefix):
        self.valid = getattr(dut, f"{prefix}_wvalid")
        self.ready = getattr(dut, f"{prefix}_wready")
        self.clock = dut.clk
        self.beats = 0
        self.stalled = 0
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.clock)
            await ReadOnly()
            if int(self.valid.value):
                if int(self.ready.value):
                    self.beats += 1
                else:
                    self.stalled += 1

    def stop(self):
        self.task.cancel()


def open_write_queues(lite):
    """Let the AXI master queue every AW and W beat at once, so that its AWs run ahead of the W data."""
    write_if = lite.master.write_if
    write_if.aw_channel.queue_occupancy_limit = -1
    write_if.w_channel.queue_occupancy_limit = -1


class PortWaitTest(LiteBarrierBase):
    """Steps shared by the tests of one port's own back-pressure."""

    timeout_us = 4000

    def hold_write_data(self, hold):
        for slice_index in range(NUM_SLICES):
            self.env.mem.hold_write_data(slice_index, hold)

    async def port_state(self, ports):
        """QUARANTINE and the fault count of each port."""
        regs = self.env.regs
        quarantine = await regs.read(REG_QUARANTINE) & 0xFF
        faults = {port: await regs.read(REG_PORT_FAULTS + 4 * port) & 0xFFFF for port in ports}
        return quarantine, faults

    async def expect_clean(self, ports, what):
        """An empty syndrome log, no quarantine and no fault counted on the ports."""
        entries = await self.env.regs.syndromes()
        quarantine, faults = await self.port_state(ports)
        self.expect(not entries, f"{what}: log holds {[describe_entry(e) for e in entries]}, expected nothing")
        self.expect(quarantine == 0, f"{what}: QUARANTINE reads 0x{quarantine:02x}, expected 0")
        self.expect(not any(faults.values()), f"{what}: PORT_FAULTS read {faults}, expected 0")
        return entries

    async def give_up(self, ports, what):
        """Record why the test cannot finish, with the fabric's own account, and end it."""
        entries = await self.env.regs.syndromes()
        quarantine, faults = await self.port_state(ports)
        text = (f"{what}; log holds {[describe_entry(e) for e in entries]}, QUARANTINE 0x{quarantine:02x}, "
                f"PORT_FAULTS {faults}")
        self.env.dump_open()
        self.expect(False, text)
        raise AssertionError(text)


def describe_entry(entry):
    return (f"code {entry['code']} port {entry['port']} chan {entry['chan']} id 0x{entry['id']:x} "
            f"addr 0x{entry['addr']:x}")


# W data held by the port's own buffer
@pyuvm.test()
class WdataHeldBufferTest(PortWaitTest):
    """Four 4 KB WriteNoSnoop bursts on an ACE-Lite port while memory holds WREADY low for longer than
    WDATA_TIMEOUT: the port holds its own WREADY low, and no write may time out."""

    wdata_timeout = 600
    hold_cycles = 1800
    drain_limit = 4000
    bursts = 4
    burst_bytes = 4096

    async def body(self):
        env = self.env
        lite = env.lite[1]
        port = lite.port
        await env.regs.write(REG_WDATA_TIMEOUT, self.wdata_timeout)
        self.expect(await env.regs.read(REG_WDATA_TIMEOUT) == self.wdata_timeout, "WDATA_TIMEOUT not written")
        open_write_queues(lite)
        count = WriteBeatCount(env.dut, port_prefix(port))
        memory = [WriteBeatCount(env.dut, f"mem{slice_index}") for slice_index in range(NUM_SLICES)]

        # Queue the bursts behind a memory that takes AWs but no W beats
        self.hold_write_data(True)
        start = now()
        bases = [0x2000_0000 + index * self.burst_bytes for index in range(self.bursts)]
        payloads = [self.rng.randbytes(self.burst_bytes) for _ in bases]
        writes = [cocotb.start_soon(self.lite_line_write(lite, base, payload, awid=index))
                  for index, (base, payload) in enumerate(zip(bases, payloads))]
        await ClockCycles(env.dut.clk, self.hold_cycles)
        taken, stalled = count.beats, count.stalled
        written = [counter.beats for counter in memory]
        self.hold_write_data(False)
        total = self.bursts * self.burst_bytes // 16
        self.log(f"port {port}: {taken} of {total} W beats taken in the {self.hold_cycles}-cycle memory hold, "
                 f"WREADY low under an offered beat in {stalled} cycles")
        self.expect(not any(written), f"memory took {written} W beats during the hold, so the case was not reached")

        # Wait for every write to end OKAY once memory takes W data
        finished = await wait_until(env.dut.clk, lambda: all(task.done() for task in writes), self.drain_limit)
        if not finished:
            done = [index for index, task in enumerate(writes) if task.done()]
            await self.give_up([port], f"port {port}: writes {done} of {self.bursts} answered "
                                       f"{self.drain_limit} cycles after the hold")
        resps = [task.result() for task in writes]
        self.expect(resps == [RESP_OKAY] * self.bursts, f"port {port}: BRESP {resps}, expected OKAY for all")
        for base, payload in zip(bases, payloads):
            for line, low, high in line_spans(base, self.burst_bytes):
                if env.mem.line(line) != payload[low - base:high - base]:
                    self.expect(False, f"port {port}: memory line 0x{line:x} does not hold the written data")
                    break
        await self.expect_clean([port], f"port {port} writes behind a full buffer")
        self.log(f"port {port}: {self.bursts} bursts OKAY {now() - start} cycles after the first AW, no syndrome")
        for counter in [count] + memory:
            counter.stop()


# DVM Complete behind reads that wait for a read slot
class DvmBehindReadsBase(DvmTest):
    """A DVM Sync target whose DVM Complete waits in its AR input register behind reads with no free slot."""

    timeout_cycles = TIMEOUT_RESET
    snoop_timeout = TIMEOUT_RESET
    dvm_timeout = 400
    normal_slots = 16
    extra_reads = 1
    complete_id = 40
    hold_margin = 300

    def hold_read_data(self, hold):
        for slice_index in range(NUM_SLICES):
            self.env.mem.hold_read_data(slice_index, hold)

    async def read_checked(self, master, addr, arid):
        op = await master.read(addr, Txn.READ_NO_SNOOP, arid=arid)
        if not op.flushed:
            self.expect(op.resp == RESP_OKAY and len(op.beats) == 4
                        and self.ref.read_window(addr, op.line_data(), op.t_issue, op.t_last),
                        f"M{master.port} ReadNoSnoop 0x{addr:x} ID {arid}: RRESP {op.resp}, {len(op.beats)} beats, "
                        f"or data the line did not hold")
        return op

    async def body(self):
        await self.setup()
        env = self.env
        originator, target = self.masters[0], self.masters[1]
        port = target.port
        count = self.normal_slots + self.extra_reads
        target.read_limit = count
        target.dvm_complete_id = self.complete_id
        lines = [self.line(index % 2, index, set_index=0x150 + index) for index in range(count)]

        # Fill every normal read slot and the input register with reads whose data memory holds
        self.hold_read_data(True)
        since = now()
        trace = self.monitor.ports[port]
        reads = [cocotb.start_soon(self.read_checked(target, addr, index)) for index, addr in enumerate(lines)]
        taken = await wait_until(self.clock, lambda: len([a for a in trace.ar if a[0] > since]) >= count, 500)
        self.expect(taken, f"M{port} had only {len([a for a in trace.ar if a[0] > since])} of {count} reads taken")

        # Send the Sync, whose targets answer on CR and send their DVM Complete at once
        addr, targets, last_cr = await self.sync(originator.port, 1)
        release = last_cr + self.dvm_timeout + self.hold_margin
        await ClockCycles(self.clock, max(1, release - now()))
        completes = self.monitor.completes_sent(port, since)
        self.log(f"M{port}: {count} reads open, Sync's last CR at {last_cr}, DVM Complete AR handshakes at "
                 f"{completes}, memory R data released at {now()}")
        self.hold_read_data(False)
        quarantine = await self.regs.read(REG_QUARANTINE) & 0xFF
        timeouts = self.dvm_timeouts()
        self.expect(not timeouts, f"M{port} DVM Complete behind {count} reads: DVM_TIMEOUT logged "
                    f"{[describe(entry) for entry in timeouts]}")
        if quarantine:
            self.expect(False, f"M{port} DVM Complete behind {count} reads: QUARANTINE 0x{quarantine:02x}")
            raise AssertionError(f"port {port} quarantined while its reads waited on memory, "
                                 f"log {[describe(entry) for entry in self.syndromes.entries]}")

        # Check that the Sync completes after port 1's DVM Complete and the reads complete
        cycle = await self.dvm_complete_at(originator.port, 1, 2000)
        finished = await wait_until(self.clock, lambda: all(task.done() for task in reads), 2000)
        self.expect(finished, f"M{port}: reads still open 2000 cycles after memory released their data")
        self.check_syncs(since, [(originator.port, addr, targets)])
        self.log(f"M{originator.port} AC DVM Complete at {cycle}, last read of M{port} done at "
                 f"{max((task.result().t_last or 0) for task in reads if task.done())}")
        await self.finish(lines)
        self.expect(not self.syndromes.entries, f"log holds {[describe(e) for e in self.syndromes.entries]}")
        quarantine = await self.regs.read(REG_QUARANTINE) & 0xFF
        faults = [await self.regs.read(REG_PORT_FAULTS + 4 * p) & 0xFFFF for p in range(NUM_ACE)]
        self.expect(quarantine == 0 and not any(faults),
                    f"QUARANTINE 0x{quarantine:02x}, PORT_FAULTS of the ACE ports {faults}")


@pyuvm.test()
class DvmCompleteBehindReadTest(DvmBehindReadsBase):
    """One read more than the normal slots, which waits in the AR input register ahead of the DVM Complete."""

    extra_reads = 1


@pyuvm.test()
class DvmCompleteBehindTwoReadsTest(DvmBehindReadsBase):
    """Two reads more than the normal slots, which fill the AR input register ahead of the DVM Complete."""

    extra_reads = 2


# Barrier AW half held by the port's own back-pressure
@pyuvm.test()
class BarrierBehindHeldWritesTest(PortWaitTest):
    """A synchronization barrier whose AW half waits behind 24 queued 1 KB writes on an ACE-Lite port, with
    memory holding WREADY low for three times ACK_TIMEOUT, completes OKAY after the writes."""

    ack_timeout = 300
    hold_cycles = 900
    writes = 24
    write_bytes = 1024
    ident = 1
    drain_limit = 4000

    async def body(self):
        env = self.env
        lite = env.lite[2]
        port = lite.port
        log = self.start_log()
        await env.regs.write(REG_ACK_TIMEOUT, self.ack_timeout)
        self.expect(await env.regs.read(REG_ACK_TIMEOUT) == self.ack_timeout, "ACK_TIMEOUT not written")
        open_write_queues(lite)

        # Queue the writes behind a memory that takes AWs but no W beats
        self.hold_write_data(True)
        start = now()
        bases = [0x3000_0000 + index * self.write_bytes for index in range(self.writes)]
        writes = [cocotb.start_soon(self.lite_line_write(lite, base, self.rng.randbytes(self.write_bytes),
                                                         awid=0x10 + index))
                  for index, base in enumerate(bases)]
        await ClockCycles(env.dut.clk, 100)

        # Send the barrier, whose AW half queues behind the writes' AWs
        read = cocotb.start_soon(lite.raw_read(0, Txn.READ_BARRIER, arid=self.ident, length=0,
                                               encoding=(SYNC_BARRIER, 0, INNER)))
        write = cocotb.start_soon(lite_raw_write(env.dut.clk, lite, self.ident,
                                                 lite.write_user((SYNC_BARRIER, 0, INNER)), limit=self.drain_limit
                                                 + self.hold_cycles))
        await ClockCycles(env.dut.clk, max(1, start + self.hold_cycles - now()))
        self.hold_write_data(False)

        finished = await wait_until(env.dut.clk, lambda: read.done() and write.done()
                                    and all(task.done() for task in writes), self.drain_limit)
        if not finished:
            await self.give_up([port], f"port {port}: barrier or writes still open {self.drain_limit} cycles after "
                                       f"the hold")
        beats, _, _ = read.result()
        bresp = write.result()
        reads, writes_taken = log.halves(port, 1)
        read_half, write_half = reads[0], writes_taken[0]
        self.log(f"port {port}: AR half taken at {read_half.cycle}, AW half at {write_half.cycle}, R at "
                 f"{read_half.done} with {[(resp, last) for _, resp, last in beats]}, B at {write_half.done} "
                 f"BRESP {bresp}")
        self.expect(write_half.cycle - read_half.cycle > self.ack_timeout,
                    f"port {port}: AW half taken {write_half.cycle - read_half.cycle} cycles after the AR half, so "
                    f"the case was not reached")
        self.expect([(resp, last) for _, resp, last in beats] == [(0, 1)] and bresp == RESP_OKAY,
                    f"port {port} barrier behind held writes: R (RRESP, RLAST) "
                    f"{[(resp, last) for _, resp, last in beats]}, BRESP {bresp}, expected one R beat RRESP 0 "
                    f"RLAST 1 and BRESP OKAY")
        self.expect(all(task.result() == RESP_OKAY for task in writes), f"port {port}: a write was not OKAY")
        await self.expect_clean([port], f"port {port} barrier behind held writes")
        await env.quiesce()
        checked = log.check_pairs(self.expect, ports=(port,))
        self.expect(checked == 1, f"port {port}: {checked} barrier pairs checked, expected 1")
        log.stop()


# Barrier halves whose ignored fields describe a burst over a line
@pyuvm.test()
class BarrierIgnoredFieldsTest(PortWaitTest):
    """Barrier halves with ADDR 0x30, LEN 1, SIZE 4 and INCR on ACE-Lite and ACE ports get one R beat with
    RLAST and one B, both OKAY."""

    answer_limit = 2000
    ident = 1

    async def lite_round(self, lite, crossing):
        """One barrier on an ACE-Lite port with the crossing fields on the AR half or the AW half."""
        env = self.env
        log = self.handshakes
        read_addr, read_length = (0x30, 1) if crossing == "AR" else (0, 0)
        write_addr, write_length = (0x30, 1) if crossing == "AW" else (0, 0)
        encoding = (MEMORY_BARRIER, 0, INNER)
        read = cocotb.start_soon(lite.raw_read(read_addr, Txn.READ_BARRIER, arid=self.ident, length=read_length,
                                               size=4, burst=BURST_INCR, encoding=encoding))
        write = cocotb.start_soon(lite_raw_write(env.dut.clk, lite, self.ident, lite.write_user(encoding),
                                                 limit=self.answer_limit, addr=write_addr, length=write_length))
        await wait_until(env.dut.clk, lambda: read.done() and write.done(), self.answer_limit)
        return self.judge(lite.port, crossing, read.done(), write.result() if write.done() else None)

    async def ace_round(self, master, crossing):
        """The same on an ACE port, through its master model, which flags a beat count or RLAST it did not expect."""
        env = self.env
        read_addr, read_length = (0x30, 1) if crossing == "AR" else (0, 0)
        write_addr, write_length = (0x30, 1) if crossing == "AW" else (0, 0)
        encoding = (MEMORY_BARRIER, 0, INNER)
        read = cocotb.start_soon(master.read(read_addr, Txn.READ_BARRIER, arid=self.ident, length=read_length,
                                             size=4, burst=BURST_INCR, encoding=encoding))
        write = cocotb.start_soon(master.write(write_addr, Txn.WRITE_BARRIER, awid=self.ident, length=write_length,
                                               size=4, burst=BURST_INCR, wbeats=0, encoding=encoding))
        await wait_until(env.dut.clk, lambda: read.done() and write.done(), self.answer_limit)
        return self.judge(master.port, crossing, read.done(), write.result().bresp if write.done() else None)

    def judge(self, port, crossing, read_done, bresp):
        """Check the R beats and the B seen at the port; return whether the port can still be quiesced."""
        reads, writes = self.handshakes.halves(port, 1)
        read_half = reads[0] if reads else None
        write_half = writes[0] if writes else None
        what = f"port {port} barrier with ADDR 0x30 LEN 1 on its {crossing} half"
        if read_half is None or write_half is None:
            self.expect(False, f"{what}: halves taken AR {read_half is not None}, AW {write_half is not None}")
            return False
        rlast = read_half.done is not None
        self.log(f"{what}: R beats {read_half.resps} with RLAST {'seen' if rlast else 'never seen'}, "
                 f"B {write_half.resps} by cycle {now()}")
        one_beat = rlast and read_half.first == read_half.done
        self.expect(read_half.resps == [RESP_OKAY] and one_beat,
                    f"{what}: R beats RRESP {read_half.resps}, RLAST on the first beat {one_beat}, expected one "
                    f"beat with RRESP 0 and RLAST 1")
        self.expect(write_half.resps == [RESP_OKAY] and bresp == RESP_OKAY,
                    f"{what}: B {write_half.resps}, expected one B with BRESP OKAY")
        return read_done and bresp is not None

    async def body(self):
        env = self.env
        self.start_log()
        settled = []
        settled.append(await self.lite_round(env.lite[0], "AR"))
        settled.append(await self.lite_round(env.lite[1], "AW"))
        settled.append(await self.ace_round(self.masters[1], "AR"))
        settled.append(await self.ace_round(self.masters[2], "AW"))
        await ClockCycles(env.dut.clk, 100)
        ports = [env.lite[0].port, env.lite[1].port, 1, 2]
        if not all(settled):
            await self.give_up(ports, f"barrier halves still open on ports "
                                      f"{[port for port, done in zip(ports, settled) if not done]}")
        await self.expect_clean(ports, "barriers with crossing ignored fields")
        await env.quiesce()
        checked = self.handshakes.check_pairs(self.expect, ports=ports)
        self.expect(checked == len(ports), f"{checked} barrier pairs checked, expected {len(ports)}")
        self.handshakes.stop()
