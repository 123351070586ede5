"""Unit testbench of the APB register file and syndrome log."""

import random
import re
from pathlib import Path

import cocotb
import cocotb.utils
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

NUM_PORTS = 8
NUM_SLICES = 2
FLT_SRCS = NUM_PORTS + 1 + 2 * NUM_SLICES + 1
SF_SRC = FLT_SRCS - NUM_SLICES
LOG_DEPTH = 16
COUNTER_MAX = 0xFFFF

IRQ_SYNDROME = 1 << 0
IRQ_OVERFLOW = 1 << 1
IRQ_QUARANTINE = 1 << 2
IRQ_ECC_UNCORRECTABLE = 1 << 3

SYN_ECC_CORRECTED = 23
SYN_ECC_UNCORRECTABLE = 24

# Fault event fields from the most significant
FLT_FIELDS = (("code", 5), ("port", 3), ("id", 8), ("addr", 40), ("chan", 3))
FLT_W = sum(width for _, width in FLT_FIELDS)

PULSE_OUTPUTS = ("o_quar", "o_degraded_clear", "o_irq")

HEADER = Path(__file__).resolve().parents[3] / "sw" / "zci_regs.h"


def read_header():
    """Register offsets and reset values as software sees them."""
    values = {}
    for line in HEADER.read_text().splitlines():
        match = re.match(r"#define\s+ZCI_(\w+)\s+\(?(0x[0-9a-fA-F]+|\d+)u", line)
        if match:
            values[match.group(1)] = int(match.group(2), 0)
    return values


REGS = read_header()


def port_faults(port):
    return 0x080 + 4 * port


# Register kinds: reset value and writable bits
RW = {
    "PORT_ENABLE": (REGS["PORT_ENABLE_RESET"], 0xFF),
    "QUOTA": (REGS["QUOTA_RESET"], 0x7F),
    "SNOOP_TIMEOUT": (REGS["TIMEOUT_RESET"], 0xFFFF),
    "ACK_TIMEOUT": (REGS["TIMEOUT_RESET"], 0xFFFF),
    "RESP_TIMEOUT": (REGS["TIMEOUT_RESET"], 0xFFFF),
    "DVM_TIMEOUT": (REGS["TIMEOUT_RESET"], 0xFFFF),
    "WDATA_TIMEOUT": (REGS["TIMEOUT_RESET"], 0xFFFF),
    "IRQ_ENABLE": (0, 0xF),
    "POLICY": (REGS["POLICY_RESET"], 0xFFFFFFFF),
    "RD_INTERLEAVE_OFF": (REGS["RD_INTERLEAVE_OFF_RESET"], 0xFF),
    "QOS_WEIGHT": (REGS["QOS_WEIGHT_RESET"], 0xFFFFFFFF),
    "QOS_AGE": (REGS["QOS_AGE_RESET"], 0x3FF),
}
RO = ("VERSION", "STATUS", "SYN_COUNT", "SYN_INFO", "SYN_ADDR_LO", "SYN_ADDR_HI")
WO = ("DEGRADED_CLEAR", "SYN_POP")


def pack_flt(event):
    word = 0
    for name, width in FLT_FIELDS:
        word = (word << width) | (event[name] & ((1 << width) - 1))
    return word


def random_event(rng):
    return {
        "code": rng.randrange(1, 26),
        "port": rng.randrange(NUM_PORTS),
        "id": rng.getrandbits(8),
        "addr": rng.getrandbits(40),
        "chan": rng.randrange(8),
    }


class FaultModel:
    """Syndrome log, per-port counters, filter error counters and overflow flag.

    A filter source counts its events in the ECC counters and never in a port
    counter, and a corrected filter error is not logged.
    """

    def __init__(self):
        self.log = []
        self.start = 0
        self.counters = [0] * NUM_PORTS
        self.ecc = {SYN_ECC_CORRECTED: 0, SYN_ECC_UNCORRECTABLE: 0}
        self.overflow = False
        self.policy = REGS["POLICY_RESET"]
        self.quarantined = 0
        self.sticky = 0

    @staticmethod
    def logged(source, event):
        return source < SF_SRC or event["code"] != SYN_ECC_CORRECTED

    def cycle(self, events, pop=False):
        """Take the events of one cycle, indexed by source, and an optional pop."""
        order = [s for s in list(range(self.start, FLT_SRCS)) + list(range(self.start))
                 if s in events and self.logged(s, events[s])]
        if pop and self.log:
            self.log.pop(0)
        space = LOG_DEPTH - len(self.log)
        kept = order[:space]
        dropped = order[space:]
        self.log += [events[s] for s in kept]
        if dropped:
            self.overflow = True
            self.start = dropped[0]
        for source, event in events.items():
            if source >= SF_SRC:
                if event["code"] in self.ecc:
                    self.ecc[event["code"]] = min(COUNTER_MAX, self.ecc[event["code"]] + 1)
                if event["code"] == SYN_ECC_UNCORRECTABLE:
                    self.sticky |= IRQ_ECC_UNCORRECTABLE
                continue
            port = event["port"]
            self.counters[port] = min(COUNTER_MAX, self.counters[port] + 1)
            if self.policy >> event["code"] & 1 and not self.quarantined >> port & 1:
                self.quarantined |= 1 << port
                self.sticky |= IRQ_QUARANTINE


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = FaultModel()
        self.errors = 0
        bus = ApbBus(
            dut,
            None,
            signals={
                "psel": "i_psel",
                "pwrite": "i_pwrite",
                "paddr": "i_paddr",
                "pwdata": "i_pwdata",
                "pready": "o_pready",
                "prdata": "o_prdata",
            },
            optional_signals={
                "penable": "i_penable",
                "pstrb": "i_pstrb",
                "pprot": "i_pprot",
                "pslverr": "o_pslverr",
            },
        )
        self.apb = ApbMaster(bus, dut.i_clk)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")

    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        self.dut.i_flt_valid.value = 0
        self.dut.i_flt.value = 0
        self.dut.i_init_done.value = 0
        self.dut.i_port_drained.value = 0
        self.dut.i_walk_busy.value = 0
        self.dut.i_degraded.value = 0
        self.dut.i_rst_n.value = 0
        for _ in range(4):
            await RisingEdge(self.dut.i_clk)

        # Sample the pulse outputs in reset, which must already be low
        await ReadOnly()
        self.reset_pulses = {name: int(getattr(self.dut, name).value) for name in PULSE_OUTPUTS}
        await RisingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        await RisingEdge(self.dut.i_clk)

    def fail(self, message):
        self.errors += 1
        if self.errors <= 20:
            self.dut._log.error(message)

    async def read(self, addr, error=False):
        return await self.apb.read(addr, error_expected=error)

    async def write(self, addr, data, strb=-1, error=False):
        await self.apb.write(addr, data, strb=strb, error_expected=error)

    async def expect(self, addr, value, what):
        got = await self.read(addr)
        if got != value:
            self.fail(f"{what} at {addr:#05x}: read {got:#x}, expected {value:#x}")
        return got

    def drive_events(self, events):
        valid = 0
        word = 0
        for source, event in events.items():
            valid |= 1 << source
            word |= pack_flt(event) << (source * FLT_W)
        self.dut.i_flt_valid.value = valid
        self.dut.i_flt.value = word

    async def inject(self, events):
        """Drive one cycle of fault events, indexed by source, and account for them."""
        await FallingEdge(self.dut.i_clk)
        self.drive_events(events)
        self.model.cycle(events)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_flt_valid.value = 0

    async def inject_random(self, rng, sources=range(FLT_SRCS)):
        """Drive one random event from each of the given sources in one cycle."""
        await self.inject({source: random_event(rng) for source in sources})

    async def transfer_by_hand(self, addr, write, events=None, wait=True, data=0):
        """Run one APB transfer without the bus master and return PRDATA and PSLVERR.

        PREADY must be low in the first access cycle and high in the second.
        Events given here are driven in the first access cycle. An event is
        registered once before it reaches the log and the counters, so it meets
        a write in the cycle that PREADY is high.
        """
        dut = self.dut
        if wait:
            await FallingEdge(dut.i_clk)
        dut.i_psel.value = 1
        dut.i_penable.value = 0
        dut.i_pwrite.value = int(write)
        dut.i_paddr.value = addr
        dut.i_pwdata.value = data
        dut.i_pstrb.value = 0xF
        await ReadOnly()
        if int(dut.o_pready.value) or int(dut.o_pslverr.value) or int(dut.o_prdata.value):
            self.fail(f"response driven in the setup phase at {addr:#05x}")
        await FallingEdge(dut.i_clk)
        dut.i_penable.value = 1
        self.drive_events(events or {})
        await ReadOnly()
        if int(dut.o_pready.value) or int(dut.o_pslverr.value) or int(dut.o_prdata.value):
            self.fail(f"response driven in the first access cycle at {addr:#05x}")
        await FallingEdge(dut.i_clk)
        dut.i_flt_valid.value = 0
        await ReadOnly()
        if not int(dut.o_pready.value):
            self.fail(f"PREADY low in the second access cycle at {addr:#05x}")
        result = int(dut.o_prdata.value), int(dut.o_pslverr.value)
        await FallingEdge(dut.i_clk)
        dut.i_psel.value = 0
        dut.i_penable.value = 0
        dut.i_pwrite.value = 0
        await ReadOnly()
        if int(dut.o_pready.value) or int(dut.o_pslverr.value) or int(dut.o_prdata.value):
            self.fail(f"response held after the transfer at {addr:#05x}")
        return result

    async def write_with_events(self, addr, events):
        _, error = await self.transfer_by_hand(addr, True, events)
        if error:
            self.fail(f"write with events at {addr:#05x} refused")

    async def settle(self):
        for _ in range(3):
            await RisingEdge(self.dut.i_clk)

    async def settle_and_count(self):
        await self.settle()
        await self.check_counters()

    async def pop_entry(self, expected):
        info = await self.read(REGS["SYN_INFO"])
        low = await self.read(REGS["SYN_ADDR_LO"])
        high = await self.read(REGS["SYN_ADDR_HI"])
        await self.write(REGS["SYN_POP"], 0)
        want = (
            expected["code"]
            | expected["port"] << 8
            | expected["chan"] << 12
            | expected["id"] << 16
        )
        if info != want or low != expected["addr"] & 0xFFFFFFFF or high != expected["addr"] >> 32:
            self.fail(
                f"syndrome {info:#x} {high:#x}_{low:08x}, expected {want:#x} {expected['addr']:#x}"
            )

    async def drain(self):
        """Pop and check every entry the model holds."""
        await self.expect(REGS["SYN_COUNT"], len(self.model.log), "log count")
        while self.model.log:
            await self.pop_entry(self.model.log.pop(0))
        await self.expect(REGS["SYN_COUNT"], 0, "log count after draining")

    async def check_counters(self):
        for port in range(NUM_PORTS):
            await self.expect(port_faults(port), self.model.counters[port], f"port {port} fault count")
        await self.expect(REGS["ECC_CORRECTED"], self.model.ecc[SYN_ECC_CORRECTED], "ECC_CORRECTED")
        await self.expect(REGS["ECC_UNCORRECTABLE"], self.model.ecc[SYN_ECC_UNCORRECTABLE], "ECC_UNCORRECTABLE")

    def verdict(self):
        assert self.errors == 0, f"{self.errors} mismatches"


async def make_bench(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value from the header."""
    bench = await make_bench(dut)
    dut._log.info("checking reset values")
    await bench.expect(REGS["VERSION"], REGS["VERSION_RESET"], "VERSION")
    await bench.expect(REGS["STATUS"], 0, "STATUS before init")
    dut.i_init_done.value = 1
    await bench.expect(REGS["STATUS"], REGS["STATUS_INIT_DONE"], "STATUS after init")
    for name, (reset, _) in RW.items():
        await bench.expect(REGS[name], reset, name)
    for name in ("IRQ_STATUS", "QUARANTINE", "RELEASE", "SYN_COUNT", "SYN_INFO", "ECC_CORRECTED",
                 "ECC_UNCORRECTABLE"):
        await bench.expect(REGS[name], 0, name)
    for port in range(NUM_PORTS):
        await bench.expect(port_faults(port), 0, f"PORT_FAULTS({port})")

    dut._log.info("checking the control outputs")
    checks = (
        ("o_port_enable", REGS["PORT_ENABLE_RESET"]),
        ("o_quota", REGS["QUOTA_RESET"]),
        ("o_snoop_timeout", REGS["TIMEOUT_RESET"]),
        ("o_ack_timeout", REGS["TIMEOUT_RESET"]),
        ("o_resp_timeout", REGS["TIMEOUT_RESET"]),
        ("o_wdata_timeout", REGS["TIMEOUT_RESET"]),
        ("o_dvm_timeout", REGS["TIMEOUT_RESET"]),
        ("o_rd_interleave_off", REGS["RD_INTERLEAVE_OFF_RESET"]),
        ("o_qos_weight", REGS["QOS_WEIGHT_RESET"]),
        ("o_qos_age", REGS["QOS_AGE_RESET"]),
        ("o_quar", 0),
        ("o_degraded_clear", 0),
        ("o_irq", 0),
    )
    for signal, value in checks:
        got = int(getattr(dut, signal).value)
        if got != value:
            bench.fail(f"{signal} is {got:#x}, expected {value:#x}")
    for signal, value in bench.reset_pulses.items():
        if value:
            bench.fail(f"{signal} is {value:#x} in reset, expected 0")
    bench.verdict()


@cocotb.test()
async def test_read_write(dut):
    """Writable registers keep strobed bytes, and bad accesses take PSLVERR."""
    bench = await make_bench(dut)
    rng = random.Random(21)
    shadow = {name: reset for name, (reset, _) in RW.items()}

    dut._log.info("random writes with byte strobes")
    for _ in range(200):
        name = rng.choice(list(RW))
        data = rng.getrandbits(32)
        strb = rng.randrange(16)
        mask = 0
        for byte in range(4):
            if strb >> byte & 1:
                mask |= 0xFF << (8 * byte)
        writable = RW[name][1]
        shadow[name] = (shadow[name] & ~mask | data & mask) & writable
        await bench.write(REGS[name], data, strb=strb)
        await bench.expect(REGS[name], shadow[name], name)

    outputs = {
        "PORT_ENABLE": "o_port_enable",
        "QUOTA": "o_quota",
        "SNOOP_TIMEOUT": "o_snoop_timeout",
        "ACK_TIMEOUT": "o_ack_timeout",
        "RESP_TIMEOUT": "o_resp_timeout",
        "WDATA_TIMEOUT": "o_wdata_timeout",
        "DVM_TIMEOUT": "o_dvm_timeout",
        "RD_INTERLEAVE_OFF": "o_rd_interleave_off",
        "QOS_WEIGHT": "o_qos_weight",
        "QOS_AGE": "o_qos_age",
    }
    for name, signal in outputs.items():
        if int(getattr(dut, signal).value) != shadow[name]:
            bench.fail(f"{signal} does not follow {name}")

    dut._log.info("zero disables a timeout and is kept")
    await bench.write(REGS["SNOOP_TIMEOUT"], 0)
    await bench.expect(REGS["SNOOP_TIMEOUT"], 0, "SNOOP_TIMEOUT")

    dut._log.info("writes to read-only registers")
    for name in RO:
        before = await bench.read(REGS[name])
        await bench.write(REGS[name], 0xFFFFFFFF, error=True)
        await bench.expect(REGS[name], before, f"{name} after a refused write")

    dut._log.info("unmapped and unaligned addresses")
    for addr in (0x02C, 0x03C, 0x064, 0x07C, 0x0A8, 0x100, 0xFFC, 0x009, 0x082):
        await bench.read(addr, error=True)
        await bench.write(addr, 0x1, error=True)

    dut._log.info("write-only registers accept writes and read zero")
    for name in WO:
        await bench.write(REGS[name], 0xFF)
        await bench.expect(REGS[name], 0, name)
    await bench.write(REGS["ECC_CORRECTED"], 1)
    await bench.expect(REGS["ECC_CORRECTED"], 0, "ECC_CORRECTED")
    bench.verdict()


@cocotb.test()
async def test_log_fill_and_overflow(dut):
    """Events of one cycle are logged in turn, and a full log drops fairly."""
    bench = await make_bench(dut)
    rng = random.Random(31)
    await bench.write(REGS["IRQ_ENABLE"], IRQ_SYNDROME | IRQ_OVERFLOW)

    dut._log.info("one event from every source in one cycle")
    await bench.inject_random(rng)
    await bench.settle()
    await bench.expect(REGS["IRQ_STATUS"], IRQ_SYNDROME | bench.model.sticky, "IRQ_STATUS")
    if int(dut.o_irq.value) != 1:
        bench.fail("interrupt not raised for a syndrome")

    dut._log.info("filling past the end")
    await bench.inject_random(rng)
    await bench.settle()
    await bench.expect(REGS["SYN_COUNT"], LOG_DEPTH, "full log count")
    await bench.expect(REGS["IRQ_STATUS"], IRQ_SYNDROME | IRQ_OVERFLOW | bench.model.sticky, "IRQ_STATUS")

    dut._log.info("sources dropped last are first once room is made")
    for _ in range(3):
        await bench.pop_entry(bench.model.log.pop(0))
    await bench.inject_random(rng)
    await bench.settle()
    await bench.drain()

    dut._log.info("overflow is cleared by writing one, the syndrome bit by popping")
    await bench.write(REGS["IRQ_STATUS"], IRQ_SYNDROME | IRQ_OVERFLOW | IRQ_QUARANTINE | IRQ_ECC_UNCORRECTABLE)
    bench.model.sticky = 0
    await bench.expect(REGS["IRQ_STATUS"], 0, "IRQ_STATUS after clearing")
    await bench.settle()
    if int(dut.o_irq.value) != 0:
        bench.fail("interrupt still raised with nothing pending")
    await bench.write(REGS["SYN_POP"], 0)
    await bench.expect(REGS["SYN_COUNT"], 0, "pop of an empty log")

    dut._log.info("random bursts against the model")
    for _ in range(30):
        sources = rng.sample(range(FLT_SRCS), rng.randrange(1, FLT_SRCS + 1))
        await bench.inject_random(rng, sources)
        if rng.random() < 0.3:
            await bench.settle()
            for _ in range(rng.randrange(len(bench.model.log) + 1)):
                await bench.pop_entry(bench.model.log.pop(0))
    await bench.settle()
    await bench.drain()
    await bench.check_counters()
    bench.verdict()


@cocotb.test()
async def test_log_with_traffic(dut):
    """Sparse events keep their order while software pops the log."""
    bench = await make_bench(dut)
    rng = random.Random(41)
    popped = []

    async def producer():
        for _ in range(150):
            sources = rng.sample(range(FLT_SRCS), rng.randrange(1, 3))
            await bench.inject_random(rng, sources)
            for _ in range(rng.randrange(20, 40)):
                await RisingEdge(dut.i_clk)

    task = cocotb.start_soon(producer())
    while not task.done() or bench.model.log:
        count = await bench.read(REGS["SYN_COUNT"])
        if count and bench.model.log:
            await bench.pop_entry(bench.model.log.pop(0))
            popped.append(1)
    dut._log.info(f"{len(popped)} syndromes checked")
    await bench.expect(REGS["IRQ_STATUS"], bench.model.sticky, "IRQ_STATUS")
    await bench.check_counters()
    bench.verdict()
    assert len(popped) > 150


@cocotb.test()
async def test_counters(dut):
    """Per-port counters saturate, and a write clears without losing an event."""
    bench = await make_bench(dut)
    rng = random.Random(51)

    dut._log.info("driving port 3 to saturation")
    event = random_event(rng)
    event["port"] = 3
    for _ in range(COUNTER_MAX // SF_SRC + 2):
        await bench.inject({source: event for source in range(FLT_SRCS)})
    await bench.settle_and_count()

    dut._log.info("clearing while events arrive")
    bench.model.log.clear()
    await bench.write(port_faults(3), 0)
    bench.model.counters[3] = 0
    await bench.settle_and_count()

    event["port"] = 5
    for n in range(4):
        await bench.inject({n: event})
    await bench.settle_and_count()

    dut._log.info("an event in the cycle of the clear is kept")
    await bench.write_with_events(port_faults(5), {7: event, 9: event})
    bench.model.counters[5] = 2
    await bench.settle_and_count()
    bench.verdict()


@cocotb.test()
async def test_pop_when_full(dut):
    """A pop frees its entry for an event in the same cycle."""
    bench = await make_bench(dut)
    rng = random.Random(71)
    for _ in range(2):
        await bench.inject_random(rng, range(8))
    await bench.settle()
    await bench.expect(REGS["SYN_COUNT"], LOG_DEPTH, "full log count")

    dut._log.info("pop and event together on a full log")
    event = random_event(rng)
    await bench.write_with_events(REGS["SYN_POP"], {4: event})
    bench.model.cycle({4: event}, pop=True)
    await bench.settle()
    await bench.expect(REGS["IRQ_STATUS"], IRQ_SYNDROME | bench.model.sticky, "IRQ_STATUS without overflow")
    await bench.drain()
    bench.verdict()


@cocotb.test()
async def test_reset_in_traffic(dut):
    """A reset during events and accesses restores every reset value."""
    bench = await make_bench(dut)
    rng = random.Random(61)
    await bench.write(REGS["QUOTA"], 5)
    for _ in range(5):
        await bench.inject_random(rng)

    dut._log.info("reset with events in flight")
    dut.i_flt_valid.value = (1 << FLT_SRCS) - 1
    await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    await RisingEdge(dut.i_clk)
    await RisingEdge(dut.i_clk)
    dut.i_flt_valid.value = 0
    dut.i_rst_n.value = 1
    bench.model = FaultModel()

    dut._log.info("read in the first cycle after reset")
    quota, error = await bench.transfer_by_hand(REGS["QUOTA"], False, wait=False)
    if error:
        bench.fail("QUOTA read refused in the first cycle after reset")
    if quota != REGS["QUOTA_RESET"]:
        bench.fail(f"QUOTA read {quota:#x} in the first cycle after reset")
    await bench.expect(REGS["QUOTA"], REGS["QUOTA_RESET"], "QUOTA")
    await bench.expect(REGS["SYN_COUNT"], 0, "SYN_COUNT")
    await bench.expect(REGS["IRQ_STATUS"], 0, "IRQ_STATUS")
    await bench.check_counters()
    await ReadOnly()
    if int(dut.o_irq.value) != 0:
        bench.fail("interrupt raised after reset")
    bench.verdict()


def port_event(code, port, rng):
    event = random_event(rng)
    event["code"] = code
    event["port"] = port
    return event


async def sample(dut):
    """Step to the next rising edge and settle."""
    await RisingEdge(dut.i_clk)
    await ReadOnly()


@cocotb.test()
async def test_policy_quarantine(dut):
    """A port event whose code is set in POLICY quarantines its port from the next cycle."""
    bench = await make_bench(dut)
    rng = random.Random(81)
    policy = REGS["POLICY_RESET"]
    await bench.write(REGS["IRQ_ENABLE"], IRQ_QUARANTINE)

    dut._log.info("every code against the reset policy, from a port source")
    expected = 0
    for code in range(1, 26):
        port = code % 6
        if expected >> port & 1:
            continue
        await FallingEdge(dut.i_clk)
        events = {port: port_event(code, port, rng)}
        bench.drive_events(events)
        bench.model.cycle(events)
        await sample(dut)
        quarantines = bool(policy >> code & 1)
        if quarantines:
            expected |= 1 << port
        got = int(dut.o_quar.value)
        if got != expected:
            bench.fail(f"code {code} on port {port}: o_quar {got:#04x} in the next cycle, expected {expected:#04x}")
        await FallingEdge(dut.i_clk)
        dut.i_flt_valid.value = 0
    dut._log.info(f"quarantined ports {expected:#04x}")
    await bench.expect(REGS["QUARANTINE"], expected, "QUARANTINE")
    await bench.expect(REGS["STATUS"], expected << 8, "STATUS.QUARANTINE")
    overflow = IRQ_OVERFLOW if bench.model.overflow else 0
    await bench.expect(REGS["IRQ_STATUS"], IRQ_SYNDROME | IRQ_QUARANTINE | overflow, "IRQ_STATUS")
    if int(dut.o_irq.value) != 1:
        bench.fail("quarantine interrupt not raised")

    dut._log.info("the snoop engine names the snooped port")
    await bench.write(REGS["IRQ_STATUS"], IRQ_QUARANTINE)
    await bench.expect(REGS["IRQ_STATUS"], IRQ_SYNDROME | overflow, "IRQ_STATUS after W1C")
    target = 6
    await bench.inject({NUM_PORTS: port_event(13, target, rng)})
    expected |= 1 << target
    await bench.expect(REGS["QUARANTINE"], expected, "QUARANTINE after a snoop timeout")
    await bench.expect(REGS["IRQ_STATUS"], IRQ_SYNDROME | IRQ_QUARANTINE | overflow, "IRQ_STATUS")

    dut._log.info("filter events never quarantine, whatever the policy")
    await bench.write(REGS["POLICY"], 0xFFFFFFFF)
    free_ports = [p for p in range(NUM_PORTS) if not expected >> p & 1]
    for slice_index in range(NUM_SLICES):
        for code in (SYN_ECC_CORRECTED, SYN_ECC_UNCORRECTABLE):
            await bench.inject({SF_SRC + slice_index: port_event(code, rng.choice(free_ports), rng)})
    await bench.settle()
    await bench.expect(REGS["QUARANTINE"], expected, "QUARANTINE after filter events")

    dut._log.info("a cleared policy bit only logs")
    await bench.write(REGS["POLICY"], 0)
    for port in free_ports:
        await bench.inject({port: port_event(11, port, rng)})
    await bench.settle()
    await bench.expect(REGS["QUARANTINE"], expected, "QUARANTINE with policy 0")
    await bench.drain()
    await bench.check_counters()
    bench.verdict()


@cocotb.test()
async def test_software_quarantine_and_release(dut):
    """QUARANTINE is write-one-to-set, and RELEASE waits for drained ports and idle walks."""
    bench = await make_bench(dut)

    dut._log.info("software quarantines ports 1 and 6")
    await bench.write(REGS["QUARANTINE"], 0x42)
    await bench.expect(REGS["QUARANTINE"], 0x42, "QUARANTINE")
    await bench.write(REGS["QUARANTINE"], 0x00)
    await bench.expect(REGS["QUARANTINE"], 0x42, "QUARANTINE after writing 0")
    await bench.expect(REGS["IRQ_STATUS"], IRQ_QUARANTINE, "IRQ_STATUS")

    dut._log.info("a release of a port that is not quarantined is ignored")
    await bench.write(REGS["RELEASE"], 0x01)
    await bench.expect(REGS["RELEASE"], 0, "RELEASE of a free port")

    dut._log.info("release waits for the port to drain")
    dut.i_walk_busy.value = 0
    dut.i_port_drained.value = 0xFF & ~0x02
    await bench.write(REGS["RELEASE"], 0x02)
    await bench.expect(REGS["RELEASE"], 0x02, "RELEASE pending")
    for _ in range(20):
        await RisingEdge(dut.i_clk)
    await bench.expect(REGS["QUARANTINE"], 0x42, "QUARANTINE while not drained")

    dut._log.info("release waits for the walk of either slice")
    for busy in (0b01, 0b10, 0b11):
        await FallingEdge(dut.i_clk)
        dut.i_walk_busy.value = busy
        dut.i_port_drained.value = 0xFF
        for _ in range(10):
            await sample(dut)
            if int(dut.o_quar.value) != 0x42:
                bench.fail(f"port released while walk_busy is {busy:#x}")

    dut._log.info("the release takes effect in the cycle after the walk ends")
    await FallingEdge(dut.i_clk)
    dut.i_walk_busy.value = 0
    await sample(dut)
    if int(dut.o_quar.value) != 0x40:
        bench.fail(f"o_quar {int(dut.o_quar.value):#04x} after the walk ended, expected 0x40")
    await bench.expect(REGS["QUARANTINE"], 0x40, "QUARANTINE after release")
    await bench.expect(REGS["RELEASE"], 0, "RELEASE after it took effect")

    dut._log.info("a walk starting with the quarantine holds the release")
    await FallingEdge(dut.i_clk)
    dut.i_port_drained.value = 0xFF
    walk_end = []

    async def filter_walk():
        while not int(dut.o_quar.value) >> 3 & 1:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
        await FallingEdge(dut.i_clk)
        dut.i_walk_busy.value = 0b01
        for _ in range(40):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_walk_busy.value = 0
        walk_end.append(cocotb.utils.get_sim_time("ns"))

    walk = cocotb.start_soon(filter_walk())
    await bench.write(REGS["QUARANTINE"], 0x08)
    await bench.write(REGS["RELEASE"], 0x08)
    released = None
    for _ in range(100):
        await sample(dut)
        if not int(dut.o_quar.value) >> 3 & 1:
            released = cocotb.utils.get_sim_time("ns")
            break
    await walk
    if released is None:
        bench.fail("port 3 never released")
    elif released < walk_end[0]:
        bench.fail(f"port 3 released at {released} ns, before its walk ended at {walk_end[0]} ns")
    await bench.expect(REGS["QUARANTINE"], 0x40, "QUARANTINE at the end")

    dut._log.info("a fault in the cycle of the release keeps the port")
    await bench.write(REGS["QUARANTINE"], 0x01)
    await FallingEdge(dut.i_clk)
    dut.i_port_drained.value = 0xFE
    await bench.write(REGS["RELEASE"], 0x01)
    rng = random.Random(83)
    await FallingEdge(dut.i_clk)
    dut.i_port_drained.value = 0xFF
    events = {0: port_event(12, 0, rng)}
    bench.drive_events(events)
    bench.model.cycle(events)
    await sample(dut)
    if not int(dut.o_quar.value) & 1:
        bench.fail("port 0 released in the cycle of a quarantining fault")
    await FallingEdge(dut.i_clk)
    dut.i_flt_valid.value = 0
    await sample(dut)
    if int(dut.o_quar.value) & 1:
        bench.fail("port 0 not released once the fault had passed")
    bench.verdict()


@cocotb.test()
async def test_ecc_events(dut):
    """Filter events count, an uncorrectable one is logged and interrupts, neither touches a port."""
    bench = await make_bench(dut)
    rng = random.Random(91)
    await bench.write(REGS["IRQ_ENABLE"], IRQ_ECC_UNCORRECTABLE)

    dut._log.info("a corrected error is counted and not logged")
    await bench.inject({SF_SRC: port_event(SYN_ECC_CORRECTED, 0, rng)})
    await bench.settle()
    await bench.expect(REGS["SYN_COUNT"], 0, "SYN_COUNT after a corrected error")
    await bench.expect(REGS["IRQ_STATUS"], 0, "IRQ_STATUS after a corrected error")
    await bench.check_counters()

    dut._log.info("an uncorrectable error is counted, logged and interrupts")
    await bench.inject({SF_SRC + 1: port_event(SYN_ECC_UNCORRECTABLE, 0, rng)})
    await bench.settle()
    await bench.expect(REGS["IRQ_STATUS"], IRQ_SYNDROME | IRQ_ECC_UNCORRECTABLE, "IRQ_STATUS")
    if int(dut.o_irq.value) != 1:
        bench.fail("uncorrectable error interrupt not raised")
    await bench.check_counters()
    await bench.drain()
    await bench.write(REGS["IRQ_STATUS"], IRQ_ECC_UNCORRECTABLE)
    await bench.expect(REGS["IRQ_STATUS"], 0, "IRQ_STATUS after W1C")

    dut._log.info("both slices in one cycle, mixed with port events")
    for _ in range(40):
        events = {}
        for source in rng.sample(range(SF_SRC), rng.randrange(0, 4)):
            events[source] = random_event(rng)
        for slice_index in range(NUM_SLICES):
            if rng.random() < 0.7:
                code = rng.choice((SYN_ECC_CORRECTED, SYN_ECC_UNCORRECTABLE))
                events[SF_SRC + slice_index] = port_event(code, rng.randrange(NUM_PORTS), rng)
        if events:
            await bench.inject(events)
        if len(bench.model.log) > 10:
            await bench.settle()
            await bench.drain()
    await bench.settle()
    await bench.drain()
    await bench.check_counters()

    dut._log.info("a write clears a counter")
    await bench.write(REGS["ECC_CORRECTED"], 0)
    await bench.write(REGS["ECC_UNCORRECTABLE"], 0)
    bench.model.ecc = {SYN_ECC_CORRECTED: 0, SYN_ECC_UNCORRECTABLE: 0}
    await bench.check_counters()

    dut._log.info("the counters saturate")
    await FallingEdge(dut.i_clk)
    bench.drive_events({SF_SRC: port_event(SYN_ECC_CORRECTED, 0, rng),
                        SF_SRC + 1: port_event(SYN_ECC_CORRECTED, 0, rng)})
    for _ in range(COUNTER_MAX // 2 + 8):
        await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_flt_valid.value = 0
    bench.model.ecc[SYN_ECC_CORRECTED] = COUNTER_MAX
    await bench.settle_and_count()
    bench.verdict()


@cocotb.test()
async def test_status_and_degraded_clear(dut):
    """STATUS shows the filter state, and DEGRADED_CLEAR pulses once per write of 1."""
    bench = await make_bench(dut)
    pulses = []

    async def count_pulses():
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if int(dut.o_degraded_clear.value):
                pulses.append(1)

    cocotb.start_soon(count_pulses())
    for degraded in (0b01, 0b10, 0b11, 0b00):
        dut.i_degraded.value = degraded
        want = 0x2 if degraded else 0
        await bench.expect(REGS["STATUS"], want, f"STATUS with degraded {degraded:#x}")

    dut._log.info("writes of 0, 1 and 1 with bit 0 unstrobed")
    await bench.write(REGS["DEGRADED_CLEAR"], 0)
    await bench.settle()
    if pulses:
        bench.fail("pulse on a write of 0")
    await bench.write(REGS["DEGRADED_CLEAR"], 1)
    await bench.settle()
    if len(pulses) != 1:
        bench.fail(f"{len(pulses)} pulse cycles on a write of 1, expected 1")
    await bench.write(REGS["DEGRADED_CLEAR"], 1, strb=0xE)
    await bench.settle()
    if len(pulses) != 1:
        bench.fail("pulse on a write with bit 0 unstrobed")
    bench.verdict()


@cocotb.test()
async def test_apb_wait_state(dut):
    """Every access waits one cycle, and the response comes from registers."""
    bench = await make_bench(dut)

    dut._log.info("read, write and refused accesses by hand")
    data, error = await bench.transfer_by_hand(REGS["VERSION"], False)
    if data != REGS["VERSION_RESET"] or error:
        bench.fail(f"VERSION read {data:#x} with PSLVERR {error}")
    data, error = await bench.transfer_by_hand(REGS["QUOTA"], True, data=9)
    if data or error:
        bench.fail(f"QUOTA write answered PRDATA {data:#x} and PSLVERR {error}")
    data, error = await bench.transfer_by_hand(REGS["QUOTA"], False)
    if data != 9 or error:
        bench.fail(f"QUOTA read {data:#x} with PSLVERR {error} after writing 9")
    data, error = await bench.transfer_by_hand(0x100, False)
    if data or not error:
        bench.fail(f"unmapped read answered PRDATA {data:#x} and PSLVERR {error}")
    data, error = await bench.transfer_by_hand(REGS["VERSION"], True, data=0)
    if not error:
        bench.fail("write to VERSION not refused")

    dut._log.info("the write takes effect with PREADY")
    await FallingEdge(dut.i_clk)
    dut.i_psel.value = 1
    dut.i_penable.value = 0
    dut.i_pwrite.value = 1
    dut.i_paddr.value = REGS["QUOTA"]
    dut.i_pwdata.value = 3
    await FallingEdge(dut.i_clk)
    dut.i_penable.value = 1
    await FallingEdge(dut.i_clk)
    if int(dut.o_quota.value) != 9:
        bench.fail("QUOTA changed before PREADY")
    await FallingEdge(dut.i_clk)
    dut.i_psel.value = 0
    dut.i_penable.value = 0
    dut.i_pwrite.value = 0
    if int(dut.o_quota.value) != 3:
        bench.fail("QUOTA not written in the PREADY cycle")

    dut._log.info("PSLVERR ignores PADDR in the PREADY cycle")
    await FallingEdge(dut.i_clk)
    dut.i_psel.value = 1
    dut.i_paddr.value = 0x100
    await FallingEdge(dut.i_clk)
    dut.i_penable.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_paddr.value = REGS["VERSION"]
    await ReadOnly()
    if not int(dut.o_pready.value) or not int(dut.o_pslverr.value):
        bench.fail("PSLVERR follows PADDR in the PREADY cycle")
    await FallingEdge(dut.i_clk)
    dut.i_psel.value = 0
    dut.i_penable.value = 0
    bench.verdict()


@cocotb.test()
async def test_log_outrun_by_stream(dut):
    """A stream faster than the APB drain drops only the events that find the log full, and counts every one."""
    bench = await make_bench(dut)
    rng = random.Random(97)
    source = NUM_PORTS + 2
    stream = []
    for _ in range(160):
        event = random_event(rng)
        event.update(code=21, port=3, chan=1)
        stream.append(event)
    expected = []
    popped = []
    driven = [None]
    running = True

    # Follow the log cycle by cycle, with each event registered a cycle before it meets a pop
    async def follow():
        while running:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            pop = (int(dut.i_psel.value) and int(dut.i_penable.value) and int(dut.o_pready.value)
                   and int(dut.i_pwrite.value) and not int(dut.o_pslverr.value)
                   and int(dut.i_paddr.value) & ~3 == REGS["SYN_POP"])
            if pop and bench.model.log:
                expected.append(bench.model.log[0])
            events = {source: driven[0]} if int(dut.i_flt_valid.value) >> source & 1 else {}
            bench.model.cycle(events, pop=bool(pop))

    # Raise events from a single source about every ten cycles, with jitter so that some meet a pop
    async def produce():
        for event in stream:
            await FallingEdge(dut.i_clk)
            driven[0] = event
            bench.drive_events({source: event})
            await FallingEdge(dut.i_clk)
            dut.i_flt_valid.value = 0
            for _ in range(rng.randrange(4, 15)):
                await RisingEdge(dut.i_clk)

    async def pop_all():
        count = await bench.read(REGS["SYN_COUNT"]) & 0x1F
        for _ in range(count):
            info = await bench.read(REGS["SYN_INFO"])
            low = await bench.read(REGS["SYN_ADDR_LO"])
            high = await bench.read(REGS["SYN_ADDR_HI"])
            await bench.write(REGS["SYN_POP"], 0)
            popped.append((info, high << 32 | low))

    dut._log.info(f"{len(stream)} events about every ten cycles while the log is drained")
    follower = cocotb.start_soon(follow())
    producer = cocotb.start_soon(produce())
    while not producer.done():
        await pop_all()
    await bench.settle()
    await pop_all()
    await bench.settle()
    running = False
    await follower

    # Compare what was read with what the log had room for
    dropped = len(stream) - len(expected) - len(bench.model.log)
    dut._log.info(f"{len(popped)} entries read, {dropped} dropped at a full log")
    if dropped <= 0:
        bench.fail("the stream never found the log full, so nothing was tested")
    if len(popped) != len(expected):
        bench.fail(f"{len(popped)} entries read, expected {len(expected)}")
    for (info, addr), event in zip(popped, expected):
        want = event["code"] | event["port"] << 8 | event["chan"] << 12 | event["id"] << 16
        if info != want or addr != event["addr"]:
            bench.fail(f"syndrome {info:#x} {addr:#x}, expected {want:#x} {event['addr']:#x}")
    await bench.expect(REGS["IRQ_STATUS"], IRQ_OVERFLOW, "IRQ_STATUS after the stream")
    await bench.check_counters()
    bench.verdict()
