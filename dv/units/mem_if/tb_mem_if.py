"""Unit testbench of the memory interface with AxiRam or a reordering memory model."""

import itertools
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly
from cocotbext.axi import AxiBus, AxiRam

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
from zci_packing import Packed  # noqa: E402

NUM_TRK = 64
LINE_BEATS = 4
LINE_BYTES = 64
BEAT_BYTES = 16
DATA_W = 128
FULL_STRB = (1 << BEAT_BYTES) - 1

RAM_LINES = 256

AXI_SIGNALS = [
    "arvalid", "arready", "arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache",
    "arprot", "arqos", "rvalid", "rready", "rid", "rdata", "rresp", "rlast",
    "awvalid", "awready", "awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache",
    "awprot", "awqos", "wvalid", "wready", "wdata", "wstrb", "wlast",
    "bvalid", "bready", "bid", "bresp",
]


MEM_REQ = Packed(("trk", 6), ("line", 34), ("prot", 3))
RBEAT = Packed(("trk", 6), ("beat", 2), ("last", 1), ("err", 1))
MEM_B = Packed(("trk", 6), ("err", 1))
LBW = Packed(("trk", 6), ("beat", 2), ("data", DATA_W), ("strb", BEAT_BYTES), ("fill", 1), ("err", 1))
LBR = Packed(("trk", 6), ("beat", 2))


class AxiPorts:
    """Presents the i_/o_ AXI ports of the unit under one prefix for cocotbext-axi."""

    def __init__(self, dut):
        self._log = dut._log
        self._name = dut._name
        for name in AXI_SIGNALS:
            handle = getattr(dut, f"o_{name}", None)
            if handle is None:
                handle = getattr(dut, f"i_{name}")
            setattr(self, f"mem_{name}", handle)


def pause(rate, seed):
    """Endless pause pattern that stalls a channel in about rate of the cycles."""
    rng = random.Random(seed)
    return itertools.cycle([rng.random() < rate for _ in range(997)])


def beats_of(line_bytes):
    return [int.from_bytes(line_bytes[b * BEAT_BYTES:(b + 1) * BEAT_BYTES], "little")
            for b in range(LINE_BEATS)]


class ReorderMemory:
    """AXI slave that interleaves R beats of different IDs and returns random errors.

    A read error is drawn for each beat, so an error can follow good beats of
    the same burst.
    """

    def __init__(self, bench, ready_rate, error_rate, beat_error_rate=0.0):
        self.bench = bench
        self.ready_rate = ready_rate
        self.error_rate = error_rate
        self.beat_error_rate = beat_error_rate
        self.store = {}
        self.reads = {}
        self.r_hold = None
        self.aw = deque()
        self.w = deque()
        self.b = deque()
        self.b_hold = None
        self.errors = set()

    def line(self, line):
        return self.store.setdefault(line, bytes(random.getrandbits(8) for _ in range(LINE_BYTES)))

    def drive(self):
        dut = self.bench.dut
        dut.i_arready.value = int(random.random() < self.ready_rate)
        dut.i_awready.value = int(random.random() < self.ready_rate)
        dut.i_wready.value = int(random.random() < self.ready_rate)
        if self.r_hold is None and self.reads and random.random() < self.ready_rate:
            rid = random.choice(list(self.reads))
            line, beat, errs = self.reads[rid]
            err = errs[beat]
            data = 0 if err else beats_of(self.line(line))[beat]
            self.r_hold = (rid, beat, data, err)
        if self.r_hold is not None:
            rid, beat, data, err = self.r_hold
            dut.i_rvalid.value = 1
            dut.i_rid.value = rid
            dut.i_rdata.value = data
            dut.i_rresp.value = 2 if err else 0
            dut.i_rlast.value = int(beat == LINE_BEATS - 1)
        else:
            dut.i_rvalid.value = 0
            dut.i_rdata.value = random.getrandbits(DATA_W)
        if self.b_hold is None and self.b:
            self.b_hold = self.b.popleft()
        if self.b_hold is not None:
            dut.i_bvalid.value = 1
            dut.i_bid.value = self.b_hold[0]
            dut.i_bresp.value = 2 if self.b_hold[1] else 0
        else:
            dut.i_bvalid.value = 0

    def sample(self, ar, aw, w, r_hs, b_hs):
        if ar is not None:
            whole = random.random() < self.error_rate
            errs = [whole or random.random() < self.beat_error_rate for _ in range(LINE_BEATS)]
            self.reads[ar["id"]] = (ar["addr"] >> 6, 0, errs)
            for beat, err in enumerate(errs):
                if err:
                    self.errors.add(("r", ar["id"], beat))
        if r_hs:
            rid, beat, _, _ = self.r_hold
            line, _, errs = self.reads[rid]
            if beat == LINE_BEATS - 1:
                del self.reads[rid]
            else:
                self.reads[rid] = (line, beat + 1, errs)
            self.r_hold = None
        if aw is not None:
            self.aw.append(aw)
        if w is not None:
            self.w.append(w)
        while self.aw and len(self.w) >= LINE_BEATS:
            aw = self.aw.popleft()
            beats = [self.w.popleft() for _ in range(LINE_BEATS)]
            err = random.random() < self.error_rate
            if err:
                self.errors.add(("w", aw["id"]))
            else:
                line = aw["addr"] >> 6
                self.store[line] = merge(self.line(line), [d for d, _ in beats], [s for _, s in beats])
            self.b.append((aw["id"], err))
        if b_hs:
            self.b_hold = None


def merge(old, data, strb):
    out = bytearray(old)
    for b in range(LINE_BEATS):
        raw = data[b].to_bytes(BEAT_BYTES, "little")
        for i in range(BEAT_BYTES):
            if (strb[b] >> i) & 1:
                out[b * BEAT_BYTES + i] = raw[i]
    return bytes(out)


class MemBench:
    def __init__(self, dut, rd_rate=0.5, wr_rate=0.3, lbw_ready_rate=0.7, lbr_ready_rate=0.7,
                 memory=None):
        self.dut = dut
        self.rd_rate = rd_rate
        self.wr_rate = wr_rate
        self.lbw_ready_rate = lbw_ready_rate
        self.lbr_ready_rate = lbr_ready_rate
        self.memory = memory
        self.ram = None
        self.cycle = 0
        self.errors = []
        self.generate = True
        self.script = deque()
        self.pending = {"rd": None, "wr": None}
        self.reads = {}
        self.writes = {}
        self.lbuf = {}
        self.model = {}
        self.lbr_return = None
        self.accept_cycle = {}
        self.ar_cycles = []
        self.r_cycles = []
        self.rbeat_cycles = []
        self.lbw_blocked = False
        self.done_reads = 0
        self.done_writes = 0
        self.error_reads = 0
        self.error_beats = 0
        self.late_errors = 0
        self.error_writes = 0

    def fail(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(f"cycle {self.cycle}: {text}")
        self.errors.append(text)

    def attach_ram(self, stall):
        self.ram = AxiRam(AxiBus.from_prefix(AxiPorts(self.dut), "mem"), self.dut.i_clk,
                          self.dut.i_rst_n, reset_active_level=False, size=RAM_LINES * LINE_BYTES)
        image = bytes(random.getrandbits(8) for _ in range(RAM_LINES * LINE_BYTES))
        self.ram.write(0, image)
        for line in range(RAM_LINES):
            self.model[line] = image[line * LINE_BYTES:(line + 1) * LINE_BYTES]
        if stall:
            self.ram.write_if.aw_channel.set_pause_generator(pause(stall, 1))
            self.ram.write_if.w_channel.set_pause_generator(pause(stall, 2))
            self.ram.write_if.b_channel.set_pause_generator(pause(stall, 3))
            self.ram.read_if.ar_channel.set_pause_generator(pause(stall, 4))
            self.ram.read_if.r_channel.set_pause_generator(pause(stall, 5))

    def line_image(self, line):
        if self.memory is not None:
            return self.memory.line(line)
        return self.model.get(line)

    def idle_inputs(self):
        dut = self.dut
        dut.i_rd_valid.value = 0
        dut.i_rd.value = 0
        dut.i_wr_valid.value = 0
        dut.i_wr.value = 0
        dut.i_lbw_ready.value = 0
        dut.i_lbr_ready.value = 0
        dut.i_lbr_data.value = 0
        dut.i_lbr_strb.value = 0
        if self.ram is None:
            for name in ("arready", "rvalid", "rid", "rdata", "rresp", "rlast", "awready",
                         "wready", "bvalid", "bid", "bresp"):
                getattr(dut, f"i_{name}").value = 0

    def busy_lines(self):
        lines = {op["line"] for op in list(self.reads.values()) + list(self.writes.values())}
        lines |= {r["line"] for r in self.pending.values() if r is not None}
        return lines

    def free_trk(self):
        used = set(self.reads) | set(self.writes)
        used |= {r["trk"] for r in self.pending.values() if r is not None}
        free = [t for t in range(NUM_TRK) if t not in used]
        return random.choice(free) if free else None

    def free_line(self):
        busy = self.busy_lines()
        for _ in range(20):
            line = random.randrange(RAM_LINES)
            if line not in busy:
                return line
        return None

    def new_request(self, kind, trk=None, line=None):
        trk = self.free_trk() if trk is None else trk
        line = self.free_line() if line is None else line
        if trk is None or line is None:
            return None
        req = {"trk": trk, "line": line, "prot": random.getrandbits(3)}
        if kind == "wr":
            strb = [FULL_STRB] * LINE_BEATS
            if random.random() < 0.5:
                strb = [random.choice([0, FULL_STRB, random.getrandbits(16)]) for _ in range(LINE_BEATS)]
            self.lbuf[trk] = [(random.getrandbits(DATA_W), strb[b]) for b in range(LINE_BEATS)]
        return req

    async def reset(self, cycles=5):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await self.step(wait=False)

    async def step(self, wait=True):
        dut = self.dut
        if wait:
            await FallingEdge(dut.i_clk)
        self.cycle += 1

        # Tracker requests
        for kind, rate in (("rd", self.rd_rate), ("wr", self.wr_rate)):
            if self.pending[kind] is None:
                if self.script and self.script[0][0] <= self.cycle and self.script[0][1] == kind:
                    _, _, trk, line = self.script.popleft()
                    self.pending[kind] = self.new_request(kind, trk, line)
                elif self.generate and random.random() < rate:
                    self.pending[kind] = self.new_request(kind)
        for kind in ("rd", "wr"):
            req = self.pending[kind]
            getattr(dut, f"i_{kind}_valid").value = int(req is not None)
            getattr(dut, f"i_{kind}").value = MEM_REQ.pack(**req) if req else 0

        # Line buffer
        lbw_ready = int(random.random() < self.lbw_ready_rate)
        lbr_ready = int(random.random() < self.lbr_ready_rate)
        dut.i_lbw_ready.value = lbw_ready
        dut.i_lbr_ready.value = lbr_ready
        if self.lbr_return is not None:
            trk, beat = self.lbr_return
            data, strb = self.lbuf[trk][beat]
            dut.i_lbr_data.value = data
            dut.i_lbr_strb.value = strb
        else:
            dut.i_lbr_data.value = random.getrandbits(DATA_W)
            dut.i_lbr_strb.value = random.getrandbits(BEAT_BYTES)
        self.lbr_return = None
        if self.memory is not None:
            self.memory.drive()

        await ReadOnly()
        rd_ready = int(dut.o_rd_ready.value)
        wr_ready = int(dut.o_wr_ready.value)
        lbw_valid = int(dut.o_lbw_valid.value)
        lbr_valid = int(dut.o_lbr_valid.value)
        rbeat_valid = int(dut.o_rbeat_valid.value)
        b_valid = int(dut.o_b_valid.value)
        rready = int(dut.o_rready.value)
        rvalid = int(dut.i_rvalid.value)
        ar = aw = w = None
        if int(dut.o_arvalid.value) and int(dut.i_arready.value):
            ar = self.check_ar("ar")
        if int(dut.o_awvalid.value) and int(dut.i_awready.value):
            aw = self.check_ar("aw")
        if int(dut.o_wvalid.value) and int(dut.i_wready.value):
            w = (int(dut.o_wdata.value), int(dut.o_wstrb.value))
        r_hs = bool(rvalid and rready)
        b_hs = bool(int(dut.i_bvalid.value) and int(dut.o_bready.value))

        # RREADY may drop only after a line buffer write was refused
        if self.cycle > 3 and not rready and not self.lbw_blocked:
            self.fail("RREADY low without a refused line buffer write")
        self.lbw_blocked = bool(lbw_valid and not lbw_ready)
        if r_hs:
            self.r_cycles.append(self.cycle)

        # Read beats into the line buffer
        if lbw_valid and lbw_ready:
            self.on_lbw(LBW.unpack(int(dut.o_lbw.value)), rbeat_valid,
                        RBEAT.unpack(int(dut.o_rbeat.value)))
        elif rbeat_valid:
            self.fail("o_rbeat pulsed without a line buffer write")

        # Write data fetch from the line buffer
        if lbr_valid and lbr_ready:
            ref = LBR.unpack(int(dut.o_lbr.value))
            op = self.writes.get(ref["trk"])
            if op is None:
                self.fail(f"line buffer read of line {ref['trk']} with no write open")
            else:
                if ref["beat"] != op["fetched"] % LINE_BEATS:
                    self.fail(f"trk {ref['trk']}: fetched beat {ref['beat']} out of order")
                op["fetched"] += 1
                self.lbr_return = (ref["trk"], ref["beat"])

        if b_valid:
            self.on_b(MEM_B.unpack(int(dut.o_b.value)))

        # Request handshakes
        for kind, ready in (("rd", rd_ready), ("wr", wr_ready)):
            req = self.pending[kind]
            if req is not None and ready:
                op = dict(req, beat=0, fetched=0, cycle=self.cycle)
                if kind == "rd":
                    image = self.line_image(req["line"])
                    op["err"] = image is None
                    op["data"] = beats_of(image) if image is not None else [0] * LINE_BEATS
                    self.reads[req["trk"]] = op
                else:
                    if self.memory is not None:
                        op["old"] = self.memory.line(req["line"])
                    self.writes[req["trk"]] = op
                self.pending[kind] = None

        if self.memory is not None:
            self.memory.sample(ar, aw, w, r_hs, b_hs)

    def check_ar(self, ch):
        dut = self.dut
        value = {name: int(getattr(dut, f"o_{ch}{name}").value)
                 for name in ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos")}
        ops = self.reads if ch == "ar" else self.writes
        op = ops.get(value["id"])
        if op is None:
            self.fail(f"{ch.upper()} with ID {value['id']} that has no request open")
            return value
        expected = {"addr": op["line"] << 6, "len": 3, "size": 4, "burst": 1, "lock": 0,
                    "cache": 0b0011, "prot": op["prot"], "qos": 0}
        for name, exp in expected.items():
            if value[name] != exp:
                self.fail(f"{ch.upper()} ID {value['id']}: {name} {value[name]:#x}, expected {exp:#x}")
        if op.get("addr_seen"):
            self.fail(f"second {ch.upper()} for ID {value['id']}")
        op["addr_seen"] = True
        if ch == "ar":
            self.ar_cycles.append((op["cycle"], self.cycle))
        return value

    def on_lbw(self, lbw, rbeat_valid, rbeat):
        self.rbeat_cycles.append(self.cycle)
        op = self.reads.get(lbw["trk"])
        if op is None:
            self.fail(f"line buffer write to line {lbw['trk']} with no read open")
            return
        beat = op["beat"]
        if lbw["beat"] != beat:
            self.fail(f"trk {lbw['trk']}: beat {lbw['beat']} written, expected {beat}")
        if lbw["strb"] != FULL_STRB:
            self.fail(f"trk {lbw['trk']}: line buffer strobes {lbw['strb']:#x}")
        err = op["err"] or (self.memory is not None and ("r", lbw["trk"], beat) in self.memory.errors)
        if not err and lbw["data"] != op["data"][beat]:
            self.fail(f"trk {lbw['trk']} beat {beat}: wrong data")
        if lbw["err"] != int(err) or lbw["fill"]:
            self.fail(f"trk {lbw['trk']} beat {beat}: line buffer error flag {lbw['err']} and fill "
                      f"{lbw['fill']}, expected {int(err)} and 0")
        if err:
            self.error_beats += 1
            if beat and not op.get("beat_err"):
                self.late_errors += 1
            op["beat_err"] = True
        expected = {"trk": lbw["trk"], "beat": beat, "last": int(beat == LINE_BEATS - 1), "err": int(err)}
        if not rbeat_valid or rbeat != expected:
            self.fail(f"o_rbeat {rbeat if rbeat_valid else None}, expected {expected}")
        op["beat"] += 1
        if op["beat"] == LINE_BEATS:
            del self.reads[lbw["trk"]]
            if self.memory is not None:
                for index in range(LINE_BEATS):
                    self.memory.errors.discard(("r", lbw["trk"], index))
            self.done_reads += 1
            self.error_reads += int(bool(op.get("beat_err")))

    def on_b(self, b):
        op = self.writes.pop(b["trk"], None)
        if op is None:
            self.fail(f"B for trk {b['trk']} with no write open")
            return
        if op["fetched"] != LINE_BEATS:
            self.fail(f"B for trk {b['trk']} after {op['fetched']} line buffer reads")
        line = op["line"]
        beats = self.lbuf[b["trk"]]
        if self.ram is not None:
            self.model[line] = merge(self.model[line], [d for d, _ in beats], [s for _, s in beats])
            if self.ram.read(line * LINE_BYTES, LINE_BYTES) != self.model[line]:
                self.fail(f"memory line {line:#x} wrong after the write of trk {b['trk']}")
            if b["err"]:
                self.fail(f"B err for line {line:#x}")
        if self.memory is not None:
            err = ("w", b["trk"]) in self.memory.errors
            self.memory.errors.discard(("w", b["trk"]))
            expected = merge(op["old"], [d for d, _ in beats], [s for _, s in beats])
            if not err and self.memory.line(line) != expected:
                self.fail(f"memory line {line:#x} wrong after the write of trk {b['trk']}")
            if b["err"] != int(err):
                self.fail(f"B err {b['err']}, memory answered {int(err)}")
        self.done_writes += 1
        self.error_writes += b["err"]

    def idle(self):
        return not (self.reads or self.writes or self.script
                    or any(r is not None for r in self.pending.values()))

    async def run(self, cycles, drain=3000):
        for n in range(cycles):
            await self.step()
            if n % 2000 == 1999:
                self.dut._log.info(f"cycle {self.cycle}: {self.done_reads} reads, "
                                   f"{self.done_writes} writes, {len(self.errors)} errors")
        self.generate = False
        for _ in range(drain):
            if self.idle():
                break
            await self.step()
        for _ in range(5):
            await self.step()

    def check(self):
        for trk in self.reads:
            self.fail(f"read of trk {trk} never finished")
        for trk in self.writes:
            self.fail(f"write of trk {trk} never finished")
        self.dut._log.info(f"{self.done_reads} reads ({self.error_reads} with errors), "
                           f"{self.done_writes} writes ({self.error_writes} with errors), "
                           f"{len(self.errors)} errors")
        assert not self.errors, self.errors[0]


async def start(dut, **kwargs):
    bench = MemBench(dut, **kwargs)
    dut.i_rst_n.value = 0
    bench.idle_inputs()
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    return bench


@cocotb.test()
async def axi_ram_random(dut):
    """Random reads and writes against AxiRam with backpressure on every channel."""
    random.seed(21)
    bench = await start(dut)
    bench.attach_ram(stall=0.3)
    await bench.reset()
    await bench.run(8000)
    bench.check()


@cocotb.test()
async def axi_ram_write_stream(dut):
    """Back-to-back writes keep W busy while the next line is fetched."""
    random.seed(22)
    bench = await start(dut, rd_rate=0.0, wr_rate=1.0, lbw_ready_rate=1.0, lbr_ready_rate=1.0)
    bench.attach_ram(stall=0.0)
    await bench.reset()
    w_cycles = 0
    for _ in range(2000):
        await bench.step()
        w_cycles += int(dut.o_wvalid.value) & int(dut.i_wready.value)
    await bench.run(0)
    bench.check()
    dut._log.info(f"W busy {w_cycles} of 2000 cycles")
    assert w_cycles > 1600, f"W busy only {w_cycles} of 2000 cycles"


@cocotb.test()
async def reordered_responses(dut):
    """R beats of different IDs interleaved, random errors and line buffer backpressure."""
    random.seed(23)
    bench = await start(dut, rd_rate=0.7, wr_rate=0.3)
    bench.memory = ReorderMemory(bench, ready_rate=0.7, error_rate=0.1)
    await bench.reset()
    await bench.run(8000)
    bench.check()
    assert bench.error_reads and bench.error_writes, "no memory error was exercised"


@cocotb.test()
async def late_beat_errors(dut):
    """An error on a later beat of a read marks that beat alone in the line buffer."""
    random.seed(26)
    bench = await start(dut, rd_rate=0.7, wr_rate=0.0)
    bench.memory = ReorderMemory(bench, ready_rate=0.8, error_rate=0.0, beat_error_rate=0.15)
    await bench.reset()
    await bench.run(6000)
    bench.check()
    dut._log.info(f"{bench.error_beats} beats with an error, {bench.late_errors} reads whose first "
                  f"error followed a good beat")
    assert bench.late_errors > 20, "too few late beat errors to be meaningful"


@cocotb.test()
async def full_rate_and_latency(dut):
    """One AR per cycle, one R beat per cycle, each a cycle after its handshake."""
    random.seed(24)
    bench = await start(dut, rd_rate=1.0, wr_rate=0.0, lbw_ready_rate=1.0)
    bench.memory = ReorderMemory(bench, ready_rate=1.0, error_rate=0.0)
    await bench.reset()
    await bench.run(3000)
    bench.check()
    late = [(a, h) for a, h in bench.ar_cycles if h != a + 1]
    assert not late, f"ARVALID not in the cycle after the request: {late[:5]}"
    delays = [m - r for r, m in zip(bench.r_cycles, bench.rbeat_cycles)]
    assert len(bench.r_cycles) == len(bench.rbeat_cycles) and set(delays) == {1}, \
        "R beat not in the line buffer one cycle after its handshake"
    span = bench.r_cycles[-1] - bench.r_cycles[0] + 1
    dut._log.info(f"{len(bench.ar_cycles)} AR, {len(bench.r_cycles)} R beats in {span} cycles")
    assert len(bench.r_cycles) > 0.95 * span, "R channel not kept busy"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with reads and writes in flight, then a read in the first cycle after reset."""
    random.seed(25)
    bench = await start(dut)
    bench.memory = ReorderMemory(bench, ready_rate=0.8, error_rate=0.0)
    await bench.reset()
    await bench.run(400, drain=0)
    bench = MemBench(dut, memory=None)
    bench.memory = ReorderMemory(bench, ready_rate=0.8, error_rate=0.0)
    bench.script.append((1, "rd", 5, 17))
    await bench.reset(3)
    assert 5 in bench.reads, "read in the first cycle after reset not taken"
    await bench.run(2000)
    bench.check()
