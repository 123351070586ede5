"""Unit testbench of the PoC tracker."""

import os
import random
import sys
from collections import Counter, deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parent))
from trk_model import (  # noqa: E402
    CLEAN_SHARED, CLEAN_UNIQUE, CPL, DATALESS, ENTRY, EVICT, EXOKAY, FLT, INVALIDATING_SNOOPS, LKP_REQ, LKP_RSP,
    MAKE_INVALID, MAKE_UNIQUE,
    MEM_B, MEM_REQ, MEM_UPDATES, NUM_ACE, NUM_PORTS, NUM_TRK, OKAY, RBEAT, READ_CLEAN,
    READ_NO_SNOOP, READ_NOT_SHARED_DIRTY, READ_ONCE, READ_SHARED, READ_SHARED_FAMILY, READ_UNIQUE,
    REQ, SLVERR, SNP_CLEAN_INVALID, SNP_CLEAN_SHARED, SNP_MAKE_INVALID, SNP_READ_ONCE,
    SNP_READ_UNIQUE, SNP_REQ, SNP_RSP, SYN_ALL_WAYS_POISONED, SYN_MEM_READ_ERROR,
    SYN_MEM_WRITE_ERROR, SYN_POISON_READ, SYN_SNOOP_PROTOCOL, UNIQUE_WRITES, UPD, WCANCEL, WRITE_BACK,
    WRITE_CLEAN, WRITE_EVICT, WRITE_NO_SNOOP, WRITES, CHAN_CR, FilterModel, History, line_data,
    line_of, set_of, snoop_protocol_ports,
)

VALID_STATES = ("UC", "UD", "SC", "SD")
# Allocation kinds, the index of the tracker checks
ALLOC_NONE, ALLOC_NORMAL, ALLOC_MU = range(3)
RETIRES_AT_B = MEM_UPDATES + (EVICT,)
HOLDS_LINE = READ_SHARED_FAMILY + (READ_UNIQUE,) + DATALESS + UNIQUE_WRITES
HOLDS_LINE_READS = READ_SHARED_FAMILY + (READ_UNIQUE,) + DATALESS
NOTICE_READS = (READ_NO_SNOOP, READ_ONCE) + READ_SHARED_FAMILY + (READ_UNIQUE,)
FULL_STRB = (1 << 16) - 1


def merge(old, new, strobes):
    """Byte merge of one 128-bit beat."""
    mask = 0
    for byte in range(16):
        if strobes >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return (old & ~mask) | (new & mask)


ACE_WR_SLOTS = 16


class Txn:
    def __init__(self, port, txn, line, slot, value=None, strobes=None, excl=False, ident=None):
        self.port = port
        self.txn = txn
        self.line = line
        self.slot = slot
        self.id = slot if ident is None else ident
        self.excl = excl
        self.value = value
        self.strobes = strobes or [FULL_STRB] * 4
        self.full_line = all(s == FULL_STRB for s in self.strobes)
        self.prot = (line ^ slot ^ port) & 7
        self.trk = None
        self.hold = False
        self.issued = None
        self.cpl = None
        self.data = None
        self.mem_data = None
        self.delivered = None
        self.retired = None
        self.alloc_cycle = None
        self.cpl_cycle = None
        self.rdone_cycle = None

    @property
    def is_write(self):
        return self.txn in WRITES

    @property
    def retires_at_b(self):
        """The port keeps the B and WACK of these writes and pulses neither to the tracker."""
        return self.port < NUM_ACE and self.txn in RETIRES_AT_B

    def __repr__(self):
        return f"Txn(p{self.port} txn={self.txn} line={self.line:#x} trk={self.trk})"


class Harness:
    """Models of the filter, snoop engine, memory and ports around one tracker slice."""

    def __init__(self, dut, seed=1, mem_latency=(6, 14), snoop_delay=(2, 8), backpressure=0.0,
                 b_delay=(1, 3)):
        self.dut = dut
        self.rng = random.Random(seed)
        self.mem_latency = mem_latency
        self.snoop_delay = snoop_delay
        self.backpressure = backpressure
        self.b_delay = b_delay
        self.filter = FilterModel()
        self.history = History()
        self.mem = {}
        self.cache = [{} for _ in range(NUM_ACE)]
        self.pending = [{} for _ in range(NUM_ACE)]
        self.busy = [set() for _ in range(NUM_PORTS)]
        self.lbuf = [self.empty_line() for _ in range(NUM_TRK)]
        self.queue = []
        self.by_trk = {}
        self.inflight = []
        self.snp_results = deque()
        self.rbeats = deque()
        self.mem_bs = deque()
        self.moves = deque()
        self.cancels = []
        self.port_events = {kind: [deque() for _ in range(NUM_PORTS)]
                            for kind in ("rdone", "bdone", "rack", "wack")}
        self.deliveries = []
        # Notice expected for the memory beat written in the last cycle
        self.note_expect = None
        self.notes_seen = 0
        self.open_reads = {}
        self.faults = []
        self.protocol_expected = Counter()
        self.errors = []
        self.snoops = []
        self.mem_reads = []
        self.mem_writes = []
        self.mem_b_log = []
        self.errors_sent = {SYN_MEM_READ_ERROR: 0, SYN_MEM_WRITE_ERROR: 0}
        self.snoop_results_sent = 0
        self.wpend_results = 0
        self.cycle = 0
        self.can_normal = 0
        self.can_mu = 0
        self.port_ok = 0
        self.alloc_kind = ALLOC_NONE
        self.alloc_port = 0
        self.next_slot = 0
        self.write_slots = [set() for _ in range(NUM_ACE)]
        self.read_error_lines = set()
        self.first_beat_error_lines = set()
        self.write_error_lines = set()
        self.timeout_ports = set()
        self.gone_ports = set()
        self.error_ports = set()
        self.error_data_ports = set()
        self.rogue_ports = set()
        self.last_rbeat = 0
        self.last_b = 0
        self.last_snp = 0
        self.done = []
        self.store_rate = 0.0
        self.store_lines = []
        self.version = 1
        self.debug_line = int(os.environ.get("TRK_DEBUG_LINE", "0"), 0)
        self.upd_on_write_error = False
        self.update_error_meet = None
        self.cpl_hold = False

    @staticmethod
    def empty_line():
        return {"data": [0] * 4, "strb": [0] * 4}

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        self.dut._log.error(text)

    # ---- memory and line data

    def mem_value(self, line):
        if line not in self.mem:
            self.mem[line] = line_data(line, 0)
            self.history.start(line, self.mem[line])
        return self.mem[line]

    def lbuf_write(self, trk, beat, data, strobes, fill=False):
        slot = self.lbuf[trk]
        if fill:
            strobes &= ~slot["strb"][beat]
        slot["data"][beat] = merge(slot["data"][beat], data, strobes)
        slot["strb"][beat] |= strobes

    def lbuf_full(self, trk):
        return all(s == FULL_STRB for s in self.lbuf[trk]["strb"])

    # ---- master side

    def cache_state(self, port, line):
        entry = self.cache[port].get(line)
        return entry[0] if entry else "I"

    def trace(self, line, text):
        if line == self.debug_line:
            self.dut._log.info(f"[{self.cycle}] {line:#x}: {text}")

    def set_cache(self, port, line, state, value=None):
        self.trace(line, f"port {port} {self.cache_state(port, line)} -> {state}")
        if state == "I":
            self.cache[port].pop(line, None)
        else:
            self.cache[port][line] = [state, value]
        self.check_single_writer(line)

    def check_single_writer(self, line):
        # A WriteClean writer that answered an invalidating snoop keeps no copy, whenever its B comes
        holders = [p for p in range(NUM_ACE) if self.cache_state(p, line) in VALID_STATES
                   or (self.cache_state(p, line) == "WC"
                       and not self.pending[p].get(line, {}).get("inval"))]
        unique = [p for p in holders if self.cache_state(p, line) in ("UC", "UD")]
        if unique and len(holders) > 1:
            self.error(f"line {line:#x}: unique copy at {unique} beside {holders}")

    def issue(self, port, txn, line, strobes=None, hold=False, value=None, excl=False, ident=None):
        """Queue a request, applying what the master does at the AR or AW handshake."""
        self.mem_value(line)
        self.next_slot = (self.next_slot + 1) % 32
        slot = self.next_slot
        # An ACE port reuses a write slot only after the WACK of its last write
        if port < NUM_ACE and txn in WRITES:
            slot = min(set(range(ACE_WR_SLOTS)) - self.write_slots[port])
            self.write_slots[port].add(slot)
        tx = Txn(port, txn, line, slot, strobes=strobes, excl=excl, ident=ident)
        tx.hold = hold
        tx.issued = self.cycle
        if txn in MEM_UPDATES:
            state, cached = self.cache[port][line]
            tx.value = cached
            self.pending[port][line] = {"txn": txn, "inval": False, "shared": False, "was": state,
                                       "value": cached}
            if txn == WRITE_CLEAN:
                self.cache[port][line][0] = "WC"
            else:
                self.cache[port].pop(line)
        elif txn == EVICT:
            self.cache[port].pop(line, None)
        elif txn in (WRITE_NO_SNOOP,) + UNIQUE_WRITES:
            tx.value = value if value is not None else line_data(line, self.new_version())
        self.busy[port].add(line)
        if port < NUM_ACE and txn in HOLDS_LINE_READS:
            self.open_reads[(port, line)] = tx
        self.queue.append(tx)
        self.trace(line, f"issue {tx}")
        return tx

    def new_version(self):
        self.version += 1
        return self.version

    def store(self, port, line):
        value = line_data(line, self.new_version())
        self.cache[port][line] = ["UD", value]
        self.history.store(line, self.cycle, value)

    # ---- snoop engine model

    def snoop_port(self, port, line, snoop, trk):
        read = self.open_reads.get((port, line))
        if read is not None and read.cpl is not None:
            self.error(f"snoop of port {port} before the RACK of {read}")
        if port in self.timeout_ports:
            return {"timeout": 1}
        if port in self.gone_ports:
            return {"timeout": 1, "gone": 1}
        pend = self.pending[port].get(line)
        if pend is not None:
            # A ReadOnce or CleanShared snoop leaves the writer of a WriteClean in its own state
            if snoop in INVALIDATING_SNOOPS:
                pend["inval"] = True
            elif snoop not in (SNP_READ_ONCE, SNP_CLEAN_SHARED):
                pend["shared"] = True
            return {"kept": 1, "wpend": 1}
        state = self.cache_state(port, line)
        if state == "I":
            return {}
        value = self.cache[port][line][1]
        unique = state in ("UC", "UD")
        dirty = state in ("UD", "SD")
        if port in self.error_ports or port in self.error_data_ports:
            # A failed port is counted as not holding after an invalidating snoop
            if snoop in INVALIDATING_SNOOPS:
                self.set_cache(port, line, "I")
            if port not in self.error_data_ports:
                return {"error": 1, "pass_dirty": int(dirty)}

            # Data sent with CRRESP Error lands in the line buffer but is never used
            for beat in range(4):
                self.lbuf_write(trk, beat, value[beat], FULL_STRB, fill=True)
            return {"error": 1, "data": 1, "pass_dirty": int(dirty)}
        result = {"was_unique": int(unique)}
        new_state = state
        if snoop == SNP_READ_ONCE:
            result.update(kept=1, data=1)
            if dirty and self.rng.random() < 0.5:
                new_state = "SC"
                result.update(pass_dirty=1)
        elif snoop in (SNP_READ_UNIQUE, SNP_CLEAN_INVALID):
            new_state = "I"
            result.update(data=int(dirty or snoop == SNP_READ_UNIQUE), pass_dirty=int(dirty))
            if port in self.rogue_ports:
                result["kept"] = 1
        elif snoop == SNP_MAKE_INVALID:
            new_state = "I"
            if port in self.rogue_ports:
                result["kept"] = 1
        elif snoop == SNP_CLEAN_SHARED:
            new_state = ("UC" if unique else "SC") if dirty else state
            result.update(kept=1, data=int(dirty), pass_dirty=int(dirty))
        elif dirty:
            choice = self.rng.choice(("keep", "pass_shared", "pass_invalid"))
            if choice == "keep":
                new_state = "SD"
                result.update(kept=1, data=1)
            elif choice == "pass_shared":
                new_state = "SC"
                result.update(kept=1, data=1, pass_dirty=1)
            else:
                new_state = "I"
                result.update(data=1, pass_dirty=1)
        else:
            keep = self.rng.random() < 0.7
            new_state = "SC" if keep else "I"
            result.update(kept=int(keep), data=int(self.rng.random() < 0.5))
        if result.get("data"):
            for beat in range(4):
                self.lbuf_write(trk, beat, value[beat], FULL_STRB, fill=True)
        self.set_cache(port, line, new_state, value)
        return result

    def snoop(self, req):
        line = req["addr"] >> 6
        self.snoops.append((self.cycle, req["trk"], line, req["snoop"], req["targets"]))
        self.trace(line, f"snoop trk {req['trk']} type {req['snoop']} targets {req['targets']:04b}")

        # Check ACPROT, fixed for an eviction tracker that has no request of its own
        owner = self.by_trk.get(req["trk"])
        expected_prot = owner.prot if owner is not None else 0b010
        if owner is not None and owner.port < NUM_ACE and req["targets"] >> owner.port & 1:
            self.error(f"snoop of the requester of {owner}")
        if req["prot"] != expected_prot:
            self.error(f"snoop trk {req['trk']} prot {req['prot']}, expected {expected_prot}")
        rsp = {name: 0 for name, _ in SNP_RSP.fields}
        rsp["trk"] = req["trk"]
        for port in range(NUM_ACE):
            if req["targets"] >> port & 1:
                for name, bit in self.snoop_port(port, line, req["snoop"], req["trk"]).items():
                    rsp[name] = rsp.get(name, 0) | bit << port
        for port in snoop_protocol_ports(req["snoop"], rsp):
            self.protocol_expected[(port, req["trk"], line, CHAN_CR)] += 1
        due = max(self.cycle + self.rng.randint(*self.snoop_delay), self.last_snp + 1)
        self.last_snp = due
        self.snp_results.append((due, SNP_RSP.pack(**rsp)))
        self.trace(line, f"snoop result {rsp}")
        if rsp["wpend"]:
            self.wpend_results += 1

    # ---- per-cycle work

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            alloc_idx = int(dut.o_alloc_idx.value)
            self.handshakes()
            self.pulses()
            self.allocate(alloc_idx)
            self.deliver()
            self.random_stores()
            await Timer(1, "ns")
            self.sample_checks()

    def sample_checks(self):
        # Select the tracker checks by the allocation driven this cycle, as the arbiter does
        dut = self.dut
        kind = self.alloc_kind
        self.can_normal = int(dut.o_can_alloc_normal.value) >> kind & 1
        self.can_mu = int(dut.o_can_alloc_mu.value) >> kind & 1
        port_ok = int(dut.o_port_ok.value)
        if kind == ALLOC_NORMAL:
            port_ok &= ~(1 << self.alloc_port)
            port_ok |= (int(dut.o_port_next_ok.value) >> self.alloc_port & 1) << self.alloc_port
        self.port_ok = port_ok

    def ready(self):
        return int(self.rng.random() >= self.backpressure)

    def handshakes(self):
        dut = self.dut
        cycle = self.cycle
        ready = {name: self.ready() for name in ("upd", "lkp", "snp", "rd", "wr", "cpl")}
        if self.upd_on_write_error:
            self.gate_update(ready)
        if self.cpl_hold:
            ready["cpl"] = 0
        dut.i_upd_ready.value = ready["upd"]
        dut.i_lkp_ready.value = ready["lkp"]
        dut.i_snp_ready.value = ready["snp"]
        dut.i_mem_rd_ready.value = ready["rd"]
        dut.i_mem_wr_ready.value = ready["wr"]
        dut.i_cpl_ready.value = ready["cpl"]

        # Filter update, marking lookups still in the filter pipeline stale
        if int(dut.o_upd_valid.value) and ready["upd"]:
            upd = UPD.unpack(int(dut.o_upd.value))
            entry = ENTRY.unpack(upd["entry"])
            self.filter.update(upd["set"], upd["way"], entry, upd["touch"])
            self.trace((entry["tag"] << 12) | (upd["set"] << 1), f"update way {upd['way']} {entry}")
            for lookup in self.inflight:
                if lookup["set"] == upd["set"] and lookup["due"] > cycle:
                    lookup["rsp"]["stale"] = 1

        # Filter lookup, answered three cycles later
        if int(dut.o_lkp_valid.value) and ready["lkp"]:
            req = LKP_REQ.unpack(int(dut.o_lkp.value))
            rsp = self.filter.lookup(req["line"], req["lock_mask"], req["trk"])
            self.inflight.append({"due": cycle + 3, "set": set_of(req["line"]), "rsp": rsp})

        if int(dut.o_snp_valid.value) and ready["snp"]:
            self.snoop(SNP_REQ.unpack(int(dut.o_snp.value)))

        # Memory read, data taken at acceptance
        if int(dut.o_mem_rd_valid.value) and ready["rd"]:
            req = MEM_REQ.unpack(int(dut.o_mem_rd.value))
            self.mem_reads.append((cycle, req["trk"], req["line"]))
            self.trace(req["line"], f"memory read trk {req['trk']}")
            data = self.mem_value(req["line"])
            reader = self.by_trk.get(req["trk"])
            if reader is not None and reader.txn == READ_NO_SNOOP:
                reader.mem_data = data
            err = int(req["line"] in self.read_error_lines)
            first_err = int(req["line"] in self.first_beat_error_lines)
            start = max(cycle + self.rng.randint(*self.mem_latency), self.last_rbeat + 1)
            for beat in range(4):
                beat_err = err or (first_err and beat == 0)
                self.rbeats.append((start + beat, req["trk"], beat, data[beat], int(beat_err)))
            self.last_rbeat = start + 3

        # Memory write, data taken from the line buffer at acceptance
        if int(dut.o_mem_wr_valid.value) and ready["wr"]:
            req = MEM_REQ.unpack(int(dut.o_mem_wr.value))
            slot = self.lbuf[req["trk"]]
            self.mem_writes.append((cycle, req["trk"], req["line"]))
            self.trace(req["line"], f"memory write trk {req['trk']}")
            err = int(req["line"] in self.write_error_lines)
            due = max(cycle + self.rng.randint(*self.mem_latency), self.last_b + 1)
            self.last_b = due
            self.mem_bs.append((due, req["trk"], req["line"], list(slot["data"]),
                                list(slot["strb"]), err))

        if int(dut.o_cpl_valid.value) and ready["cpl"]:
            self.completion(CPL.unpack(int(dut.o_cpl.value)))

        # A clear of a tracker that is still valid comes from a hand-over, else from retirement
        if int(dut.o_lbuf_clear_valid.value):
            trk = int(dut.o_lbuf_clear_trk.value)
            self.lbuf[trk] = self.empty_line()
            retired = not int(dut.valid_vec.value) >> trk & 1
            tx = self.by_trk.pop(trk, None) if retired else None
            if tx is not None:
                tx.retired = cycle
                self.done.append(tx)

        if int(dut.o_flt_valid.value):
            self.faults.append(FLT.unpack(int(dut.o_flt.value)))

    def gate_update(self, ready):
        """Take a filter update only in a cycle that delivers a memory write error.

        Updates are taken as usual again once a tracker's update and its own write error meet.
        """
        dut = self.dut
        due = self.mem_bs and self.mem_bs[0][0] <= self.cycle and self.mem_bs[0][5]
        ready["upd"] = int(bool(due))
        if due and int(dut.o_upd_valid.value):
            upd_trk = int(dut.u_issue.upd_trk_r.value)
            if upd_trk == self.mem_bs[0][1]:
                self.upd_on_write_error = False
                self.update_error_meet = (self.cycle, upd_trk)

    def completion(self, cpl):
        tx = self.by_trk.get(cpl["trk"])
        if tx is None:
            self.error(f"completion for idle tracker {cpl['trk']}")
            return
        if tx.cpl is not None:
            self.error(f"second completion for {tx}")
            return
        tx.cpl = cpl
        tx.cpl_cycle = self.cycle
        self.trace(tx.line, f"completion {cpl} for {tx}")
        if cpl["port"] != tx.port or cpl["slot"] != tx.slot:
            self.error(f"completion routed to port {cpl['port']} slot {cpl['slot']} for {tx}")
        if cpl["is_write"] != int(tx.is_write):
            self.error(f"completion is_write {cpl['is_write']} for {tx}")
        # An exclusive access succeeds with EXOKAY, and a failing exclusive write is not performed
        granted = cpl["resp"] & 3 == (EXOKAY if tx.excl else OKAY)
        if tx.is_write:
            if tx.txn in UNIQUE_WRITES and granted:
                old = self.history.latest(tx.line)
                self.history.store(tx.line, self.cycle, tuple(
                    merge(old[b], tx.value[b], tx.strobes[b]) for b in range(4)))
            # Tests enter a plain WriteNoSnoop when they issue it, which is also its allocation
            # order, so a passing exclusive one goes in at its allocation
            if tx.txn == WRITE_NO_SNOOP and tx.excl and granted:
                self.history.insert(tx.line, tx.alloc_cycle, tx.value)
            self.schedule("bdone", tx, self.rng.randint(*self.b_delay))
        elif cpl["has_data"]:
            self.deliveries.append(tx)
        else:
            tx.delivered = self.cycle
            # MakeInvalid drops dirty data, so memory becomes the latest value
            if tx.txn == MAKE_INVALID and cpl["resp"] & 3 == OKAY:
                self.history.store(tx.line, self.cycle, self.mem_value(tx.line))
            # Make the store of a granted upgrade before RACK; a requester that lost its copy
            # must ask again with ReadUnique
            if tx.excl and tx.txn == CLEAN_UNIQUE and granted and (
                    self.cache_state(tx.port, tx.line) == "I"):
                self.error(f"{tx} passed although its requester holds no copy")
            if tx.port < NUM_ACE and granted and (
                    tx.txn == MAKE_UNIQUE or (tx.txn == CLEAN_UNIQUE
                                              and self.cache_state(tx.port, tx.line) != "I")):
                self.store(tx.port, tx.line)
                self.check_single_writer(tx.line)
            self.schedule("rdone", tx, self.rng.randint(1, 3))

    def schedule(self, kind, tx, delay):
        queue = self.port_events[kind][tx.port]
        due = max(self.cycle + delay, queue[-1][0] + 1 if queue else 0)
        queue.append((due, tx))

    def deliver(self):
        """Hand read data to the master once every beat is in the line buffer."""
        waiting = []
        for tx in self.deliveries:
            if not self.lbuf_full(tx.trk):
                waiting.append(tx)
                continue
            tx.data = tuple(self.lbuf[tx.trk]["data"])
            tx.delivered = self.cycle
            allowed = self.history.allowed(tx.line, tx.issued, self.cycle)
            # A ReadNoSnoop returns what memory holds, even when a cache holds the line dirty
            if tx.txn == READ_NO_SNOOP and tx.mem_data is not None:
                allowed.append(tx.mem_data)
            if tx.data not in allowed:
                self.error(f"{tx} returned {tx.data[0]:#x}, expected one of "
                           f"{[hex(a[0]) for a in allowed]}")
            resp = tx.cpl["resp"]
            if tx.port < NUM_ACE and tx.txn in HOLDS_LINE:
                pass_dirty = resp >> 2 & 1
                shared = resp >> 3 & 1
                if tx.txn == READ_UNIQUE:
                    state = "UD" if pass_dirty else "UC"
                else:
                    state = ("SD" if pass_dirty else "SC") if shared else (
                        "UD" if pass_dirty else "UC")
                self.set_cache(tx.port, tx.line, state, tx.data)
            self.schedule("rdone", tx, self.rng.randint(1, 3))
        self.deliveries = waiting

    def pulses(self):
        dut = self.dut
        cycle = self.cycle
        self.check_note()

        # Filter lookup responses
        rsp_valid = 0
        rsp_word = 0
        for lookup in list(self.inflight):
            if lookup["due"] == cycle:
                rsp_valid = 1
                rsp_word = LKP_RSP.pack(**lookup["rsp"])
                self.inflight.remove(lookup)
        dut.i_lkp_rsp_valid.value = rsp_valid
        dut.i_lkp_rsp.value = rsp_word

        # Snoop results
        if self.snp_results and self.snp_results[0][0] <= cycle:
            dut.i_snp_rsp_valid.value = 1
            dut.i_snp_rsp.value = self.snp_results.popleft()[1]
            self.snoop_results_sent += 1
        else:
            dut.i_snp_rsp_valid.value = 0

        # Memory read beats, written to the line buffer as they are pulsed
        if self.rbeats and self.rbeats[0][0] <= cycle:
            _, trk, beat, data, err = self.rbeats.popleft()
            self.errors_sent[SYN_MEM_READ_ERROR] += err
            self.lbuf_write(trk, beat, data, FULL_STRB)
            dut.i_mem_rbeat_valid.value = 1
            dut.i_mem_rbeat.value = RBEAT.pack(trk=trk, beat=beat, last=int(beat == 3), err=err)
            dut.i_lbuf_wr_valid.value = 1 << (beat & 1)
            dut.i_lbuf_wr.value = (trk << 2 | beat) << (8 * (beat & 1))
            self.note_expect = (beat, self.by_trk.get(trk))
        else:
            dut.i_mem_rbeat_valid.value = 0
            dut.i_lbuf_wr_valid.value = 0

        # Memory write responses, memory updated as B is given
        if self.mem_bs and self.mem_bs[0][0] <= cycle:
            _, trk, line, data, strobes, err = self.mem_bs.popleft()
            self.errors_sent[SYN_MEM_WRITE_ERROR] += err
            self.mem_b_log.append((cycle, trk, line))
            if not err:
                old = self.mem_value(line)
                self.mem[line] = tuple(merge(old[b], data[b], strobes[b]) for b in range(4))
            dut.i_mem_b_valid.value = 1
            dut.i_mem_b.value = MEM_B.pack(trk=trk, err=err)
        else:
            dut.i_mem_b_valid.value = 0

        # Write data moved from the port buffer
        if self.moves and self.moves[0][0] <= cycle:
            _, tx = self.moves.popleft()
            for beat in range(4):
                if tx.strobes[beat]:
                    self.lbuf_write(tx.trk, beat, tx.value[beat], tx.strobes[beat])
            dut.i_wdata_done_valid.value = 1
            dut.i_wdata_done_trk.value = tx.trk
        else:
            dut.i_wdata_done_valid.value = 0

        # Write cancels from the ACE ports
        valid = 0
        word = 0
        for port, line in self.cancels:
            valid |= 1 << port
            word |= WCANCEL.pack(port=port, line=line) << (WCANCEL.width * port)
        self.cancels = []
        dut.i_wcancel_valid.value = valid
        dut.i_wcancel.value = word

        # Port events; the B of a memory-update write is reported with its port and line
        mu_valid = 0
        mu_word = 0
        for kind in ("rdone", "bdone", "rack", "wack"):
            ports = NUM_PORTS if kind in ("rdone", "bdone") else NUM_ACE
            valid = 0
            refs = 0
            for port in range(ports):
                queue = self.port_events[kind][port]
                if queue and queue[0][0] <= cycle:
                    _, tx = queue.popleft()
                    # The port consumes the WACK of a type that does not hold its line
                    silent = (kind == "bdone" and tx.retires_at_b) or (
                        kind == "wack" and tx.txn not in HOLDS_LINE)
                    if not silent:
                        valid |= 1 << port
                        refs |= tx.trk << (7 * port)
                    elif kind == "bdone" and tx.txn in MEM_UPDATES:
                        mu_valid |= 1 << port
                        mu_word |= WCANCEL.pack(port=port, line=tx.line) << (WCANCEL.width * port)
                    self.port_event(kind, tx)
            getattr(dut, f"i_{kind}_valid").value = valid
            getattr(dut, f"i_{kind}").value = refs
        dut.i_mu_bdone_valid.value = mu_valid
        dut.i_mu_bdone.value = mu_word

    def check_note(self):
        """A memory beat written for a read sends a notice to its slot until the read is delivered."""
        valid = int(self.dut.o_note_valid.value)
        word = int(self.dut.o_note.value)
        want = None
        if self.note_expect is not None:
            beat, tx = self.note_expect
            if tx is not None and tx.txn in NOTICE_READS and tx.rdone_cycle is None:
                want = (tx.port, tx.slot, beat)
                bank = beat & 1
        self.note_expect = None
        got = []
        for bank_index in range(2):
            if valid >> bank_index & 1:
                note = word >> (10 * bank_index) & 0x3FF
                got.append((note >> 7, note >> 2 & 0x1F, note & 3))
        if got != ([want] if want else []) or (want and not valid >> bank & 1):
            self.error(f"notices {got}, expected {want}")
        self.notes_seen += len(got)

    def port_event(self, kind, tx):
        if kind == "rdone":
            tx.rdone_cycle = self.cycle
            if tx.port < NUM_ACE and tx.txn in HOLDS_LINE:
                self.schedule("rack", tx, self.rng.randint(1, 3))
            else:
                self.busy[tx.port].discard(tx.line)
        elif kind == "bdone":
            pend = self.pending[tx.port].pop(tx.line, None) if tx.port < NUM_ACE else None
            if pend is not None and tx.txn == WRITE_CLEAN:
                if pend["inval"]:
                    self.set_cache(tx.port, tx.line, "I")
                else:
                    state = "UC" if pend["was"] == "UD" and not pend["shared"] else "SC"
                    self.set_cache(tx.port, tx.line, state, pend["value"])
            if tx.port < NUM_ACE:
                self.schedule("wack", tx, self.rng.randint(1, 3))
            else:
                self.busy[tx.port].discard(tx.line)
        else:
            self.busy[tx.port].discard(tx.line)
            self.open_reads.pop((tx.port, tx.line), None)
            if kind == "wack":
                self.write_slots[tx.port].discard(tx.slot)

    def allocate(self, alloc_idx):
        dut = self.dut
        # Memory-update writes may pass normal requests that are held back, as at a port
        chosen = None
        blocked = False
        for tx in self.queue:
            if tx.hold:
                continue
            if tx.txn in MEM_UPDATES and tx.port < NUM_ACE:
                if self.can_mu:
                    chosen = tx
                    break
            elif not blocked and self.can_normal and self.port_ok >> tx.port & 1:
                chosen = tx
                break
            else:
                blocked = True
        if chosen is None:
            dut.i_alloc_valid.value = 0
            self.alloc_kind = ALLOC_NONE
            return
        self.queue.remove(chosen)
        chosen.trk = alloc_idx
        chosen.alloc_cycle = self.cycle
        self.trace(chosen.line, f"allocated {chosen}")
        if alloc_idx in self.by_trk:
            self.error(f"tracker {alloc_idx} offered while busy with {self.by_trk[alloc_idx]}")
        self.by_trk[alloc_idx] = chosen
        self.lbuf[alloc_idx] = self.empty_line()
        dut.i_alloc_valid.value = 1
        dut.i_alloc_req.value = REQ.pack(
            txn=chosen.txn, addr=chosen.line << 6, port=chosen.port, slot=chosen.slot,
            id=chosen.id, prot=chosen.prot, excl=int(chosen.excl), full_line=int(chosen.full_line))
        mu = chosen.txn in MEM_UPDATES and chosen.port < NUM_ACE
        self.alloc_kind = ALLOC_MU if mu else ALLOC_NORMAL
        self.alloc_port = chosen.port
        # Lowering the flags until they are sampled again keeps a second allocation out
        self.can_normal = 0
        self.can_mu = 0
        if chosen.txn in WRITES and chosen.txn != EVICT:
            due = max(self.cycle + self.rng.randint(2, 6), self.moves[-1][0] + 1 if self.moves else 0)
            self.moves.append((due, chosen))

    def random_stores(self):
        if self.store_rate and self.rng.random() < self.store_rate:
            port = self.rng.randrange(NUM_ACE)
            line = self.rng.choice(self.store_lines)
            if self.cache_state(port, line) in ("UC", "UD") and line not in self.busy[port]:
                self.store(port, line)

    # ---- helpers for tests

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.i_clk)

    async def run_one(self, port, txn, line, **kwargs):
        """Issue one request and wait until it retires and the slice is idle."""
        tx = self.issue(port, txn, line, **kwargs)
        await self.wait_for([tx])
        return tx

    async def wait_for(self, txs, limit=3000):
        for _ in range(limit):
            if all(tx.retired is not None for tx in txs) and self.idle():
                return
            await FallingEdge(self.dut.i_clk)
        self.error(f"timed out waiting for {[tx for tx in txs if tx.retired is None]}")

    def idle(self):
        return (not self.queue and not self.inflight and not self.snp_results and not self.rbeats
                and not self.mem_bs and not self.by_trk
                and not any(queue for queues in self.port_events.values() for queue in queues)
                and int(self.dut.u_alloc.free_cnt_r.value) == NUM_TRK)

    def preload(self, port_states, line, way=None, owner_unique=None, poison=0):
        """Give ports a line and enter it in the filter."""
        self.mem_value(line)
        presence = 0
        for port, state in port_states.items():
            value = self.history.latest(line)
            if state == "UD":
                value = line_data(line, self.new_version())
                self.history.store(line, self.cycle, value)
            self.cache[port][line] = [state, value]
            presence |= 1 << port
        if way is None:
            ways = self.filter.ways(set_of(line))
            way = next(w for w in range(16) if not FilterModel.valid(ways[w]))
        if owner_unique is None:
            owner_unique = int(any(s in ("UC", "UD") for s in port_states.values()))
        self.filter.place(line, way, presence, owner_unique, poison)
        return way

    def check_end(self):
        """Inclusion of every cached line, and memory up to date for lines nobody owns dirty."""
        for port in range(NUM_ACE):
            for line, (state, _) in self.cache[port].items():
                way, entry = self.filter.find(line)
                if state in VALID_STATES + ("WC",) and (entry is None
                                                        or not entry["presence"] >> port & 1):
                    self.error(f"port {port} holds {line:#x} ({state}) outside the filter")
        for line in self.history.values:
            _, entry = self.filter.find(line)
            if entry is not None and entry["poison"]:
                continue
            dirty = any(self.cache_state(p, line) in ("UD", "SD") for p in range(NUM_ACE))
            if not dirty and self.mem_value(line) != self.history.latest(line):
                self.error(f"memory of {line:#x} is stale")
        for port in range(NUM_ACE):
            for line, (state, _) in self.cache[port].items():
                if state in ("UC", "UD"):
                    _, entry = self.filter.find(line)
                    if entry is not None and entry["presence"] & ~(1 << port):
                        self.error(f"unique line {line:#x} of port {port} has other presence bits")
                    if entry is not None and not entry["poison"] and not entry["owner_unique"]:
                        self.error(f"unique line {line:#x} of port {port} is not owner-unique")

    def finish(self):
        # Check that every memory error reached the syndrome output
        for code, sent in self.errors_sent.items():
            logged = sum(1 for f in self.faults if f["code"] == code)
            if logged != sent:
                self.error(f"{sent} memory errors of syndrome {code} sent, {logged} logged")

        # Check one SNOOP_PROTOCOL per port that kept a copy under an invalidating snoop
        logged = Counter((f["port"], f["id"], f["addr"] >> 6, f["chan"]) for f in self.faults
                         if f["code"] == SYN_SNOOP_PROTOCOL)
        if logged != self.protocol_expected:
            self.error(f"SNOOP_PROTOCOL events missing {dict(self.protocol_expected - logged)}, "
                       f"unexpected {dict(logged - self.protocol_expected)}")
        self.check_end()
        assert not self.errors, "\n".join(self.errors[:20])


async def start(dut, clock=True, **kwargs):
    if clock:
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    harness = Harness(dut, **kwargs)
    dut.i_rst_n.value = 0
    dut.i_alloc_valid.value = 0
    dut.i_alloc_req.value = 0
    dut.i_quota.value = 32
    dut.i_wdata_done_valid.value = 0
    dut.i_wdata_done_trk.value = 0
    dut.i_lkp_ready.value = 0
    dut.i_lkp_rsp_valid.value = 0
    dut.i_lkp_rsp.value = 0
    dut.i_upd_ready.value = 0
    dut.i_snp_ready.value = 0
    dut.i_snp_rsp_valid.value = 0
    dut.i_snp_rsp.value = 0
    dut.i_mem_rd_ready.value = 0
    dut.i_mem_wr_ready.value = 0
    dut.i_mem_rbeat_valid.value = 0
    dut.i_mem_rbeat.value = 0
    dut.i_mem_b_valid.value = 0
    dut.i_mem_b.value = 0
    dut.i_cpl_ready.value = 0
    for kind in ("rdone", "bdone", "rack", "wack"):
        getattr(dut, f"i_{kind}_valid").value = 0
        getattr(dut, f"i_{kind}").value = 0
    dut.i_wcancel_valid.value = 0
    dut.i_wcancel.value = 0
    dut.i_mu_bdone_valid.value = 0
    dut.i_mu_bdone.value = 0
    dut.i_lbuf_wr_valid.value = 0
    dut.i_lbuf_wr.value = 0
    for _ in range(5):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await FallingEdge(dut.i_clk)
    await Timer(1, "ns")
    harness.sample_checks()
    expect(harness, int(dut.u_alloc.free_cnt_r.value) == NUM_TRK, "trackers busy after reset")
    harness.task = cocotb.start_soon(harness.run())
    return harness


def expect(harness, condition, text):
    if not condition:
        harness.error(text)


# ---------------------------------------------------------------------------
# Directed flows
# ---------------------------------------------------------------------------

LINE_A = line_of(3, 0x1000)
LINE_B = line_of(3, 0x1001)
LINE_C = line_of(9, 0x2000)


@cocotb.test()
async def read_shared_miss(dut):
    """A ReadShared miss reads memory, returns IsShared = 0 and enters the requester unique."""
    h = await start(dut)
    dut._log.info("ReadShared miss from port 0")
    tx = await h.run_one(0, READ_SHARED, LINE_A)
    expect(h, tx.cpl["resp"] == 0 and tx.cpl["has_data"] == 1, f"response {tx.cpl}")
    expect(h, h.cache_state(0, LINE_A) == "UC", "requester not UniqueClean")
    _, entry = h.filter.find(LINE_A)
    expect(h, entry == {"tag": LINE_A >> 12, "presence": 1, "owner_unique": 1, "poison": 0},
           f"filter entry {entry}")
    expect(h, not h.snoops, "a miss sent a snoop")
    expect(h, len(h.mem_reads) == 1, "expected one memory read")
    h.finish()


@cocotb.test()
async def read_shared_hit(dut):
    """ReadShared of a line held clean by port 1 and dirty by port 2 in turn."""
    h = await start(dut)
    dut._log.info("ReadShared hit on a clean shared copy")
    h.preload({1: "SC", 3: "SC"}, LINE_A)
    tx = await h.run_one(0, READ_SHARED, LINE_A)
    expect(h, len(h.snoops) == 1 and h.snoops[0][4] == 0b1010, f"snoops {h.snoops}")
    _, entry = h.filter.find(LINE_A)
    kept = sum(1 for p in (1, 3) if h.cache_state(p, LINE_A) != "I")
    expect(h, (tx.cpl["resp"] >> 3 & 1) == int(kept > 0), f"IsShared {tx.cpl['resp']:#x}")
    expect(h, entry["presence"] & 1, "requester not added")
    expect(h, entry["owner_unique"] == int(kept == 0), f"owner-unique {entry}")

    dut._log.info("ReadShared hit on a dirty unique copy")
    h.preload({2: "UD"}, LINE_B)
    tx = await h.run_one(0, READ_SHARED, LINE_B)
    expect(h, tx.cpl["resp"] >> 2 & 1 == 0, "PassDirty returned to a ReadShared")
    expect(h, h.mem_value(LINE_B) == h.history.latest(LINE_B), "dirty data not written to memory")
    h.finish()


@cocotb.test()
async def read_unique(dut):
    """ReadUnique invalidates every other holder and passes dirty data on."""
    h = await start(dut)
    dut._log.info("ReadUnique with two clean holders")
    h.preload({1: "SC", 2: "SC"}, LINE_A)
    tx = await h.run_one(0, READ_UNIQUE, LINE_A)
    expect(h, h.cache_state(1, LINE_A) == "I" and h.cache_state(2, LINE_A) == "I",
           "holders kept their copies")
    expect(h, h.cache_state(0, LINE_A) == "UC", f"requester {h.cache_state(0, LINE_A)}")
    _, entry = h.filter.find(LINE_A)
    expect(h, entry["presence"] == 1 and entry["owner_unique"] == 1, f"filter entry {entry}")

    dut._log.info("ReadUnique with a dirty owner")
    h.preload({3: "UD"}, LINE_B)
    writes = len(h.mem_writes)
    tx = await h.run_one(0, READ_UNIQUE, LINE_B)
    expect(h, tx.cpl["resp"] >> 2 & 1 == 1, "PassDirty not passed on")
    expect(h, h.cache_state(0, LINE_B) == "UD", "requester not UniqueDirty")
    expect(h, len(h.mem_writes) == writes, "ReadUnique wrote memory")
    h.finish()


@cocotb.test()
async def write_back_flows(dut):
    """WriteBack, WriteClean, WriteEvict and Evict update memory and the filter."""
    h = await start(dut)
    dut._log.info("WriteBack of a dirty line")
    h.preload({1: "UD"}, LINE_A)
    tx = await h.run_one(1, WRITE_BACK, LINE_A)
    _, entry = h.filter.find(LINE_A)
    expect(h, entry is None, f"writer still in the filter: {entry}")
    expect(h, h.mem_value(LINE_A) == h.history.latest(LINE_A), "memory not written")
    expect(h, tx.cpl["resp"] == OKAY, f"B response {tx.cpl}")

    dut._log.info("WriteClean keeps the writer")
    h.preload({2: "UD"}, LINE_B)
    tx = await h.run_one(2, WRITE_CLEAN, LINE_B)
    _, entry = h.filter.find(LINE_B)
    expect(h, entry is not None and entry["presence"] == 0b100, f"filter entry {entry}")
    expect(h, h.cache_state(2, LINE_B) == "UC", "writer not left clean")

    dut._log.info("WriteEvict and Evict remove the writer, and WriteEvict writes no memory")
    writes = len(h.mem_writes)
    tx = await h.run_one(2, WRITE_EVICT, LINE_B)
    expect(h, h.filter.find(LINE_B)[1] is None, "WriteEvict left the writer present")
    expect(h, len(h.mem_writes) == writes, "WriteEvict wrote memory")
    expect(h, tx.cpl["resp"] == OKAY, f"WriteEvict B response {tx.cpl}")
    h.preload({1: "SC", 3: "SC"}, LINE_C)
    tx = await h.run_one(1, EVICT, LINE_C)
    _, entry = h.filter.find(LINE_C)
    expect(h, entry is not None and entry["presence"] == 0b1000, f"filter entry {entry}")
    h.finish()


@cocotb.test()
async def non_coherent_flows(dut):
    """ReadNoSnoop, ReadOnce and WriteNoSnoop, with poison set and cleared."""
    h = await start(dut)
    dut._log.info("WriteNoSnoop then ReadNoSnoop from an ACE-Lite port")
    tx = h.issue(5, WRITE_NO_SNOOP, LINE_A)
    h.history.store(LINE_A, h.cycle, tx.value)
    await h.wait_for([tx])
    expect(h, h.mem_value(LINE_A) == tx.value, "memory not written")
    rd = await h.run_one(5, READ_NO_SNOOP, LINE_A)
    expect(h, rd.data == tx.value, "ReadNoSnoop returned stale data")
    expect(h, not h.snoops, "non-snooping access sent a snoop")

    dut._log.info("Partial WriteNoSnoop merges into memory")
    strobes = [FULL_STRB, 0x00FF, 0, 0]
    part = h.issue(5, WRITE_NO_SNOOP, LINE_A, strobes=strobes)
    merged = tuple(merge(tx.value[b], part.value[b], strobes[b]) for b in range(4))
    h.history.store(LINE_A, h.cycle, merged)
    await h.wait_for([part])
    expect(h, h.mem_value(LINE_A) == merged, "partial write not merged")

    dut._log.info("ReadOnce from an ACE-Lite port hits a dirty line")
    h.preload({1: "UD"}, LINE_B)
    rd = await h.run_one(6, READ_ONCE, LINE_B)
    expect(h, h.snoops[-1][3] == SNP_READ_ONCE, "ReadOnce snoop type")
    expect(h, rd.data == h.history.latest(LINE_B), "ReadOnce data")

    dut._log.info("Poisoned line: reads get SLVERR until a full-line write")
    h.preload({}, LINE_C, poison=1)
    rd = await h.run_one(0, READ_SHARED, LINE_C)
    expect(h, rd.cpl["resp"] & 3 == SLVERR and rd.cpl["has_data"] == 0, f"response {rd.cpl}")
    expect(h, any(f["code"] == SYN_POISON_READ for f in h.faults), "no poison syndrome")
    wr = h.issue(4, WRITE_NO_SNOOP, LINE_C)
    h.history.store(LINE_C, h.cycle, wr.value)
    await h.wait_for([wr])
    expect(h, h.filter.find(LINE_C)[1] is None, "full-line write left the line poisoned")
    rd = await h.run_one(4, READ_NO_SNOOP, LINE_C)
    expect(h, rd.cpl["resp"] & 3 == OKAY and rd.data == wr.value, "read after clear")
    h.finish()


@cocotb.test()
async def memory_errors(dut):
    """A memory read error is logged and left to its beats; a failed write-back poisons the line."""
    h = await start(dut)
    dut._log.info("Memory read error")
    h.read_error_lines.add(LINE_A)
    rd = await h.run_one(4, READ_NO_SNOOP, LINE_A)
    expect(h, rd.cpl["resp"] & 3 == OKAY and rd.cpl["has_data"] == 1,
           f"completion of a read whose beats failed is not OKAY with data: {rd.cpl}")
    expect(h, any(f["code"] == SYN_MEM_READ_ERROR for f in h.faults), "no read error syndrome")

    dut._log.info("Memory write error on a WriteBack")
    h.preload({1: "UD"}, LINE_B)
    h.write_error_lines.add(LINE_B)
    wb = await h.run_one(1, WRITE_BACK, LINE_B)
    _, entry = h.filter.find(LINE_B)
    expect(h, entry is not None and entry["poison"] == 1, f"line not poisoned: {entry}")
    expect(h, wb.cpl["resp"] & 3 == SLVERR, "B not SLVERR")
    h.finish()


@cocotb.test()
async def read_error_beat_only(dut):
    """A read completion sent from the last memory beat keeps the line's response after a first-beat error."""
    h = await start(dut, mem_latency=(10, 10))
    for txn, line in ((READ_SHARED, LINE_A), (READ_ONCE, LINE_B)):
        dut._log.info(f"Type {txn}: a clean holder answers CRRESP Error with data, and memory "
                      "fails the first beat only")
        h.preload({1: "SC"}, line)
        h.error_data_ports.add(1)
        h.first_beat_error_lines.add(line)
        rd = await h.run_one(0, txn, line)
        h.error_data_ports.clear()
        h.first_beat_error_lines.clear()
        dut._log.info(f"  completion {rd.cpl}")
        expect(h, rd.cpl is not None and rd.cpl["resp"] & 3 == OKAY,
               f"completion took the first beat's error, which the line buffer carries: {rd.cpl}")
        expect(h, rd.cpl is not None and rd.cpl["has_data"] == 1,
               f"completion without the line's data: {rd.cpl}")
        shared = int(txn == READ_SHARED)
        expect(h, rd.cpl is not None and rd.cpl["resp"] >> 2 == shared << 1,
               f"completion RRESP[3:2] is not IsShared {shared}, PassDirty 0: {rd.cpl}")
    h.finish()


@cocotb.test()
async def fault_burst(dut):
    """Memory read and write errors from many trackers at once are all logged."""
    h = await start(dut, mem_latency=(10, 10))
    dut._log.info("Eight failing reads and four failing write-backs issued together")
    txs = []
    for index in range(8):
        line = line_of(40 + index, 0x500)
        h.read_error_lines.add(line)
        txs.append(h.issue(4 + index % 4, READ_NO_SNOOP, line))
    for port in range(4):
        line = line_of(60 + port, 0x600)
        h.preload({port: "UD"}, line)
        h.write_error_lines.add(line)
        txs.append(h.issue(port, WRITE_BACK, line))
    await h.wait_for(txs)
    expect(h, h.errors_sent[SYN_MEM_READ_ERROR] == 32,
           f"{h.errors_sent[SYN_MEM_READ_ERROR]} read error beats sent")
    expect(h, all(tx.cpl["resp"] & 3 == OKAY and tx.cpl["has_data"] == 1 for tx in txs[:8]),
           "a read completion took the error of its beats")
    expect(h, all(tx.cpl["resp"] & 3 == SLVERR for tx in txs[8:]), "a failed write answered OKAY")
    reads = [f for f in h.faults if f["code"] == SYN_MEM_READ_ERROR]
    expect(h, {f["addr"] >> 6 for f in reads} == {tx.line for tx in txs[:8]},
           "read error syndromes name the wrong lines")
    h.finish()


@cocotb.test()
async def same_line_chain(dut):
    """Requests to one line run one after another in allocation order."""
    h = await start(dut)
    dut._log.info("Four ports read one line back to back")
    txs = [h.issue(p, READ_SHARED if p % 2 else READ_UNIQUE, LINE_A) for p in range(4)]
    await h.wait_for(txs)
    order = sorted(txs, key=lambda tx: tx.delivered)
    expect(h, order == txs, f"delivery order {order}")
    owners = [p for p in range(4) if h.cache_state(p, LINE_A) != "I"]
    expect(h, 3 in owners, f"last requester lost the line: {owners}")
    h.finish()


async def write_race(h, writer, reader, early):
    """A read of LINE_A against a write of its dirty owner on port 1, sent early or held past the snoop."""
    h.preload({1: "UD"}, LINE_A)
    dirty = h.history.latest(LINE_A)
    rd = h.issue(reader[0], reader[1], LINE_A)
    if early:
        await h.cycles(1)
        wr = h.issue(1, writer, LINE_A)
    else:
        wr = h.issue(1, writer, LINE_A, hold=True)
        while h.snoop_results_sent == 0:
            await h.cycles(1)
        await h.cycles(4)
        wr.hold = False
    await h.wait_for([rd, wr])
    return dirty, rd, wr


async def write_pending(dut, early, reader=(0, READ_SHARED), clock=True):
    h = await start(dut, clock=clock)
    dirty, rd, wb = await write_race(h, WRITE_BACK, reader, early)
    expect(h, rd.data == dirty, "reader did not see the write-back data")
    expect(h, rd.cpl["resp"] & 3 == OKAY, f"reader response {rd.cpl}")
    reads = [c for c, trk, line in h.mem_reads if line == LINE_A]
    writes = [c for c, trk, line in h.mem_writes if line == LINE_A]
    expect(h, writes and reads and writes[0] < reads[-1], f"read {reads} before write {writes}")
    expect(h, wb.cpl is not None, "WriteBack got no B")
    expect(h, h.wpend_results > 0, "the snoop never found the write pending")
    _, entry = h.filter.find(LINE_A)
    if reader[1] == READ_ONCE:
        expect(h, entry is None, f"writer left in the filter: {entry}")
    else:
        expect(h, entry is not None and entry["presence"] == 1, f"filter entry {entry}")
    h.finish()
    return h


@cocotb.test()
async def write_pending_read_once(dut):
    """A ReadOnce that waits on a WriteBack removes the writer from the filter."""
    dut._log.info("ACE-Lite ReadOnce against a pending WriteBack, both orders")
    h = await write_pending(dut, early=True, reader=(5, READ_ONCE))
    h.task.cancel()
    await write_pending(dut, early=False, reader=(5, READ_ONCE), clock=False)


@cocotb.test()
async def write_clean_ahead(dut):
    """A write-pending answer for a WriteClean already in memory does not stall the reader."""
    h = await start(dut, b_delay=(40, 40))
    dut._log.info("WriteClean with a slow B, then a ReadShared of the line")
    h.preload({1: "UD"}, LINE_A)
    wc = h.issue(1, WRITE_CLEAN, LINE_A)
    rd = h.issue(0, READ_SHARED, LINE_A)
    await h.wait_for([wc, rd])
    expect(h, h.wpend_results > 0, "the snoop did not find the write pending")
    expect(h, rd.data == h.history.latest(LINE_A), "reader data")
    expect(h, h.cache_state(1, LINE_A) == "SC", f"writer {h.cache_state(1, LINE_A)}")
    _, entry = h.filter.find(LINE_A)
    expect(h, entry is not None and entry["presence"] == 0b11, f"filter entry {entry}")
    h.finish()


async def write_clean_pending(dut, early, reader, clock=True):
    h = await start(dut, clock=clock)
    dirty, rd, wc = await write_race(h, WRITE_CLEAN, reader, early)
    expect(h, h.wpend_results > 0, "the snoop never found the write pending")
    expect(h, rd.cpl["resp"] & 3 == OKAY, f"reader response {rd.cpl}")
    writes = [c for c, trk, line in h.mem_writes if line == LINE_A and trk == wc.trk]
    if reader[1] == READ_ONCE:
        expect(h, rd.data == dirty, "reader did not see the WriteClean data")
        reads = [c for c, trk, line in h.mem_reads if line == LINE_A and trk == rd.trk]
        expect(h, writes and reads and writes[0] < reads[-1], f"read {reads} before write {writes}")
    else:
        expect(h, rd.cpl["resp"] >> 3 & 1 == 1, f"IsShared not returned for the kept copy: {rd.cpl}")
    expect(h, writes, "the WriteClean wrote nothing")
    writer = h.cache_state(1, LINE_A)
    expect(h, writer == "UC", f"writer {writer}")
    _, entry = h.filter.find(LINE_A)
    expect(h, entry is not None and entry["presence"] == 0b10 and entry["owner_unique"] == 1,
           f"filter entry {entry}")
    h.finish()
    return h


@cocotb.test()
async def write_clean_pending_keeps_unique(dut):
    """A ReadOnce or CleanShared that waits on a WriteClean leaves the writer owner-unique."""
    clock = True
    for reader in ((5, READ_ONCE), (0, READ_ONCE), (6, CLEAN_SHARED)):
        for early in (True, False):
            name = "ReadOnce" if reader[1] == READ_ONCE else "CleanShared"
            dut._log.info(f"{name} from port {reader[0]} against a pending WriteClean, "
                          f"WriteClean allocated {'before' if early else 'after'} the snoop result")
            h = await write_clean_pending(dut, early, reader, clock=clock)
            h.task.cancel()
            clock = False


@cocotb.test()
async def write_clean_ahead_read_once(dut):
    """A ReadOnce that meets a WriteClean already in memory leaves the writer owner-unique."""
    h = await start(dut, b_delay=(40, 40))
    dut._log.info("WriteClean with a slow B, then an ACE-Lite ReadOnce of the line")
    h.preload({1: "UD"}, LINE_A)
    wc = h.issue(1, WRITE_CLEAN, LINE_A)
    rd = h.issue(5, READ_ONCE, LINE_A)
    await h.wait_for([wc, rd])
    expect(h, h.wpend_results > 0, "the snoop did not find the write pending")
    expect(h, rd.data == h.history.latest(LINE_A), "reader data")
    expect(h, h.cache_state(1, LINE_A) == "UC", f"writer {h.cache_state(1, LINE_A)}")
    _, entry = h.filter.find(LINE_A)
    expect(h, entry is not None and entry["presence"] == 0b10 and entry["owner_unique"] == 1,
           f"filter entry {entry}")
    h.finish()


async def readers_and_write_clean(h):
    """ReadOnce, ReadShared and WriteClean of LINE_A, one cycle apart, with port 3 the dirty owner."""
    h.preload({3: "UD"}, LINE_A)
    once = h.issue(4, READ_ONCE, LINE_A)
    await h.cycles(1)
    shared = h.issue(2, READ_SHARED, LINE_A)
    await h.cycles(1)
    wc = h.issue(3, WRITE_CLEAN, LINE_A)
    return once, shared, wc


@cocotb.test()
async def bypass_behind_second_reader(dut):
    """A second reader that meets a finished bypassing WriteClean with its B still open."""
    h = await start(dut, b_delay=(200, 200))
    dut._log.info("ReadOnce, ReadShared and WriteClean of one line, the WriteClean B held")
    once, shared, wc = await readers_and_write_clean(h)
    await h.wait_for([once, shared, wc], limit=1000)
    expect(h, h.wpend_results >= 2, f"{h.wpend_results} write-pending results, expected two")
    expect(h, shared.data == h.history.latest(LINE_A), "ReadShared data")
    _, entry = h.filter.find(LINE_A)
    expect(h, entry is not None and entry["presence"] == 0b1100, f"filter entry {entry}")
    h.finish()


@cocotb.test()
async def bypass_done_after_b(dut):
    """A reader behind a finished bypassing WriteClean waits for the writer's next WriteBack."""
    h = await start(dut, mem_latency=(40, 40))
    dut._log.info("ReadOnce, ReadShared and WriteClean of one line, the WriteClean B taken early")
    once, shared, wc = await readers_and_write_clean(h)

    # Wait for the WACK of the WriteClean, which still waits for the ReadShared in the chain
    for _ in range(1000):
        if wc.cpl is not None and LINE_A not in h.busy[3]:
            break
        await h.cycles(1)
    reader_snoops = [s for s in h.snoops if s[1] == shared.trk]
    writer = h.cache_state(3, LINE_A)
    expect(h, h.by_trk.get(wc.trk) is wc, "the WriteClean retired before its WACK")
    expect(h, not reader_snoops, f"the ReadShared snooped before the WACK: {reader_snoops}")
    expect(h, writer == "UC", f"writer {writer} after the ReadOnce snoop")

    # Store without a transaction and hold the WriteBack at the port until the reader's snoop
    dut._log.info("store at port 3 and a WriteBack held at the port")
    store_cycle = h.cycle
    h.store(3, LINE_A)
    stored = h.history.latest(LINE_A)
    wb = h.issue(3, WRITE_BACK, LINE_A, hold=True)
    for _ in range(1000):
        if any(s[1] == shared.trk for s in h.snoops):
            break
        await h.cycles(1)
    await h.cycles(20)
    wb.hold = False
    await h.wait_for([once, shared, wc, wb], limit=2000)

    snoop_cycles = [s[0] for s in h.snoops if s[1] == shared.trk]
    expect(h, snoop_cycles and snoop_cycles[0] > store_cycle, f"reader snooped at {snoop_cycles}")
    expect(h, h.wpend_results >= 2, f"{h.wpend_results} write-pending results, expected two")
    expect(h, shared.data == stored, "ReadShared returned the value before the store")
    reads = [c for c, trk, line in h.mem_reads if line == LINE_A and trk == shared.trk]
    writes = [c for c, trk, line in h.mem_writes if line == LINE_A and trk == wb.trk]
    expect(h, reads and writes and writes[0] < reads[0],
           f"reader read at {reads}, WriteBack wrote at {writes}")
    _, entry = h.filter.find(LINE_A)
    expect(h, entry is not None and entry["presence"] == 0b0100, f"filter entry {entry}")
    h.finish()


@cocotb.test()
async def write_pending_before_result(dut):
    """The WriteBack is allocated behind the reader and released into bypass."""
    dut._log.info("WriteBack allocated before the snoop result")
    await write_pending(dut, early=True)


@cocotb.test()
async def write_pending_after_result(dut):
    """The WriteBack reaches the tracker while the reader already waits for it."""
    dut._log.info("WriteBack allocated after the snoop result")
    await write_pending(dut, early=False)


def fill_set(h, set_index, dirty_way=0, holder=1):
    lines = []
    for way in range(16):
        line = line_of(set_index, 0x300 + way)
        h.preload({holder: "UD" if way == dirty_way else "SC"}, line, way=way)
        lines.append(line)
    return lines


@cocotb.test()
async def back_invalidation(dut):
    """A miss in a full set evicts the pseudo-LRU way and writes its dirty data back."""
    h = await start(dut)
    dut._log.info("Miss in a full set")
    lines = fill_set(h, 5)
    victim = lines[0]
    new = line_of(5, 0x777)
    rd = await h.run_one(0, READ_SHARED, new)
    way, entry = h.filter.find(new)
    expect(h, way == 0 and entry["presence"] == 1, f"new line in way {way}: {entry}")
    expect(h, h.cache_state(1, victim) == "I", "victim holder kept its copy")
    expect(h, any(s[3] == SNP_CLEAN_INVALID and s[2] == victim for s in h.snoops),
           "no CleanInvalid to the victim line")
    expect(h, h.mem_value(victim) == h.history.latest(victim), "dirty victim not written back")
    expect(h, not any(line == victim for _, _, line in h.mem_reads), "eviction read memory")

    dut._log.info("Miss in a full set of clean lines")
    lines = fill_set(h, 9, dirty_way=None)
    victim = lines[0]
    reads = len(h.mem_reads)
    rd = await h.run_one(0, READ_SHARED, line_of(9, 0x777))
    expect(h, h.cache_state(1, victim) == "I", "clean victim holder kept its copy")
    expect(h, [line for _, _, line in h.mem_reads[reads:]] == [line_of(9, 0x777)],
           f"memory reads {h.mem_reads[reads:]}, expected only the miss")
    h.finish()


@cocotb.test()
async def back_invalidation_races(dut):
    """The victim line is requested while the miss is in the filter pipeline."""
    h = await start(dut)
    for gap, set_index in ((1, 7), (2, 8), (3, 10)):
        dut._log.info(f"ReadUnique of the victim line {gap} cycles after the miss")
        lines = fill_set(h, set_index, dirty_way=3)
        victim = lines[0]
        new = line_of(set_index, 0x778)
        rd = h.issue(0, READ_SHARED, new)
        await h.cycles(gap)
        ru = h.issue(2, READ_UNIQUE, victim)
        await h.wait_for([rd, ru])
        expect(h, h.filter.find(new)[0] != 0, "the miss replaced the way of a line in flight")
        expect(h, not any(s[2] == victim and s[3] == SNP_CLEAN_INVALID for s in h.snoops),
               "the victim line in flight was back-invalidated")
        expect(h, h.cache_state(2, victim) in ("UC", "UD"), "victim requester lost the line")
        way, entry = h.filter.find(victim)
        expect(h, entry is not None and entry["presence"] == 0b100, f"victim entry {entry}")

    dut._log.info("Owner writes back the victim line during its eviction")
    lines = fill_set(h, 11, dirty_way=0)
    victim = lines[0]
    rd = h.issue(0, READ_SHARED, line_of(11, 0x779))
    for _ in range(12):
        await h.cycles(1)
        if any(s[3] == SNP_CLEAN_INVALID for s in h.snoops[-1:]):
            break
    wb_needed = h.cache_state(1, victim) == "UD"
    txs = [rd]
    if wb_needed:
        txs.append(h.issue(1, WRITE_BACK, victim))
    await h.wait_for(txs)
    expect(h, h.mem_value(victim) == h.history.latest(victim), "victim data lost")
    h.finish()


@cocotb.test()
async def all_ways_poisoned(dut):
    """A miss in a set of poisoned ways answers SLVERR."""
    h = await start(dut)
    dut._log.info("Miss in a set where every way is poisoned")
    for way in range(16):
        h.preload({}, line_of(13, 0x500 + way), way=way, poison=1)
    rd = await h.run_one(0, READ_SHARED, line_of(13, 0x5FF))
    expect(h, rd.cpl["resp"] & 3 == SLVERR, f"response {rd.cpl}")
    expect(h, any(f["code"] == SYN_ALL_WAYS_POISONED for f in h.faults), "no syndrome")
    h.finish()


@cocotb.test()
async def snoop_faults(dut):
    """Snoop timeout on an owner poisons the line; IsShared to ReadUnique is logged."""
    h = await start(dut)
    dut._log.info("Snoop timeout on the owner of a dirty line")
    h.preload({1: "UD"}, LINE_A)
    h.timeout_ports.add(1)
    rd = await h.run_one(0, READ_SHARED, LINE_A)
    h.timeout_ports.clear()
    _, entry = h.filter.find(LINE_A)
    expect(h, entry is not None and entry["poison"] == 1, f"line not poisoned: {entry}")
    expect(h, rd.cpl["resp"] & 3 == SLVERR, f"response {rd.cpl}")
    dut._log.info("WriteBack from the timed-out port is answered without a memory write")
    writes = len(h.mem_writes)
    wb = await h.run_one(1, WRITE_BACK, LINE_A)
    expect(h, len(h.mem_writes) == writes, "stale write-back reached memory")
    expect(h, wb.cpl["resp"] & 3 == OKAY, f"B response {wb.cpl}")

    dut._log.info("CRRESP error from a clean holder uses memory data")
    h.preload({2: "SC"}, LINE_B)
    h.error_ports.add(2)
    rd = await h.run_one(0, READ_SHARED, LINE_B)
    h.error_ports.clear()
    expect(h, rd.cpl["resp"] & 3 == OKAY and rd.data == h.history.latest(LINE_B),
           f"response {rd.cpl}")
    expect(h, not any(f["code"] == SYN_SNOOP_PROTOCOL for f in h.faults), "spurious syndrome")

    dut._log.info("IsShared answer to a ReadUnique with no write pending")
    h.preload({3: "SC"}, LINE_C)
    h.rogue_ports.add(3)
    ru = await h.run_one(0, READ_UNIQUE, LINE_C)
    h.rogue_ports.clear()
    expect(h, any(f["code"] == SYN_SNOOP_PROTOCOL and f["port"] == 3 and f["id"] == ru.trk
                  for f in h.faults),
           f"no snoop protocol syndrome for port 3 and tracker {ru.trk}: {h.faults}")
    _, entry = h.filter.find(LINE_C)
    expect(h, entry is not None and entry["presence"] == 1, f"filter entry {entry}")
    h.finish()


@cocotb.test()
async def latency(dut):
    """Tracker share of the miss and dirty-hit latency on an idle slice."""
    h = await start(dut, mem_latency=(10, 10), snoop_delay=(6, 6))
    dut._log.info("ReadShared miss with a 10-cycle memory")
    tx = await h.run_one(0, READ_SHARED, LINE_A)
    miss = tx.cpl_cycle - tx.alloc_cycle
    dut._log.info(f"  allocation to completion: {miss} cycles")
    expect(h, miss <= 6 + 10, f"miss took {miss} cycles")
    dut._log.info("ReadShared hit on a dirty line with a 6-cycle snoop")
    h.preload({2: "UD"}, LINE_B)
    tx = await h.run_one(0, READ_SHARED, LINE_B)
    hit = tx.cpl_cycle - tx.alloc_cycle
    dut._log.info(f"  allocation to completion: {hit} cycles")
    expect(h, hit <= 7 + 6, f"dirty hit took {hit} cycles")
    h.finish()


@cocotb.test()
async def allocation_limits(dut):
    """Per-port quota, and the reserves for memory-update writes and evictions."""
    h = await start(dut, mem_latency=(400, 400))
    dut.i_quota.value = 3
    await h.cycles(2)
    dut._log.info("Quota of three trackers for port 4")
    reads = [h.issue(4, READ_NO_SNOOP, line_of(30, 0x10 + i)) for i in range(6)]
    peak = 0
    for _ in range(60):
        await h.cycles(1)
        peak = max(peak, sum(1 for tx in h.by_trk.values() if tx.port == 4))
    expect(h, peak == 3, f"port 4 held {peak} trackers")
    await h.wait_for(reads, limit=5000)

    dut._log.info("Normal requests stop at 56 trackers, a WriteBack still gets one")
    dut.i_quota.value = 127
    h.preload({0: "UD"}, LINE_A)
    reads = [h.issue(4 + i % 4, READ_NO_SNOOP, line_of(31, i)) for i in range(60)]
    for _ in range(100):
        await h.cycles(1)
    normal = len(h.by_trk)
    expect(h, normal == NUM_TRK - 8, f"{normal} normal requests allocated")
    wb = h.issue(0, WRITE_BACK, LINE_A)
    for _ in range(20):
        await h.cycles(1)
    expect(h, wb.trk is not None, "WriteBack found no reserved tracker")
    await h.wait_for(reads + [wb], limit=8000)
    h.finish()


@cocotb.test()
async def reset_under_traffic(dut):
    """Reset in the middle of random traffic, then flows from the first cycle after it."""
    h = await start(dut, seed=5)
    lines = [line_of(40, 0x20 + i) for i in range(4)]
    rng = random.Random(5)
    dut._log.info("Random traffic before the reset")
    for _ in range(300):
        await h.cycles(1)
        port = rng.randrange(NUM_ACE)
        line = rng.choice(lines)
        if line not in h.busy[port] and h.cache_state(port, line) == "I" and len(h.queue) < 8:
            h.issue(port, rng.choice((READ_SHARED, READ_UNIQUE)), line)
    expect(h, h.by_trk, "no traffic in flight at the reset")
    h.task.cancel()
    expect(h, not h.errors, "errors before the reset")
    dut._log.info("Reset with trackers in flight")
    h = await start(dut, clock=False, seed=6)
    tx = [h.issue(0, READ_SHARED, LINE_A), h.issue(1, READ_UNIQUE, LINE_A)]
    await h.wait_for(tx)
    expect(h, h.cache_state(1, LINE_A) == "UC", "second reader does not own the line")
    h.finish()


# ---------------------------------------------------------------------------
# Random traffic
# ---------------------------------------------------------------------------

async def random_run(dut, seed, cycles, lines, backpressure, b_delay=(1, 3)):
    h = await start(dut, seed=seed, backpressure=backpressure, b_delay=b_delay)
    rng = random.Random(seed)
    h.store_lines = lines
    h.store_rate = 0.2
    private = [line ^ 0x100000 for line in lines[:2]]
    for line in lines + private:
        h.mem_value(line)
    issued = []
    dut._log.info(f"Random run: seed {seed}, {cycles} cycles, {len(lines)} lines")
    for cycle in range(cycles):
        await h.cycles(1)
        if rng.random() < 0.5 and len(h.queue) < 16:
            port = rng.randrange(NUM_PORTS)
            line = rng.choice(lines)
            if line in h.busy[port]:
                continue
            if port >= NUM_ACE:
                if rng.random() < 0.5:
                    issued.append(h.issue(port, READ_ONCE, line))
                    continue
                other = rng.choice(private)
                if other in h.busy[port]:
                    continue
                if rng.random() < 0.5:
                    wr = h.issue(port, WRITE_NO_SNOOP, other)
                    h.history.store(other, h.cycle, wr.value)
                    issued.append(wr)
                else:
                    issued.append(h.issue(port, READ_NO_SNOOP, other))
                continue
            state = h.cache_state(port, line)
            choices = {
                "I": (READ_SHARED, READ_CLEAN, READ_NOT_SHARED_DIRTY, READ_UNIQUE, READ_ONCE),
                "SC": (READ_UNIQUE, EVICT),
                "SD": (WRITE_BACK, WRITE_CLEAN),
                "UC": (WRITE_EVICT, EVICT),
                "UD": (WRITE_BACK, WRITE_CLEAN),
            }[state]
            issued.append(h.issue(port, rng.choice(choices), line))
        if cycle % 1000 == 999:
            dut._log.info(f"  cycle {cycle + 1}: {len([t for t in issued if t.retired])} retired")
    h.store_rate = 0.0
    await h.wait_for(issued, limit=20000)
    evictions = sum(1 for s in h.snoops if s[3] == SNP_CLEAN_INVALID)
    dut._log.info(f"Random run done: {len(issued)} transactions, {len(h.snoops)} snoops, "
                  f"{h.wpend_results} write-pending results, {evictions} evictions")
    expect(h, len([t for t in issued if t.cpl is not None]) == len(issued), "lost completions")
    h.finish()


@cocotb.test()
async def random_few_lines(dut):
    """Random coherent traffic on four lines of one set."""
    lines = [line_of(21, 0x40 + i) for i in range(4)]
    await random_run(dut, seed=11, cycles=4000, lines=lines, backpressure=0.0)


@cocotb.test()
async def random_evictions(dut):
    """Random coherent traffic on eighteen lines of one set, so misses evict."""
    lines = [line_of(24, 0x100 + i) for i in range(18)]
    await random_run(dut, seed=13, cycles=4000, lines=lines, backpressure=0.1)


@cocotb.test()
async def random_backpressure(dut):
    """Random coherent traffic on six lines with backpressure on every channel."""
    lines = [line_of(22, 0x80 + i) for i in range(3)] + [line_of(23, 0x90 + i) for i in range(3)]
    await random_run(dut, seed=12, cycles=4000, lines=lines, backpressure=0.3, b_delay=(1, 30))
