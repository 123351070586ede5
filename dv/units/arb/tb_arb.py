"""Unit testbench of the request arbiter and its write data movers."""

import random
import sys
from collections import Counter, deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
from zci_packing import Packed, pack_array, field  # noqa: E402

NUM_ACE = 4
NUM_PORTS = 8
NUM_SLICES = 2
NUM_SOURCES = 2 * NUM_PORTS
NUM_TRK = 64
TRK_RSV_MU = 4
TRK_RSV_EVICT = 4
LINE_BEATS = 4
DATA_W = 128
STRB_W = 16
MOVE_DEPTH = 4
# Allocation kinds in flight, each with its own tracker check
ALLOC_KINDS = 3
ALLOC_NONE, ALLOC_NORMAL, ALLOC_MU = range(ALLOC_KINDS)
WBUF_LINES = [16] * NUM_PORTS
WBUF_W = 4

# Fairness bound: a source that stays eligible is granted within QOS_AGE plus this many cycles
GRANT_SPREAD = NUM_SOURCES - 1
QOS_AGE_MAX = (1 << 10) - 1

READ_TYPES = {"ReadNoSnoop": 0, "ReadOnce": 1, "ReadClean": 2, "ReadShared": 4, "ReadUnique": 5}
ACE_WRITE_TYPES = {
    "WriteNoSnoop": 16,
    "WriteUnique": 17,
    "WriteClean": 19,
    "WriteBack": 20,
    "Evict": 21,
    "WriteEvict": 22,
}
LITE_WRITE_TYPES = {"WriteNoSnoop": 16, "WriteUnique": 17, "WriteLineUnique": 18}
MEM_UPDATE = {19, 20, 22}
EVICT = 21
WRITE_BARRIER = 23


REQ = Packed(
    ("txn", 5), ("addr", 40), ("port", 3), ("slot", 5), ("id", 8), ("qos", 4),
    ("prot", 3), ("excl", 1), ("full_line", 1), ("wbuf_line", WBUF_W),
)
LBW = Packed(("trk", 6), ("beat", 2), ("data", DATA_W), ("strb", STRB_W), ("fill", 1), ("err", 1))


def all_kinds(bit):
    """Check vector with the same value for every kind of allocation in flight."""
    return ((1 << ALLOC_KINDS) - 1) if bit else 0


ALL_KINDS_BOTH_SLICES = (all_kinds(1) << ALLOC_KINDS) | all_kinds(1)


def moves_data(source, txn):
    return source % 2 == 1 and txn >= 16 and txn not in (EVICT, WRITE_BARRIER)


def qos_class(qos):
    return qos >> 2


class Request:
    def __init__(self, serial, source, txn, addr, line, qos=None):
        self.serial = serial
        self.qos = (serial >> 13) & 0xF if qos is None else qos
        self.source = source
        self.port = source // 2
        self.txn = txn
        self.addr = addr
        self.slice = (addr >> 6) & 1
        self.line = line
        self.word = REQ.pack(
            txn=txn, addr=addr, port=self.port, slot=serial & 0x1F, id=(serial >> 5) & 0xFF,
            qos=self.qos, full_line=1 if line is not None else 0,
            wbuf_line=line if line is not None else 0,
        )
        self.start = None
        self.always_eligible = True

    @property
    def moves(self):
        return moves_data(self.source, self.txn)

    @property
    def mem_update(self):
        return self.txn in MEM_UPDATE and self.port < NUM_ACE


class Move:
    def __init__(self, req, trk):
        self.req = req
        self.trk = trk
        self.written = set()
        self.done = False
        self.freed = False


class ArbEnv:
    """Cycle-based model of the ports, trackers and line buffers around zci_arb."""

    def __init__(self, dut, rng, *, open_share=0.85, mu_share=0.7,
                 quota_share=0.85, lbw_share=0.8, issue_share=0.5, slice_bias=None,
                 types=None, qos_age=0, weights=None, qos=None, tracker=None):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.errors = []
        self.open_share = open_share
        self.mu_share = mu_share
        self.quota_share = quota_share
        self.lbw_share = lbw_share
        self.issue_share = issue_share
        self.slice_bias = slice_bias
        self.types = types
        self.qos_age = qos_age
        self.weights = weights or [0] * NUM_PORTS
        self.qos = qos
        self.tracker = tracker
        self.evictions = [[] for _ in range(NUM_SLICES)]
        self.victim = [0] * NUM_SLICES
        self.limit_checks = 0
        self.limit_hits = Counter()
        self.generating = True
        self.serial = 0
        # Sources
        self.current = [None] * NUM_SOURCES
        self.generated = 0
        self.granted = []
        self.max_wait = 0
        self.bounded_waits = 0
        self.contested = 0
        self.aged_grants = 0
        self.mu_past_quota = 0
        # Port write buffers
        self.wbuf_busy = [set() for _ in range(NUM_PORTS)]
        self.wbuf_data = [[None] * max(WBUF_LINES) for _ in range(NUM_PORTS)]
        self.wbuf_rd_pending = [None] * NUM_PORTS
        # Trackers and moves
        self.trk_busy = [dict() for _ in range(NUM_SLICES)]
        self.trk_offer = [0] * NUM_SLICES
        self.expect_alloc = [None] * NUM_SLICES
        self.moves = {}
        self.move_by_line = {}
        self.reserved = [0] * NUM_SLICES
        self.moves_done = 0
        self.done_cycles = [[] for _ in range(NUM_SLICES)]
        # Inputs driven this cycle
        self.can_normal = [1] * NUM_SLICES
        self.can_mu = [1] * NUM_SLICES
        self.port_ok = [[1] * NUM_PORTS for _ in range(NUM_SLICES)]
        self.lbw_ready = [1] * NUM_SLICES

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        if len(self.errors) <= 20:
            self.dut._log.error("cycle %d: %s", self.cycle, text)

    # Stimulus
    def new_request(self, source):
        port = source // 2
        is_write = source % 2 == 1
        if self.types is not None:
            table = self.types[1 if is_write else 0]
        elif not is_write:
            table = READ_TYPES
        else:
            table = ACE_WRITE_TYPES if port < NUM_ACE else LITE_WRITE_TYPES
        txn = table[self.rng.choice(sorted(table))]
        slice_bit = self.rng.randrange(2) if self.slice_bias is None else self.slice_bias
        addr = (self.rng.getrandbits(33) << 7) | (slice_bit << 6)
        line = None
        if moves_data(source, txn):
            free = [n for n in range(WBUF_LINES[port]) if n not in self.wbuf_busy[port]]
            if not free:
                return None
            line = self.rng.choice(free)
            self.wbuf_busy[port].add(line)
            self.wbuf_data[port][line] = [
                (self.rng.getrandbits(DATA_W), self.rng.getrandbits(STRB_W))
                for _ in range(LINE_BEATS)
            ]
        self.serial += 1
        self.generated += 1
        qos = None if self.qos is None else self.qos(source, self.rng)
        return Request(self.serial, source, txn, addr, line, qos)

    def usage(self, s):
        """Trackers of a slice in use by class, counting the allocation presented now."""
        held = [entry[0] for entry in self.trk_busy[s].values()]
        if self.expect_alloc[s] is not None:
            held.append(self.expect_alloc[s])
        mu = sum(1 for r in held if r.mem_update)
        ports = Counter(r.port for r in held if not r.mem_update)
        evict = len(self.evictions[s])
        return len(held) + evict, mu, evict, ports

    def reserves(self, mu, evict):
        return max(0, TRK_RSV_EVICT - evict), max(0, TRK_RSV_MU - mu)

    def plan_tracker(self, s):
        """Checks of the tracker contract: a request of the class may be presented next cycle."""
        rng = self.rng
        quota = self.tracker["quota"]
        # Retire evictions and start new ones; an eviction never takes the unused mu reserve
        self.evictions[s] = [t for t in self.evictions[s] if t > self.cycle]
        used, mu, evict, ports = self.usage(s)
        rsv_evict, rsv_mu = self.reserves(mu, evict)
        self.victim[s] = int(rng.random() < self.tracker["evict_rate"] and NUM_TRK - used > rsv_mu)
        if self.victim[s]:
            self.evictions[s].append(self.cycle + rng.randint(*self.tracker["busy"]))
        free = NUM_TRK - used - self.victim[s]
        rsv_evict, rsv_mu = self.reserves(mu, evict + self.victim[s])
        self.can_normal[s] = int(free > rsv_evict + rsv_mu)
        self.can_mu[s] = int(free > rsv_evict)
        for p in range(NUM_PORTS):
            self.port_ok[s][p] = int(ports[p] < quota)

    def check_limits(self, s, req):
        """After an allocation the slice must still keep its reserves and the port its quota.

        An eviction started in the same cycle was checked against this allocation, so it
        is left out.
        """
        used, mu, evict, ports = self.usage(s)
        used -= self.victim[s]
        evict -= self.victim[s]
        rsv_evict, rsv_mu = self.reserves(mu, evict)
        free = NUM_TRK - used
        self.limit_checks += 1
        if req.mem_update:
            if free < rsv_evict:
                self.error(f"slice {s} memory-update write took the eviction reserve")
            if free == rsv_evict:
                self.limit_hits["mu"] += 1
        else:
            if free < rsv_evict + rsv_mu:
                self.error(f"slice {s} normal request took a reserved tracker")
            if free == rsv_evict + rsv_mu:
                self.limit_hits["normal"] += 1
            if ports[req.port] > self.tracker["quota"]:
                self.error(f"slice {s} port {req.port} holds {ports[req.port]} trackers "
                           f"over its quota")
            if ports[req.port] == self.tracker["quota"]:
                self.limit_hits["quota"] += 1

    def plan_inputs(self):
        rng = self.rng
        for s in range(NUM_SLICES):
            free = NUM_TRK - len(self.trk_busy[s]) - (1 if self.expect_alloc[s] else 0)
            room = free >= 1
            self.can_normal[s] = int(room and rng.random() < self.open_share)
            self.can_mu[s] = int(room and rng.random() < self.mu_share)
            for p in range(NUM_PORTS):
                self.port_ok[s][p] = int(rng.random() < self.quota_share)
            self.lbw_ready[s] = int(rng.random() < self.lbw_share)
            idle = [t for t in range(NUM_TRK) if t not in self.trk_busy[s]]
            if idle:
                self.trk_offer[s] = rng.choice(idle)
            if self.tracker is not None:
                self.plan_tracker(s)
        for i in range(NUM_SOURCES):
            if self.current[i] is None and self.generating and rng.random() < self.issue_share:
                self.current[i] = self.new_request(i)
                if self.current[i] is not None:
                    self.current[i].start = self.cycle

    def drive(self):
        dut = self.dut
        ar_valid = aw_valid = 0
        ar_words = [0] * NUM_PORTS
        aw_words = [0] * NUM_PORTS
        for i, req in enumerate(self.current):
            if req is None:
                continue
            if i % 2 == 0:
                ar_valid |= 1 << (i // 2)
                ar_words[i // 2] = req.word
            else:
                aw_valid |= 1 << (i // 2)
                aw_words[i // 2] = req.word
        dut.i_ar_valid.value = ar_valid
        dut.i_ar_req.value = pack_array(REQ.width, ar_words)
        dut.i_aw_valid.value = aw_valid
        dut.i_aw_req.value = pack_array(REQ.width, aw_words)
        # Give every kind of allocation in flight the same check, as the model has one
        dut.i_can_alloc_normal.value = pack_array(ALLOC_KINDS, [
            all_kinds(self.can_normal[s]) for s in range(NUM_SLICES)
        ])
        dut.i_can_alloc_mu.value = pack_array(ALLOC_KINDS, [
            all_kinds(self.can_mu[s]) for s in range(NUM_SLICES)
        ])
        port_ok = pack_array(NUM_PORTS, [
            pack_array(1, self.port_ok[s]) for s in range(NUM_SLICES)
        ])
        dut.i_port_ok.value = port_ok
        dut.i_port_next_ok.value = port_ok
        dut.i_alloc_idx.value = pack_array(6, self.trk_offer)
        dut.i_qos_weight.value = pack_array(4, self.weights)
        dut.i_qos_age.value = self.qos_age
        dut.i_lbw_ready.value = self.lbw_ready[0] | (self.lbw_ready[1] << 1)
        # Write buffer read data for last cycle's reads, noise otherwise
        data = []
        strb = []
        for p in range(NUM_PORTS):
            pending = self.wbuf_rd_pending[p]
            if pending is None:
                data.append(self.rng.getrandbits(DATA_W))
                strb.append(self.rng.getrandbits(STRB_W))
            else:
                line, beat = pending
                content = self.wbuf_data[p][line]
                if content is None:
                    data.append(0)
                    strb.append(0)
                else:
                    data.append(content[beat][0])
                    strb.append(content[beat][1])
        dut.i_wbuf_rd_data.value = pack_array(DATA_W, data)
        dut.i_wbuf_rd_strb.value = pack_array(STRB_W, strb)

    # Checks
    def eligible(self, req):
        s = req.slice
        class_ok = self.can_mu[s] if req.mem_update else self.can_normal[s]
        room = (not req.moves) or self.reserved[s] < MOVE_DEPTH
        # Memory-update writes are not held by the quota, so the reserved trackers stay reachable
        quota_ok = req.mem_update or self.port_ok[s][req.port]
        return bool(class_ok and quota_ok and room)

    def aged(self, req):
        return self.cycle - req.start >= self.qos_age

    def check_priority(self, s, req):
        """The grant must be aged if any eligible request is, else of the highest class."""
        rivals = [r for r in self.current
                  if r is not None and r.slice == s and self.eligible(r)]
        if any(self.aged(r) for r in rivals):
            if not self.aged(req):
                self.error(f"source {req.source} granted ahead of an aged request")
            self.aged_grants += 1
            return
        top = max(qos_class(r.qos) for r in rivals)
        if len({qos_class(r.qos) for r in rivals}) > 1:
            self.contested += 1
        if qos_class(req.qos) != top:
            self.error(f"source {req.source} of class {qos_class(req.qos)} granted while "
                       f"class {top} was eligible")

    def observe(self):
        dut = self.dut
        ar_ready = int(dut.o_ar_ready.value)
        aw_ready = int(dut.o_aw_ready.value)
        alloc_valid = int(dut.o_alloc_valid.value)
        alloc_req = int(dut.o_alloc_req.value)
        rd_valid = int(dut.o_wbuf_rd_valid.value)
        rd_line = int(dut.o_wbuf_rd_line.value)
        rd_beat = int(dut.o_wbuf_rd_beat.value)
        free_valid = int(dut.o_wbuf_free_valid.value)
        free_line = int(dut.o_wbuf_free_line.value)
        lbw_valid = int(dut.o_lbw_valid.value)
        lbw = int(dut.o_lbw.value)
        done_valid = int(dut.o_wdata_done_valid.value)
        done_trk = int(dut.o_wdata_done_trk.value)

        # Allocation one cycle after the grant
        for s in range(NUM_SLICES):
            expect = self.expect_alloc[s]
            valid = (alloc_valid >> s) & 1
            if expect is None:
                if valid:
                    self.error(f"slice {s} allocation without a grant")
                continue
            if not valid:
                self.error(f"slice {s} missed the allocation of request {expect.serial}")
            elif field(alloc_req, REQ.width, s) != expect.word:
                self.error(f"slice {s} allocated {REQ.unpack(field(alloc_req, REQ.width, s))}, "
                           f"expected request {expect.serial}")
            else:
                trk = self.trk_offer[s]
                if trk in self.trk_busy[s]:
                    self.error(f"testbench offered busy tracker {trk}")
                busy = self.tracker["busy"] if self.tracker else (4, 40)
                self.trk_busy[s][trk] = [expect, self.cycle + self.rng.randint(*busy)]
                if expect.moves:
                    move = Move(expect, trk)
                    self.moves[(s, trk)] = move
                    self.move_by_line[(expect.port, expect.line)] = (s, move)
            self.expect_alloc[s] = None
            if self.tracker is not None and valid:
                self.check_limits(s, expect)

        # Grants seen as ready
        slice_grants = [[] for _ in range(NUM_SLICES)]
        for i in range(NUM_SOURCES):
            ready = ((aw_ready if i % 2 else ar_ready) >> (i // 2)) & 1
            req = self.current[i]
            if not ready:
                if req is not None and not self.eligible(req):
                    req.always_eligible = False
                continue
            if req is None:
                self.error(f"source {i} ready without valid")
                continue
            if not self.eligible(req):
                self.error(f"source {i} granted without class, quota or mover room")
            else:
                self.check_priority(req.slice, req)
                if req.mem_update and not self.port_ok[req.slice][req.port]:
                    self.mu_past_quota += 1
            slice_grants[req.slice].append(req)
            wait = self.cycle - req.start
            req.wait = wait
            self.max_wait = max(self.max_wait, wait)
            if req.always_eligible:
                self.bounded_waits += 1
                if wait > self.qos_age + GRANT_SPREAD:
                    self.error(f"source {i} waited {wait} cycles while eligible")
            self.granted.append(req)
            self.current[i] = None
        for s in range(NUM_SLICES):
            if len(slice_grants[s]) > 1:
                self.error(f"slice {s} granted {len(slice_grants[s])} requests in one cycle")
            if slice_grants[s]:
                req = slice_grants[s][0]
                self.expect_alloc[s] = req
                if req.moves:
                    self.reserved[s] += 1
        # A source still waiting records whether it was eligible this cycle
        for req in self.current:
            if req is not None and not self.eligible(req):
                req.always_eligible = False

        # Write buffer reads
        for p in range(NUM_PORTS):
            self.wbuf_rd_pending[p] = None
            if not (rd_valid >> p) & 1:
                continue
            line = field(rd_line, WBUF_W, p)
            beat = field(rd_beat, 2, p)
            entry = self.move_by_line.get((p, line))
            if entry is None:
                self.error(f"port {p} read of line {line}, which has no move")
                continue
            self.wbuf_rd_pending[p] = (line, beat)
            if beat == LINE_BEATS - 1:
                self.reserved[entry[0]] -= 1

        # Line buffer writes
        for s in range(NUM_SLICES):
            if not ((lbw_valid >> s) & 1 and self.lbw_ready[s]):
                continue
            write = LBW.unpack(field(lbw, LBW.width, s))
            move = self.moves.get((s, write["trk"]))
            if move is None or move.done:
                self.error(f"slice {s} line buffer write to tracker {write['trk']} with no move")
                continue
            data, strb = self.wbuf_data[move.req.port][move.req.line][write["beat"]]
            if write["fill"] or write["err"]:
                self.error(f"slice {s} write data with fill {write['fill']} err {write['err']}")
            if write["beat"] in move.written:
                self.error(f"slice {s} tracker {move.trk} beat {write['beat']} written twice")
            if (write["data"], write["strb"]) != (data, strb):
                self.error(f"slice {s} tracker {move.trk} beat {write['beat']} wrong data")
            move.written.add(write["beat"])

        # Completion notices
        for s in range(NUM_SLICES):
            if not (done_valid >> s) & 1:
                continue
            trk = field(done_trk, 6, s)
            move = self.moves.get((s, trk))
            if move is None or move.done:
                self.error(f"slice {s} data done for tracker {trk} with no move")
            elif len(move.written) != LINE_BEATS:
                self.error(f"slice {s} data done for tracker {trk} after {len(move.written)} beats")
            else:
                move.done = True
                self.moves_done += 1
                self.done_cycles[s].append(self.cycle)
                retire = self.cycle + self.rng.randint(1, 20)
                if self.tracker is not None:
                    retire = max(retire, self.trk_busy[s][trk][1])
                self.trk_busy[s][trk][1] = retire

        # Line frees
        for p in range(NUM_PORTS):
            if not (free_valid >> p) & 1:
                continue
            line = field(free_line, WBUF_W, p)
            entry = self.move_by_line.get((p, line))
            if entry is None:
                self.error(f"port {p} free of line {line}, which has no move")
                continue
            s, move = entry
            if len(move.written) != LINE_BEATS:
                self.error(f"port {p} line {line} freed before its four beats were written")
            move.freed = True
            del self.move_by_line[(p, line)]
            self.wbuf_busy[p].discard(line)
            self.wbuf_data[p][line] = None

        # Retire trackers; a write tracker waits for its data
        for s in range(NUM_SLICES):
            for trk, (req, when) in list(self.trk_busy[s].items()):
                move = self.moves.get((s, trk))
                if move is not None and not (move.done and move.freed):
                    continue
                if self.cycle >= when:
                    del self.trk_busy[s][trk]
                    self.moves.pop((s, trk), None)

    def idle(self):
        return (all(r is None for r in self.current) and not self.move_by_line
                and all(e is None for e in self.expect_alloc))

    async def settle(self):
        """Drive the inputs of the next cycle and wait for the outputs to settle."""
        await RisingEdge(self.dut.i_clk)
        self.cycle += 1
        self.plan_inputs()
        self.drive()
        await ReadOnly()

    async def step(self):
        await self.settle()
        self.observe()

    def competing(self, s):
        """Sources whose request competes in slice s this cycle."""
        return {i for i, req in enumerate(self.current)
                if req is not None and req.slice == s and self.eligible(req)}

    async def run(self, cycles, drain=2000):
        for n in range(cycles):
            await self.step()
            if n % 1000 == 0:
                self.dut._log.info("cycle %d: %d granted, %d moves done, %d errors",
                                   self.cycle, len(self.granted), self.moves_done,
                                   len(self.errors))
        self.generating = False
        for _ in range(drain):
            if self.idle():
                break
            await self.step()
        self.dut._log.info("end at cycle %d: %d generated, %d granted, %d moves done, "
                           "longest wait %d, %d waits checked against the bound",
                           self.cycle, self.generated, len(self.granted), self.moves_done,
                           self.max_wait, self.bounded_waits)

    def final_checks(self):
        if not self.idle():
            self.error("traffic did not drain")
        serials = [r.serial for r in self.granted]
        if len(serials) != len(set(serials)):
            self.error("a request was granted twice")
        if len(serials) != self.generated:
            self.error(f"{self.generated} requests generated, {len(serials)} granted")
        for key, move in self.moves.items():
            if not (move.done and move.freed):
                self.error(f"move {key} unfinished")


async def reset(dut, cycles=5, qos_age=0):
    dut.i_rst_n.value = 0
    dut.i_ar_valid.value = 0
    dut.i_aw_valid.value = 0
    dut.i_ar_req.value = 0
    dut.i_aw_req.value = 0
    dut.i_can_alloc_normal.value = 0
    dut.i_can_alloc_mu.value = 0
    dut.i_port_ok.value = 0
    dut.i_port_next_ok.value = 0
    dut.i_alloc_idx.value = 0
    dut.i_lbw_ready.value = 0
    dut.i_wbuf_rd_data.value = 0
    dut.i_wbuf_rd_strb.value = 0
    dut.i_qos_weight.value = 0
    dut.i_qos_age.value = qos_age
    for _ in range(cycles):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


async def start(dut, qos_age=0):
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    await reset(dut, qos_age=qos_age)


def finish(env):
    env.final_checks()
    assert not env.errors, f"{len(env.errors)} errors, first: {env.errors[0]}"


@cocotb.test()
async def random_traffic(dut):
    """All 16 sources with random class, quota and line buffer back-pressure."""
    await start(dut)
    env = ArbEnv(dut, random.Random(11))
    await env.run(6000)
    finish(env)
    assert env.moves_done > 200, "too few write data moves to be meaningful"
    assert env.bounded_waits > 1000, "too few waits checked against the bound"


@cocotb.test()
async def heavy_write_pressure(dut):
    """Mostly writes with a slow line buffer, so move queues fill and block writes."""
    await start(dut)
    env = ArbEnv(dut, random.Random(12), lbw_share=0.3, issue_share=0.8, open_share=0.95,
                 mu_share=0.95, quota_share=0.95)
    await env.run(5000, drain=4000)
    finish(env)
    assert env.moves_done > 200, "too few write data moves to be meaningful"


@cocotb.test()
async def one_slice_fair_share(dut):
    """Sixteen sources without data always request slice 0 and share it in strict rotation."""
    await start(dut)
    types = ({"ReadShared": 4}, {"Evict": 21})
    env = ArbEnv(dut, random.Random(13), open_share=1.0, mu_share=1.0, quota_share=1.0,
                 issue_share=1.0, slice_bias=0, types=types)
    env.generating = True
    order = []
    for _ in range(800):
        before = len(env.granted)
        await env.step()
        order += [r.source for r in env.granted[before:]]
    env.generating = False
    for _ in range(100):
        await env.step()
    finish(env)
    # Each window of 16 grants must name every source once
    start_at = 32
    windows = 0
    for first in range(start_at, len(order) - NUM_SOURCES, NUM_SOURCES):
        window = order[first:first + NUM_SOURCES]
        windows += 1
        assert sorted(window) == list(range(NUM_SOURCES)), f"unfair window {window}"
    dut._log.info("%d windows of 16 grants checked", windows)
    assert windows > 40


class RoundRobinModel:
    """Pick within one class of one slice, with credits and a pointer past the last grant."""

    def __init__(self):
        # No queue holds credit before the first round
        self.credit = [0] * NUM_SOURCES
        self.last = None

    def pick(self, competing):
        first = 0 if self.last is None else self.last + 1
        ranked = [(first + k) % NUM_SOURCES for k in range(NUM_SOURCES)]
        ranked = [q for q in ranked if q in competing]
        with_credit = [q for q in ranked if self.credit[q]]
        return with_credit[0] if with_credit else ranked[0]

    def grant(self, queue, weights):
        """Spend a credit, or start a new round when the queue has none."""
        reload = self.credit[queue] == 0
        if reload:
            self.credit = [max(weights[q // 2], 1) for q in range(NUM_SOURCES)]
        self.credit[queue] -= 1
        self.last = queue
        return reload


@cocotb.test()
async def round_robin_order(dut):
    """Within one class every grant goes to the next competing queue after the last grant."""
    # Keep QOS_AGE at its maximum. An aged request goes by arrival order and bypasses the
    # credits and the pointer, and QOS_AGE = 0 makes every request aged.
    await start(dut, qos_age=QOS_AGE_MAX)
    types = ({"ReadShared": 4}, {"Evict": 21})
    env = ArbEnv(dut, random.Random(25), open_share=0.9, mu_share=1.0, quota_share=0.7,
                 issue_share=1.0, slice_bias=0, types=types, qos_age=QOS_AGE_MAX,
                 weights=[3, 1, 0, 2, 4, 1, 2, 3], qos=lambda source, rng: 6)
    model = RoundRobinModel()
    checked = rotated = reloads = 0
    for n in range(3000):
        # Change the weights, which take effect at the next round
        if n == 1500:
            env.weights = [1, 4, 2, 0, 3, 2, 1, 5]

        # Take the competing queues before the grant retires its request
        await env.settle()
        competing = env.competing(0)
        before = len(env.granted)
        env.observe()
        seen = [req.source for req in env.granted[before:]]
        if not competing:
            continue
        # Check every grant but the first, because the pointer after reset is not specified
        expected = model.pick(competing)
        if model.last is not None:
            checked += 1
            if seen != [expected]:
                env.error(f"granted {seen} of competing {sorted(competing)}, expected "
                          f"{expected} after {model.last} with credits {model.credit}")
            lowest = min([q for q in competing if model.credit[q]] or competing)
            rotated += expected != lowest
        if len(seen) == 1:
            reloads += model.grant(seen[0], env.weights)
        if n % 1000 == 0:
            dut._log.info("cycle %d: %d grants checked against the model", env.cycle, checked)
    env.generating = False
    for _ in range(100):
        await env.step()
    finish(env)
    dut._log.info("%d grants checked, %d not to the lowest candidate, %d rounds", checked,
                  rotated, reloads)
    assert checked > 2000, "too few grants checked"
    assert rotated > 300, "too few grants where the pointer decided"
    assert reloads > 40, "too few rounds"


@cocotb.test()
async def mover_throughput(dut):
    """Back-to-back writes into one slice move one line every four cycles."""
    await start(dut)
    types = ({"ReadNoSnoop": 0}, {"WriteNoSnoop": 16})
    env = ArbEnv(dut, random.Random(16), open_share=1.0, mu_share=1.0, quota_share=1.0,
                 lbw_share=1.0, issue_share=1.0, slice_bias=0, types=types)
    for _ in range(600):
        await env.step()
    env.generating = False
    for _ in range(200):
        await env.step()
    finish(env)
    lines = sum(1 for c in env.done_cycles[0] if 100 <= c < 500)
    dut._log.info("%d lines moved into slice 0 in 400 cycles", lines)
    assert lines >= 95, f"only {lines} lines moved in 400 cycles"


@cocotb.test()
async def reset_mid_traffic(dut):
    """A reset in mid-traffic leaves every output idle, and traffic runs again after it."""
    await start(dut)
    env = ArbEnv(dut, random.Random(14))
    for _ in range(700):
        await env.step()
    await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    dut.i_ar_valid.value = 0
    dut.i_aw_valid.value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    await ReadOnly()
    quiet = {
        "o_alloc_valid": int(dut.o_alloc_valid.value),
        "o_wbuf_rd_valid": int(dut.o_wbuf_rd_valid.value),
        "o_wbuf_free_valid": int(dut.o_wbuf_free_valid.value),
        "o_lbw_valid": int(dut.o_lbw_valid.value),
        "o_wdata_done_valid": int(dut.o_wdata_done_valid.value),
        "o_ar_ready": int(dut.o_ar_ready.value),
        "o_aw_ready": int(dut.o_aw_ready.value),
    }
    dut._log.info("outputs in reset: %s", quiet)
    assert all(v == 0 for v in quiet.values()), f"outputs active in reset: {quiet}"
    await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    env = ArbEnv(dut, random.Random(15), issue_share=1.0, open_share=1.0, quota_share=1.0)
    await env.step()
    first = len(env.granted)
    dut._log.info("%d requests granted in the first cycle after reset", first)
    assert first == NUM_SLICES, "each slice must grant in the first cycle after reset"
    env.issue_share, env.open_share, env.quota_share = 0.5, 0.85, 0.85
    await env.run(2000)
    finish(env)


def random_qos(source, rng):
    return rng.randrange(16)


@cocotb.test()
async def class_priority(dut):
    """Random AxQOS: every grant is aged, or of the highest class among the eligible requests."""
    await start(dut, qos_age=24)
    rng = random.Random(21)
    weights = [rng.randrange(16) for _ in range(NUM_PORTS)]
    env = ArbEnv(dut, rng, qos_age=24, weights=weights, qos=random_qos, issue_share=0.7)
    await env.run(6000)
    finish(env)
    dut._log.info("weights %s: %d grants decided by class, %d by age", weights, env.contested,
                  env.aged_grants)
    assert env.contested > 500, "too few grants with several classes eligible"
    assert env.aged_grants > 50, "too few grants with an aged request eligible"
    assert env.bounded_waits > 1000, "too few waits checked against the bound"


@cocotb.test()
async def weighted_shares(dut):
    """Sixteen saturating sources of one class share slice 0 in proportion to their weights."""
    await start(dut, qos_age=QOS_AGE_MAX)
    weights = [1, 2, 3, 4, 0, 6, 7, 15]
    effective = [w or 1 for w in weights]
    types = ({"ReadShared": 4}, {"Evict": 21})
    env = ArbEnv(dut, random.Random(22), open_share=1.0, mu_share=1.0, quota_share=1.0,
                 issue_share=1.0, slice_bias=0, types=types, qos_age=QOS_AGE_MAX,
                 weights=weights, qos=lambda source, rng: 9)
    counts = Counter()
    for n in range(5200):
        before = len(env.granted)
        await env.step()
        if n >= 200:
            counts.update(r.source for r in env.granted[before:])
        if n % 1000 == 0:
            dut._log.info("cycle %d: %d granted", env.cycle, len(env.granted))
    env.generating = False
    for _ in range(100):
        await env.step()
    finish(env)
    total = sum(counts.values())
    per_round = 2 * sum(effective)
    for i in range(NUM_SOURCES):
        weight = effective[i // 2]
        expected = total * weight / per_round
        dut._log.info("source %2d weight %2d: %4d grants, %.1f expected", i, weight, counts[i],
                      expected)
        assert abs(counts[i] - expected) <= weight + 1, \
            f"source {i}: {counts[i]} grants, expected {expected:.1f}"
    assert total > 4900, f"only {total} grants in 5000 cycles"


@cocotb.test()
async def age_limit_bound(dut):
    """Fifteen class 3 sources saturate slice 0, and a class 0 source is served by age alone."""
    age = 40
    await start(dut, qos_age=age)
    low = NUM_SOURCES - 1
    types = ({"ReadShared": 4}, {"Evict": 21})
    env = ArbEnv(dut, random.Random(23), open_share=1.0, mu_share=1.0, quota_share=1.0,
                 issue_share=1.0, slice_bias=0, types=types, qos_age=age,
                 qos=lambda source, rng: 0 if source == low else 15)
    await env.run(4000, drain=0)
    waits = [r.wait for r in env.granted if r.source == low]
    env.generating = False
    for _ in range(200):
        await env.step()
    finish(env)
    high = max(r.wait for r in env.granted if r.source != low)
    dut._log.info("low source granted %d times, waits %d to %d, bound %d; high sources wait "
                  "at most %d", len(waits), min(waits), max(waits), age + GRANT_SPREAD, high)
    assert len(waits) > 4000 // (age + GRANT_SPREAD + 1) - 2, "low source starved"
    assert min(waits) >= age, "low source granted ahead of class 3 before it aged"
    assert max(waits) <= age + GRANT_SPREAD, "low source waited past the bound"


@cocotb.test()
async def tracker_limits(dut):
    """A tracker model with real counts: grants never take a reserve or pass the quota."""
    await start(dut)
    tracker = {"quota": 6, "busy": (60, 400), "evict_rate": 0.04}
    writes = {"WriteNoSnoop": 16, "WriteClean": 19, "WriteBack": 20, "WriteEvict": 22}
    env = ArbEnv(dut, random.Random(24), issue_share=0.9, lbw_share=1.0, tracker=tracker,
                 types=(READ_TYPES, writes))
    await env.run(10000, drain=3000)
    finish(env)
    dut._log.info("%d allocations checked, at the limit: %s, %d memory-update writes past a "
                  "full quota", env.limit_checks, dict(env.limit_hits), env.mu_past_quota)
    assert env.limit_checks > 1000
    assert env.mu_past_quota > 20, "too few memory-update writes met a full quota"
    assert all(env.limit_hits[k] > 20 for k in ("normal", "mu", "quota")), \
        "the limits were not reached often enough to be tested"


async def run_openings(dut, qos_age, words, always, opening_eligible, open_inputs, cycles=2000):
    """Drive fixed requests and check the aged wait of those that compete only at openings.

    Sources in opening_eligible compete only in the cycles where open_inputs marks an
    opening. A waiting request that is aged and competes may be passed over at most
    GRANT_SPREAD times, because only older aged requests can go ahead of it.
    """
    await reset(dut, qos_age=qos_age)
    ar_words = [0] * NUM_PORTS
    aw_words = [0] * NUM_PORTS
    ar_valid = aw_valid = 0
    for source, word in words.items():
        if source % 2 == 0:
            ar_words[source // 2] = word
            ar_valid |= 1 << (source // 2)
        else:
            aw_words[source // 2] = word
            aw_valid |= 1 << (source // 2)
    dut.i_ar_req.value = pack_array(REQ.width, ar_words)
    dut.i_aw_req.value = pack_array(REQ.width, aw_words)
    dut.i_ar_valid.value = ar_valid
    dut.i_aw_valid.value = aw_valid
    dut.i_lbw_ready.value = 0b11
    grants = Counter()
    start_at = {source: 0 for source in words}
    passed = {source: 0 for source in words}
    worst = 0
    openings = 0
    errors = []
    for cycle in range(cycles):
        opening = cycle % 20 == 10
        openings += opening
        open_inputs(dut, opening)
        await ReadOnly()
        ready = [(int(dut.o_ar_ready.value) >> (i // 2)) & 1 if i % 2 == 0 else
                 (int(dut.o_aw_ready.value) >> (i // 2)) & 1 for i in range(NUM_SOURCES)]
        for source in words:
            if ready[source]:
                grants[source] += 1
                start_at[source] = cycle + 1
                passed[source] = 0
                continue
            if source not in always and not (source in opening_eligible and opening):
                continue
            if cycle - start_at[source] >= qos_age:
                passed[source] += 1
                worst = max(worst, passed[source])
                if passed[source] > GRANT_SPREAD and len(errors) < 5:
                    errors.append(f"cycle {cycle}: source {source} aged and passed over "
                                  f"{passed[source]} times")
        await RisingEdge(dut.i_clk)
        await Timer(1, unit="ps")
    dut._log.info("QOS_AGE %d, %d openings: grants %s, at most %d aged passes", qos_age,
                  openings, dict(sorted(grants.items())), worst)
    return grants, errors


@cocotb.test()
async def opening_wait_bound(dut):
    """Requests that compete only at quota or tracker openings are still served by age."""
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    slice0 = 0x1000 << 7
    ar = {0: 0, 6: 0, 8: 0}

    # Quota openings of port 0, with port 3 reading in every cycle
    words = {
        0: REQ.pack(txn=0, addr=slice0, port=0),
        1: REQ.pack(txn=EVICT, addr=slice0, port=0),
        6: REQ.pack(txn=0, addr=slice0, port=3),
    }

    def quota_opening(dut, opening):
        dut.i_can_alloc_normal.value = ALL_KINDS_BOTH_SLICES
        dut.i_can_alloc_mu.value = ALL_KINDS_BOTH_SLICES
        dut.i_port_ok.value = (0xFF << 8) | (0xFF if opening else 0xFE)
        dut.i_port_next_ok.value = (0xFF << 8) | (0xFF if opening else 0xFE)

    failures = []
    for age in (0, 16):
        grants, errors = await run_openings(dut, age, words, {6}, {0, 1}, quota_opening)
        failures += errors
        if grants[1] < 45:
            failures.append(f"QOS_AGE {age}: AW of port 0 granted {grants[1]} times")

    # Tracker openings for normal requests, with a memory-update write in between
    words = {i: REQ.pack(txn=0, addr=slice0, port=i // 2) for i in ar}
    words[3] = REQ.pack(txn=20, addr=slice0, port=1, full_line=1)

    def class_opening(dut, opening):
        dut.i_can_alloc_normal.value = (all_kinds(1) << ALLOC_KINDS) | all_kinds(opening)
        dut.i_can_alloc_mu.value = ALL_KINDS_BOTH_SLICES
        dut.i_port_ok.value = 0xFFFF
        dut.i_port_next_ok.value = 0xFFFF

    for age in (0, 16):
        grants, errors = await run_openings(dut, age, words, set(), set(ar), class_opening)
        failures += errors
        for source in ar:
            if grants[source] < 30:
                failures.append(f"QOS_AGE {age}: source {source} granted {grants[source]} "
                                f"times at tracker openings")
    for text in failures:
        dut._log.error("%s", text)
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"


async def count_select_grants(dut, source, word, normal, mu, port_ok, port_next_ok, cycles=60):
    """Hold one request of slice 0 and return the cycles in which it was granted."""
    await reset(dut)
    ar_words = [0] * NUM_PORTS
    aw_words = [0] * NUM_PORTS
    (ar_words if source % 2 == 0 else aw_words)[source // 2] = word
    dut.i_ar_req.value = pack_array(REQ.width, ar_words)
    dut.i_aw_req.value = pack_array(REQ.width, aw_words)
    dut.i_ar_valid.value = (1 << (source // 2)) if source % 2 == 0 else 0
    dut.i_aw_valid.value = (1 << (source // 2)) if source % 2 == 1 else 0
    dut.i_lbw_ready.value = 0b11
    dut.i_can_alloc_normal.value = (all_kinds(1) << ALLOC_KINDS) | normal
    dut.i_can_alloc_mu.value = (all_kinds(1) << ALLOC_KINDS) | mu
    dut.i_port_ok.value = (0xFF << NUM_PORTS) | port_ok
    dut.i_port_next_ok.value = (0xFF << NUM_PORTS) | port_next_ok
    granted = []
    for cycle in range(cycles):
        await ReadOnly()
        ready = dut.o_ar_ready.value if source % 2 == 0 else dut.o_aw_ready.value
        if int(ready) >> (source // 2) & 1:
            granted.append(cycle)
        await RisingEdge(dut.i_clk)
        await Timer(1, unit="ps")
    return granted


@cocotb.test()
async def check_select_by_allocation(dut):
    """The tracker check of the allocation kind in flight decides the next grant."""
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    slice0 = 0x1000 << 7
    normal = REQ.pack(txn=0, addr=slice0, port=4)
    update = REQ.pack(txn=20, addr=slice0, port=0, full_line=1)
    none_bit = 1 << ALLOC_NONE
    normal_bit = 1 << ALLOC_NORMAL
    mu_bit = 1 << ALLOC_MU
    failures = []

    # Each case: source, request, normal and mu checks, quota now and with one more
    cases = {
        "normal room only when idle": (8, normal, none_bit, 0, 0xFF, 0xFF, "alternate"),
        "normal room only after a normal": (8, normal, normal_bit, 0, 0xFF, 0xFF, "never"),
        "normal room only after an update": (8, normal, none_bit | mu_bit, 0, 0xFF, 0xFF,
                                             "alternate"),
        "quota room only when idle": (8, normal, all_kinds(1), 0, 0xFF, 0x00, "alternate"),
        "quota room only after a normal": (8, normal, all_kinds(1), 0, 0x00, 0xFF, "never"),
        "update room only when idle": (1, update, 0, none_bit, 0x00, 0x00, "alternate"),
        "update room after an update": (1, update, 0, none_bit | mu_bit, 0x00, 0x00, "some"),
        "update room only after a normal": (1, update, 0, normal_bit, 0x00, 0x00, "never"),
    }
    for name, (source, word, normal_check, mu_check, port_ok, port_next_ok,
               expected) in cases.items():
        granted = await count_select_grants(dut, source, word, normal_check, mu_check,
                                            port_ok, port_next_ok)
        back_to_back = any(b - a == 1 for a, b in zip(granted, granted[1:]))
        dut._log.info("%s: %d grants, back to back %s", name, len(granted), back_to_back)
        if expected == "never" and granted:
            failures.append(f"{name}: granted in cycles {granted[:4]}")
        if expected == "alternate" and (back_to_back or len(granted) < 10):
            failures.append(f"{name}: {len(granted)} grants, back to back {back_to_back}")
        if expected == "some" and not back_to_back:
            failures.append(f"{name}: no grant right after an update")
    for text in failures:
        dut._log.error("%s", text)
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"
