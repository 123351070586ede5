"""Top-level testbench environment"""

import logging
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBurstType, AxiBus, AxiLockType, AxiMaster, AxiRam
from cocotbext.axi.axi_channels import AxiARTransaction
from cocotbext.axi.sparse_memory import SparseMemory
from pyuvm import uvm_component, uvm_env

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from ace_cache import AceCache, SnoopPolicy  # noqa: E402
from ace_defs import (  # noqa: E402
    LINE_BYTES, NUM_ACE, NUM_LITE, NUM_SLICES, READ_ENCODING, REG_DEGRADED_CLEAR, REG_STATUS, REG_SYN_ADDR_HI,
    REG_SYN_ADDR_LO, REG_SYN_COUNT, REG_SYN_INFO, REG_SYN_POP, STATUS_INIT_DONE, WRITE_ENCODING, Txn,
    line_of, secded, set_of, slice_of, tag_of,
)
from ace_master import AceMaster, held_payload, watch_held  # noqa: E402
from ref_model import FilterEntry, RefModel, random_line  # noqa: E402
from zci_fcov import FunctionalCoverage  # noqa: E402

PERIOD_NS = 10
INIT_LIMIT = 5000
LIFETIME_LIMIT = 20000
RAM_LATENCY = 2
SF_WAYS = 16
RAW_ID = 128


def quiet(*objects):
    for obj in objects:
        for name in ("log", "read_if", "write_if"):
            part = getattr(obj, name, None)
            if isinstance(part, logging.Logger):
                part.setLevel(logging.WARNING)
            elif part is not None and hasattr(part, "log"):
                part.log.setLevel(logging.WARNING)


def now():
    return int(get_sim_time("ns") // PERIOD_NS)


class _RandomBlocks(dict):
    """Memory blocks that start with the same random lines the reference model expects."""

    def __init__(self, seed):
        super().__init__()
        self.seed = seed

    def __missing__(self, key):
        block = bytearray(b"".join(random_line(self.seed, key + index * LINE_BYTES) for index in range(64)))
        self[key] = block
        return block


class ZciMemory(SparseMemory):
    def __init__(self, seed):
        super().__init__(2**40)
        self.segs = _RandomBlocks(seed)


def pause_pattern(rng, busy):
    """Endless random stall pattern, stalled for about a share busy of cycles."""
    while True:
        yield rng.random() < busy


class MemAgent(uvm_component):
    """Both memory ports: AxiRam behind the latency stage, and the write hold knob."""

    def build_phase(self):
        dut = cocotb.top
        self.dut = dut
        self.memory = ZciMemory(self.parent.seed)
        self.rams = [AxiRam(AxiBus.from_prefix(dut, f"mem{s}"), dut.clk, dut.rst_n, reset_active_level=False,
                            size=2**40, mem=self.memory) for s in range(NUM_SLICES)]
        quiet(*self.rams)
        for s in range(NUM_SLICES):
            getattr(dut, f"mem{s}_hold_write").value = 0
        self.set_latency(self.parent.mem_latency)

        # Answer chosen memory writes with SLVERR
        self.write_errors = {}
        self.failed_writes = []
        for ram in self.rams:
            self._inject_write_errors(ram.write_if)

    def set_latency(self, cycles):
        self.dut.mem_delay.value = max(0, cycles - RAM_LATENCY)

    def _inject_write_errors(self, write_if):
        """Decide at each AW whether its burst fails; a failing burst writes nothing and gets SLVERR."""
        receive = write_if.aw_channel.recv
        store = write_if._write
        burst = {"fail": False}

        async def receive_and_decide():
            aw = await receive()
            burst["fail"] = self._take_write_error(int(aw.awaddr))
            return aw

        async def store_unless_failing(address, data):
            if burst["fail"]:
                raise MemoryError(f"injected write error at 0x{address:x}")
            await store(address, data)

        write_if.aw_channel.recv = receive_and_decide
        write_if._write = store_unless_failing

    def _take_write_error(self, addr):
        key = line_of(addr)
        count = self.write_errors.get(key, 0)
        if not count:
            return False
        if count > 0:
            self.write_errors[key] = count - 1
        self.failed_writes.append((key, now()))
        return True

    def fail_writes(self, addr, count=1):
        """Answer the next count memory writes of the line with SLVERR, every one when count is -1."""
        self.write_errors[line_of(addr)] = count

    def clear_write_errors(self):
        self.write_errors.clear()

    def hold_writes(self, slice_index, hold):
        getattr(self.dut, f"mem{slice_index}_hold_write").value = int(hold)

    def hold_write_data(self, slice_index, hold):
        """Hold WREADY low while AWs are still taken, as a memory that queues its write addresses."""
        write_if = self.rams[slice_index].write_if
        write_if.aw_channel.queue_occupancy_limit = -1 if hold else 2
        write_if.w_channel.pause = hold

    def hold_read_data(self, slice_index, hold):
        """Hold the R data of the reads the memory has taken."""
        self.rams[slice_index].read_if.r_channel.pause = hold

    def line(self, addr):
        return self.memory.read(line_of(addr), LINE_BYTES)

    def backpressure(self, rng, busy=0.3):
        for ram in self.rams:
            for channel in (ram.read_if.ar_channel, ram.read_if.r_channel, ram.write_if.aw_channel,
                            ram.write_if.w_channel, ram.write_if.b_channel):
                channel.set_pause_generator(pause_pattern(random.Random(rng.random()), busy))


class LiteAgent(uvm_component):
    """One ACE-Lite port driven by cocotbext-axi, with AxUSER carrying the snoop fields."""

    def __init__(self, name, parent, index):
        super().__init__(name, parent)
        self.index = index
        self.port = NUM_ACE + index

    def build_phase(self):
        dut = cocotb.top
        self.master = AxiMaster(AxiBus.from_prefix(dut, f"lite{self.index}"), dut.clk, dut.rst_n,
                                reset_active_level=False)
        quiet(self.master)
        self.open = {}
        self.serial = 0

        # Route R beats of raw reads around the AXI master, whose own reads keep IDs below RAW_ID once
        # raw reads are in use
        self.raw_reads = {}
        self.raw_used = False
        self.next_id = 0
        self.master.read_if._process_read_resp = self._route_read_resp

        # Check that R and B stay offered until taken, and take the ones offered at a master reset
        self.held_r = None
        self.held_b = None
        self.held_taken = []
        self.master.write_if._process_write_resp = self._route_write_resp
        ref = self.parent.ref
        r_bus, b_bus = self.master.read_if.r_channel.bus, self.master.write_if.b_channel.bus
        self.r_payload = [r_bus.rid, r_bus.rdata, r_bus.rresp, r_bus.rlast]
        self.b_payload = [b_bus.bid, b_bus.bresp]
        for name, bus, valid, ready, payload in (("R", r_bus, "rvalid", "rready", self.r_payload),
                                                 ("B", b_bus, "bvalid", "bready", self.b_payload)):
            cocotb.start_soon(watch_held(dut.clk, dut.rst_n, getattr(bus, valid), getattr(bus, ready), payload,
                                         f"{name} of port {self.port}", ref.error, now))

    @staticmethod
    def read_user(encoding):
        bar, snoop, domain = encoding
        return bar << 6 | domain << 4 | snoop

    @staticmethod
    def write_user(encoding):
        bar, snoop, domain = encoding
        return bar << 5 | domain << 3 | snoop

    async def read(self, addr, length, txn=Txn.READ_ONCE, arid=None, encoding=None, lock=False,
                   burst=AxiBurstType.INCR, size=None):
        """Read length bytes and return (resp, data, start, end)."""
        user = self.read_user(encoding or READ_ENCODING[txn])
        if arid is None and self.raw_used:
            arid = self.next_id
            self.next_id = (self.next_id + 1) % RAW_ID
        self.serial += 1
        key = self.serial
        start = now()
        self.open[key] = (start, f"{txn.value} 0x{addr:x}")
        result = await self.master.read(addr, length, arid=arid, burst=burst, size=size, user=user,
                                        lock=AxiLockType.EXCLUSIVE if lock else AxiLockType.NORMAL)
        self.open.pop(key, None)
        if result is None:
            return None, None, start, now()
        return int(result.resp), bytes(result.data), start, now()

    async def write(self, addr, data, txn=Txn.WRITE_NO_SNOOP, awid=None, encoding=None, lock=False,
                    burst=AxiBurstType.INCR, size=None):
        """Write bytes and return (resp, start, end)."""
        user = self.write_user(encoding or WRITE_ENCODING[txn])
        self.serial += 1
        key = self.serial
        start = now()
        self.open[key] = (start, f"{txn.value} 0x{addr:x}")
        result = await self.master.write(addr, data, awid=awid, burst=burst, size=size, user=user,
                                         lock=AxiLockType.EXCLUSIVE if lock else AxiLockType.NORMAL)
        self.open.pop(key, None)
        if result is None:
            return None, start, now()
        return int(result.resp), start, now()

    async def _route_read_resp(self):
        read_if = self.master.read_if
        while True:
            beat = await read_if.r_channel.recv()
            rid = int(beat.rid)
            queue = self.raw_reads.get(rid)
            if queue:
                op = queue[0]
                op["beats"].append((int(beat.rdata), int(beat.rresp), int(beat.rlast)))
                if int(beat.rlast):
                    queue.pop(0)
                    op["done"].set()
                continue
            if not read_if.active_id[rid] and self._take_held("R", (rid, int(beat.rdata), int(beat.rresp),
                                                                      int(beat.rlast))):
                continue
            assert read_if.active_id[rid] > 0, f"R beat with unexpected RID 0x{rid:x} on port {self.port}"
            read_if.tag_context_manager.put_resp(rid, beat)

    async def _route_write_resp(self):
        write_if = self.master.write_if
        while True:
            resp = await write_if.b_channel.recv()
            bid = int(resp.bid)
            if not write_if.active_id[bid] and self._take_held("B", (bid, int(resp.bresp))):
                continue
            assert write_if.active_id[bid] > 0, f"B with unexpected BID 0x{bid:x} on port {self.port}"
            write_if.tag_context_manager.put_resp(bid, resp)

    def _take_held(self, channel, payload):
        """Drop the R beat or B offered when the master was reset; True when this was it."""
        held = self.held_r if channel == "R" else self.held_b
        if held is None or held != payload:
            return False
        if channel == "R":
            self.held_r = None
        else:
            self.held_b = None
        self.held_taken.append((channel, payload, now()))
        return True

    async def raw_read(self, addr, txn, arid=None, length=3, size=4, burst=AxiBurstType.INCR, encoding=None):
        """Issue one AR as given and return (beats, start, end) with beats as (data, resp, last)."""
        user = self.read_user(encoding or READ_ENCODING[txn])
        self.raw_used = True
        if arid is None:
            active = self.master.read_if.active_id
            arid = next(ident for ident in range(RAW_ID, 2 * RAW_ID)
                        if not active[ident] and not self.raw_reads.get(ident))
        self.serial += 1
        key = self.serial
        start = now()
        self.open[key] = (start, f"{txn.value} 0x{addr:x}")
        op = {"beats": [], "done": Event()}
        self.raw_reads.setdefault(arid, []).append(op)
        await self.master.read_if.ar_channel.send(AxiARTransaction(
            arid=arid, araddr=addr, arlen=length, arsize=size, arburst=int(burst), arlock=0, arcache=0b0011,
            arprot=0, arqos=0, arregion=0, aruser=user))
        await op["done"].wait()
        self.open.pop(key, None)
        return op["beats"], start, now()

    def backpressure(self, rng, busy=0.3):
        for channel in (self.master.read_if.ar_channel, self.master.read_if.r_channel,
                        self.master.write_if.aw_channel, self.master.write_if.w_channel,
                        self.master.write_if.b_channel):
            channel.set_pause_generator(pause_pattern(random.Random(rng.random()), busy))

    def flush(self, fabric=False):
        """Forget open transactions; after a master reset alone the R beat or B offered now is still taken."""
        self.open.clear()
        self.raw_reads.clear()
        self.held_r = None if fabric else held_payload(self.master.read_if.r_channel.bus.rvalid, self.r_payload)
        self.held_b = None if fabric else held_payload(self.master.write_if.b_channel.bus.bvalid, self.b_payload)


class AceAgent(uvm_component):
    """One ACE port with its cache model."""

    def __init__(self, name, parent, port):
        super().__init__(name, parent)
        self.port = port

    def build_phase(self):
        dut = cocotb.top
        rng = random.Random(f"{self.parent.seed}:ace{self.port}")
        cache = AceCache(self.port, capacity=self.parent.cache_lines, rng=rng, policy=SnoopPolicy())
        self.master = AceMaster(dut, self.port, dut.clk, dut.rst_n, cache, self.parent.ref, rng, PERIOD_NS)
        self.parent.ref.add_cache(cache)

    def backpressure(self, rng, busy=0.3):
        master = self.master
        for channel in (master.ar, master.r, master.aw, master.w, master.b, master.ac, master.cr, master.cd):
            channel.set_pause_generator(pause_pattern(random.Random(rng.random()), busy))


class RegAgent(uvm_component):
    """APB access to the register file."""

    def build_phase(self):
        dut = cocotb.top
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk, seednum=self.parent.seed)
        self.apb.return_int = True
        quiet(self.apb)

    async def read(self, addr, error_expected=False):
        """Read a register; error_expected True expects PSLVERR, which the APB master checks."""
        start = now()
        value = int(await self.apb.read(addr, error_expected=error_expected))
        self.parent.fcov.sample_register(addr, value, start)
        return value

    async def write(self, addr, value):
        self.parent.fcov.register_write(addr, value, done=False)
        await self.apb.write(addr, value)
        self.parent.fcov.register_write(addr, value, done=True)
        if addr == REG_DEGRADED_CLEAR:
            self.parent.fcov.degraded.clear()

    async def syndromes(self):
        """Pop every syndrome log entry."""
        entries = []
        count = await self.read(REG_SYN_COUNT) & 0x1F
        for _ in range(count):
            info = await self.read(REG_SYN_INFO)
            low = await self.read(REG_SYN_ADDR_LO)
            high = await self.read(REG_SYN_ADDR_HI)
            entries.append({"code": info & 0x1F, "port": info >> 8 & 7, "chan": info >> 12 & 7,
                            "id": info >> 16 & 0xFF, "addr": (high & 0xFF) << 32 | low})
            await self.write(REG_SYN_POP, 0)
        self.parent.fcov.syndromes.update(entry["code"] for entry in entries)
        return entries


class Scoreboard(uvm_component):
    """Reference model, lifetime bound and the final verdict."""

    def build_phase(self):
        self.ref = self.parent.ref
        self.lifetime_limit = LIFETIME_LIMIT

    def error(self, text):
        self.ref.error(text)

    def check_phase(self):
        self.logger.info(f"{self.ref.checks} model checks, {len(self.ref.errors)} errors")
        self.parent.fcov.write()
        assert not self.ref.errors, f"{len(self.ref.errors)} errors, first: {self.ref.errors[0]}"


class ZciEnv(uvm_env):
    """Fabric, masters, memory, registers and checkers."""

    seed = 1
    mem_latency = 20
    cache_lines = 64

    def build_phase(self):
        self.dut = cocotb.top
        logging.getLogger(f"cocotb.{self.dut._name}").setLevel(logging.WARNING)
        self.ref = RefModel(seed=self.seed, log=self.logger)
        self.scoreboard = Scoreboard("scoreboard", self)
        self.mem = MemAgent("mem", self)
        self.ace = [AceAgent(f"ace{p}", self, p) for p in range(NUM_ACE)]
        self.lite = [LiteAgent(f"lite{l}", self, l) for l in range(NUM_LITE)]
        self.regs = RegAgent("regs", self)
        self.fcov = FunctionalCoverage(self, now)
        self.in_reset = True
        self.init_done_cycle = None
        self.first_ready_cycle = None
        self.status_zero_cycle = None

    def end_of_elaboration_phase(self):
        self.masters = [agent.master for agent in self.ace]
        self.ref.read_memory = self.mem.line
        self.ecc_injected = {}

    # Start-up
    async def start(self, reset_cycles=20):
        """Clock, reset and filter init; every ready must stay low until INIT_DONE."""
        cocotb.start_soon(Clock(self.dut.clk, PERIOD_NS, unit="ns").start())
        cocotb.start_soon(self._watch_ports())
        cocotb.start_soon(self._watch_lifetimes())
        self.fcov.start()
        await self.reset(reset_cycles)

    async def reset(self, cycles=20):
        self.begin_reset()
        await ClockCycles(self.dut.clk, cycles)
        await self.end_reset()

    def begin_reset(self):
        """Assert reset and drop every open transaction of the masters and the model."""
        self.in_reset = True
        self.first_ready_cycle = None
        self.status_zero_cycle = None
        self.dut.rst_n.value = 0
        self.fcov.degraded.clear()
        self.fcov.reset()
        for master in self.masters:
            master.flush(fabric=True)
        for lite in self.lite:
            lite.flush(fabric=True)
        self.ref.reset()

    async def end_reset(self):
        self.dut.rst_n.value = 1
        self.in_reset = False
        await self.wait_init()

    async def wait_init(self):
        start = now()
        while True:
            status = await self.regs.read(REG_STATUS)
            if status & STATUS_INIT_DONE:
                break
            self.status_zero_cycle = now()
            if now() - start > INIT_LIMIT:
                raise AssertionError(f"STATUS.INIT_DONE not set {INIT_LIMIT} cycles after reset")
        self.init_done_cycle = now()
        self.logger.info(f"filter init done {self.init_done_cycle - start} cycles after reset")
        if self.first_ready_cycle is not None and self.status_zero_cycle is not None \
                and self.first_ready_cycle <= self.status_zero_cycle:
            self.scoreboard.error(f"a port ready rose at cycle {self.first_ready_cycle}, while STATUS "
                                  f"still read INIT_DONE = 0 at cycle {self.status_zero_cycle}")

    async def _watch_ports(self):
        """Ready and valid outputs must be low in reset, readies low until init is done."""
        reset_cycles = 0
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            ready = int(self.dut.port_ready_any.value)
            if self.in_reset:
                reset_cycles += 1
                if reset_cycles > 1 and ready:
                    self.scoreboard.error(f"a port ready is high in reset at cycle {now()}")
                if reset_cycles > 1 and int(self.dut.port_valid_any.value):
                    self.scoreboard.error(f"a fabric valid is high in reset at cycle {now()}")
            else:
                reset_cycles = 0
                if ready and self.first_ready_cycle is None:
                    self.first_ready_cycle = now()

    async def dump_log(self):
        """Log the syndrome entries and quarantine state."""
        for entry in await self.regs.syndromes():
            self.logger.error(f"syndrome code {entry['code']} port {entry['port']} chan {entry['chan']} "
                              f"id 0x{entry['id']:x} addr 0x{entry['addr']:x}")
        self.logger.error(f"STATUS 0x{await self.regs.read(REG_STATUS):08x}")

    def dump_open(self):
        """Log every open transaction, to show where traffic stopped."""
        for master in self.masters:
            for op in master.outstanding():
                kind = "AR" if hasattr(op, "beats") else "AW"
                beats = f", {len(op.beats)} beats" if hasattr(op, "beats") else ""
                ident = op.arid if hasattr(op, "arid") else op.awid
                self.logger.error(f"open on M{master.port}: {kind} {op.txn.value} 0x{op.addr:x} ID {ident} "
                                  f"since cycle {op.t_issue}{beats}")
            if master.snoop_busy:
                self.logger.error(f"open on M{master.port}: snoop of 0x{master.snoop_line:x}")
            pending = [f"0x{key:x}" for key, count in master.unacked_lines.items() if count]
            if pending:
                self.logger.error(f"M{master.port} RACK still due for {pending}")
            if master.wack_pending:
                self.logger.error(f"M{master.port} {len(master.wack_pending)} WACK still due")
        for lite in self.lite:
            for start, what in lite.open.values():
                self.logger.error(f"open on port {lite.port}: {what} since cycle {start}")

    async def _watch_lifetimes(self):
        """Every open transaction at the ports must finish within the lifetime bound."""
        while True:
            await ClockCycles(self.dut.clk, 256)
            if self.in_reset:
                continue
            limit = self.scoreboard.lifetime_limit
            for master in self.masters:
                for op in master.outstanding():
                    if now() - op.t_issue > limit:
                        self.scoreboard.error(f"M{master.port} {op.txn.value} 0x{op.addr:x} open for "
                                              f"more than {limit} cycles")
                        self.dump_open()
                        await self.dump_log()
                        raise AssertionError(self.ref.errors[-1])
            for lite in self.lite:
                for start, what in lite.open.values():
                    if now() - start > limit:
                        self.scoreboard.error(f"port {lite.port} {what} open for more than {limit} cycles")
                        self.dump_open()
                        await self.dump_log()
                        raise AssertionError(self.ref.errors[-1])

    # Quiescent checks
    def read_filter(self, addr):
        """Entry of the line from the filter array, or None when no valid way holds it."""
        slice_index, set_index, tag = slice_of(addr), set_of(addr), tag_of(addr)
        found = None
        sf = self.dut.u_dut.g_slice[slice_index].u_sf
        for way in range(SF_WAYS):
            word = int(sf.g_way[way].u_ram.mem[set_index].value)

            # Check the stored SECDED bits, except in a word the test corrupted itself
            if self.ecc_injected.get((slice_index, set_index, way)) != word:
                if word >> 35 or word >> 28 & 0x7F != secded(word):
                    self.scoreboard.error(f"filter word 0x{word:010x} of slice {slice_index}, set {set_index}, "
                                          f"way {way} has check bits 0x{word >> 28 & 0x7F:02x}, expected "
                                          f"0x{secded(word):02x} with bits [38:35] zero")
            poison = bool(word & 1)
            owner_unique = bool(word >> 1 & 1)
            presence = {port for port in range(NUM_ACE) if word >> (2 + port) & 1}
            if (presence or poison or owner_unique) and (word >> 6) & 0x3FFFFF == tag:
                if found:
                    self.scoreboard.error(f"line 0x{line_of(addr):x} in two ways of set {set_index}")
                found = FilterEntry(presence, owner_unique, poison)
        return found

    def filter_word(self, slice_index, set_index, way):
        return int(self.dut.u_dut.g_slice[slice_index].u_sf.g_way[way].u_ram.mem[set_index].value)

    def find_way(self, addr):
        """Way of the valid entry holding the line, or None."""
        slice_index, set_index, tag = slice_of(addr), set_of(addr), tag_of(addr)
        for way in range(SF_WAYS):
            word = self.filter_word(slice_index, set_index, way)
            if word >> 2 & 0xF | word & 1 and word >> 6 & 0x3FFFFF == tag:
                return way
        return None

    def flip_filter_bits(self, addr, bits, way=None):
        """Flip stored bits of the line's filter entry in the way's memory; return the way."""
        slice_index, set_index = slice_of(addr), set_of(addr)
        way = self.find_way(addr) if way is None else way
        if way is None:
            raise AssertionError(f"line 0x{line_of(addr):x} has no filter entry to corrupt")
        word = self.filter_word(slice_index, set_index, way)
        for bit in bits:
            word ^= 1 << bit
        self.dut.u_dut.g_slice[slice_index].u_sf.g_way[way].u_ram.mem[set_index].value = word
        self.ecc_injected[(slice_index, set_index, way)] = word
        if len(bits) > 1:
            self.fcov.degraded.add((slice_index, set_index))
        return way

    async def quiesce(self, limit=LIFETIME_LIMIT):
        """Wait until every master is idle, then a little longer for the fabric."""
        start = now()
        while not all(master.idle() for master in self.masters) or any(lite.open for lite in self.lite):
            await ClockCycles(self.dut.clk, 16)
            if now() - start > limit:
                raise AssertionError("masters did not go idle")
        await ClockCycles(self.dut.clk, 64)

    async def check_quiescent(self, lines=None):
        """Inclusion, filter state and memory contents of every line the test touched."""
        await self.quiesce()
        lines = lines if lines is not None else self.ref.touched()
        for addr in lines:
            self.ref.check_filter(addr, self.read_filter(addr))
            self.ref.check_memory(addr, self.mem.line(addr))
        for entry in await self.regs.syndromes():
            self.scoreboard.error(f"unexpected syndrome code {entry['code']} port {entry['port']} "
                                  f"chan {entry['chan']} id 0x{entry['id']:x} addr 0x{entry['addr']:x}")
        self.logger.info(f"quiescent check of {len(lines)} lines, {len(self.ref.errors)} errors so far")
