"""Top-level tests of barriers"""

import collections
import dataclasses
import random
import sys
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge
from cocotbext.axi.axi_channels import AxiAWTransaction

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV / "model"))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from ace_cache import DIRTY, SnoopPolicy  # noqa: E402
from ace_defs import (  # noqa: E402
    CHAN_AR, CHAN_AW, LINE_BYTES, NUM_ACE, NUM_LITE, NUM_SLICES, REG_ACK_TIMEOUT, REG_QUARANTINE, RESP_DECERR,
    RESP_OKAY, RESP_SLVERR, SYN_BAR_PROTOCOL, SYN_ILLEGAL_ENCODING, Txn, line_address, line_of,
)
from ace_master import beat_addresses  # noqa: E402
from tb_top import FULL_STRB, RandomTraffic, ZciTest, random_delays  # noqa: E402
from tb_top_flows import FlowTraffic, RandomFlowBase  # noqa: E402
from tb_top_more import filler, wait_until  # noqa: E402
from zci_env import now  # noqa: E402

MEMORY_WRITES = {Txn.WRITE_NO_SNOOP, Txn.WRITE_UNIQUE, Txn.WRITE_LINE_UNIQUE, Txn.WRITE_BACK, Txn.WRITE_CLEAN}
WRITE_SNOOPS = {0b001: Txn.WRITE_LINE_UNIQUE, 0b010: Txn.WRITE_CLEAN, 0b011: Txn.WRITE_BACK, 0b100: Txn.EVICT,
                0b101: Txn.WRITE_EVICT}
READ_SNOOPS = {0b1110: Txn.DVM_COMPLETE, 0b1111: Txn.DVM_MESSAGE}
HOLD_LIMIT = 1500
HOLD_MIN = 300
PAIR_LIMIT = 2000
RELEASE_LIMIT = 20000
REG_RELEASE = 0x048


def write_type(bar, snoop, domain):
    if bar & 1:
        return Txn.WRITE_BARRIER
    if snoop == 0:
        return Txn.WRITE_UNIQUE if domain in (0b01, 0b10) else Txn.WRITE_NO_SNOOP
    return WRITE_SNOOPS.get(snoop)


def read_type(bar, snoop, domain):
    if bar & 1:
        return Txn.READ_BARRIER
    if snoop == 0:
        return Txn.READ_ONCE if domain in (0b01, 0b10) else Txn.READ_NO_SNOOP
    return READ_SNOOPS.get(snoop, "coherent")


@dataclasses.dataclass
class Request:
    """One AR or AW taken at an ACE port, with the cycles of its responses."""
    port: int
    cycle: int
    ident: int
    addr: int
    length: int
    size: int
    burst: int
    txn: object
    lock: int
    resps: list = dataclasses.field(default_factory=list)
    first: int | None = None
    done: int | None = None
    dropped: bool = False
    quarantined: bool = False
    faulted: bool = False

    def lines(self):
        return sorted({line_of(a) for a in beat_addresses(self.addr, self.length, self.size, self.burst)})

    def describe(self):
        name = self.txn.value if isinstance(self.txn, Txn) else self.txn
        return f"M{self.port} {name} 0x{self.addr:x} ID {self.ident} taken at cycle {self.cycle}"


NUM_PORTS = NUM_ACE + NUM_LITE
PORT_NAMES = ("arvalid", "arready", "arid", "araddr", "arlen", "arsize", "arburst", "arlock", "rvalid", "rready",
              "rid", "rresp", "rlast", "awvalid", "awready", "awid", "awaddr", "awlen", "awsize", "awburst", "awlock",
              "wvalid", "wready", "bvalid", "bready", "bid", "bresp")


class HandshakeLog:
    """Requests and responses of every port and of the memory ports, sampled after every rising edge."""

    def __init__(self, dut):
        self.dut = dut
        self.reads = [[] for _ in range(NUM_PORTS)]
        self.writes = [[] for _ in range(NUM_PORTS)]
        self.open_reads = [collections.defaultdict(collections.deque) for _ in range(NUM_PORTS)]
        self.open_writes = [collections.defaultdict(collections.deque) for _ in range(NUM_PORTS)]
        self.w_last = [0] * NUM_PORTS
        self.mem_ar = []
        self.mem_aw = []
        self.mem_r = []
        self.mem_b = []
        self.mem_reads = [{} for _ in range(NUM_SLICES)]
        self.mem_writes = [{} for _ in range(NUM_SLICES)]
        self.task = cocotb.start_soon(self.run())

    def stop(self):
        self.task.cancel()

    def drop_open(self):
        """Forget every open request, as after a reset of the fabric or of a quarantined master."""
        for queues in self.open_reads + self.open_writes:
            for queue in queues.values():
                for request in queue:
                    request.dropped = True
            queues.clear()
        for table in self.mem_reads + self.mem_writes:
            table.clear()

    async def run(self):
        dut = self.dut
        ace_names = PORT_NAMES + ("arsnoop", "ardomain", "arbar", "awsnoop", "awdomain", "awbar")
        ports = [{name: getattr(dut, f"ace{port}_{name}") for name in ace_names} for port in range(NUM_ACE)]
        ports += [{name: getattr(dut, f"lite{index}_{name}") for name in PORT_NAMES + ("aruser", "awuser")}
                  for index in range(NUM_LITE)]
        memories = [{name: getattr(dut, f"mem{s}_{name}") for name in (
            "awvalid", "awready", "awid", "awaddr", "bvalid", "bready", "bid", "bresp", "rvalid", "rready",
            "rid", "rlast")} for s in range(NUM_SLICES)]
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = now()
            if not int(dut.rst_n.value):
                self.drop_open()
                continue
            for port, sig in enumerate(ports):
                self._sample_port(port, sig, cycle)
            for s, sig in enumerate(memories):
                self._sample_memory(s, sig, cycle)

            # Take the fabric side of the memory AR, ahead of the latency stage
            valid, ready = int(dut.mem_arvalid.value), int(dut.mem_arready.value)
            if valid & ready:
                ids = int(dut.mem_arid.value)
                addrs = int(dut.mem_araddr.value)
                for s in range(NUM_SLICES):
                    if valid >> s & ready >> s & 1:
                        line = line_of(addrs >> (40 * s) & (1 << 40) - 1)
                        self.mem_ar.append((cycle, s, line))
                        self.mem_reads[s][ids >> (6 * s) & 0x3F] = line

    @staticmethod
    def _encoding(sig, channel):
        """AxBAR, AxSNOOP and AxDOMAIN, from their own signals or from the ACE-Lite AxUSER."""
        if f"{channel}user" not in sig:
            return tuple(int(sig[f"{channel}{field}"].value) for field in ("bar", "snoop", "domain"))
        user = int(sig[f"{channel}user"].value)
        if channel == "ar":
            return user >> 6 & 3, user & 0xF, user >> 4 & 3
        return user >> 5 & 3, user & 7, user >> 3 & 3

    def _sample_port(self, port, sig, cycle):
        if int(sig["arvalid"].value) and int(sig["arready"].value):
            request = Request(port, cycle, int(sig["arid"].value), int(sig["araddr"].value),
                              int(sig["arlen"].value), int(sig["arsize"].value), int(sig["arburst"].value),
                              read_type(*self._encoding(sig, "ar")), int(sig["arlock"].value))
            self.reads[port].append(request)
            self.open_reads[port][request.ident].append(request)
        if int(sig["rvalid"].value) and int(sig["rready"].value):
            queue = self.open_reads[port].get(int(sig["rid"].value))
            if queue:
                request = queue[0]
                request.resps.append(int(sig["rresp"].value))
                if request.first is None:
                    request.first = cycle
                if int(sig["rlast"].value):
                    request.done = cycle
                    queue.popleft()
        if int(sig["awvalid"].value) and int(sig["awready"].value):
            request = Request(port, cycle, int(sig["awid"].value), int(sig["awaddr"].value),
                              int(sig["awlen"].value), int(sig["awsize"].value), int(sig["awburst"].value),
                              write_type(*self._encoding(sig, "aw")), int(sig["awlock"].value))
            self.writes[port].append(request)
            self.open_writes[port][request.ident].append(request)
        if int(sig["wvalid"].value) and int(sig["wready"].value):
            self.w_last[port] = cycle
        if int(sig["bvalid"].value) and int(sig["bready"].value):
            queue = self.open_writes[port].get(int(sig["bid"].value))
            if queue:
                request = queue.popleft()
                request.resps.append(int(sig["bresp"].value))
                request.first = request.done = cycle

    def _sample_memory(self, s, sig, cycle):
        if int(sig["awvalid"].value) and int(sig["awready"].value):
            line = line_of(int(sig["awaddr"].value))
            self.mem_aw.append((cycle, s, line))
            self.mem_writes[s][int(sig["awid"].value)] = line
        if int(sig["bvalid"].value) and int(sig["bready"].value):
            line = self.mem_writes[s].pop(int(sig["bid"].value), None)
            if line is not None:
                self.mem_b.append((cycle, s, line, int(sig["bresp"].value)))
        if int(sig["rvalid"].value) and int(sig["rready"].value) and int(sig["rlast"].value):
            line = self.mem_reads[s].get(int(sig["rid"].value))
            if line is not None:
                self.mem_r.append((cycle, s, line))

    # Queries
    @staticmethod
    def _first(events, line, after):
        return next((event[0] for event in events if event[0] > after and event[2] == line), None)

    def mem_b_after(self, line, cycle):
        return self._first(self.mem_b, line, cycle)

    def mem_r_after(self, line, cycle):
        return self._first(self.mem_r, line, cycle)

    def mem_ar_after(self, line, cycle):
        return self._first(self.mem_ar, line, cycle)

    def mem_aw_after(self, line, cycle):
        return self._first(self.mem_aw, line, cycle)

    def last_before(self, port, addr, cycle):
        """Latest write of a port to addr taken before cycle."""
        return [w for w in self.writes[port] if w.addr == addr and w.cycle < cycle][-1]

    @staticmethod
    def counted(request):
        """A half that takes part in a good pair: not dropped, not answered in quarantine, not a fault case."""
        return not (request.dropped or request.quarantined or request.faulted)

    def pairs(self, port):
        """Barrier pairs of a port, leaving out halves dropped by a reset or answered under quarantine."""
        reads = [r for r in self.reads[port] if r.txn == Txn.READ_BARRIER and self.counted(r)]
        writes = [w for w in self.writes[port] if w.txn == Txn.WRITE_BARRIER and self.counted(w)]
        return list(zip(reads, writes))

    def halves(self, port, count):
        """The last count barrier AR halves and AW halves of a port, as taken."""
        return ([r for r in self.reads[port] if r.txn == Txn.READ_BARRIER][-count:],
                [w for w in self.writes[port] if w.txn == Txn.WRITE_BARRIER][-count:])

    def completion_bound(self, port, read_half, write_half, expect):
        """Latest memory B or memory read data that the pair must wait for, from the earlier requests of the port."""
        bound = max(read_half.cycle, write_half.cycle, self.write_bound(port, write_half, expect))
        for request in self.reads[port]:
            if request.cycle >= read_half.cycle or request.txn != Txn.READ_NO_SNOOP or request.lock \
                    or request.dropped or any(resp & 3 != RESP_OKAY for resp in request.resps):
                continue
            for line in request.lines():
                cycle = self.mem_r_after(line, request.cycle)
                expect(cycle is not None, f"{request.describe()}: no memory read of line 0x{line:x}")
                bound = max(bound, cycle or 0)
        return bound

    def write_bound(self, port, write_half, expect):
        """Latest memory B of the writes that the port took before a barrier AW half."""
        bound = write_half.cycle
        for request in self.writes[port]:
            if request.cycle >= write_half.cycle or request.txn not in MEMORY_WRITES or request.lock \
                    or request.dropped or request.resps != [RESP_OKAY]:
                continue
            for line in request.lines():
                cycle = self.mem_b_after(line, request.cycle)
                expect(cycle is not None, f"{request.describe()}: no memory write of line 0x{line:x}")
                bound = max(bound, cycle or 0)
        return bound

    def check_pairs(self, expect, ports=range(NUM_ACE)):
        """Check every barrier pair: one OKAY beat each, answered after both halves and the earlier traffic."""
        checked = 0
        for port in ports:
            pairs = self.pairs(port)
            halves = (sum(r.txn == Txn.READ_BARRIER and self.counted(r) for r in self.reads[port]),
                      sum(w.txn == Txn.WRITE_BARRIER and self.counted(w) for w in self.writes[port]))
            expect(halves[0] == halves[1], f"M{port}: {halves[0]} barrier AR halves and {halves[1]} AW halves")
            for read_half, write_half in pairs:
                what = f"M{port} barrier AR at {read_half.cycle} ID {read_half.ident}, AW at {write_half.cycle} " \
                       f"ID {write_half.ident}"
                if read_half.done is None or write_half.done is None:
                    expect(False, f"{what}: R at {read_half.done}, B at {write_half.done}")
                    continue
                checked += 1
                expect(read_half.resps == [0], f"{what}: R beats {read_half.resps}, expected one beat RRESP 0")
                expect(write_half.resps == [RESP_OKAY], f"{what}: BRESP {write_half.resps}")
                expect(read_half.ident == write_half.ident, f"{what}: paired halves of different IDs")
                taken = max(read_half.cycle, write_half.cycle)
                expect(read_half.done > taken and write_half.done > taken,
                       f"{what}: R at {read_half.done} or B at {write_half.done} before both halves were taken")
                bound = self.completion_bound(port, read_half, write_half, expect)
                expect(read_half.done > bound and write_half.done > bound,
                       f"{what}: R at {read_half.done} or B at {write_half.done}, but an earlier request of the "
                       f"port completed only at cycle {bound}")
        return checked


class BarrierTest(ZciTest):
    """Common steps of the barrier tests."""

    def start_log(self):
        self.handshakes = HandshakeLog(self.env.dut)
        return self.handshakes

    def finish_log(self):
        checked = self.handshakes.check_pairs(self.expect)
        self.handshakes.stop()
        self.log(f"{checked} barrier pairs checked against the earlier traffic of their ports")
        return checked

    def hold(self, slice_index, channel, on):
        """Hold a memory port's writes on AW and W, or its B channel."""
        if channel == "W":
            self.env.mem.hold_writes(slice_index, on)
        else:
            self.env.mem.rams[slice_index].write_if.b_channel.pause = on

    async def write_line(self, master, addr, awid=None, payload=None):
        """WriteNoSnoop of one line, recorded in the model."""
        payload = payload if payload is not None else self.rng.randbytes(LINE_BYTES)
        start = now()
        op = await master.write(addr, Txn.WRITE_NO_SNOOP, payload, awid=awid)
        if op.flushed:
            return op
        self.expect(op.bresp == RESP_OKAY, f"M{master.port} WriteNoSnoop 0x{addr:x} BRESP {op.bresp}")
        if op.bresp == RESP_OKAY:
            self.env.ref.lite_write(addr, payload, FULL_STRB, start, op.t_b)
        return op

    async def read_line(self, master, addr, arid=None, txn=Txn.READ_NO_SNOOP):
        """ReadNoSnoop or ReadOnce of one line, checked against the model."""
        op = await master.read(addr, txn, arid=arid)
        if op.flushed:
            return op
        self.expect(op.resp == RESP_OKAY and self.env.ref.read_window(addr, op.line_data(), op.t_issue, op.t_last),
                    f"M{master.port} {txn.value} 0x{addr:x}: RRESP {op.resp} or a value the line did not hold")
        return op

    async def unique_write(self, master, addr, awid, payload=None):
        """WriteUnique of a whole line with a chosen AWID, recorded in the model."""
        key = line_of(addr)
        payload = payload if payload is not None else self.rng.randbytes(LINE_BYTES)
        write = self.env.ref.begin_unique_write(master.port, key, Txn.WRITE_UNIQUE, payload, FULL_STRB, now())

        def complete(op):
            self.env.ref.end_unique_write(key, write, op.bresp, now())
        return await master.write(key, Txn.WRITE_UNIQUE, payload, awid=awid, on_complete=complete)

    async def barrier(self, master, sync, arid=None, awid=None, domain=0b01):
        read, write = await master.barrier(sync=sync, arid=arid, awid=awid, domain=domain)
        if read.flushed or write.flushed:
            return read, write
        kind = "synchronization" if sync else "memory"
        self.expect(read.beats and read.beats[0][1] == 0 and write.bresp == RESP_OKAY,
                    f"M{master.port} {kind} barrier: R {read.beats}, BRESP {write.bresp}")
        return read, write

    async def issue(self, coroutine):
        """Start a request and give it a cycle to queue, so that requests reach the port in program order."""
        task = cocotb.start_soon(coroutine)
        await ClockCycles(self.env.dut.clk, 1)
        return task


# Basic pairing and same-ID order
@pyuvm.test()
class BarrierBasicTest(BarrierTest):
    """Both barrier kinds on every ACE port, in same-ID order with normal traffic, two in a row."""

    async def body(self):
        env = self.env
        log = self.start_log()
        for port, master in enumerate(self.masters):
            domain = (0b00, 0b01, 0b10, 0b01)[port]
            for sync in (False, True):
                kind = "synchronization" if sync else "memory"
                number = 2 * port + sync
                written, earlier, later = (self.line(number % 2, number, set_index=0x0C8 + k) for k in range(3))

                # Send a write and a read on the IDs the barrier uses, then two barriers and a read
                tasks = [await self.issue(self.write_line(master, written, awid=9)),
                         await self.issue(self.read_line(master, earlier, arid=9)),
                         await self.issue(self.barrier(master, sync, arid=9, awid=9, domain=domain)),
                         await self.issue(self.barrier(master, not sync, arid=10, awid=10, domain=domain)),
                         await self.issue(self.read_line(master, later, arid=9))]
                for task in tasks:
                    await task
                await ClockCycles(env.dut.clk, 20)

                # Check the IDs and the same-ID order
                first, second = log.pairs(port)[-2:]
                self.expect((first[0].ident, first[1].ident, second[0].ident, second[1].ident) == (9, 9, 10, 10),
                            f"M{port}: barrier IDs {first[0].ident}, {first[1].ident}, {second[0].ident}, "
                            f"{second[1].ident}")
                # An ACE port holds the second barrier AW in its AW register until the first
                # completes, so only its B shows when the port took it
                bound = log.completion_bound(port, first[0], first[1], self.expect)
                self.expect(second[1].done is not None and second[1].done > bound,
                            f"M{port} {kind}: second barrier answered at {second[1].done}, before the "
                            f"first barrier completed at {bound}")
                same_id = [r for r in log.reads[port] if r.ident == 9][-3:]
                self.expect([r.txn for r in same_id] == [Txn.READ_NO_SNOOP, Txn.READ_BARRIER, Txn.READ_NO_SNOOP]
                            and [r.done for r in same_id] == sorted(r.done for r in same_id),
                            f"M{port} {kind}: ID 9 reads {[r.describe() for r in same_id]} answered at "
                            f"{[r.done for r in same_id]}")
                self.log(f"M{port} {kind} barrier, then a {'memory' if sync else 'synchronization'} barrier: "
                         f"R at {first[0].done}, B at {first[1].done}")

            # Halves of different kinds do not pair, so both are answered as a protocol fault
            halves = [await self.issue(master.read(0, Txn.READ_BARRIER, arid=12, length=0, encoding=(0b11, 0, domain))),
                      await self.issue(master.write(0, Txn.WRITE_BARRIER, awid=12, length=0, wbeats=0,
                                                    encoding=(0b01, 0, domain)))]
            read, write = [await task for task in halves]
            self.expect([resp & 3 for _, resp in read.beats] == [RESP_DECERR] and write.bresp == RESP_DECERR,
                        f"M{port} barrier with halves of both kinds: R {read.beats}, BRESP {write.bresp}")
            for half in sum(log.halves(port, 1), []):
                half.faulted = True
            entries = await env.regs.syndromes()
            got = sorted((e["code"], e["port"], e["chan"], e["id"]) for e in entries)
            self.expect(got == [(SYN_BAR_PROTOCOL, port, CHAN_AR, 12), (SYN_BAR_PROTOCOL, port, CHAN_AW, 12)],
                        f"M{port} barrier with halves of both kinds: log holds {entries}")

            # Send the two halves of a barrier 100 cycles apart, in both orders
            for first_kind in ("AR", "AW"):
                read = master.read(0, Txn.READ_BARRIER, arid=13, length=0, encoding=(0b01, 0, domain))
                write = master.write(0, Txn.WRITE_BARRIER, awid=13, length=0, wbeats=0, encoding=(0b01, 0, domain))
                first = await self.issue(read if first_kind == "AR" else write)
                await ClockCycles(env.dut.clk, 100)
                self.expect(not first.done(), f"M{port} barrier {first_kind} half answered before its partner")
                second = await self.issue(write if first_kind == "AR" else read)
                await first
                await second
        self.finish_log()


# Barrier decode
@pyuvm.test()
class BarrierDecodeTest(BarrierTest):
    """Illegal barrier encodings are answered DECERR with the right beat count, and a barrier's length is ignored."""

    async def body(self):
        env = self.env
        await env.regs.syndromes()
        for port in (0, 3):
            master = self.masters[port]
            addr = 0x1000 + 0x40 * port

            # Send illegal AR encodings with AxBAR[0] set, which get ARLEN + 1 beats
            for ident, encoding, length in ((20, (0b11, 0b0000, 0b11), 1), (21, (0b01, 0b0001, 0b01), 0)):
                op = await master.read(addr, Txn.READ_ONCE, arid=ident, length=length, encoding=encoding)
                self.expect(len(op.beats) == length + 1 and all(resp & 3 == RESP_DECERR for _, resp in op.beats),
                            f"M{port} AR encoding {encoding}: beats {op.beats}, expected {length + 1} DECERR")

            # Send illegal AW encodings with AxBAR[0] set, which take no W beat
            for ident, encoding in ((22, (0b11, 0b000, 0b11)), (23, (0b01, 0b011, 0b01))):
                op = await master.write(addr, Txn.WRITE_BARRIER, awid=ident, length=0, wbeats=0, encoding=encoding)
                self.expect(op.bresp == RESP_DECERR, f"M{port} AW encoding {encoding}: BRESP {op.bresp}")

            # Send a legal barrier whose length and address are ignored
            halves = [await self.issue(master.read(addr, Txn.READ_BARRIER, arid=24, length=3,
                                                   encoding=(0b11, 0, 0b10))),
                      await self.issue(master.write(addr, Txn.WRITE_BARRIER, awid=24, length=3, wbeats=0,
                                                    encoding=(0b11, 0, 0b00)))]
            read, write = [await task for task in halves]
            self.expect(read.beats == [(0, 0)] and write.bresp == RESP_OKAY,
                        f"M{port} barrier with ARLEN 3 and AWLEN 3: R {read.beats}, BRESP {write.bresp}")

            # Check the log
            entries = await env.regs.syndromes()
            wanted = [(CHAN_AR, 20), (CHAN_AR, 21), (CHAN_AW, 22), (CHAN_AW, 23)]
            got = [(e["chan"], e["id"]) for e in entries if e["code"] == SYN_ILLEGAL_ENCODING and e["port"] == port
                   and e["addr"] == addr]
            self.expect(sorted(got) == wanted and len(entries) == len(wanted),
                        f"M{port}: expected ILLEGAL_ENCODING on {wanted}, log holds {entries}")
            self.log(f"M{port}: illegal barrier encodings answered DECERR and logged, ARLEN 3 barrier answered OKAY")


# Barrier against a held memory port
@pyuvm.test()
class BarrierHeldMemoryTest(BarrierTest):
    """A synchronization barrier waits for the memory B of a held memory port while the other ports keep going."""

    timeout_us = 4000

    async def others(self, held, number):
        """Traffic of the other ports that needs no memory write of the held slice."""
        env = self.env
        free = 1 - held
        m1, m2, m3 = self.masters[1], self.masters[2], self.masters[3]
        tasks = []
        for k in range(3):
            tasks.append(cocotb.start_soon(m1.store(self.line(free, number * 8 + k, set_index=0x0D8),
                                                    self.rng.randbytes(16))))
            tasks.append(cocotb.start_soon(m2.load(self.line(free, number * 8 + k, set_index=0x0D9))))
            tasks.append(cocotb.start_soon(m3.load(self.line(held, number * 8 + k, set_index=0x0DA))))
            tasks.append(cocotb.start_soon(env.lite[0].read(self.line(held, number * 8 + k, set_index=0x0DB),
                                                            LINE_BYTES, Txn.READ_NO_SNOOP)))
            tasks.append(cocotb.start_soon(self.lite_write(env.lite[1], self.line(free, number * 8 + k,
                                                                                  set_index=0x0DC))))
        return tasks

    async def lite_write(self, lite, addr):
        payload = self.rng.randbytes(LINE_BYTES)
        resp, start, end = await lite.write(addr, payload)
        self.expect(resp == RESP_OKAY, f"port {lite.port} WriteNoSnoop 0x{addr:x} BRESP {resp}")
        self.env.ref.lite_write(addr, payload, FULL_STRB, start, end)

    async def round(self, held, channel, number):
        env = self.env
        log = self.handshakes
        m0 = self.masters[0]
        free = 1 - held
        what = f"slice {held} held on {channel}"
        held_line = self.line(held, number, set_index=0x0D0)
        free_line = self.line(free, number, set_index=0x0D1)
        read_line = self.line(free, number, set_index=0x0D2)
        later_read = self.line(free, number, set_index=0x0D3)
        later_same = self.line(held, number, set_index=0x0D4)
        later_write = self.line(free, number, set_index=0x0D5)

        # Hold the memory port, then send two writes and a read ahead of the barrier
        self.hold(held, channel, True)
        earlier = [await self.issue(self.write_line(m0, held_line, awid=1)),
                   await self.issue(self.write_line(m0, free_line, awid=2)),
                   await self.issue(self.read_line(m0, read_line, arid=3))]
        barrier = await self.issue(self.barrier(m0, True, arid=4, awid=4))
        later = [await self.issue(self.read_line(m0, later_read, arid=6)),
                 await self.issue(self.read_line(m0, later_same, arid=4)),
                 await self.issue(self.write_line(m0, later_write, awid=7))]
        others = await self.others(held, number)

        # Let the other ports finish while the memory port is held, and hold it a while longer
        start = now()
        finished = await wait_until(env.dut.clk, lambda: all(task.done() for task in others), HOLD_LIMIT)
        self.expect(finished, f"{what}: traffic of the other ports did not finish within {HOLD_LIMIT} cycles")
        await ClockCycles(env.dut.clk, max(1, HOLD_MIN - (now() - start)))
        self.expect(not barrier.done(), f"{what}: the barrier was answered while an earlier write of its port "
                    f"waited for a held memory port")
        self.log(f"{what}: {len(others)} requests of other ports done at cycle {now()} while the barrier waits")
        self.hold(held, channel, False)
        for task in earlier + [barrier] + later + others:
            await task

        # Check the order at the ports and at memory
        read_half, write_half = log.pairs(0)[-1]
        write_b = log.mem_b_after(held_line, log.last_before(0, held_line, write_half.cycle).cycle)
        self.expect(write_b is not None and read_half.done > write_b and write_half.done > write_b,
                    f"{what}: barrier R at {read_half.done}, B at {write_half.done}, memory B of the held write "
                    f"at {write_b}")
        bound = log.completion_bound(0, read_half, write_half, self.expect)
        for addr, kind in ((later_read, "read"), (later_write, "write")):
            entered = log.mem_ar_after(addr, read_half.cycle) if kind == "read" else \
                log.mem_aw_after(addr, write_half.cycle)
            self.expect(entered is not None and entered > bound,
                        f"{what}: later {kind} of 0x{addr:x} reached memory at {entered}, before the barrier "
                        f"completed after cycle {bound}")
        same = [r for r in log.reads[0] if r.ident == 4 and r.cycle >= read_half.cycle][:2]
        self.expect(len(same) == 2 and same[1].first is not None and same[1].first > read_half.done,
                    f"{what}: read on the barrier's ARID answered at {same[-1].first}, barrier R at "
                    f"{read_half.done}")
        self.log(f"{what}: memory B of the held write at {write_b}, barrier R at {read_half.done} and "
                 f"B at {write_half.done}")

    async def body(self):
        self.start_log()
        number = 0
        for held in range(2):
            for channel in ("W", "B"):
                number += 1
                await self.round(held, channel, number)
        await self.env.quiesce()
        self.finish_log()


# Crossed WriteBacks behind barriers
@pyuvm.test()
class BarrierWriteBackCrossTest(BarrierTest):
    """Two ports each read a line the other holds dirty, send a barrier and write back the line the other needs."""

    timeout_us = 4000
    bound = 1500

    async def side(self, master, read_addr, write_addr, sync, skew):
        clk = self.env.dut.clk
        await ClockCycles(clk, skew + 1)
        start = now()
        read = await self.issue(master.read(read_addr, Txn.READ_SHARED,
                                            on_complete=filler(self.env, master, Txn.READ_SHARED)))
        barrier = await self.issue(self.barrier(master, sync))

        # Write back only a line that is still dirty, as a snoop may have taken it already
        tasks = [read, barrier]
        if master.cache.state(write_addr) in DIRTY:
            tasks.append(await self.issue(master.write_back(write_addr, Txn.WRITE_BACK)))
        done = await wait_until(clk, lambda: all(task.done() for task in tasks), self.bound)
        self.expect(done, f"M{master.port}: read, barrier and WriteBack not all done within {self.bound} cycles")
        for task in tasks:
            await task
        return now() - start, len(tasks) == 3

    async def body(self):
        env = self.env
        m0, m1 = self.masters[0], self.masters[1]
        self.start_log()
        self.met = 0
        number = 0
        for slices in ((0, 0), (0, 1), (1, 0)):
            for cr_delay, skew in ((0, 0), (30, 0), (30, 5), (12, 9)):
                number += 1
                x = self.line(slices[0], number, set_index=0x0E0)
                y = self.line(slices[1], number, set_index=0x0E1)
                sync = number % 2 == 0
                what = f"X 0x{x:x}, Y 0x{y:x}, CR delay {cr_delay}, skew {skew}"

                # Make M0 the dirty owner of X and M1 that of Y
                await m0.store(x, self.rng.randbytes(LINE_BYTES))
                await m1.store(y + 8, self.rng.randbytes(24))
                mark = now()
                m0.cr_delay = m1.cr_delay = cr_delay

                # Cross the reads, barriers and WriteBacks
                one = cocotb.start_soon(self.side(m0, y, x, sync, 0))
                two = cocotb.start_soon(self.side(m1, x, y, not sync, skew))
                results = [await one, await two]
                m0.cr_delay = m1.cr_delay = 0
                met = [r for m in (m0, m1) for r in m.snoops if r.t_ac >= mark and r.write_pending]
                self.met += len(met)
                self.expect(m0.cache.holds(y) and m1.cache.holds(x), f"{what}: M0 holds Y "
                            f"{m0.cache.state(y).value}, M1 holds X {m1.cache.state(x).value}")
                self.log(f"{what}: (cycles, WriteBack sent) {results}, {len(met)} snoops met a pending WriteBack")
                await env.check_quiescent([x, y])
                for master, addr in ((m0, y), (m1, x)):
                    await master.evict(addr)
        self.expect(self.met > 0, "no snoop met a pending WriteBack, so the crossed case was never reached")
        self.finish_log()


# Reserved trackers behind a held barrier
@pyuvm.test()
class BarrierReservedTrackerTest(BarrierTest):
    """WriteUnique Y, a barrier, a WriteUnique and four WriteBacks on one AWID, with another WriteBack of Y pending."""

    timeout_us = 4000

    async def round(self, y_slice, wb_slice, bypass, number):
        env = self.env
        log = self.handshakes
        m0, m1 = self.masters[0], self.masters[1]
        y = self.line(y_slice, number, set_index=0x0F0)
        z = self.line(1 - y_slice, number, set_index=0x0F1)
        lines = [self.line(wb_slice, number * 4 + k, set_index=0x0F2) for k in range(4)]
        what = f"Y in slice {y_slice}, WriteBacks in slice {wb_slice}, {'snoop meets' if bypass else 'after'} " \
               f"M1's WriteBack"

        # Let M1 own Y dirty and M0 own four dirty lines
        await m1.store(y, self.rng.randbytes(LINE_BYTES))
        for addr in lines:
            await m0.store(addr + 16, self.rng.randbytes(16))
        await env.quiesce()

        # Keep M1's WriteBack of Y pending behind the held memory port
        self.hold(y_slice, "W", True)
        mark = now()
        if bypass:
            m1.cr_delay = 40
            first = await self.issue(self.unique_write(m0, y, awid=1))
            snooped = await wait_until(env.dut.clk, lambda: m1.snoop_busy and m1.snoop_line == y, 500)
            self.expect(snooped, f"{what}: WriteUnique Y sent no snoop to M1")
            other = await self.issue(m1.write_back(y, Txn.WRITE_BACK))
        else:
            other = await self.issue(m1.write_back(y, Txn.WRITE_BACK))
            await ClockCycles(env.dut.clk, 30)
            first = await self.issue(self.unique_write(m0, y, awid=1))

        # Send the barrier, a WriteUnique held by it and four WriteBacks on the same AWID
        barrier = await self.issue(self.barrier(m0, number // 2 % 2 == 1, arid=3, awid=3))
        held = await self.issue(self.unique_write(m0, z, awid=2))
        backs = [await self.issue(m0.write_back(addr, Txn.WRITE_BACK, awid=2)) for addr in lines]
        await ClockCycles(env.dut.clk, 400)
        self.expect(not barrier.done() and not held.done(), f"{what}: barrier or held WriteUnique answered while "
                    f"WriteUnique Y waited for M1's held WriteBack")
        if wb_slice != y_slice:
            written = [env.mem.line(addr) == env.ref.value(addr) for addr in lines]
            self.expect(all(written), f"{what}: WriteBacks behind the barrier reached memory {written}")
        self.hold(y_slice, "W", False)
        done = await wait_until(env.dut.clk, lambda: all(t.done() for t in [first, other, barrier, held] + backs),
                                PAIR_LIMIT)
        self.expect(done, f"{what}: not every write finished within {PAIR_LIMIT} cycles of the release")
        for task in [first, other, barrier, held] + backs:
            await task
        m1.cr_delay = 0

        # Check the B order on AWID 2 against the memory writes it must follow
        ops = [r for r in log.writes[0] if r.cycle >= mark and r.ident == 2]
        self.expect([r.txn for r in ops] == [Txn.WRITE_UNIQUE] + [Txn.WRITE_BACK] * 4,
                    f"{what}: AWID 2 requests {[r.txn for r in ops]}")
        for request in ops:
            written = log.mem_b_after(line_of(request.addr), request.cycle)
            self.expect(written is not None and request.done is not None and request.done > written,
                        f"{what}: {request.describe()} answered at {request.done}, its memory B at {written}")
        times = [r.done for r in ops]
        self.expect(times == sorted(times), f"{what}: AWID 2 B cycles {times} out of request order")
        self.log(f"{what}: AWID 2 answered at {times}")
        await env.check_quiescent([y, z] + lines)

    async def body(self):
        self.start_log()
        number = 0
        for y_slice in range(2):
            for wb_slice in (1 - y_slice, y_slice):
                for bypass in (False, True):
                    number += 1
                    await self.round(y_slice, wb_slice, bypass, number)
        self.finish_log()


# Message passing through a barrier
@pyuvm.test()
class BarrierFlagTest(BarrierTest):
    """Data writes, a barrier and a flag write; a reader that sees the flag must see the data."""

    timeout_us = 4000

    async def poll(self, reader, flag, value, coherent):
        """Read the flag until it holds value; return the cycle its last R beat was seen."""
        for _ in range(200):
            if coherent:
                op = await reader.read(flag, Txn.READ_ONCE)
                data, end = op.line_data(), op.t_last
            else:
                _, data, _, end = await reader.read(flag, LINE_BYTES, Txn.READ_NO_SNOOP)
            if data == value:
                return end
            await ClockCycles(self.env.dut.clk, 3)
        return None

    async def round(self, sync, coherent, number):
        env = self.env
        log = self.handshakes
        writer = self.masters[0]
        data_slice = number % 2
        lines = [self.line(data_slice, number * 2 + k, set_index=0x0A0) for k in range(2)]
        flag = self.line(1 - data_slice, number, set_index=0x0A1)
        other = self.line(1 - data_slice, number, set_index=0x0A2)
        kind = "synchronization" if sync else "memory"
        what = f"{kind} barrier, {'WriteUnique and ReadOnce' if coherent else 'WriteNoSnoop and ReadNoSnoop'}"
        payloads = [self.rng.randbytes(LINE_BYTES) for _ in lines]
        flag_value = self.rng.randbytes(LINE_BYTES)
        if coherent:
            await self.masters[2].load(lines[0])

        # Hold the data's memory port, and write data, barrier and flag
        env.mem.hold_writes(data_slice, True)
        write = self.unique_write if coherent else self.write_line
        writes = [await self.issue(write(writer, addr, awid=1, payload=p)) for addr, p in zip(lines, payloads)]
        barrier = await self.issue(self.barrier(writer, sync, arid=2, awid=2))
        flag_write = await self.issue(write(writer, flag, awid=3, payload=flag_value))
        later = await self.issue(self.read_line(writer, other, arid=2))

        # Poll the flag from another port while the data is held, then release it
        reader = self.masters[1] if coherent else env.lite[number % 4]
        seen_early = cocotb.start_soon(self.poll(reader, flag, flag_value, coherent))
        await ClockCycles(env.dut.clk, 300)
        self.expect(not seen_early.done() or await seen_early is None,
                    f"{what}: the flag was visible while the data before the barrier was held")
        env.mem.hold_writes(data_slice, False)
        seen = await seen_early
        self.expect(seen is not None, f"{what}: the new flag never became visible")

        # Read the data after the flag
        for addr, payload in zip(lines, payloads):
            if coherent:
                op = await reader.read(addr, Txn.READ_ONCE)
                data = op.line_data()
            else:
                _, data, _, _ = await reader.read(addr, LINE_BYTES, Txn.READ_NO_SNOOP)
            self.expect(data == payload, f"{what}: data 0x{addr:x} read after the flag is not the new data")
        for task in writes + [barrier, flag_write, later]:
            await task

        # Check that the flag and the later read entered the fabric only after the data's memory B
        read_half, write_half = log.pairs(0)[-1]
        written = [log.mem_b_after(addr, log.last_before(0, addr, write_half.cycle).cycle) for addr in lines]
        data_b = max(cycle if cycle is not None else 10**9 for cycle in written)
        flag_aw = log.mem_aw_after(flag, write_half.cycle)
        self.expect(flag_aw is not None and flag_aw > data_b, f"{what}: flag memory write at {flag_aw}, data memory "
                    f"B at {data_b}")
        later_read = [r for r in log.reads[0] if r.ident == 2 and r.cycle > read_half.cycle]
        self.expect(later_read and later_read[0].first is not None and later_read[0].first > read_half.done,
                    f"{what}: read behind the barrier answered before the barrier's R at {read_half.done}")
        self.log(f"{what}: data memory B at {data_b}, flag memory write at {flag_aw}, flag seen at {seen}")

    async def body(self):
        self.start_log()
        number = 0
        for coherent in (False, True):
            for sync in (False, True):
                number += 1
                await self.round(sync, coherent, number)
        await self.env.quiesce()
        self.finish_log()


# Barriers on ACE-Lite ports
async def lite_raw_write(clock, lite, awid, user, limit=2000, addr=0, length=0):
    """Send one AW without W beats and return its BRESP, or None when no B came within limit cycles."""
    write_if = lite.master.write_if
    done = Event()
    result = {}

    async def route():
        while True:
            response = await write_if.b_channel.recv()
            if int(response.bid) == awid and not done.is_set():
                result["bresp"] = int(response.bresp)
                done.set()
                continue
            write_if.tag_context_manager.put_resp(int(response.bid), response)

    # Take the B of this ID around the AXI master until the answer arrives
    write_if._process_write_resp_cr.cancel()
    write_if._process_write_resp_cr = cocotb.start_soon(route())
    await write_if.aw_channel.send(AxiAWTransaction(
        awid=awid, awaddr=addr, awlen=length, awsize=4, awburst=1, awlock=0, awcache=0b0011, awprot=0, awqos=0,
        awregion=0, awuser=user))
    finished = await wait_until(clock, done.is_set, limit)
    write_if._process_write_resp_cr.cancel()
    write_if._process_write_resp_cr = cocotb.start_soon(write_if._process_write_resp())
    return result.get("bresp") if finished else None


class LiteBarrierBase(BarrierTest):
    """Barrier halves and split bursts on the ACE-Lite ports."""

    def lite_halves(self, lite, ident, bar, read_encoding=None, write_encoding=None, write=True):
        """Start the AR half and, unless told otherwise, the AW half of a barrier; return the two tasks."""
        env = self.env
        read = cocotb.start_soon(lite.raw_read(0, Txn.READ_BARRIER, arid=ident, length=0,
                                               encoding=read_encoding or (bar, 0, 0b01)))
        if not write:
            return read, None
        user = lite.write_user(write_encoding or (bar, 0, 0b01))
        return read, cocotb.start_soon(lite_raw_write(env.dut.clk, lite, ident, user))

    async def taken(self, port, count, limit=500):
        """Wait until the port has taken count barrier halves on each channel since the last call."""
        log = self.handshakes
        reads = sum(r.txn == Txn.READ_BARRIER for r in log.reads[port])
        writes = sum(w.txn == Txn.WRITE_BARRIER for w in log.writes[port])
        ok = await wait_until(self.env.dut.clk, lambda: (
            sum(r.txn == Txn.READ_BARRIER for r in log.reads[port]) >= reads + count[0]
            and sum(w.txn == Txn.WRITE_BARRIER for w in log.writes[port]) >= writes + count[1]), limit)
        return ok

    async def lite_line_write(self, lite, addr, payload, awid, txn=Txn.WRITE_NO_SNOOP):
        """WriteNoSnoop of any length, or WriteUnique of a line, recorded in the model line by line."""
        ref = self.env.ref
        if txn == Txn.WRITE_UNIQUE:
            write = ref.begin_unique_write(lite.port, addr, txn, payload, FULL_STRB, now())
            resp, _, _ = await lite.write(addr, payload, txn=txn, awid=awid)
            ref.end_unique_write(addr, write, resp, now())
        else:
            resp, start, end = await lite.write(addr, payload, txn=txn, awid=awid)
            if resp == RESP_OKAY:
                for line, low, high in line_spans(addr, len(payload)):
                    data = bytes(low - line) + payload[low - addr:high - addr]
                    ref.lite_write(line, data.ljust(LINE_BYTES, b"\0"),
                                   ((1 << (high - low)) - 1) << (low - line), start, end)
        self.expect(resp == RESP_OKAY, f"port {lite.port} {txn.value} 0x{addr:x} BRESP {resp}")
        return resp

    async def lite_checked_read(self, lite, addr, length, arid):
        """ReadNoSnoop of any length, each line checked against the model."""
        resp, data, start, end = await lite.read(addr, length, Txn.READ_NO_SNOOP, arid=arid)
        self.expect(resp == RESP_OKAY, f"port {lite.port} ReadNoSnoop 0x{addr:x} RRESP {resp}")
        if resp == RESP_OKAY:
            for line, low, high in line_spans(addr, length):
                self.expect(self.env.ref.read_window(low, data[low - addr:high - addr], start, end),
                            f"port {lite.port} ReadNoSnoop 0x{addr:x}: line 0x{line:x} returned a value it did "
                            f"not hold")
        return resp


def line_spans(addr, length):
    """(line, first byte, end byte) of every line a byte range touches."""
    spans = []
    low = addr
    while low < addr + length:
        line = line_of(low)
        high = min(line + LINE_BYTES, addr + length)
        spans.append((line, low, high))
        low = high
    return spans


@pyuvm.test()
class LiteBarrierTest(LiteBarrierBase):
    """Both barrier kinds on every ACE-Lite port, behind a split write burst whose W beats are still arriving
    and a split read burst."""

    timeout_us = 4000

    async def body(self):
        env = self.env
        log = self.start_log()
        await env.regs.syndromes()
        for lite in env.lite:
            port = lite.port
            for bar in (0b01, 0b11):
                kind = "synchronization" if bar == 0b11 else "memory"
                ident = 0x80 + lite.index * 4 + bar
                number = lite.index * 4 + bar
                # Five line pieces for the write (sets A0 to A2), three for the read (sets A4 and A5), and a
                # later line in set A7, all in one 4 KB page
                written = self.line(number % 2, number, set_index=0x0A0) + 0x20
                payload = self.rng.randbytes(4 * LINE_BYTES)
                read_addr = self.line(1 - number % 2, number, set_index=0x0A4) + 0x10
                later = self.line(number % 2, number, set_index=0x0A7)
                for k in range(5):
                    env.ref.value(line_of(written) + k * LINE_BYTES)

                # Hold the W beats, so that both halves are taken while the burst still collects its data
                write_if = lite.master.write_if
                write_if.w_channel.pause = True
                write = cocotb.start_soon(self.lite_line_write(lite, written, payload, awid=0x10 + number))
                read = cocotb.start_soon(self.lite_checked_read(lite, read_addr, 3 * LINE_BYTES - 0x20,
                                                                arid=0x10 + number))
                await wait_until(env.dut.clk, lambda: any(w.addr == written for w in log.writes[port]), 500)
                await ClockCycles(env.dut.clk, 4)
                halves = self.lite_halves(lite, ident, bar)
                took = await self.taken(port, (1, 1))
                self.expect(took, f"port {port} {kind} barrier: halves not taken while W beats were held")
                await ClockCycles(env.dut.clk, 100)
                self.expect(not any(h.done() for h in halves),
                            f"port {port} {kind} barrier answered while the split write collected its data")
                last_half = max(r.cycle for r in log.halves(port, 1)[0] + log.halves(port, 1)[1])
                write_if.w_channel.pause = False

                # Send a later write, which the barrier holds
                after = cocotb.start_soon(self.lite_line_write(lite, later, self.rng.randbytes(LINE_BYTES),
                                                               awid=0x40 + number))
                beats, _, _ = await halves[0]
                bresp = await halves[1]
                await write
                await read
                await after
                self.expect(len(beats) == 1 and beats[0][1] == RESP_OKAY and bresp == RESP_OKAY,
                            f"port {port} {kind} barrier: R {beats}, BRESP {bresp}")
                w_last = log.w_last[port]
                self.expect(w_last > last_half, f"port {port} {kind} barrier: last W beat at {w_last}, before "
                            f"the halves were taken at {last_half}")
                # The later write is held until the earlier writes have their memory B. The read side's
                # rule, a read complete only at its last beat, is checked by LiteReadBarrierTest.
                read_half, write_half = log.pairs(port)[-1]
                bound = log.completion_bound(port, read_half, write_half, self.expect)
                writes_done = log.write_bound(port, write_half, self.expect)
                later_aw = log.mem_aw_after(line_of(later), write_half.cycle)
                self.expect(later_aw is not None and later_aw > writes_done,
                            f"port {port} {kind} barrier: later write reached memory at {later_aw}, before the "
                            f"barrier's earlier writes had their memory B at {writes_done}")
                self.log(f"port {port} {kind} barrier: halves taken by {last_half}, last W beat at {w_last}, "
                         f"earlier requests complete at {bound}, R at {read_half.done}, B at {write_half.done}")
        entries = await env.regs.syndromes()
        self.expect(not entries, f"well-formed ACE-Lite barriers logged {entries}")
        await env.quiesce()
        checked = log.check_pairs(self.expect, ports=range(NUM_ACE, NUM_PORTS))
        log.stop()
        self.expect(checked == 2 * NUM_LITE, f"{checked} ACE-Lite barrier pairs checked, expected {2 * NUM_LITE}")
        self.log(f"{checked} ACE-Lite barrier pairs checked against the earlier traffic of their ports")


# Pairing of barrier halves
@pyuvm.test()
class BarrierPairingTest(LiteBarrierBase):
    """A malformed half, halves of different IDs and a lone AR half are answered DECERR and later pairs still
    pair in order, on an ACE port and an ACE-Lite port."""

    timeout_us = 4000
    lone_timeout = 400

    def ace_halves(self, master, ident, bar, read_encoding=None, write_encoding=None, write_ident=None,
                   write=True):
        read = cocotb.start_soon(master.read(0, Txn.READ_BARRIER, arid=ident, length=0,
                                             encoding=read_encoding or (bar, 0, 0b01)))
        if not write:
            return read, None
        return read, cocotb.start_soon(master.write(0, Txn.WRITE_BARRIER,
                                                    awid=ident if write_ident is None else write_ident,
                                                    length=0, wbeats=0, encoding=write_encoding or (bar, 0, 0b01)))

    def halves(self, agent, *args, **kwargs):
        if hasattr(agent, "raw_read"):
            return self.lite_halves(agent, *args, **kwargs)
        return self.ace_halves(agent, *args, **kwargs)

    @staticmethod
    async def answers(tasks):
        """R responses and BRESP of started halves, as (list of RRESP, BRESP)."""
        read, write = tasks
        result = await read
        if isinstance(result, tuple):
            rresps = [resp & 3 for _, resp, _ in result[0]]
        else:
            rresps = [resp & 3 for _, resp in result.beats]
        if write is None:
            return rresps, None
        result = await write
        return rresps, result if isinstance(result, int) or result is None else result.bresp

    async def good_pairs(self, agent, port, first_ident, count):
        """Send count well-formed barriers and check that they complete in order, all OKAY.

        An ACE master sends them back to back. The ACE-Lite agent routes one raw B at a time, so its
        barriers follow one another.
        """
        log = self.handshakes
        lite = hasattr(agent, "raw_read")
        started = []
        for k in range(count):
            bar = 0b11 if k % 2 else 0b01
            if lite:
                started.append(self.lite_halves(agent, first_ident + k, bar))
                await self.answers(started[-1])
            else:
                started.append(await self.issue(agent.barrier(sync=bar == 0b11, arid=first_ident + k,
                                                              awid=first_ident + k)))
        for k, tasks in enumerate(started):
            if lite:
                rresps, bresp = await self.answers(tasks)
            else:
                read, write = await tasks
                rresps, bresp = [resp & 3 for _, resp in read.beats], write.bresp
            self.expect(rresps == [RESP_OKAY] and bresp == RESP_OKAY,
                        f"port {port} barrier {k} after the fault: R {rresps}, BRESP {bresp}")
        reads, writes = log.halves(port, count)
        self.expect([r.ident for r in reads] == [w.ident for w in writes] == list(range(first_ident,
                                                                                         first_ident + count)),
                    f"port {port}: later halves taken with IDs {[r.ident for r in reads]} and "
                    f"{[w.ident for w in writes]}")
        for kind, done in (("R", [r.done for r in reads]), ("B", [w.done for w in writes])):
            self.expect(None not in done and done == sorted(done),
                        f"port {port}: barrier {kind} answers at {done}, not in order")

    async def check_log(self, port, wanted, what):
        entries = await self.env.regs.syndromes()
        got = sorted((e["code"], e["chan"], e["id"]) for e in entries if e["port"] == port)
        self.expect(got == sorted(wanted) and len(entries) == len(wanted),
                    f"port {port} {what}: log holds {entries}, expected {sorted(wanted)}")

    async def round(self, agent, port, base):
        env = self.env
        log = self.handshakes

        # A malformed AR half pairs with its AW half, and both are answered DECERR
        tasks = self.halves(agent, base, 0b01, read_encoding=(0b01, 0b0001, 0b01))
        rresps, bresp = await self.answers(tasks)
        self.expect(rresps == [RESP_DECERR] and bresp == RESP_DECERR,
                    f"port {port} malformed AR half: R {rresps}, BRESP {bresp}, expected DECERR for both")
        for half in sum(log.halves(port, 1), []):
            half.faulted = True
        await self.check_log(port, [(SYN_ILLEGAL_ENCODING, CHAN_AR, base)], "malformed AR half")
        await self.good_pairs(agent, port, base + 1, 3)

        # Halves of different IDs are both a protocol fault
        read = self.halves(agent, base + 4, 0b01, write=False)[0]
        took = await self.taken(port, (1, 0))
        self.expect(took, f"port {port}: AR half of ID {base + 4} not taken")
        if hasattr(agent, "raw_read"):
            write = cocotb.start_soon(lite_raw_write(env.dut.clk, agent, base + 5,
                                                     agent.write_user((0b01, 0, 0b01))))
        else:
            write = cocotb.start_soon(agent.write(0, Txn.WRITE_BARRIER, awid=base + 5, length=0, wbeats=0,
                                                  encoding=(0b01, 0, 0b01)))
        rresps, bresp = await self.answers((read, write))
        self.expect(rresps == [RESP_DECERR] and bresp == RESP_DECERR,
                    f"port {port} halves of IDs {base + 4} and {base + 5}: R {rresps}, BRESP {bresp}")
        for half in sum(log.halves(port, 1), []):
            half.faulted = True
        await self.check_log(port, [(SYN_BAR_PROTOCOL, CHAN_AR, base + 4), (SYN_BAR_PROTOCOL, CHAN_AW, base + 5)],
                             "halves of different IDs")
        await self.good_pairs(agent, port, base + 6, 2)

        # A lone AR half, sent as a ReadNoSnoop of four beats with ARBAR = 01, times out
        await env.regs.write(REG_ACK_TIMEOUT, self.lone_timeout)
        if hasattr(agent, "raw_read"):
            lone = cocotb.start_soon(agent.raw_read(0x40, Txn.READ_BARRIER, arid=base + 8, length=3,
                                                    encoding=(0b01, 0, 0b00)))
        else:
            lone = cocotb.start_soon(agent.read(0x40, Txn.READ_BARRIER, arid=base + 8, length=3,
                                                encoding=(0b01, 0, 0b00)))
        took = await self.taken(port, (1, 0))
        self.expect(took, f"port {port}: lone AR half not taken")
        rresps, _ = await self.answers((lone, None))
        lone_half = log.halves(port, 1)[0][0]
        lone_half.faulted = True
        waited = lone_half.done - lone_half.cycle
        self.expect(rresps == [RESP_DECERR] and waited >= self.lone_timeout,
                    f"port {port} lone AR half: R {rresps} after {waited} cycles, expected one DECERR beat after "
                    f"at least {self.lone_timeout}")
        await self.check_log(port, [(SYN_BAR_PROTOCOL, CHAN_AR, base + 8)], "lone AR half")
        await env.regs.write(REG_ACK_TIMEOUT, 4096)
        await self.good_pairs(agent, port, base + 9, 3)
        self.log(f"port {port}: malformed half, halves of different IDs and a lone AR half (answered after "
                 f"{waited} cycles) answered DECERR, later pairs complete in order")

    async def body(self):
        env = self.env
        self.start_log()
        await env.regs.syndromes()
        await self.round(self.masters[1], 1, 16)
        await self.round(env.lite[2], env.lite[2].port, 0x90)
        await env.quiesce()
        checked = self.handshakes.check_pairs(self.expect, ports=(1, env.lite[2].port))
        self.handshakes.stop()
        self.log(f"{checked} good barrier pairs checked against the earlier traffic of their ports")


# Barriers against writes still collecting data and reads still returning
@pyuvm.test()
class BarrierCollectingWriteTest(LiteBarrierBase):
    """A WriteUnique whose W beats still arrive when both barrier halves are taken completes at memory before
    the barrier is answered, on an ACE port and an ACE-Lite port."""

    timeout_us = 4000

    async def body(self):
        env = self.env
        log = self.start_log()
        await env.regs.syndromes()
        for number, agent in enumerate((self.masters[2], env.lite[3])):
            port = agent.port
            lite = hasattr(agent, "raw_read")
            line = self.line(number, 40 + number, set_index=0x0AB)
            payload = self.rng.randbytes(LINE_BYTES)
            env.ref.value(line)
            ident = 0x21 if not lite else 0x84

            # Hold the W beats of the WriteUnique and take both halves meanwhile
            w_channel = agent.master.write_if.w_channel if lite else agent.w
            w_channel.pause = True
            if lite:
                write = cocotb.start_soon(self.lite_line_write(agent, line, payload, awid=0x22,
                                                               txn=Txn.WRITE_UNIQUE))
            else:
                write = cocotb.start_soon(self.unique_write(agent, line, awid=0x22, payload=payload))
            await wait_until(env.dut.clk, lambda: any(w.addr == line for w in log.writes[port]), 500)
            if lite:
                halves = self.lite_halves(agent, ident, 0b11)
            else:
                halves = [cocotb.start_soon(self.barrier(agent, True, arid=ident, awid=ident))]
            took = await self.taken(port, (1, 1))
            self.expect(took, f"port {port}: barrier halves not taken while the WriteUnique collected its data")
            await ClockCycles(env.dut.clk, 150)
            self.expect(not any(h.done() for h in halves),
                        f"port {port}: barrier answered while the WriteUnique still collected its W beats")
            taken = max(h.cycle for h in sum(log.halves(port, 1), []))
            w_channel.pause = False
            for task in halves:
                await task
            await write
            read_half, write_half = log.pairs(port)[-1]
            request = [w for w in log.writes[port] if w.addr == line][-1]
            memory_b = log.mem_b_after(line, request.cycle)
            answered = min(read_half.done or 0, write_half.done or 0)
            self.expect(memory_b is not None and answered > memory_b and log.w_last[port] > taken,
                        f"port {port}: barrier taken by {taken} answered at {answered}, WriteUnique memory B at "
                        f"{memory_b}, last W beat at {log.w_last[port]}")
            self.log(f"port {port}: halves taken by {taken}, last W beat at {log.w_last[port]}, memory B at "
                     f"{memory_b}, barrier answered at {answered}")
        entries = await env.regs.syndromes()
        self.expect(not entries, f"barriers behind a collecting write logged {entries}")
        await env.quiesce()
        self.handshakes.check_pairs(self.expect, ports=(2, env.lite[3].port))
        self.handshakes.stop()


@pyuvm.test()
class LiteReadBarrierTest(LiteBarrierBase):
    """A synchronization barrier on an ACE-Lite port after a ReadNoSnoop that misses is answered only after the
    read's last beat was returned."""

    timeout_us = 4000

    async def body(self):
        env = self.env
        log = self.start_log()
        lite = env.lite[1]
        port = lite.port
        for number in range(2):
            addr = self.line(number, 60 + number, set_index=0x0AC)
            env.ref.value(addr)

            # Hold the R channel, so that the read's beats wait in the fabric after its completion
            r_channel = lite.master.read_if.r_channel
            r_channel.pause = True
            read = cocotb.start_soon(self.lite_checked_read(lite, addr, LINE_BYTES, arid=0x30 + number))
            await wait_until(env.dut.clk, lambda: any(r.addr == addr for r in log.reads[port]), 500)
            halves = self.lite_halves(lite, 0x88 + number, 0b11)
            took = await self.taken(port, (1, 1))
            self.expect(took, f"port {port}: barrier halves not taken")
            await ClockCycles(env.dut.clk, 200)
            r_channel.pause = False
            await halves[0]
            await halves[1]
            await read
            request = [r for r in log.reads[port] if r.addr == addr][-1]
            read_half, write_half = log.pairs(port)[-1]
            self.expect(request.done is not None and read_half.done > request.done
                        and write_half.done > request.done,
                        f"port {port}: barrier R at {read_half.done} and B at {write_half.done}, but the earlier "
                        f"ReadNoSnoop returned its last beat at {request.done}")
            self.log(f"port {port}: ReadNoSnoop last beat at {request.done}, barrier R at {read_half.done}, "
                     f"B at {write_half.done}")
        await env.quiesce()
        self.handshakes.check_pairs(self.expect, ports=(port,))
        self.handshakes.stop()


# Barrier pending at a quarantine
@pyuvm.test()
class BarrierQuarantineTest(BarrierTest):
    """A port quarantined with a barrier pending, or with one half of a barrier missing, drains and runs again."""

    timeout_us = 4000

    async def quarantined(self, port, value, limit):
        """Poll QUARANTINE until the port's bit reads value; return the cycle or None."""
        start = now()
        while now() - start < limit:
            if (await self.env.regs.read(REG_QUARANTINE) >> port & 1) == value:
                return now()
            await ClockCycles(self.env.dut.clk, 16)
        return None

    async def leave_pending(self, case, held_line, later_line, payload):
        """Start the requests of a round; return them with the halves left without a partner."""
        env = self.env
        m0 = self.masters[0]
        if case == "AR half":
            lone = await self.issue(m0.read(0, Txn.READ_BARRIER, arid=2, length=0, encoding=(0b11, 0, 0b01)))
            later = await self.issue(self.read_line(m0, later_line, arid=2))
            return [lone, later], lone
        if case == "AW half":
            lone = await self.issue(m0.write(0, Txn.WRITE_BARRIER, awid=3, length=0, wbeats=0,
                                             encoding=(0b01, 0, 0b01)))
            later = await self.issue(self.write_line(m0, later_line, awid=3))
            return [lone, later], lone
        env.mem.hold_writes(case, True)
        earlier = await self.issue(self.write_line(m0, held_line, awid=1, payload=payload))
        barrier = await self.issue(self.barrier(m0, True, arid=2, awid=2))
        later = await self.issue(self.read_line(m0, later_line, arid=2))
        return [earlier, barrier, later], barrier

    async def round(self, case, number):
        env = self.env
        log = self.handshakes
        m0 = self.masters[0]
        held = case if isinstance(case, int) else None
        what = f"slice {held} held" if held is not None else f"only the {case} of a barrier sent"
        held_line = self.line(held or 0, number, set_index=0x0B0)
        later_line = self.line(number % 2, number, set_index=0x0B1)
        payload = self.rng.randbytes(LINE_BYTES)

        # Leave a barrier pending behind a held write, or send one half alone
        start = now()
        tasks, pending = await self.leave_pending(case, held_line, later_line, payload)
        await ClockCycles(env.dut.clk, 150)
        self.expect(not pending.done(), f"{what}: the barrier was answered while it could not complete")

        # Quarantine the port, reset its master and answer a new barrier locally
        await env.regs.write(REG_QUARANTINE, 1 << m0.port)
        entered = await self.quarantined(m0.port, 1, 200)
        self.expect(entered is not None, f"{what}: writing QUARANTINE did not quarantine M0")
        await ClockCycles(env.dut.clk, 50)
        m0.flush()
        log.drop_open()
        for task in tasks:
            await task
        read, write = await m0.barrier(sync=number % 2 == 1, arid=4, awid=4)
        for half in log.pairs(m0.port)[-1]:
            half.quarantined = True
        self.expect([resp & 3 for _, resp in read.beats] == [RESP_SLVERR] and write.bresp == RESP_SLVERR,
                    f"{what}: barrier of the quarantined port got R {read.beats}, BRESP {write.bresp}")

        # Release the port, then let a held write reach memory
        await env.regs.write(REG_RELEASE, 1 << m0.port)
        await ClockCycles(env.dut.clk, 200)
        if held is not None:
            env.mem.hold_writes(held, False)
        released = await self.quarantined(m0.port, 0, RELEASE_LIMIT)
        self.expect(released is not None, f"{what}: M0 still quarantined {RELEASE_LIMIT} cycles after RELEASE")
        if held is not None:
            self.expect(env.mem.line(held_line) == payload, f"{what}: the write taken before the quarantine, "
                        f"whose data was complete, did not reach memory")
            env.ref.lite_write(held_line, payload, FULL_STRB, start, now())
        env.ref.value(later_line)

        # Run the released port again, with a full barrier that must pair afresh
        await self.barrier(m0, number % 2 == 0, arid=2, awid=2)
        await self.write_line(m0, later_line, awid=1)
        await self.read_line(m0, later_line, arid=2)
        self.log(f"{what}: quarantined at {entered}, released at {released}, barrier and traffic after release "
                 f"done at {now()}")

    async def body(self):
        self.start_log()
        for number, case in enumerate((0, 1, "AR half", "AW half")):
            await self.round(case, number + 1)
        await self.env.quiesce()
        self.finish_log()


# DVM against a pending barrier
@pyuvm.test()
class BarrierDvmTest(BarrierTest):
    """A DVM Complete passes a pending barrier, and a DVM message taken after the barrier waits for it."""

    timeout_us = 4000

    async def body(self):
        env = self.env
        log = self.start_log()
        m0, m1 = self.masters[0], self.masters[1]
        others = [m for m in self.masters if m is not m1]
        for held in range(2):
            what = f"slice {held} held"
            held_line = self.line(held, 3, set_index=0x0B8)
            message = 0x12_3450_0000 | held << 8

            # Leave a barrier of M1 pending behind a held write, with a DVM message behind it
            env.mem.hold_writes(held, True)
            start = now()
            write = await self.issue(self.write_line(m1, held_line, awid=1))
            barrier = await self.issue(self.barrier(m1, held == 1, arid=5, awid=5))
            seen = {m.port: len(m.dvm_snoops) for m in others}
            sent = await self.issue(m1.dvm_message(message, arid=6))

            # Send a Sync from M0, which needs M1's DVM Complete while the barrier is pending
            count = len(m0.dvm_complete_seen) + 1
            sync = await self.issue(m0.dvm_sync(arid=7))
            completed = await m0.wait_dvm_complete(count, 1000)
            self.expect(completed is not None, f"{what}: the Sync got no DVM Complete on AC while M1's barrier "
                        f"was pending")
            await ClockCycles(env.dut.clk, max(1, HOLD_MIN - (now() - start)))
            self.expect(not barrier.done(), f"{what}: M1's barrier answered while its earlier write was held")
            early = [r for m in others for r in m.dvm_snoops[seen[m.port]:] if r.addr == message]
            self.expect(not early, f"{what}: M1's DVM message taken after its barrier was sent on AC at "
                        f"{[r.t_ac for r in early]}, while the barrier was pending")

            # Release the memory port and check that the message went out after the barrier completed
            env.mem.hold_writes(held, False)
            for task in (write, barrier, sent, sync):
                await task
            read_half, write_half = log.pairs(m1.port)[-1]
            bound = log.completion_bound(m1.port, read_half, write_half, self.expect)
            forwarded = [r.t_ac for m in others for r in m.dvm_snoops[seen[m.port]:] if r.addr == message]
            self.expect(len(forwarded) == len(others) and min(forwarded) > bound,
                        f"{what}: M1's DVM message reached the other ports at {forwarded}, barrier completed "
                        f"after cycle {bound}")
            self.log(f"{what}: Sync completed at {completed} with M1's barrier pending, M1's message sent at "
                     f"{forwarded} after the barrier completed at {bound}")
        await env.quiesce()
        self.finish_log()


# Random traffic with barriers, DVM messages and exclusives
def mix_delays(test):
    for master in test.masters:
        master.cache.policy = SnoopPolicy(keep_on_share=0.6, pass_dirty=0.5, clean_data=0.5)
        master.wrap_fills = 0.5
        random_delays(master, random.Random(test.rng.random()))


async def finish_mix(test, log, traffic):
    """Wait for the DVM Completes of every Sync, then check the barrier pairs."""
    env = test.env
    synced = await wait_until(env.dut.clk, lambda: all(m.dvm_syncs_open <= 0 for m in test.masters), PAIR_LIMIT)
    test.expect(synced, f"DVM Syncs still open: {[m.dvm_syncs_open for m in test.masters]}")
    await env.quiesce()
    checked = log.check_pairs(test.expect)
    log.stop()
    test.log(f"{checked} barrier pairs checked against the earlier traffic of their ports")
    wanted = {"barrier": traffic.barriers, "DVM": traffic.dvm, "exclusive": traffic.exclusives}
    for name, share in wanted.items():
        issued = sum(count for what, count in traffic.counts.items() if name in what)
        test.expect(not share or issued, f"random traffic issued no {name} request")


class RandomMixBase(BarrierTest):
    seed = 13
    cache_lines = 4
    timeout_us = 8000
    shares = (0.1, 0.0, 0.0)

    async def body(self):
        env = self.env
        rng = self.rng
        log = self.start_log()
        coherent = [line_address(s, 0x11 + (t % 2), 0x40 + t) for s in range(2) for t in range(4)]
        private = [line_address(s, 0x600, 0x80 + t) for s in range(2) for t in range(2)]
        for agent in env.ace + env.lite:
            agent.backpressure(rng, busy=0.25)
        env.mem.backpressure(rng, busy=0.2)
        mix_delays(self)
        traffic = RandomTraffic(self, coherent, private, rng)
        traffic.barriers, traffic.dvm, traffic.exclusives = self.shares
        tasks = [cocotb.start_soon(traffic.ace(master, 60)) for master in self.masters for _ in range(2)]
        tasks += [cocotb.start_soon(traffic.lite(lite, 60)) for lite in env.lite]
        for task in tasks:
            await task
        self.log(f"random traffic done: {traffic.counts}")
        await finish_mix(self, log, traffic)


@pyuvm.test()
class RandomBarrierTest(RandomMixBase):
    """Random traffic with barriers of both kinds, two traffic threads per ACE port."""


@pyuvm.test()
class RandomMixTest(RandomMixBase):
    """Random traffic with barriers, DVM messages and exclusive pairs."""

    seed = 17
    shares = (0.06, 0.06, 0.08)


@pyuvm.test()
class RandomFlowMixTest(RandomFlowBase):
    """Random traffic of every type with barriers, DVM messages and exclusive pairs."""

    seed = 41

    async def body(self):
        self.configure()
        log = HandshakeLog(self.env.dut)
        traffic = FlowTraffic(self, self.coherent, self.private, self.rng)
        traffic.barriers, traffic.dvm, traffic.exclusives = 0.06, 0.06, 0.08
        tasks = [cocotb.start_soon(traffic.ace(master, 60)) for master in self.masters for _ in range(2)]
        tasks += [cocotb.start_soon(traffic.lite(lite, 60)) for lite in self.env.lite]
        for task in tasks:
            await task
        self.report(traffic)
        await finish_mix(self, log, traffic)
