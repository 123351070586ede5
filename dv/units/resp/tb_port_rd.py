"""Unit testbench of the port read channel: R engine, read split and read quarantine."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

NUM_SLICES = 2
NUM_TRK = 64
LINE_BEATS = 4
DATA_W = 128
ID_BITS = 6
TIMEOUT = 4096

RESP_OKAY = 0
RESP_SLVERR = 2
RRESP_IS_SHARED = 8

SYN_RACK_TIMEOUT = 11
SYN_R_ACCEPT_TIMEOUT = 16
SYN_LATE_ACK = 27

TXN_READ_NO_SNOOP = 0
TXN_READ_ONCE = 1
TXN_READ_SHARED = 4
HOLDS_LINE = {TXN_READ_SHARED}

# AR encodings: (arsnoop, ardomain)
ENCODING = {TXN_READ_NO_SNOOP: (0b0000, 0b00), TXN_READ_ONCE: (0b0000, 0b01),
            TXN_READ_SHARED: (0b0001, 0b01)}

INCR = 1
WRAP = 2

CPL_W = 20
FLT_W = 59
NOTE_W = 10
LANES = 4
PORT = 0


def line_data(line, beat):
    """Data of a line buffer beat, the same whichever tracker reads the line."""
    return random.Random(line * LINE_BEATS + beat).getrandbits(DATA_W)


def burst_addresses(addr, length, size, burst):
    """Byte address of every transfer of an AXI burst."""
    count = length + 1
    step = 1 << size
    aligned = addr & ~(step - 1)
    if burst == WRAP:
        total = count * step
        low = addr & ~(total - 1)
        return [low + (addr - low + k * step) % total for k in range(count)]
    return [addr] + [aligned + k * step for k in range(1, count)]


def unpack_req(word):
    fields = {}
    for name, width in reversed((("txn", 5), ("addr", 40), ("port", 3), ("slot", 5), ("id", 8),
                                  ("qos", 4), ("prot", 3), ("excl", 1), ("full_line", 1),
                                  ("wbuf_line", 4))):
        fields[name] = word & ((1 << width) - 1)
        word >>= width
    return fields


def pack_cpl(slot, trk, resp, has_data=1):
    return (((((0 << 5 | slot) << 6 | trk) << 1 | 0) << 1 | has_data) << 4) | resp


def pack_note(port, slot, beat):
    return (port << 5 | slot) << 2 | beat


class Read:
    """One AR and the R beats it expects."""

    def __init__(self, serial, txn, rid, addr, length, size, burst, local=False):
        self.serial = serial
        self.txn = txn
        self.rid = rid
        self.addr = addr
        self.length = length
        self.size = size
        self.burst = burst
        self.local = local
        self.addresses = burst_addresses(addr, length, size, burst)
        self.got = 0
        self.accept_cycle = None
        self.done_cycle = None
        self.dropped = False

    def expect(self, index, cpl_resp, errors):
        """Data and RRESP of beat index."""
        if self.local:
            return 0, RESP_SLVERR
        byte = self.addresses[index]
        line, beat = byte >> 6, (byte >> 4) & 3
        resp = cpl_resp
        if (line, beat) in errors:
            resp = (resp & ~3) | RESP_SLVERR
        return line_data(line, beat), resp


class Tracker:
    def __init__(self, slice_, trk, req, cycle):
        self.slice = slice_
        self.trk = trk
        self.req = req
        self.start = cycle
        self.rdone = False
        self.rack = False


class PortRdEnv:
    """The fabric, line buffers, response return and master around zci_port_rd."""

    def __init__(self, dut, seed, *, rready_share=0.9, lbr_ready_share=0.8, req_ready_share=0.9,
                 mem_delay=(3, 20), beat_gap=(0, 3), err_share=0.0, rack_delay=(0, 4),
                 cpl_resp=RESP_OKAY, quota=None, slice_delay=None, cpl_free=False, noise=0.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.errors = []
        self.rready_share = rready_share
        self.lbr_ready_share = lbr_ready_share
        self.req_ready_share = req_ready_share
        self.mem_delay = mem_delay
        self.beat_gap = beat_gap
        self.err_share = err_share
        self.rack_delay = rack_delay
        self.cpl_resp = cpl_resp
        self.quota = quota
        self.slice_delay = slice_delay or {}
        self.cpl_free = cpl_free
        self.noise = noise
        self.serial = 0
        self.ar_queue = deque()
        self.ar_cur = None
        self.open_by_id = {}
        self.reads = []
        self.r_beats = []
        self.r_log = []
        self.current = None
        self.interleaved = 0
        self.interleave_off = False
        self.quar = False
        self.withhold_rack = False
        self.rack_queue = deque()
        self.rack_due = deque()
        self.rack_now = 0
        self.trackers = {}
        self.free_trk = [list(range(NUM_TRK)) for _ in range(NUM_SLICES)]
        self.beat_valid = [0] * NUM_SLICES
        self.beat_events = []
        self.writes = [[deque() for _ in range(2)] for _ in range(NUM_SLICES)]
        self.notes = 0
        self.notes_before_cpl = 0
        self.cpl_cycle = {}
        self.cpl_events = [deque() for _ in range(NUM_SLICES)]
        self.line_errors = set()
        self.lbr_pending = None
        self.requests = []
        self.rdones = []
        self.racks = []
        self.faults = []
        self.fault_words = []
        self.r_valid_cycles = 0
        self.r_busy_cycles = 0
        self.hold_beats = set()
        self.line_of = {}
        self.post_edge = None
        # The R beat offered and not taken, which must stay until taken, and the
        # held beats taken after their read was dropped
        self.r_offer = None
        self.beat_log = []
        self.held_log = []

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        if len(self.errors) <= 20:
            self.dut._log.error("cycle %d: %s", self.cycle, text)

    # Stimulus
    def read(self, txn, rid, addr, length=3, size=4, burst=INCR, local=False):
        self.serial += 1
        read = Read(self.serial, txn, rid, addr, length, size, burst, local)
        self.ar_queue.append(read)
        self.reads.append(read)
        return read

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        dut.i_rst_n.value = 0
        for name in ("i_arvalid", "i_rready", "i_rack", "i_req_ready", "i_cpl_valid", "i_cpl",
                     "i_note_valid", "i_note", "i_lbr_ready", "i_lbr_data_valid", "i_lbr_data", "i_lbr_err",
                     "i_quar", "i_rd_interleave_off", "i_arid", "i_araddr", "i_arlen", "i_arsize",
                     "i_arburst", "i_arlock", "i_arprot", "i_arqos", "i_arsnoop", "i_ardomain",
                     "i_arbar", "i_bar_done", "i_dvm_ready", "i_dvm_done"):
            getattr(dut, name).value = 0
        dut.i_init_done.value = 1
        dut.i_enable.value = 1
        dut.i_flt_room.value = 1
        dut.i_late_flt_room.value = 1
        dut.i_ack_flt_room.value = 1
        dut.i_ack_timeout.value = TIMEOUT
        dut.i_resp_timeout.value = TIMEOUT
        for _ in range(5):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    # One cycle
    def registered_outputs(self):
        dut = self.dut
        return (int(dut.o_lbr_valid.value), int(dut.o_lbr.value), int(dut.o_req_valid.value),
                int(dut.o_req.value), int(dut.o_rvalid.value), int(dut.o_arready.value))

    async def steps(self, count):
        for _ in range(count):
            await self.step()

    async def wait_offer(self, limit=200):
        """Step until the port offers an R beat, and return that beat."""
        for _ in range(limit):
            await self.step()
            if self.r_offer is not None:
                break
        assert self.r_offer is not None, "no beat offered"
        return self.r_offer[0]

    async def step(self):
        """Change inputs at the falling edge; registered outputs may move only at the rising edge."""
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        self.drive()
        await ReadOnly()
        after = self.registered_outputs()
        if self.post_edge is not None and self.post_edge != after:
            self.error(f"registered outputs moved with the inputs: {self.post_edge} then {after}")
        self.observe()
        await RisingEdge(self.dut.i_clk)
        await ReadOnly()
        self.post_edge = self.registered_outputs()

    def drive(self):
        dut = self.dut
        rng = self.rng

        # AR
        if self.ar_cur is None and self.ar_queue:
            self.ar_cur = self.ar_queue.popleft()
        if self.ar_cur is not None:
            read = self.ar_cur
            snoop, domain = ENCODING[read.txn]
            dut.i_arvalid.value = 1
            dut.i_arid.value = read.rid
            dut.i_araddr.value = read.addr
            dut.i_arlen.value = read.length
            dut.i_arsize.value = read.size
            dut.i_arburst.value = read.burst
            dut.i_arsnoop.value = snoop
            dut.i_ardomain.value = domain
        else:
            dut.i_arvalid.value = 0

        # Fabric request ready, within the port's tracker quota of the slice
        ready = rng.random() < self.req_ready_share
        if ready and self.quota is not None and int(dut.o_req_valid.value):
            slice_ = unpack_req(int(dut.o_req.value))["addr"] >> 6 & 1
            ready = sum(1 for t in self.trackers.values() if t.slice == slice_) < self.quota
        dut.i_req_ready.value = int(ready)

        # Line buffer beats arrive, one write per slice and bank a cycle
        due = [event for event in self.beat_events if event[0] <= self.cycle]
        for event in due:
            _, slice_, trk, beat = event
            if (self.line_of.get((slice_, trk)), beat) in self.hold_beats:
                continue
            self.beat_events.remove(event)
            self.writes[slice_][beat & 1].append((trk, beat))

        # Each write sends a notice to the slot of its tracker's read, until the
        # port has taken that read's last beat; other ports' notices are noise
        note_valid = 0
        note_word = 0
        for s in range(NUM_SLICES):
            for bank in range(2):
                lane = s * 2 + bank
                note = None
                if self.writes[s][bank]:
                    trk, beat = self.writes[s][bank].popleft()
                    self.beat_valid[s] |= 1 << (trk * LINE_BEATS + beat)
                    tracker = self.trackers.get((s, trk))
                    if tracker is not None and not tracker.rdone:
                        note = pack_note(PORT, tracker.req["slot"], beat)
                        self.notes += 1
                        if (s, trk) not in self.cpl_cycle:
                            self.notes_before_cpl += 1
                elif rng.random() < self.noise:
                    note = pack_note(rng.randrange(1, 8), rng.randrange(32), rng.randrange(2) * 2 + bank)
                if note is not None:
                    note_valid |= 1 << lane
                    note_word |= note << (NOTE_W * lane)
        dut.i_note_valid.value = note_valid
        dut.i_note.value = note_word

        # Completions, one per slice, once a beat of the line is written, or at
        # any time after the request when completions run free of the data
        valid = 0
        words = [0, 0]
        for s in range(NUM_SLICES):
            queue = self.cpl_events[s]
            if queue and queue[0][0] <= self.cycle:
                _, slot, trk = queue[0]
                if self.cpl_free or self.beat_valid[s] >> (trk * LINE_BEATS) & 0xF:
                    queue.popleft()
                    valid |= 1 << s
                    words[s] = pack_cpl(slot, trk, self.cpl_resp)
                    self.cpl_cycle[(s, trk)] = self.cycle
        dut.i_cpl_valid.value = valid
        dut.i_cpl.value = words[0] | words[1] << CPL_W

        # Beat reads through response return
        if self.lbr_pending is not None:
            slice_, trk, beat, line = self.lbr_pending
            dut.i_lbr_data_valid.value = 1
            dut.i_lbr_data.value = line_data(line, beat)
            dut.i_lbr_err.value = int((line, beat) in self.line_errors)
            self.lbr_pending = None
        else:
            dut.i_lbr_data_valid.value = 0
            dut.i_lbr_data.value = rng.getrandbits(DATA_W)
            dut.i_lbr_err.value = rng.getrandbits(1)
        dut.i_lbr_ready.value = int(rng.random() < self.lbr_ready_share)

        # Master
        dut.i_rready.value = int(rng.random() < self.rready_share)
        rack = 0
        if self.rack_due and self.rack_due[0] <= self.cycle and not self.withhold_rack:
            self.rack_due.popleft()
            rack = 1
        dut.i_rack.value = rack
        dut.i_quar.value = int(self.quar)
        dut.i_rd_interleave_off.value = int(self.interleave_off)

    def observe(self):
        dut = self.dut
        rng = self.rng

        # AR handshake
        if int(dut.i_arvalid.value) and int(dut.o_arready.value):
            read = self.ar_cur
            read.accept_cycle = self.cycle
            if self.quar:
                read.local = True
            self.open_by_id.setdefault(read.rid, deque()).append(read)
            self.ar_cur = None

        # Fabric request
        if int(dut.o_req_valid.value) and int(dut.i_req_ready.value):
            req = unpack_req(int(dut.o_req.value))
            slice_ = req["addr"] >> 6 & 1
            if not self.free_trk[slice_]:
                self.error("the test ran out of trackers")
                return
            trk = self.free_trk[slice_].pop(rng.randrange(len(self.free_trk[slice_])))
            line = req["addr"] >> 6
            self.requests.append((self.cycle, req))
            self.trackers[(slice_, trk)] = Tracker(slice_, trk, req, self.cycle)
            self.line_of[(slice_, trk)] = line
            start = self.cycle + rng.randint(*self.slice_delay.get(slice_, self.mem_delay))
            order = list(range(LINE_BEATS))
            time = start
            for beat in order:
                self.beat_events.append((time, slice_, trk, beat))
                if rng.random() < self.err_share:
                    self.line_errors.add((line, beat))
                time += rng.randint(*self.beat_gap)
            cpl_at = start
            if self.cpl_free:
                cpl_at = self.cycle + rng.randint(1, start - self.cycle + 2 * LINE_BEATS)
            self.cpl_events[slice_].append((cpl_at, req["slot"], trk))

        # Beat read accepted, data next cycle
        if int(dut.o_lbr_valid.value) and int(dut.i_lbr_ready.value):
            ref = int(dut.o_lbr.value)
            slice_, trk, beat = ref >> 8, ref >> 2 & 0x3F, ref & 3
            if not self.beat_valid[slice_] >> (trk * LINE_BEATS + beat) & 1:
                self.error(f"read of beat {beat} of slice {slice_} tracker {trk}, which is not valid")
            self.lbr_pending = (slice_, trk, beat, self.line_of.get((slice_, trk), 0))

        # R beat, which must not change or fall before its handshake
        rvalid = int(dut.o_rvalid.value)
        self.r_valid_cycles += rvalid
        beat = None
        if rvalid:
            beat = (int(dut.o_rid.value), int(dut.o_rdata.value), int(dut.o_rresp.value),
                    int(dut.o_rlast.value))
        if self.r_offer is not None and beat != self.r_offer[0]:
            self.error(f"R beat of ID {self.r_offer[0][0]} withdrawn or changed before its handshake")
            self.r_offer = None
        if rvalid and not int(dut.i_rready.value):
            if self.r_offer is None:
                queue = self.open_by_id.get(beat[0])
                self.r_offer = (beat, queue[0] if queue else None)
        elif rvalid:
            offer, self.r_offer = self.r_offer, None
            self.r_busy_cycles += 1
            self.beat_log.append((self.cycle, beat))
            if offer is not None and offer[1] is not None and offer[1].dropped and \
                    offer[1] not in self.open_by_id.get(beat[0], ()):
                # A held last beat taken after the release owes the RACK of a retired read
                self.held_log.append((self.cycle, beat))
                if beat[3] and not self.quar:
                    self.rack_due.append(self.cycle + self.rng.randint(*self.rack_delay))
            else:
                self.r_beat(*beat)

        # Tracker events
        if int(dut.o_rdone_valid.value):
            ref = int(dut.o_rdone.value)
            self.tracker_event(ref >> 6, ref & 0x3F, "rdone")
        if int(dut.o_rack_valid.value):
            ref = int(dut.o_rack.value)
            self.tracker_event(ref >> 6, ref & 0x3F, "rack")
        flt_valid = int(dut.o_flt_valid.value)
        flt = int(dut.o_flt.value)
        for index in range(4):
            if flt_valid >> index & 1:
                word = flt >> (index * FLT_W) & ((1 << FLT_W) - 1)
                self.faults.append((self.cycle, word >> 54))
                self.fault_words.append((self.cycle, word >> 54, word >> 43 & 0xFF,
                                         word >> 3 & ((1 << 40) - 1)))

    def r_beat(self, rid, data, resp, last):
        queue = self.open_by_id.get(rid)
        if not queue:
            self.error(f"R beat with ID {rid} and no open read")
            return
        read = queue[0]
        if self.current is not None and self.current is not read and self.current.got:
            self.interleaved += 1
            if self.interleave_off:
                self.error(f"ID {rid} beat interleaved into read {self.current.serial}")
        self.current = read
        index = read.got
        if index >= len(read.addresses):
            self.error(f"read {read.serial} got too many beats")
            return
        want_data, want_resp = read.expect(index, self.cpl_resp, self.line_errors)
        if data != want_data:
            self.error(f"read {read.serial} ID {rid} beat {index}: wrong data")
        if resp != want_resp:
            self.error(f"read {read.serial} ID {rid} beat {index}: RRESP {resp:#x}, expected {want_resp:#x}")
        want_last = int(index == len(read.addresses) - 1)
        if last != want_last:
            self.error(f"read {read.serial} beat {index}: RLAST {last}, expected {want_last}")
        read.got += 1
        if last:
            queue.popleft()
            read.done_cycle = self.cycle
            self.current = None
            self.rack_due.append(self.cycle + self.rng.randint(*self.rack_delay))

    def tracker_event(self, slice_, trk, kind):
        tracker = self.trackers.get((slice_, trk))
        if tracker is None:
            self.error(f"{kind} for idle tracker {trk} of slice {slice_}")
            return
        if kind == "rdone":
            if tracker.rdone:
                self.error(f"second rdone for tracker {trk} of slice {slice_}")
            tracker.rdone = True
            self.rdones.append((self.cycle, slice_, trk))
        else:
            if tracker.req["txn"] not in HOLDS_LINE:
                self.error(f"RACK pulse for tracker {trk}, whose type holds no line")
            tracker.rack = True
            self.racks.append((self.cycle, slice_, trk))
        if tracker.rdone and (tracker.rack or tracker.req["txn"] not in HOLDS_LINE):
            # Retire: clear the line and free the index
            del self.trackers[(slice_, trk)]
            self.beat_valid[slice_] &= ~(0xF << (trk * LINE_BEATS))
            self.beat_events = [e for e in self.beat_events if (e[1], e[2]) != (slice_, trk)]
            for bank in range(2):
                self.writes[slice_][bank] = deque(w for w in self.writes[slice_][bank] if w[0] != trk)
            self.cpl_cycle.pop((slice_, trk), None)
            self.free_trk[slice_].append(trk)

    def idle(self):
        return (not self.ar_queue and self.ar_cur is None and not self.trackers
                and all(not q for q in self.open_by_id.values()))

    async def run(self, limit=20000):
        for _ in range(limit):
            await self.step()
            if self.idle() and int(self.dut.o_drained.value):
                break
        for _ in range(10):
            await self.step()

    def finish(self):
        open_reads = [r.serial for q in self.open_by_id.values() for r in q]
        if open_reads:
            self.error(f"reads still open: {open_reads[:10]}")
        if self.trackers:
            self.error(f"trackers not retired: {sorted(self.trackers)[:10]}")
        if not int(self.dut.o_drained.value):
            self.error("read side not drained at the end")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


def random_line(rng, slice_=None):
    slice_ = rng.randrange(2) if slice_ is None else slice_
    return (rng.randrange(1 << 20) << 7 | slice_ << 6)


def random_read(env, rng, ids, multi=True):
    kind = rng.random()
    rid = rng.choice(ids)
    if kind < 0.3:
        base = random_line(rng)
        if rng.random() < 0.5:
            return env.read(TXN_READ_SHARED, rid, base)
        return env.read(TXN_READ_SHARED, rid, base + 16 * rng.randrange(4), burst=WRAP)
    if kind < 0.6:
        base = random_line(rng) + 16 * rng.randrange(4)
        beats = rng.randint(1, 4 - (base >> 4 & 3))
        return env.read(TXN_READ_ONCE, rid, base, length=beats - 1)
    if multi and kind < 0.8:
        base = random_line(rng) + 16 * rng.randrange(4)
        base &= ~0xFFF
        base |= rng.randrange(0, 0x800) & ~0xF
        return env.read(TXN_READ_NO_SNOOP, rid, base, length=rng.randint(0, 15))
    if multi and kind < 0.9:
        size = rng.choice([3, 4])
        length = rng.choice([7, 15]) if size == 4 else 15
        base = random_line(rng) + (rng.randrange(64) & ~((1 << size) - 1))
        return env.read(TXN_READ_NO_SNOOP, rid, base, length=length, size=size, burst=WRAP)
    base = random_line(rng) + 16 * rng.randrange(4)
    return env.read(TXN_READ_NO_SNOOP, rid, base, length=0)


@cocotb.test()
async def test_random_traffic(dut):
    """Random reads of every kind with back-pressure; data, RRESP, RLAST and same-ID order checked."""
    env = PortRdEnv(dut, 1, err_share=0.05)
    await env.start()
    rng = random.Random(2)
    for _ in range(400):
        random_read(env, rng, ids=[1, 2, 3, 5, 8, 13])
    await env.run(40000)
    dut._log.info("%d reads, %d fabric requests, %d beats interleaved, %d R beats",
                  len(env.reads), len(env.requests), env.interleaved, env.r_busy_cycles)
    env.finish()
    assert env.interleaved > 20, "beats of different IDs never interleaved"
    assert any(read.txn == TXN_READ_NO_SNOOP and len(read.addresses) > 4 for read in env.reads)


@cocotb.test()
async def test_notice_order(dut):
    """Notices that come before and after their completion, with other ports' notices mixed in."""
    env = PortRdEnv(dut, 21, err_share=0.05, cpl_free=True, noise=0.3, mem_delay=(3, 30))
    await env.start()
    rng = random.Random(22)
    for _ in range(300):
        random_read(env, rng, ids=[1, 2, 3, 5, 8])
    await env.run(40000)
    dut._log.info("%d reads, %d notices, %d of them before the completion", len(env.reads), env.notes,
                  env.notes_before_cpl)
    env.finish()
    assert env.notes_before_cpl > 100, "too few notices came before their completion"
    assert env.notes - env.notes_before_cpl > 100, "too few notices came after their completion"


@cocotb.test()
async def test_interleave_off(dut):
    """With interleaving off, each read's beats leave back to back."""
    env = PortRdEnv(dut, 3, beat_gap=(0, 6))
    env.interleave_off = True
    await env.start()
    rng = random.Random(4)
    for _ in range(200):
        random_read(env, rng, ids=[1, 2, 3, 4, 5])
    await env.run(30000)
    dut._log.info("interleave off: %d reads", len(env.reads))
    env.finish()
    assert env.interleaved == 0


@cocotb.test()
async def test_free_running_pick(dut):
    """A read waiting on memory does not hold the R channel while another read has its data."""
    env = PortRdEnv(dut, 5, rready_share=1.0, lbr_ready_share=1.0, req_ready_share=1.0,
                    mem_delay=(4, 4), beat_gap=(1, 1))
    await env.start()
    slow_line = random_line(env.rng, 0)
    slow = env.read(TXN_READ_ONCE, 1, slow_line, length=3)
    fast = env.read(TXN_READ_ONCE, 2, random_line(env.rng, 1), length=3)

    # Hold beats 2 and 3 of the first read's line until the second read is done
    env.hold_beats = {(slow_line >> 6, 2), (slow_line >> 6, 3)}
    for _ in range(60):
        await env.step()
        if fast.done_cycle is not None:
            break
    dut._log.info("second read done at %s with the first at %d of 4 beats", fast.done_cycle, slow.got)
    assert fast.done_cycle is not None, "second read waited behind the first"
    assert slow.got == 2, f"first read delivered {slow.got} beats while two were held"
    env.hold_beats = set()
    await env.run()
    env.finish()


@cocotb.test()
async def test_stream_rate(dut):
    """Reads of many IDs whose data is present keep R busy every cycle."""
    env = PortRdEnv(dut, 6, rready_share=1.0, lbr_ready_share=1.0, req_ready_share=1.0,
                    mem_delay=(30, 30), beat_gap=(1, 1))
    await env.start()
    rng = random.Random(7)
    for _ in range(14):
        env.read(TXN_READ_ONCE, rng.randrange(64), random_line(rng), length=3)
    first = None
    for _ in range(400):
        await env.step()
        if first is None and env.r_busy_cycles:
            first = env.cycle
            busy_start = env.r_busy_cycles
        if env.idle():
            break
    span = env.cycle - first
    dut._log.info("%d beats in %d cycles from the first beat", env.r_busy_cycles - busy_start + 1, span)
    await env.run()
    env.finish()
    assert env.r_busy_cycles == 56
    assert max(r.done_cycle for r in env.reads) - first <= 56 + 4, "R channel idled with data present"


@cocotb.test()
async def test_same_id_order(dut):
    """One ID across both slices with completions out of order still returns in AR order."""
    env = PortRdEnv(dut, 8, mem_delay=(2, 40), beat_gap=(0, 2))
    await env.start()
    rng = random.Random(9)
    for _ in range(150):
        env.read(TXN_READ_ONCE, 7, random_line(rng), length=rng.randint(0, 3))
    await env.run(30000)
    env.finish()


@cocotb.test()
async def test_late_beat_error(dut):
    """An error on a later beat turns only that beat into SLVERR."""
    env = PortRdEnv(dut, 10, mem_delay=(5, 5), beat_gap=(1, 1))
    await env.start()
    line_addr = random_line(env.rng, 1)
    env.line_errors.add((line_addr >> 6, 2))
    read = env.read(TXN_READ_ONCE, 3, line_addr, length=3)
    await env.run()
    env.finish()
    assert read.got == 4


@cocotb.test()
async def test_read_split(dut):
    """ReadNoSnoop bursts over several lines become one fabric request per line piece."""
    env = PortRdEnv(dut, 11)
    await env.start()
    base = 0x12345000
    cases = [
        (base + 0x020, 15, 4, INCR),   # 256 bytes from offset 0x20: five pieces
        (base + 0x100, 63, 4, INCR),   # 16 lines
        (base + 0x230, 7, 3, INCR),    # narrow, two lines
        (base + 0x3A0, 15, 4, WRAP),   # 256-byte wrap from the middle of a line: five pieces
        (base + 0x440, 7, 4, WRAP),    # 128-byte wrap: two pieces
        (base + 0x1000, 255, 4, INCR),  # the longest burst: one 4 KB page of 64 lines
    ]
    reads = [env.read(TXN_READ_NO_SNOOP, 9, addr, length=length, size=size, burst=burst)
             for addr, length, size, burst in cases]
    await env.run(40000)
    env.finish()

    # Check the pieces sent to the fabric: one per run of beats inside one line
    lines = [req["addr"] >> 6 for _, req in env.requests]
    want = []
    for read in reads:
        for index, byte in enumerate(read.addresses):
            if index == 0 or byte >> 6 != read.addresses[index - 1] >> 6:
                want.append(byte >> 6)
    dut._log.info("%d pieces sent for %d bursts", len(lines), len(reads))
    assert lines == want, f"pieces {[hex(x) for x in lines[:12]]}, expected {[hex(x) for x in want[:12]]}"
    assert all(req["txn"] == TXN_READ_NO_SNOOP and req["id"] == 9 for _, req in env.requests)


@cocotb.test()
async def test_quarantine(dut):
    """A quarantined port answers new reads locally, drops open responses and still retires trackers."""
    env = PortRdEnv(dut, 12, mem_delay=(20, 60))
    await env.start()
    rng = random.Random(13)
    for _ in range(30):
        random_read(env, rng, ids=[1, 2, 3])
    await env.steps(60)
    fabric_reads = [r for r in env.reads if r.accept_cycle is not None and r.done_cycle is None]
    dut._log.info("quarantine at cycle %d with %d reads open", env.cycle, len(fabric_reads))
    assert fabric_reads, "no read open at quarantine"
    env.quar = True
    env.withhold_rack = True
    for read in fabric_reads:
        read.dropped = True
    held = [r for r in env.reads if r.accept_cycle is None]
    await env.steps(6)

    # Responses of the open reads never reach the master
    for queue in env.open_by_id.values():
        for read in list(queue):
            if read.dropped:
                queue.remove(read)
    local = [env.read(TXN_READ_SHARED, 4, random_line(rng)),
             env.read(TXN_READ_NO_SNOOP, 5, random_line(rng) + 0x20, length=15)]
    await env.run(20000)
    for read in held + local:
        assert read.local and read.got == len(read.addresses), f"read {read.serial} not answered locally"
    dut._log.info("%d reads answered locally, %d trackers retired by rdone", len(held + local), len(env.rdones))
    env.finish()

    # Release and run ordinary traffic again
    env.quar = False
    env.withhold_rack = False
    env.rack_due.clear()
    await env.steps(4)
    for _ in range(40):
        random_read(env, rng, ids=[1, 2])
    await env.run(20000)
    env.finish()


@cocotb.test()
async def test_ack_timeout(dut):
    """A missing RACK is logged and the tracker is retired by a RACK pulse from the port."""
    env = PortRdEnv(dut, 14)
    await env.start()
    dut.i_ack_timeout.value = 50
    env.withhold_rack = True
    read = env.read(TXN_READ_SHARED, 2, random_line(env.rng))
    await env.run(2000)
    timeouts = [cycle for cycle, code in env.faults if code == SYN_RACK_TIMEOUT]
    dut._log.info("RACK timeout logged at %s, RACK pulses at %s, last beat at %s", timeouts,
                  [c for c, _, _ in env.racks], read.done_cycle)
    assert len(timeouts) == 1 and timeouts[0] - read.done_cycle <= 52
    assert len(env.racks) == 1 and env.racks[0][0] > timeouts[0]
    env.rack_due.clear()
    env.finish()


@cocotb.test()
async def test_r_accept_timeout(dut):
    """An R beat not taken for the timeout is logged, and responses are dropped from then on."""
    env = PortRdEnv(dut, 15, rready_share=0.0)
    await env.start()
    dut.i_resp_timeout.value = 40
    reads = [env.read(TXN_READ_ONCE, 1 + k, random_line(env.rng), length=3) for k in range(4)]
    for read in reads:
        read.dropped = True
    await env.steps(300)
    for queue in env.open_by_id.values():
        queue.clear()
    await env.run(2000)
    timeouts = [cycle for cycle, code in env.faults if code == SYN_R_ACCEPT_TIMEOUT]
    dut._log.info("R acceptance timeout logged at %s, %d rdone pulses, faults %s", timeouts,
                  len(env.rdones), env.faults)
    assert len(timeouts) == 1 and len(env.faults) == 1
    assert len(env.rdones) == 4 and env.r_busy_cycles == 0
    env.finish()


@cocotb.test()
async def test_quarantine_held_beat(dut):
    """A beat offered at the quarantine stays until taken while every tracker behind it retires."""
    env = PortRdEnv(dut, 31, rready_share=0.0, mem_delay=(5, 10))
    await env.start()
    reads = [env.read(TXN_READ_ONCE, 1, random_line(env.rng), length=3),
             env.read(TXN_READ_SHARED, 2, random_line(env.rng)),
             env.read(TXN_READ_NO_SNOOP, 3, random_line(env.rng), length=0)]
    for _ in range(200):
        await env.step()
        if env.r_offer is not None and len(env.cpl_cycle) == len(reads):
            break
    assert env.r_offer is not None, "no beat offered"
    offered = env.r_offer[0]
    await env.steps(5)

    # Quarantine with RREADY low
    env.quar = True
    env.withhold_rack = True
    for read in reads:
        read.dropped = True
    await env.steps(80)
    dut._log.info("held beat of ID %d, trackers open %d, drained %d", offered[0], len(env.trackers),
                  int(dut.o_drained.value))
    assert not env.trackers, f"trackers wait behind the held beat: {sorted(env.trackers)}"
    assert int(dut.o_rvalid.value) and int(dut.o_drained.value)

    # The master takes exactly the held beat
    for queue in env.open_by_id.values():
        queue.clear()
    env.rready_share = 1.0
    mark = len(env.beat_log)
    await env.steps(30)
    taken = [beat for _, beat in env.beat_log[mark:]]
    assert taken == [offered] and len(env.held_log) == 1, f"beats taken {taken}, expected {offered}"

    # Release and run ordinary traffic again
    env.quar = False
    env.withhold_rack = False
    await env.steps(4)
    rng = random.Random(32)
    for _ in range(30):
        random_read(env, rng, ids=[1, 2, 3])
    await env.run(20000)
    env.finish()


@cocotb.test()
async def test_r_accept_timeout_release(dut):
    """A beat held since its acceptance timeout is taken first after the release, then reads complete."""
    env = PortRdEnv(dut, 33, rready_share=0.0, mem_delay=(5, 10))
    await env.start()
    dut.i_resp_timeout.value = 40
    first = env.read(TXN_READ_NO_SNOOP, 3, random_line(env.rng), length=0)
    offered = await env.wait_offer()
    behind = env.read(TXN_READ_SHARED, 4, random_line(env.rng))
    first.dropped = behind.dropped = True
    await env.steps(150)
    assert [code for _, code in env.faults] == [SYN_R_ACCEPT_TIMEOUT], f"faults {env.faults}"
    assert not env.trackers and behind.accept_cycle is not None
    for queue in env.open_by_id.values():
        queue.clear()

    # Release with the beat still held
    env.quar = True
    await env.steps(5)
    env.quar = False
    await env.steps(4)
    assert int(dut.o_rvalid.value), "held beat withdrawn at the release"
    mark = len(env.beat_log)
    env.rready_share = 0.9
    rng = random.Random(34)
    after = [random_read(env, rng, ids=[3, 4, 5]) for _ in range(30)]
    await env.run(20000)
    taken = [beat for _, beat in env.beat_log[mark:]]
    codes = [code for _, code in env.faults]
    dut._log.info("held beat taken at %s, %d beats after it, faults %s", env.held_log, len(taken) - 1,
                  codes)
    assert taken[0] == offered and len(env.held_log) == 1
    assert codes == [SYN_R_ACCEPT_TIMEOUT, SYN_LATE_ACK], f"faults {codes}"
    assert all(read.done_cycle is not None for read in after)
    env.finish()


@cocotb.test()
async def test_held_beat_timed_after_release(dut):
    """After the release a held beat is timed only while a beat waits behind it, and never hangs it."""
    env = PortRdEnv(dut, 35, rready_share=0.0, mem_delay=(5, 10))
    await env.start()
    dut.i_resp_timeout.value = 40
    held = env.read(TXN_READ_NO_SNOOP, 3, random_line(env.rng), length=0)
    offered = await env.wait_offer()

    # Quarantine and release with the beat held, then leave the master idle with RREADY low
    env.quar = True
    held.dropped = True
    await env.steps(10)
    env.open_by_id[3].clear()
    env.quar = False
    await env.steps(200)
    assert not env.faults, f"idle master with a held beat caught: {env.faults}"

    # A read queued behind the held beat starts the acceptance timer
    behind = env.read(TXN_READ_SHARED, 4, random_line(env.rng))
    behind.dropped = True
    await env.steps(150)
    dut._log.info("faults after the release %s, trackers open %d", env.fault_words, len(env.trackers))
    assert [f[1:] for f in env.fault_words] == [(SYN_R_ACCEPT_TIMEOUT, 3, held.addr)]
    assert not env.trackers and behind.accept_cycle is not None and int(dut.o_rvalid.value)
    env.open_by_id[4].clear()

    # A second release ends the drop, and the master finally takes the held beat
    env.quar = True
    await env.steps(5)
    env.quar = False
    await env.steps(4)
    mark = len(env.beat_log)
    env.rready_share = 0.9
    rng = random.Random(36)
    after = [random_read(env, rng, ids=[3, 4]) for _ in range(20)]
    await env.run(20000)
    taken = [beat for _, beat in env.beat_log[mark:]]
    assert taken[0] == offered and len(env.held_log) == 1
    assert [code for _, code in env.faults] == [SYN_R_ACCEPT_TIMEOUT, SYN_LATE_ACK], f"faults {env.faults}"
    assert all(read.done_cycle is not None for read in after)
    env.finish()


@cocotb.test()
async def test_same_id_stream(dut):
    """Back-to-back reads of one ID whose data is present leave no gap between bursts."""
    env = PortRdEnv(dut, 16, rready_share=1.0, lbr_ready_share=1.0, req_ready_share=1.0,
                    mem_delay=(40, 40), beat_gap=(0, 0))
    await env.start()
    rng = random.Random(17)
    reads = [env.read(TXN_READ_ONCE, 11, random_line(rng), length=3) for _ in range(12)]
    await env.run(2000)
    env.finish()
    cycles = reads[-1].done_cycle - reads[0].done_cycle
    dut._log.info("12 bursts of ID 11: last beats %d cycles apart", cycles)
    assert cycles == 4 * 11, f"bursts of one ID took {cycles} cycles, {4 * 11} expected"


@cocotb.test()
async def test_interleave_off_split_quota(dut):
    """With interleaving off, a split read whose second piece needs a tracker held by other reads finishes."""
    env = PortRdEnv(dut, 18, req_ready_share=1.0, mem_delay=(3, 3), quota=2,
                    slice_delay={1: (120, 120)})
    env.interleave_off = True
    await env.start()

    # Fill the quota of slow slice 1, then split a read over both slices
    base = 0x2468A000
    first = env.read(TXN_READ_NO_SNOOP, 1, base + 0x040)
    second = env.read(TXN_READ_NO_SNOOP, 2, base + 0x0C0)
    split = env.read(TXN_READ_NO_SNOOP, 3, base + 0x100, length=7)
    await env.run(3000)
    dut._log.info("last beats at %s, %s and %s (split)", first.done_cycle, second.done_cycle,
                  split.done_cycle)
    env.finish()
    assert split.done_cycle > max(first.done_cycle, second.done_cycle)


@cocotb.test()
async def test_interleave_off_quota_random(dut):
    """Random reads with interleaving off and a small tracker quota drain with no beat interleaved."""
    env = PortRdEnv(dut, 19, beat_gap=(0, 4), quota=2, slice_delay={1: (10, 60)})
    env.interleave_off = True
    await env.start()
    rng = random.Random(20)
    for _ in range(200):
        random_read(env, rng, ids=[1, 2, 3, 4, 5])
    await env.run(40000)
    splits = sum(1 for read in env.reads if len({a >> 6 for a in read.addresses}) > 1)
    dut._log.info("interleave off, quota 2: %d reads, %d split", len(env.reads), splits)
    env.finish()
    assert env.interleaved == 0
