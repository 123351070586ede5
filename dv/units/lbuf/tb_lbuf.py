"""Unit testbench of the slice line buffer."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

NUM_TRK = 64
LINE_BEATS = 4
BEATS = NUM_TRK * LINE_BEATS
DATA_W = 128
STRB_W = 16
FULL_STRB = (1 << STRB_W) - 1

BANKS = 2
WRITERS = ("mem", "snp", "mov")
READERS = ("rsp0", "rsp1", "mem")

# Longest wait of a held request: three writers share a bank round robin, and a
# read waits at most one cycle for the other read source of its bank
WRITE_WAIT_BOUND = len(WRITERS) - 1
READ_WAIT_BOUND = 1


def pack_wr(trk, beat, data, strb, fill=0, err=0):
    return (((((trk << 2 | beat) << DATA_W | data) << STRB_W) | strb) << 2) | (fill << 1) | err


def rsp_reader(beat):
    return f"rsp{beat % BANKS}"


def pack_rd(trk, beat):
    return trk << 2 | beat


def byte_mask(strb):
    mask = 0
    for byte in range(STRB_W):
        if strb >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return mask


class LineBufferModel:
    """Data, strobes and beat valid bits of every beat."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.data = [0] * BEATS
        self.strb = [0] * BEATS
        self.valid = [False] * BEATS
        self.err = [False] * BEATS

    def write(self, addr, data, strb, fill=0, err=0):
        written = strb & ~self.strb[addr] if fill else strb
        mask = byte_mask(written)
        self.data[addr] = (self.data[addr] & ~mask) | (data & mask)
        self.strb[addr] |= strb
        self.valid[addr] = True
        self.err[addr] = self.err[addr] or bool(err)

    def clear(self, trk):
        for beat in range(LINE_BEATS):
            addr = trk * LINE_BEATS + beat
            self.strb[addr] = 0
            self.valid[addr] = False
            self.err[addr] = False

    def read(self, addr):
        return self.data[addr], self.strb[addr], self.err[addr]


class Bench:
    """Drives the six sources and checks every read against the model."""

    def __init__(self, dut):
        self.dut = dut
        self.model = LineBufferModel()
        self.wr_req = {name: None for name in WRITERS}
        self.rd_req = {name: None for name in READERS}
        self.clear = None
        self.wr_wait = {name: 0 for name in WRITERS}
        self.rd_wait = {name: 0 for name in READERS}
        self.mem_turn = [False] * BANKS
        self.pending = []
        self.reads_checked = 0
        self.writes_done = 0
        self.dual_writes = 0
        self.dual_reads = 0
        self.errors = 0

    def wr_port(self, name):
        return (
            getattr(self.dut, f"i_{name}_wr_valid"),
            getattr(self.dut, f"i_{name}_wr"),
            getattr(self.dut, f"o_{name}_wr_ready"),
        )

    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        await self.reset(4)

    async def reset(self, cycles):
        self.idle()
        self.dut.i_rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.model.reset()
        self.wr_req = {name: None for name in WRITERS}
        self.rd_req = {name: None for name in READERS}
        self.mem_turn = [False] * BANKS
        self.pending = []

    def idle(self):
        for name in WRITERS:
            self.wr_port(name)[0].value = 0
            self.wr_port(name)[1].value = 0
        self.dut.i_rsp_rd_valid.value = 0
        self.dut.i_rsp_rd.value = 0
        self.dut.i_mem_rd_valid.value = 0
        self.dut.i_mem_rd.value = 0
        self.dut.i_clear_valid.value = 0
        self.dut.i_clear_trk.value = 0

    def fail(self, message):
        self.errors += 1
        if self.errors <= 20:
            self.dut._log.error(message)

    def read_rsp(self, trk, beat):
        """Queue a response read on the bank of the beat."""
        self.rd_req[rsp_reader(beat)] = (trk, beat)

    def check_outputs(self):
        rsp_data = int(self.dut.o_rsp_rd_data.value)
        rsp_err = int(self.dut.o_rsp_rd_err.value)
        for name, addr, data, strb, err in self.pending:
            if name == "mem":
                got = int(self.dut.o_mem_rd_data.value)
                got_strb = int(self.dut.o_mem_rd_strb.value)
                if got_strb != strb:
                    self.fail(f"{name} read {addr:#x}: strobes {got_strb:#06x}, expected {strb:#06x}")
            else:
                bank = int(name[-1])
                got = rsp_data >> (bank * DATA_W) & ((1 << DATA_W) - 1)
                got_err = bool(rsp_err >> bank & 1)
                if got_err != err:
                    self.fail(f"{name} read {addr:#x}: error flag {got_err}, expected {err}")
            mask = byte_mask(strb)
            if got & mask != data & mask:
                self.fail(f"{name} read {addr:#x}: data {got & mask:#x}, expected {data & mask:#x}")
            self.reads_checked += 1
        self.pending = []

    def drive(self):
        for name in WRITERS:
            valid, payload, _ = self.wr_port(name)
            request = self.wr_req[name]
            valid.value = int(request is not None)
            if request is not None:
                payload.value = pack_wr(*request)
        rsp_valid = 0
        rsp_word = 0
        for bank in range(BANKS):
            request = self.rd_req[f"rsp{bank}"]
            if request is not None:
                rsp_valid |= 1 << bank
                rsp_word |= pack_rd(*request) << (8 * bank)
        self.dut.i_rsp_rd_valid.value = rsp_valid
        self.dut.i_rsp_rd.value = rsp_word
        request = self.rd_req["mem"]
        self.dut.i_mem_rd_valid.value = int(request is not None)
        self.dut.i_mem_rd.value = pack_rd(*request) if request is not None else 0
        self.dut.i_clear_valid.value = int(self.clear is not None)
        self.dut.i_clear_trk.value = self.clear if self.clear is not None else 0

    def sample(self):
        """Apply the handshakes of the coming edge to the model."""
        granted_wr = [name for name in WRITERS if self.wr_req[name] and int(self.wr_port(name)[2].value)]
        rsp_ready = int(self.dut.o_rsp_rd_ready.value)
        granted_rd = [f"rsp{bank}" for bank in range(BANKS)
                      if self.rd_req[f"rsp{bank}"] and rsp_ready >> bank & 1]
        if self.rd_req["mem"] and int(self.dut.o_mem_rd_ready.value):
            granted_rd.append("mem")

        # Check the grants against the bank rules
        wr_banks = [self.wr_req[name][1] % BANKS for name in granted_wr]
        rd_banks = [self.rd_req[name][1] % BANKS for name in granted_rd]
        if len(set(wr_banks)) != len(wr_banks) or len(set(rd_banks)) != len(rd_banks):
            self.fail(f"two grants in one bank: writes {granted_wr}, reads {granted_rd}")
        for bank in range(BANKS):
            mem_waits = self.rd_req["mem"] is not None and self.rd_req["mem"][1] % BANKS == bank
            want_ready = not (mem_waits and self.mem_turn[bank])
            if bool(rsp_ready >> bank & 1) != want_ready:
                self.fail(f"bank {bank} response ready {rsp_ready >> bank & 1}, expected {int(want_ready)}")
            granted_mem = "mem" in granted_rd and self.rd_req["mem"][1] % BANKS == bank
            self.mem_turn[bank] = mem_waits and not granted_mem
        self.dual_writes += len(granted_wr) == 2

        # Every write taken is reported on its bank for the read-data notices
        wr_valid = int(self.dut.o_wr_valid.value)
        wr_word = int(self.dut.o_wr.value)
        for bank in range(BANKS):
            want = [tuple(self.wr_req[name][:2]) for name in granted_wr
                    if self.wr_req[name][1] % BANKS == bank]
            got = None
            if wr_valid >> bank & 1:
                ref = wr_word >> (8 * bank) & 0xFF
                got = (ref >> 2, ref & 3)
            if got != (want[0] if want else None):
                self.fail(f"bank {bank} write report {got}, expected {want}")
        self.dual_reads += len(granted_rd) == 2

        # Reads see the array as it was before this edge
        for name in granted_rd:
            trk, beat = self.rd_req[name]
            addr = trk * LINE_BEATS + beat
            data, strb, err = self.model.read(addr)
            self.pending.append((name, addr, data, strb, err))
            self.rd_req[name] = None

        if self.clear is not None:
            self.model.clear(self.clear)
            self.clear = None

        for name in granted_wr:
            trk, beat, data, strb, *flags = self.wr_req[name]
            self.model.write(trk * LINE_BEATS + beat, data, strb, *flags)
            self.wr_req[name] = None
            self.writes_done += 1

        # Count how long held requests wait
        for name in WRITERS:
            self.wr_wait[name] = self.wr_wait[name] + 1 if self.wr_req[name] else 0
            if self.wr_wait[name] > WRITE_WAIT_BOUND:
                self.fail(f"{name} write waited {self.wr_wait[name]} cycles")
        for name in READERS:
            self.rd_wait[name] = self.rd_wait[name] + 1 if self.rd_req[name] else 0
            if self.rd_wait[name] > READ_WAIT_BOUND:
                self.fail(f"{name} read waited {self.rd_wait[name]} cycles")

    async def cycle(self):
        """Drive one cycle at the falling edge and account for the next rising edge."""
        await FallingEdge(self.dut.i_clk)
        self.check_outputs()
        self.drive()
        await ReadOnly()
        self.sample()

    async def fill_lines(self, rng, count):
        """Write every beat of trackers 0 to count - 1 in full through the mover, then flush."""
        for trk in range(count):
            for beat in range(LINE_BEATS):
                self.wr_req["mov"] = (trk, beat, rng.getrandbits(DATA_W), FULL_STRB)
                await self.cycle()
        await self.flush()

    def verdict(self):
        assert self.errors == 0, f"{self.errors} mismatches"

    async def flush(self):
        while any(self.wr_req.values()) or any(self.rd_req.values()) or self.clear is not None:
            await self.cycle()
        await self.cycle()
        await FallingEdge(self.dut.i_clk)
        self.check_outputs()
        self.idle()


async def make_bench(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


def random_write(rng, trks, full=False):
    strb = FULL_STRB if full or rng.random() < 0.3 else rng.getrandbits(STRB_W)
    fill = int(rng.random() < 0.25)
    err = int(rng.random() < 0.1)
    return (rng.choice(trks), rng.randrange(LINE_BEATS), rng.getrandbits(DATA_W), strb, fill, err)


@cocotb.test()
async def test_merge_and_clear(dut):
    """Partial writes merge by byte, strobes OR, and a clear drops a line."""
    bench = await make_bench(dut)
    dut._log.info("writing three partial beats into tracker 5, beat 2")

    bench.wr_req["mem"] = (5, 2, 0x11111111_11111111_11111111_11111111, 0x000F)
    await bench.cycle()
    bench.wr_req["snp"] = (5, 2, 0x22222222_22222222_22222222_22222222, 0x0F00)
    await bench.cycle()
    bench.wr_req["mov"] = (5, 2, 0x33333333_33333333_33333333_33333333, 0x00FF)
    await bench.cycle()
    bench.read_rsp(5, 2)
    bench.rd_req["mem"] = (5, 2)
    await bench.flush()
    assert bench.model.strb[5 * LINE_BEATS + 2] == 0x0FFF

    dut._log.info("clearing tracker 5")
    bench.clear = 5
    await bench.cycle()
    bench.rd_req["mem"] = (5, 2)
    await bench.flush()
    bench.verdict()
    assert bench.reads_checked == 3


@cocotb.test()
async def test_read_during_write(dut):
    """A read and a write of one beat in one cycle return the old beat."""
    bench = await make_bench(dut)
    rng = random.Random(11)
    await bench.fill_lines(rng, 8)

    dut._log.info("reading and rewriting the same beats together")
    for trk in range(8):
        for beat in range(LINE_BEATS):
            bench.wr_req["snp"] = (trk, beat, rng.getrandbits(DATA_W), rng.getrandbits(STRB_W))
            if (trk + beat) % 2:
                bench.rd_req["mem"] = (trk, beat)
            else:
                bench.read_rsp(trk, beat)
            await bench.cycle()
            await bench.flush()
    bench.verdict()
    assert bench.reads_checked == 32


@cocotb.test()
async def test_clear_with_write(dut):
    """A write to a line in the cycle of its clear stays valid."""
    bench = await make_bench(dut)
    for beat in range(LINE_BEATS):
        bench.wr_req["mem"] = (9, beat, beat + 1, FULL_STRB)
        await bench.cycle()
    await bench.flush()

    bench.clear = 9
    bench.wr_req["snp"] = (9, 1, 0xABCD, 0x0003)
    await bench.cycle()
    await bench.flush()
    assert bench.model.valid[9 * LINE_BEATS + 1]
    assert not bench.model.valid[9 * LINE_BEATS + 0]
    bench.rd_req["mem"] = (9, 1)
    await bench.flush()
    bench.verdict()


async def random_traffic(bench, seed, cycles, load, clear_rate, trks):
    rng = random.Random(seed)
    for n in range(cycles):
        for name in WRITERS:
            if bench.wr_req[name] is None and rng.random() < load:
                bench.wr_req[name] = random_write(rng, trks)
        for name in READERS:
            if bench.rd_req[name] is None and rng.random() < load:
                beat = rng.randrange(LINE_BEATS)
                if name != "mem":
                    beat = beat & ~1 | int(name[-1])
                bench.rd_req[name] = (rng.choice(trks), beat)
        if bench.clear is None and rng.random() < clear_rate:
            bench.clear = rng.choice(trks)
        await bench.cycle()
        if n % 2000 == 0:
            bench.dut._log.info(
                f"seed {seed} cycle {n}: {bench.writes_done} writes, {bench.reads_checked} reads checked"
            )
    await bench.flush()


@cocotb.test()
async def test_random_busy(dut):
    """Every source busy, few lines, so reads and writes meet on one beat."""
    bench = await make_bench(dut)
    await random_traffic(bench, seed=1, cycles=6000, load=0.9, clear_rate=0.05, trks=[3, 17, 40, 63])
    dut._log.info(f"{bench.writes_done} writes, {bench.reads_checked} reads checked")
    bench.verdict()
    assert bench.reads_checked > 3000


@cocotb.test()
async def test_random_sparse(dut):
    """Light random traffic over every tracker."""
    bench = await make_bench(dut)
    for seed in (2, 3):
        await random_traffic(bench, seed=seed, cycles=4000, load=0.3, clear_rate=0.02, trks=list(range(NUM_TRK)))
    dut._log.info(f"{bench.writes_done} writes, {bench.reads_checked} reads checked")
    bench.verdict()
    assert bench.reads_checked > 1000


@cocotb.test()
async def test_reset_in_traffic(dut):
    """A reset in mid-traffic drops every beat, and the first access after it works."""
    bench = await make_bench(dut)
    await random_traffic(bench, seed=4, cycles=500, load=0.8, clear_rate=0.0, trks=list(range(8)))
    rng = random.Random(5)
    for name in WRITERS:
        bench.wr_req[name] = random_write(rng, list(range(8)))
    bench.drive()

    dut._log.info("reset with every source requesting")
    await RisingEdge(dut.i_clk)
    await bench.reset(3)

    # The first cycle out of reset also checks that every beat valid bit is low
    dut._log.info("write in the first cycle after reset")
    bench.wr_req["mov"] = (2, 3, 0x1234_5678, 0x000F)
    await bench.cycle()
    bench.rd_req["mem"] = (2, 3)
    bench.read_rsp(2, 3)
    await bench.flush()
    bench.verdict()


@cocotb.test()
async def test_two_banks(dut):
    """Two writes and two reads land in one cycle when their beats sit in different banks."""
    bench = await make_bench(dut)
    rng = random.Random(31)
    await bench.fill_lines(rng, 4)

    dut._log.info("two writes in different banks in one cycle")
    bench.dual_writes = 0
    bench.wr_req["mem"] = (6, 0, rng.getrandbits(DATA_W), FULL_STRB)
    bench.wr_req["snp"] = (7, 3, rng.getrandbits(DATA_W), FULL_STRB)
    await bench.cycle()
    assert bench.wr_req["mem"] is None and bench.wr_req["snp"] is None, "a write to a free bank waited"
    assert bench.dual_writes == 1

    dut._log.info("two writes to one bank take two cycles")
    bench.wr_req["mem"] = (6, 2, rng.getrandbits(DATA_W), FULL_STRB)
    bench.wr_req["mov"] = (7, 0, rng.getrandbits(DATA_W), FULL_STRB)
    await bench.cycle()
    assert (bench.wr_req["mem"] is None) != (bench.wr_req["mov"] is None), "bank 0 took two writes or none"
    await bench.flush()

    dut._log.info("both response reads and two writes in one cycle")
    bench.dual_reads = 0
    bench.dual_writes = 0
    bench.read_rsp(1, 0)
    bench.read_rsp(2, 3)
    bench.wr_req["snp"] = (3, 2, rng.getrandbits(DATA_W), FULL_STRB)
    bench.wr_req["mem"] = (3, 1, rng.getrandbits(DATA_W), FULL_STRB)
    await bench.cycle()
    assert bench.dual_reads == 1 and bench.dual_writes == 1, \
        f"{bench.dual_reads} double reads and {bench.dual_writes} double writes in the cycle"
    await bench.flush()

    dut._log.info("a memory read and a response read in different banks go together")
    bench.dual_reads = 0
    bench.read_rsp(0, 1)
    bench.rd_req["mem"] = (3, 2)
    await bench.cycle()
    assert bench.dual_reads == 1
    await bench.flush()

    dut._log.info("a memory read and a response read of one bank alternate")
    bench.read_rsp(0, 2)
    bench.rd_req["mem"] = (2, 0)
    await bench.cycle()
    assert bench.rd_req["rsp0"] is None and bench.rd_req["mem"] is not None, "response read lost its bank"
    bench.read_rsp(1, 2)
    await bench.cycle()
    assert bench.rd_req["mem"] is None and bench.rd_req["rsp0"] is not None, "memory read waited twice"
    await bench.flush()
    bench.verdict()
    assert bench.reads_checked == 7


@cocotb.test()
async def test_fill(dut):
    """A fill write keeps the bytes already written and fills the rest."""
    bench = await make_bench(dut)
    w_data = 0xAAAAAAAA_AAAAAAAA_AAAAAAAA_AAAAAAAA
    cd_data = 0x55555555_55555555_55555555_55555555

    dut._log.info("W data for bytes 0 to 3, then a full CD beat as a fill")
    bench.wr_req["mov"] = (12, 1, w_data, 0x000F)
    await bench.cycle()
    bench.wr_req["snp"] = (12, 1, cd_data, FULL_STRB, 1, 0)
    await bench.cycle()
    await bench.flush()
    bench.read_rsp(12, 1)
    await bench.flush()
    data, strb, _ = bench.model.read(12 * LINE_BEATS + 1)
    assert data == (cd_data & ~0xFFFFFFFF) | (w_data & 0xFFFFFFFF), f"model merge {data:#x}"
    assert strb == FULL_STRB

    dut._log.info("a fill into an empty beat stores the whole beat")
    bench.wr_req["snp"] = (12, 2, cd_data, FULL_STRB, 1, 0)
    await bench.cycle()
    bench.rd_req["mem"] = (12, 2)
    await bench.flush()

    dut._log.info("a fill after a full write stores nothing")
    bench.wr_req["mov"] = (13, 0, w_data, FULL_STRB)
    await bench.cycle()
    bench.wr_req["snp"] = (13, 0, cd_data, FULL_STRB, 1, 0)
    await bench.cycle()
    bench.rd_req["mem"] = (13, 0)
    await bench.flush()
    assert bench.model.read(13 * LINE_BEATS)[0] == w_data

    dut._log.info("a fill in the cycle its line is cleared stores the whole beat")
    bench.clear = 13
    bench.wr_req["snp"] = (13, 0, cd_data, 0x00FF, 1, 0)
    await bench.cycle()
    bench.read_rsp(13, 0)
    await bench.flush()
    data, strb, _ = bench.model.read(13 * LINE_BEATS)
    assert strb == 0x00FF and data & 0xFFFFFFFF_FFFFFFFF == cd_data & 0xFFFFFFFF_FFFFFFFF
    bench.verdict()
    assert bench.reads_checked == 4


@cocotb.test()
async def test_beat_error(dut):
    """Each beat keeps its own error flag until the line is cleared."""
    bench = await make_bench(dut)
    rng = random.Random(41)

    dut._log.info("memory beats of tracker 20 with an error on beat 2 only")
    for beat in range(LINE_BEATS):
        bench.wr_req["mem"] = (20, beat, rng.getrandbits(DATA_W), FULL_STRB, 0, int(beat == 2))
        await bench.cycle()
    await bench.flush()
    for beat in range(LINE_BEATS):
        bench.read_rsp(20, beat)
        await bench.flush()
    assert bench.model.err[20 * LINE_BEATS + 2] and not bench.model.err[20 * LINE_BEATS + 3]

    dut._log.info("a later write without an error keeps the flag")
    bench.wr_req["snp"] = (20, 2, rng.getrandbits(DATA_W), FULL_STRB)
    await bench.cycle()
    bench.read_rsp(20, 2)
    await bench.flush()

    dut._log.info("a clear drops the flag")
    bench.clear = 20
    await bench.cycle()
    bench.wr_req["mem"] = (20, 2, rng.getrandbits(DATA_W), FULL_STRB)
    await bench.cycle()
    bench.read_rsp(20, 2)
    await bench.flush()
    assert not bench.model.err[20 * LINE_BEATS + 2]
    bench.verdict()
    assert bench.reads_checked == 6
