"""Fault-injecting ACE master model"""

import dataclasses
import random

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge

from ace_cache import DIRTY, UNIQUE, State
from ace_defs import (
    BEAT_BYTES, CR_DATA_TRANSFER, CR_ERROR, LINE_BEATS, LINE_BYTES, RESP_OKAY, Snoop, Txn, line_of, slice_of,
)
from ace_master import BURST_INCR, AceCdTransaction, AceCrTransaction, AceMaster

# Syndrome codes
SYN_ILLEGAL_ENCODING = 1
SYN_TYPE_NOT_ALLOWED = 2
SYN_LINE_CROSS = 4
SYN_NOT_SUPPORTED = 9
SYN_RACK_TIMEOUT = 11
SYN_WACK_TIMEOUT = 12
SYN_SNOOP_TIMEOUT = 13
SYN_CR_ERROR = 14
SYN_SNOOP_PROTOCOL = 15
SYN_R_ACCEPT_TIMEOUT = 16
SYN_B_ACCEPT_TIMEOUT = 17
SYN_WDATA_TIMEOUT = 18
SYN_POISON_READ = 19
SYN_LATE_ACK = 27
SYN_LATE_SNOOP = 28

# Syndrome channels
CHAN_AR = 0
CHAN_AW = 1
CHAN_W = 2
CHAN_R = 3
CHAN_B = 4
CHAN_CR = 6
CHAN_CD = 7

# Illegal encodings as (AxBAR, AxSNOOP, AxDOMAIN)
ILLEGAL_READ_ENCODINGS = [(0, 0b0100, 0b01), (0, 0b0101, 0b10), (0, 0b0001, 0b11), (0, 0b1010, 0b01),
                          (0, 0b0110, 0b01), (1, 0b0000, 0b11), (0, 0b1100, 0b00)]
ILLEGAL_WRITE_ENCODINGS = [(0, 0b110, 0b01), (0, 0b111, 0b10), (0, 0b001, 0b00), (0, 0b011, 0b11),
                           (0, 0b111, 0b01), (1, 0b000, 0b11)]

# Faults that quarantine the port under the reset POLICY
QUARANTINING = {SYN_RACK_TIMEOUT, SYN_WACK_TIMEOUT, SYN_SNOOP_TIMEOUT, SYN_R_ACCEPT_TIMEOUT,
                SYN_B_ACCEPT_TIMEOUT, SYN_WDATA_TIMEOUT}


@dataclasses.dataclass
class Fault:
    """One injected fault and the syndrome it must log."""
    kind: str
    code: int
    port: int
    chan: int
    ident: int | None
    addr: int
    cycle: int
    timeout: int = 0
    logged: int | None = None

    def matches(self, entry):
        """True when a syndrome log entry is the one this fault must write."""
        if (entry["code"], entry["port"], entry["chan"], entry["addr"]) != (self.code, self.port, self.chan,
                                                                             self.addr):
            return False
        if self.ident is None:
            # A snoop event names the slice in ID bit 6 and a tracker the model cannot know
            return entry["id"] >> 6 == slice_of(self.addr)
        return entry["id"] == self.ident

    def describe(self):
        ident = "slice/tracker" if self.ident is None else f"0x{self.ident:x}"
        return (f"{self.kind} at cycle {self.cycle}: code {self.code} port {self.port} chan {self.chan} "
                f"id {ident} addr 0x{self.addr:x}")


class FaultAceMaster(AceMaster):
    """AceMaster that can break the ACE rules on request and records the syndrome each break must log."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.faults = []
        self.acks_stopped = False
        self.drop_cr_armed = False
        self.drop_cd_armed = False
        self.cr_error_armed = False
        self.late_cr_armed = False
        self.late_cr_delay = 0
        self.late_answer = None
        self.late_cd_delay = None
        self.cr_error_data = False
        self.owed_held = False
        self.touched = set()
        self.fault_ids = (12, 13, 14, 15)

    def now_cycle(self):
        return self.now()

    def _record(self, kind, code, chan, ident, addr, cycle, timeout=0):
        fault = Fault(kind, code, self.port, chan, ident, addr, cycle, timeout)
        self.faults.append(fault)
        self.log.info(f"injected {fault.describe()}")
        return fault

    # Reads and writes that may fail
    def failure_allowed(self, addr, txn, resp):
        hook = getattr(self.ref, "failed_response", None)
        return hook is not None and hook(self.port, addr, txn, resp, self.now())

    async def read(self, addr, txn, *args, **kwargs):
        self.touched.add(line_of(addr))
        return await super().read(addr, txn, *args, **kwargs)

    async def write(self, addr, txn, *args, **kwargs):
        self.touched.add(line_of(addr))
        return await super().write(addr, txn, *args, **kwargs)

    async def _fill(self, addr, txn):
        def complete(op):
            if op.resp != RESP_OKAY:
                if not self.failure_allowed(op.addr, txn, op.resp):
                    self.error(f"{txn.value} 0x{op.addr:x} got RRESP 0x{op.rresp:x}")
                return
            self.ref.fill(self.port, op.addr, txn, op.rresp, op.line_data(), self.now(), op.t_issue)
        return await self.read(line_of(addr), txn, on_complete=complete)

    async def _write_line(self, addr, txn, awid=None, wbeats=None, accepted=None):
        key = line_of(addr)
        txn = await self._wait_own_snoop(key, txn)
        if txn is None:
            return None
        accepted = accepted or Event()
        self.update_accepted[key] = accepted
        data = self.cache.begin_write(key, txn)

        def complete(op):
            self.update_accepted.pop(key, None)
            if op.bresp != RESP_OKAY and self.failure_allowed(key, txn, op.bresp):
                self.cache.end_write(key)
                return
            self.ref.write_done(self.port, key, txn, op.bresp)
            if op.bresp != RESP_OKAY:
                self.error(f"{txn.value} 0x{key:x} got BRESP {op.bresp}")
        return await self.write(key, txn, data, awid=awid, on_complete=complete, accepted=accepted, wbeats=wbeats)

    # Acknowledges
    async def stop_acks(self):
        """Send the acknowledges already due, then no more."""
        while self.rack_pending or self.wack_pending:
            await RisingEdge(self.clock)
        await RisingEdge(self.clock)
        self.acks_stopped = True

    async def _ack_loop(self):
        while True:
            await RisingEdge(self.clock)
            now = self.now()
            rack = bool(self.rack_pending) and self.rack_pending[0][0] <= now and not self.acks_stopped
            wack = bool(self.wack_pending) and self.wack_pending[0] <= now and not self.acks_stopped
            if rack:
                _, key = self.rack_pending.popleft()
                self.unacked_lines[key] -= 1
            if wack:
                self.wack_pending.popleft()
            self.rack.value = int(rack)
            self.wack.value = int(wack)
            if not rack and not wack and (self.acks_stopped or not (self.rack_pending or self.wack_pending)):
                self.ack_event.clear()
                await self.ack_event.wait()

    # Snoop answers
    async def _answer(self, addr, snoop, t_ac):
        key = line_of(addr)
        state = self.cache.state(key)
        pending = key in self.cache.pending
        if self.late_cr_armed:
            # Answer invalid after the timeout, keeping the line as a master that lost track of it
            self.late_cr_armed = False
            epoch = self.epoch
            self._record("CR late", SYN_SNOOP_TIMEOUT, CHAN_CR, None, key, t_ac)
            await ClockCycles(self.clock, self.late_cr_delay)
            if epoch != self.epoch:
                return
            await self.cr.send(AceCrTransaction(crresp=0))
            await self.cr.wait()
            self.snoop_busy = False
            self.answer_task = None
            return
        if self.late_answer is not None:
            # Answer as the cache would, with its CD line, but only after the timeout
            delay, data = self.late_answer
            self.late_answer = None
            epoch = self.epoch
            answer = self.cache.snoop(addr, snoop)
            self.cache._set(key, State.I)
            self._record("CR late", SYN_SNOOP_TIMEOUT, CHAN_CR, None, key, t_ac)
            await ClockCycles(self.clock, delay)
            if epoch != self.epoch:
                return
            send_data = data and answer.data is not None
            crresp = answer.crresp | CR_DATA_TRANSFER if send_data else answer.crresp & ~CR_DATA_TRANSFER
            await self.cr.send(AceCrTransaction(crresp=crresp))
            if send_data:
                await self._send_line(answer.data)
            await self.cr.wait()
            await self.cd.wait()
            self.snoop_busy = False
            self.answer_task = None
            return
        if self.late_cd_delay is not None and state in DIRTY and not pending and snoop != Snoop.MAKE_INVALID:
            # Send the CR on time and its CD line after the timeout
            delay = self.late_cd_delay
            self.late_cd_delay = None
            epoch = self.epoch
            answer = self.cache.snoop(addr, snoop)
            self.cache._set(key, State.I)
            self._record("CD late", SYN_SNOOP_TIMEOUT, CHAN_CD, None, key, t_ac)
            await self.cr.send(AceCrTransaction(crresp=answer.crresp | CR_DATA_TRANSFER))
            await self.cr.wait()
            await ClockCycles(self.clock, delay)
            if epoch != self.epoch:
                return
            await self._send_line(answer.data)
            await self.cd.wait()
            self.snoop_busy = False
            self.answer_task = None
            return
        if self.drop_cr_armed:
            # Keep the snoop open for ever: no CR and no CD
            self.drop_cr_armed = False
            self._record("CR missing", SYN_SNOOP_TIMEOUT, CHAN_CR, None, key, t_ac)

            # The fabric counts the port as not holding, so its copy leaves the model
            self.cache._set(key, State.I)
            return
        if self.cr_error_armed and state not in DIRTY and not pending:
            self.cr_error_armed = False
            epoch = self.epoch
            delay = self._delay(self.cr_delay)
            if delay:
                await ClockCycles(self.clock, delay)
            if epoch != self.epoch:
                return
            self._record("CRRESP Error", SYN_CR_ERROR, CHAN_CR, None, key, t_ac)
            hook = getattr(self.ref, "cr_error", None)
            if hook:
                hook(self.port, key, snoop, state)
            # Send the clean line along when asked, which the fabric must not use
            data = self.cache.data(key) if self.cr_error_data else None
            self.cr_error_data = False
            self.cache._set(key, State.I)
            await self.cr.send(AceCrTransaction(crresp=CR_ERROR | (CR_DATA_TRANSFER if data else 0)))
            if data:
                await self._send_line(data)
                await self.cd.wait()
            await self.cr.wait()
            self.snoop_busy = False
            self.answer_task = None
            return
        if self.drop_cd_armed and state in DIRTY and not pending and snoop != Snoop.MAKE_INVALID:
            # A dirty line always goes with data here, so the CR promises data that never comes
            self.drop_cd_armed = False
            answer = self.cache.snoop(addr, snoop)
            self.cache._set(key, State.I)
            self._record("CD missing", SYN_SNOOP_TIMEOUT, CHAN_CD, None, key, t_ac)
            hook = getattr(self.ref, "data_lost", None)
            if hook:
                hook(self.port, key)
            await self.cr.send(AceCrTransaction(crresp=answer.crresp | CR_DATA_TRANSFER))
            await self.cr.wait()
            return
        await super()._answer(addr, snoop, t_ac)

    async def _send_line(self, data):
        for beat in range(LINE_BEATS):
            value = int.from_bytes(data[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES], "little")
            await self.cd.send(AceCdTransaction(cddata=value, cdlast=int(beat == LINE_BEATS - 1)))

    # Injections with a local answer
    async def illegal_read(self, addr, encoding, arid):
        cycle = self.now()
        op = await self.read(addr, Txn.READ_SHARED, arid=arid, encoding=encoding)
        kind = f"illegal AR encoding (AxBAR, ARSNOOP, AxDOMAIN) = {encoding}"
        return self._record(kind, SYN_ILLEGAL_ENCODING, CHAN_AR, arid, addr, cycle), op

    async def illegal_write(self, addr, encoding, awid, data):
        cycle = self.now()
        wbeats = 0 if encoding[0] & 1 else LINE_BEATS
        op = await self.write(addr, Txn.WRITE_NO_SNOOP, data, awid=awid, encoding=encoding, wbeats=wbeats)
        kind = f"illegal AW encoding (AxBAR, AWSNOOP, AxDOMAIN) = {encoding}"
        return self._record(kind, SYN_ILLEGAL_ENCODING, CHAN_AW, awid, addr, cycle), op

    async def line_cross_read(self, addr, arid, txn=Txn.READ_SHARED):
        """A line-sized read of four 16-byte beats from a 16-byte aligned address inside the line."""
        start = line_of(addr) + BEAT_BYTES * (1 + (addr // BEAT_BYTES) % (LINE_BEATS - 1))
        cycle = self.now()
        op = await self.read(start, txn, arid=arid, length=LINE_BEATS - 1, burst=BURST_INCR)
        return self._record("line-crossing AR", SYN_LINE_CROSS, CHAN_AR, arid, start, cycle), op

    async def line_cross_write(self, addr, awid, data):
        """A WriteBack encoding from a 16-byte aligned address inside the line; the cache is not involved."""
        start = line_of(addr) + 2 * BEAT_BYTES
        cycle = self.now()
        op = await self.write(start, Txn.WRITE_BACK, data, awid=awid, length=LINE_BEATS - 1)
        return self._record("line-crossing AW", SYN_LINE_CROSS, CHAN_AW, awid, start, cycle), op

    # Injections that a timeout must catch
    async def missing_rack(self, addr, arid, txn=Txn.READ_SHARED, timeout=0):
        """Fill a line and never send its RACK, nor any later one."""
        key = line_of(addr)
        await self.stop_acks()
        fault = None

        def complete(op):
            nonlocal fault
            fault = self._record("RACK missing", SYN_RACK_TIMEOUT, CHAN_R, arid, key, self.now(), timeout)
            if op.resp == RESP_OKAY:
                self.ref.fill(self.port, op.addr, txn, op.rresp, op.line_data(), self.now(), op.t_issue)
        op = await self.read(key, txn, arid=arid, on_complete=complete)
        return fault, op

    async def missing_wack(self, addr, awid, timeout=0):
        """Write back a dirty line and never send its WACK, nor any later one."""
        key = line_of(addr)
        if self.cache.state(key) not in DIRTY:
            raise ValueError(f"0x{key:x} is not dirty in M{self.port}")
        await self.stop_acks()
        op = await self._write_line(key, Txn.WRITE_BACK, awid=awid)
        fault = self._record("WACK missing", SYN_WACK_TIMEOUT, CHAN_B, awid, key, op.t_b or self.now(), timeout)
        return fault, op

    async def missing_wdata(self, addr, awid, timeout=0, txn=Txn.WRITE_BACK):
        """Send the AW of a memory-update write of a held line and never its W beats."""
        key = line_of(addr)
        accepted = Event()
        task = cocotb.start_soon(self._write_line(key, txn, awid=awid, wbeats=0, accepted=accepted))
        await accepted.wait()
        fault = self._record("W data missing", SYN_WDATA_TIMEOUT, CHAN_W, awid, key, self.now(), timeout)
        return fault, task

    async def missing_wdata_raw(self, addr, txn, awid, length=LINE_BEATS - 1, timeout=0):
        """Send the AW of any write and never its W beats; the cache is not involved."""
        accepted = Event()
        task = cocotb.start_soon(self.write(addr, txn, bytes(LINE_BYTES), awid=awid, length=length, wbeats=0,
                                            accepted=accepted))
        await accepted.wait()
        fault = self._record("W data missing", SYN_WDATA_TIMEOUT, CHAN_W, awid, addr, self.now(), timeout)
        return fault, task

    async def r_not_accepted(self, addr, arid, txn=Txn.READ_SHARED, timeout=0):
        """Hold RREADY low and read a line."""
        key = line_of(addr)
        self.r.pause = True
        cycle = self.now()
        task = cocotb.start_soon(self.read(key, txn, arid=arid))
        fault = self._record("R not accepted", SYN_R_ACCEPT_TIMEOUT, CHAN_R, arid, key, cycle, timeout)
        return fault, task

    async def b_not_accepted(self, addr, awid, timeout=0):
        """Hold BREADY low and write back a dirty line."""
        key = line_of(addr)
        self.b.pause = True
        cycle = self.now()
        txn = Txn.WRITE_BACK if self.cache.state(key) in DIRTY else Txn.WRITE_CLEAN
        if self.cache.state(key) not in DIRTY:
            raise ValueError(f"0x{key:x} is not dirty in M{self.port}")
        task = cocotb.start_soon(self._write_line(key, txn, awid=awid))
        fault = self._record("B not accepted", SYN_B_ACCEPT_TIMEOUT, CHAN_B, awid, key, cycle, timeout)
        return fault, task

    def arm_drop_cr(self):
        self.drop_cr_armed = True

    def arm_late_cr(self, delay):
        self.late_cr_armed = True
        self.late_cr_delay = delay

    def arm_drop_cd(self):
        self.drop_cd_armed = True

    def arm_late_answer(self, delay, data=True):
        """Answer the next snoop delay cycles after the AC, with the CD line of a dirty copy when data is set."""
        self.late_answer = (delay, data)

    def arm_late_cd(self, delay):
        """Send the CR of the next snoop of a dirty line on time and its CD line delay cycles later."""
        self.late_cd_delay = delay

    def arm_cr_error(self, data=False):
        """Answer the next snoop of a clean line with CRRESP Error, and with its CD line when data is set."""
        self.cr_error_armed = True
        self.cr_error_data = data

    def owned_lines(self):
        """Lines this master holds unique or has an open write or request for."""
        lines = {key for key, line in self.cache.lines.items() if line.state in UNIQUE}
        lines |= set(self.cache.pending)
        lines |= {line_of(op.addr) for op in self.outstanding()}
        return lines

    def master_reset(self, hold_owed=False):
        """Reset the master behind a quarantined port: drop everything and answer again.

        hold_owed keeps the answers owed to snoops taken before the reset until send_owed, as a master
        whose reset takes long does.
        """
        self.flush()
        self.owed_held = hold_owed
        if hold_owed:
            self.answer_owed = False
        self.r.pause = False
        self.b.pause = False
        self.acks_stopped = False
        self.drop_cr_armed = self.drop_cd_armed = self.cr_error_armed = self.late_cr_armed = False
        self.late_answer = self.late_cd_delay = None
        self.respond_to_snoops = True
        self.ack_event.set()


    def send_owed(self):
        """Send the snoop answers held back at the master reset."""
        self.owed_held = False
        self.answer_owed = True


class FaultSchedule:
    """Fault kinds in a fixed pseudo-random order, with every kind drawn equally often."""

    def __init__(self, seed, kinds):
        self.rng = random.Random(seed)
        self.kinds = list(kinds)
        self.bag = []

    def next(self):
        if not self.bag:
            self.bag = list(self.kinds)
            self.rng.shuffle(self.bag)
        return self.bag.pop()
