"""Unit testbench of response return: completion routing and line buffer beat reads."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
from zci_packing import pack_array, field  # noqa: E402

NUM_PORTS = 8
NUM_SLICES = 2
BANKS = 2
READERS = NUM_SLICES * BANKS
NUM_TRK = 64
LINE_BEATS = 4
DATA_W = 128

# Fairness bound: a port waits for at most this many accepted reads of other
# ports on its slice and bank
READ_BOUND = NUM_PORTS

CPL_W = 20
LBR_W = 9
LB_RD_W = 8


def cpl_port(word):
    return word >> (CPL_W - 3)


class BeatRead:
    def __init__(self, slice_, trk, beat, cycle):
        self.slice = slice_
        self.trk = trk
        self.beat = beat
        self.start = cycle
        self.others = 0

    @property
    def word(self):
        return (self.slice << 8) | (self.trk << 2) | self.beat

    @property
    def reader(self):
        return self.slice * BANKS + (self.beat & 1)


class RespEnv:
    """Cycle-based model of the trackers, line buffers and ports around zci_resp."""

    def __init__(self, dut, rng, *, cpl_share=0.5, ready_share=0.7, fill_share=0.3,
                 issue_share=0.6, clear_share=0.05, trk_span=NUM_TRK, slices=(0, 1),
                 beats=tuple(range(LINE_BEATS)), err_share=0.1):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.errors = []
        self.cpl_share = cpl_share
        self.ready_share = ready_share
        self.fill_share = fill_share
        self.issue_share = issue_share
        self.clear_share = clear_share
        self.trk_span = trk_span
        self.slices = slices
        self.beats = beats
        self.err_share = err_share
        self.generating = True
        # Line buffer contents, each beat with its data and error flag
        self.present = [dict() for _ in range(NUM_SLICES)]
        self.lb_ready = [1] * READERS
        self.lb_rd_pending = [None] * READERS
        # Ports
        self.current = [None] * NUM_PORTS
        self.expect_data = [None] * NUM_PORTS
        self.reads_done = 0
        self.order = [[] for _ in range(READERS)]
        self.both_slices = 0
        self.both_banks = 0
        self.errs_returned = 0
        self.max_others = 0
        # Completions
        self.cpl_now = [None] * NUM_SLICES
        self.cpl_expect = [None] * NUM_SLICES
        self.cpls = 0

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        if len(self.errors) <= 20:
            self.dut._log.error("cycle %d: %s", self.cycle, text)

    def requested(self, s, trk):
        return any(r is not None and r.slice == s and r.trk == trk for r in self.current)

    def new_beat(self):
        return (self.rng.getrandbits(DATA_W), int(self.rng.random() < self.err_share))

    def plan_inputs(self):
        rng = self.rng
        for r in range(READERS):
            self.lb_ready[r] = int(rng.random() < self.ready_share)
        for s in range(NUM_SLICES):
            self.cpl_now[s] = None
            if self.generating and rng.random() < self.cpl_share:
                self.cpl_now[s] = rng.getrandbits(CPL_W)
            # Fill beats
            if rng.random() < self.fill_share:
                key = (rng.randrange(self.trk_span), rng.randrange(LINE_BEATS))
                self.present[s].setdefault(key, self.new_beat())
            # Clear a line nobody is reading, as a tracker retiring
            if rng.random() < self.clear_share:
                trk = rng.randrange(self.trk_span)
                if not self.requested(s, trk) and all(
                        p is None or p[0] != (s, trk) for p in self.lb_rd_pending):
                    for beat in range(LINE_BEATS):
                        self.present[s].pop((trk, beat), None)
        # A port asks only for a beat it has seen present
        for p in range(NUM_PORTS):
            if self.current[p] is None and self.generating and rng.random() < self.issue_share:
                s = rng.choice(self.slices)
                keys = [key for key in self.present[s] if key[1] in self.beats]
                if keys:
                    trk, beat = rng.choice(keys)
                    self.current[p] = BeatRead(s, trk, beat, self.cycle)

    def drive(self):
        dut = self.dut
        cpl_valid = 0
        cpl_words = [0] * NUM_SLICES
        for s, word in enumerate(self.cpl_now):
            if word is not None:
                cpl_valid |= 1 << s
                cpl_words[s] = word
        dut.i_cpl_valid.value = cpl_valid
        dut.i_cpl.value = pack_array(CPL_W, cpl_words)
        lbr_valid = 0
        lbr_words = [0] * NUM_PORTS
        for p, r in enumerate(self.current):
            if r is not None:
                lbr_valid |= 1 << p
                lbr_words[p] = r.word
        dut.i_lbr_valid.value = lbr_valid
        dut.i_lbr.value = pack_array(LBR_W, lbr_words)
        dut.i_lb_rd_ready.value = pack_array(1, self.lb_ready)
        data = []
        errs = []
        for r in range(READERS):
            pending = self.lb_rd_pending[r]
            data.append(self.rng.getrandbits(DATA_W) if pending is None else pending[1][0])
            errs.append(self.rng.getrandbits(1) if pending is None else pending[1][1])
        dut.i_lb_rd_data.value = pack_array(DATA_W, data)
        dut.i_lb_rd_err.value = pack_array(1, errs)

    def observe(self):
        dut = self.dut
        if int(dut.o_cpl_ready.value) != (1 << NUM_SLICES) - 1:
            self.error("completion ready low")
        port_cpl_valid = int(dut.o_port_cpl_valid.value)
        port_cpl = int(dut.o_port_cpl.value)
        lb_rd_valid = int(dut.o_lb_rd_valid.value)
        lb_rd = int(dut.o_lb_rd.value)
        lbr_ready = int(dut.o_lbr_ready.value)
        data_valid = int(dut.o_lbr_data_valid.value)
        data = int(dut.o_lbr_data.value)
        err = int(dut.o_lbr_err.value)

        # Completions one cycle after the tracker's
        for s in range(NUM_SLICES):
            expect = self.cpl_expect[s]
            for p in range(NUM_PORTS):
                bit = (port_cpl_valid >> (p * NUM_SLICES + s)) & 1
                want = int(expect is not None and cpl_port(expect) == p)
                if bit != want:
                    self.error(f"slice {s} completion valid to port {p} is {bit}, expected {want}")
            if expect is not None:
                if field(port_cpl, CPL_W, s) != expect:
                    self.error(f"slice {s} completion payload differs")
                self.cpls += 1
            self.cpl_expect[s] = self.cpl_now[s]

        # Data and error flag for the beats accepted last cycle
        for p in range(NUM_PORTS):
            expect = self.expect_data[p]
            bit = (data_valid >> p) & 1
            if expect is None:
                if bit:
                    self.error(f"port {p} data valid without a read")
                continue
            if not bit:
                self.error(f"port {p} missed its data")
            elif field(data, DATA_W, p) != expect[0]:
                self.error(f"port {p} wrong data")
            elif (err >> p & 1) != expect[1]:
                self.error(f"port {p} error flag {err >> p & 1}, expected {expect[1]}")
            else:
                self.reads_done += 1
                self.errs_returned += expect[1]
            self.expect_data[p] = None

        # Line buffer reads and port readies
        served = [None] * READERS
        for r in range(READERS):
            s = r // BANKS
            self.lb_rd_pending[r] = None
            if not (lb_rd_valid >> r) & 1:
                if any(q is not None and q.reader == r for q in self.current):
                    self.error(f"reader {r} idle while a port asks for it")
                continue
            rd = field(lb_rd, LB_RD_W, r)
            key = (rd >> 2, rd & 3)
            if (key[1] & 1) != r % BANKS:
                self.error(f"reader {r} read beat {key[1]} of the other bank")
            if key not in self.present[s]:
                self.error(f"reader {r} read of beat {key}, which is not present")
                continue
            if self.lb_ready[r]:
                self.lb_rd_pending[r] = ((s, key[0]), self.present[s][key])
                served[r] = key
        for p in range(NUM_PORTS):
            q = self.current[p]
            ready = (lbr_ready >> p) & 1
            if q is None:
                if ready:
                    self.error(f"port {p} ready without a request")
                continue
            if not ready:
                continue
            if served[q.reader] != (q.trk, q.beat):
                self.error(f"port {p} ready but reader {q.reader} read {served[q.reader]}")
                continue
            if q.others > READ_BOUND:
                self.error(f"port {p} waited for {q.others} other reads")
            self.max_others = max(self.max_others, q.others)
            self.expect_data[p] = self.present[q.slice][(q.trk, q.beat)]
            self.order[q.reader].append(p)
            served[q.reader] = ("port", p)
            self.current[p] = None
        for r in range(READERS):
            if served[r] is not None and served[r][0] != "port":
                self.error(f"reader {r} read accepted with no port ready")
        if served[0] is not None or served[1] is not None:
            if served[2] is not None or served[3] is not None:
                self.both_slices += 1
        if any(served[s * BANKS] is not None and served[s * BANKS + 1] is not None for s in range(NUM_SLICES)):
            self.both_banks += 1
        # Count reads of other ports while a request waits
        for q in self.current:
            if q is not None and served[q.reader] is not None:
                q.others += 1

    def idle(self):
        return all(r is None for r in self.current) and all(e is None for e in self.expect_data)

    async def step(self):
        await RisingEdge(self.dut.i_clk)
        self.cycle += 1
        self.plan_inputs()
        self.drive()
        await ReadOnly()
        self.observe()

    async def run(self, cycles, drain=3000):
        for n in range(cycles):
            await self.step()
            if n % 1000 == 0:
                self.dut._log.info("cycle %d: %d beats returned, %d completions, %d errors",
                                   self.cycle, self.reads_done, self.cpls, len(self.errors))
        self.generating = False
        for _ in range(drain):
            if self.idle():
                break
            await self.step()
        self.dut._log.info("end at cycle %d: %d beats returned (%d with an error flag), %d completions, "
                           "%d cycles with both slices serving, %d with both banks of a slice serving, "
                           "most other reads while waiting %d",
                           self.cycle, self.reads_done, self.errs_returned, self.cpls, self.both_slices,
                           self.both_banks, self.max_others)


async def reset(dut, cycles=5):
    dut.i_rst_n.value = 0
    dut.i_cpl_valid.value = 0
    dut.i_cpl.value = 0
    dut.i_lbr_valid.value = 0
    dut.i_lbr.value = 0
    dut.i_lb_rd_ready.value = 0
    dut.i_lb_rd_data.value = 0
    dut.i_lb_rd_err.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


async def start(dut):
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    await reset(dut)


def finish(env):
    if not env.idle():
        env.error("reads did not drain")
    assert not env.errors, f"{len(env.errors)} errors, first: {env.errors[0]}"


@cocotb.test()
async def random_traffic(dut):
    """Random beat reads from all ports to both slices with line buffer back-pressure."""
    await start(dut)
    env = RespEnv(dut, random.Random(21), trk_span=8)
    await env.run(6000)
    finish(env)
    assert env.reads_done > 2000, "too few beats returned to be meaningful"
    assert env.both_slices > 100, "both slices rarely served ports in one cycle"
    assert env.both_banks > 100, "both banks of a slice rarely served ports in one cycle"
    assert env.errs_returned > 50, "too few error flags returned to be meaningful"


@cocotb.test()
async def sparse_line_buffer(dut):
    """Beats arrive slowly over all 64 trackers, so ports often have nothing to ask for."""
    await start(dut)
    env = RespEnv(dut, random.Random(22), fill_share=0.6, ready_share=0.9, cpl_share=0.9)
    await env.run(4000)
    finish(env)
    assert env.reads_done > 500, "too few beats returned to be meaningful"


@cocotb.test()
async def one_slice_fair_share(dut):
    """Eight ports always read bank 0 of slice 0 and are served in strict rotation."""
    await start(dut)
    env = RespEnv(dut, random.Random(23), ready_share=1.0, issue_share=1.0, clear_share=0.0,
                  slices=(0,), beats=(0, 2))
    for trk in range(NUM_TRK):
        for beat in range(LINE_BEATS):
            env.present[0][(trk, beat)] = env.new_beat()
    env.fill_share = 0.0
    for _ in range(600):
        await env.step()
    env.generating = False
    for _ in range(20):
        await env.step()
    finish(env)
    order = env.order[0]
    windows = 0
    for first in range(16, len(order) - NUM_PORTS, NUM_PORTS):
        window = order[first:first + NUM_PORTS]
        windows += 1
        assert sorted(window) == list(range(NUM_PORTS)), f"unfair window {window}"
    dut._log.info("%d windows of 8 reads checked", windows)
    assert windows > 30


@cocotb.test()
async def reset_mid_traffic(dut):
    """A reset in mid-traffic leaves every output idle, and reads run again after it."""
    await start(dut)
    env = RespEnv(dut, random.Random(24), trk_span=8)
    for _ in range(500):
        await env.step()
    await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    dut.i_cpl_valid.value = 0
    dut.i_lbr_valid.value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    await ReadOnly()
    quiet = {
        "o_port_cpl_valid": int(dut.o_port_cpl_valid.value),
        "o_lb_rd_valid": int(dut.o_lb_rd_valid.value),
        "o_lbr_ready": int(dut.o_lbr_ready.value),
        "o_lbr_data_valid": int(dut.o_lbr_data_valid.value),
    }
    dut._log.info("outputs in reset: %s", quiet)
    assert all(v == 0 for v in quiet.values()), f"outputs active in reset: {quiet}"
    await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    env = RespEnv(dut, random.Random(25), trk_span=8)
    await env.run(2000)
    finish(env)
