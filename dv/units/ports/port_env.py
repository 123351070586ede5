"""Master and fabric models shared by the ACE and ACE-Lite port testbenches."""

import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
from zci_packing import Packed  # noqa: E402

# Decoded transaction types
RNS, RO, RC, RNSD, RS, RU, CU, MU, CS, CI, MI, DVMC, DVMM, RBAR = range(14)
WNS, WU, WLU, WC, WB, EV, WE, WBAR = 16, 17, 18, 19, 20, 21, 22, 23

SUPPORTED = {RNS, RO, RC, RNSD, RS, RU, CU, MU, CS, CI, MI, DVMC, DVMM, RBAR,
             WNS, WU, WLU, WB, WC, WE, EV, WBAR}
# Reads that an ACE port answers itself, in presentation order or at once
PORT_ANSWERED = {RBAR, DVMM, DVMC}
HOLDS_LINE = {RC, RNSD, RS, RU, CU, MU, CS, CI, MI, WU, WLU}
MEM_UPDATE = {WB, WC, WE}
# Their trackers retire at memory B, so the port sends no done pulse and no WACK pulse
RETIRES_AT_B = {WB, WC, WE, EV}
# Writes that pass a pending barrier on AW
PASS_BARRIER = {WB, WC, WE, EV}
# A dropped B of a write that retired at memory B shows only as a missing B
DROP_GRACE = 16
DATALESS = {CU, MU, CS, CI, MI, DVMC, DVMM, RBAR}
LINE_SIZED = {RC, RNSD, RS, RU, CU, MU, CS, CI, MI, WLU, WB, WC, WE, EV}
LOCK_OK = {RNS, RO, RC, RS, CU, WNS, WU}
LITE_ALLOWED = {RNS, RO, CS, CI, MI, WNS, WU, WLU, RBAR, WBAR}

# Snoop encodings by domain class
READ_SNOOP = {0b0000: RO, 0b0001: RS, 0b0010: RC, 0b0011: RNSD, 0b0111: RU, 0b1011: CU,
              0b1100: MU, 0b1110: DVMC, 0b1111: DVMM, 0b1000: CS, 0b1001: CI, 0b1101: MI}
READ_NON_SHARE = {0b0000: RNS, 0b1000: CS, 0b1001: CI, 0b1101: MI}
WRITE_SNOOP = {0b000: WU, 0b001: WLU, 0b010: WC, 0b011: WB, 0b100: EV, 0b101: WE}
WRITE_NON_SHARE = {0b000: WNS, 0b010: WC, 0b011: WB, 0b101: WE}

# Encodings that produce each type on an ordinary domain
READ_ENC = {RNS: (0b0000, 0b00), RO: (0b0000, 0b01), RS: (0b0001, 0b10), RC: (0b0010, 0b01),
            RNSD: (0b0011, 0b01), RU: (0b0111, 0b10), CU: (0b1011, 0b01), MU: (0b1100, 0b01),
            CS: (0b1000, 0b01), CI: (0b1001, 0b10), MI: (0b1101, 0b00), DVMC: (0b1110, 0b01),
            DVMM: (0b1111, 0b01)}
WRITE_ENC = {WNS: (0b000, 0b11), WU: (0b000, 0b01), WLU: (0b001, 0b10), WC: (0b010, 0b00),
             WB: (0b011, 0b01), EV: (0b100, 0b10), WE: (0b101, 0b01)}

OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
FIXED, INCR, WRAP = 0, 1, 2

SYN_ILLEGAL_ENCODING = 1
SYN_TYPE_NOT_ALLOWED = 2
SYN_LOCK_NOT_ALLOWED = 3
SYN_LINE_CROSS = 4
SYN_BAD_SIZE_LEN = 5
SYN_FIXED_BURST = 6
SYN_NARROW_COHERENT = 7
SYN_WRITE_TOO_LONG = 8
SYN_NOT_SUPPORTED = 9
SYN_PORT_DISABLED = 10
SYN_RACK_TIMEOUT = 11
SYN_WACK_TIMEOUT = 12
SYN_R_ACCEPT_TIMEOUT = 16
SYN_B_ACCEPT_TIMEOUT = 17
SYN_WDATA_TIMEOUT = 18
SYN_LATE_ACK = 27
SYN_LATE_SNOOP = 28
CHAN_AR, CHAN_AW, CHAN_W, CHAN_R, CHAN_B = 0, 1, 2, 3, 4
CHAN_CR, CHAN_CD = 6, 7


def addr_in(slice_, line, offset=0):
    """Address of a line in the given slice."""
    return (line << 7) | (slice_ << 6) | offset


REQ = Packed(("txn", 5), ("addr", 40), ("port", 3), ("slot", 5), ("id", 8), ("qos", 4),
             ("prot", 3), ("excl", 1), ("full_line", 1), ("wbuf_line", 4))
CPL = Packed(("port", 3), ("slot", 5), ("trk", 6), ("is_write", 1), ("has_data", 1), ("resp", 4))
LBR = Packed(("slice", 1), ("trk", 6), ("beat", 2))
TRK_REF = Packed(("slice", 1), ("trk", 6))
NOTE = Packed(("port", 3), ("slot", 5), ("beat", 2))
AC = Packed(("addr", 40), ("snoop", 4), ("prot", 3))
CR = Packed(("resp", 5), ("wpend", 1))
CD = Packed(("data", 128), ("last", 1))
FLT = Packed(("code", 5), ("port", 3), ("id", 8), ("addr", 40), ("chan", 3))
WCANCEL = Packed(("port", 3), ("line", 34))
DVM = Packed(("addr", 40), ("addr2", 40), ("two_part", 1), ("prot", 3))


def decode(write, snoop, domain, bar):
    """Return the decoded type, or None for an illegal encoding."""
    if bar & 1:
        if snoop != 0 or domain == 0b11:
            return None
        return WBAR if write else RBAR
    if write:
        if domain in (1, 2):
            return WRITE_SNOOP.get(snoop)
        table = WRITE_NON_SHARE if domain == 0 else {0b000: WNS}
        return table.get(snoop)
    if domain in (1, 2):
        return READ_SNOOP.get(snoop)
    table = READ_NON_SHARE if domain == 0 else {0b0000: RNS}
    return table.get(snoop)


def expect_outcome(write, lite, enable, snoop, domain, bar, lock, addr, length, size, burst):
    """Reference checker: (type, carried, resp, syndrome)."""
    txn = decode(write, snoop, domain, bar)
    shown = txn if txn is not None else (WNS if write else RNS)
    # Barrier halves and DVM Complete are carried by a disabled port, to keep pairs and Syncs whole
    if not enable and txn not in (RBAR, WBAR, DVMC):
        return shown, False, SLVERR, SYN_PORT_DISABLED
    if txn is None:
        return shown, False, DECERR, SYN_ILLEGAL_ENCODING
    if lite and txn not in LITE_ALLOWED:
        return txn, False, DECERR, SYN_TYPE_NOT_ALLOWED
    if lock and txn not in LOCK_OK:
        return txn, False, DECERR, SYN_LOCK_NOT_ALLOWED
    nbytes = 1 << size
    offset = addr % 64
    total = (length + 1) * nbytes
    aligned = offset - offset % nbytes
    crosses = total > 64 if burst == WRAP else aligned + total > 64
    burst_checked = txn not in (DVMC, DVMM, RBAR, WBAR)
    if burst_checked and txn in LINE_SIZED:
        whole = length == 3 and size == 4 and burst in (INCR, WRAP) and offset % 16 == 0
        if not whole:
            return txn, False, DECERR, SYN_BAD_SIZE_LEN
        if crosses:
            return txn, False, DECERR, SYN_LINE_CROSS
    if burst_checked and txn not in LINE_SIZED:
        page_end = addr % 4096 - offset + aligned + total
        bad = burst == 3 or size > 4 or (
            burst == WRAP and (length not in (1, 3, 7, 15) or offset % nbytes != 0)) or (
            burst == INCR and page_end > 4096)
        if bad:
            return txn, False, DECERR, SYN_BAD_SIZE_LEN
    if burst_checked and burst == FIXED:
        return txn, False, SLVERR, SYN_FIXED_BURST
    if txn in (RO, WU) and size != 4 and length != 0:
        return txn, False, SLVERR, SYN_NARROW_COHERENT
    if txn in (RO, WU) and crosses:
        return txn, False, DECERR, SYN_LINE_CROSS
    if write and not lite and burst_checked and burst != WRAP and aligned + total > 256:
        return txn, False, SLVERR, SYN_WRITE_TOO_LONG
    if txn not in SUPPORTED or (lock and crosses):
        return txn, False, SLVERR, SYN_NOT_SUPPORTED
    return txn, True, OKAY, 0


def line_pieces(addr, length, size, burst):
    """Line addresses a burst touches, in the order its transfers first reach them."""
    lines = []
    for a in transfer_addresses(addr, length, size, burst):
        if a >> 6 not in lines:
            lines.append(a >> 6)
    return lines


def transfer_addresses(addr, length, size, burst):
    """Byte address of every transfer of a burst, by the AXI formulas."""
    nbytes = 1 << size
    count = length + 1
    aligned = addr - addr % nbytes
    addrs = [addr]
    if burst == WRAP:
        total = nbytes * count
        lower = addr - addr % total
        for n in range(1, count):
            a = aligned + n * nbytes
            if a >= lower + total:
                a -= total
            addrs.append(a)
    elif burst == FIXED:
        addrs += [addr] * (count - 1)
    else:
        addrs += [aligned + n * nbytes for n in range(1, count)]
    return addrs


def lane_strobe(addr, size):
    """Write strobe of one transfer on a 16-byte bus."""
    nbytes = 1 << size
    low = addr % 16
    first = low - low % nbytes if nbytes > 1 else low
    mask = 0
    for b in range(addr % 16, first + nbytes):
        mask |= 1 << b
    return mask


class Txn:
    """One request seen from the master side."""

    def __init__(self, write, **fields):
        self.write = write
        self.__dict__.update(fields)
        self.presented = False
        self.delivered = False
        self.cpl_sent = False
        self.trk = None
        self.slice = (self.addr >> 6) & 1
        self.beats_seen = 0
        self.wbeats_sent = 0
        self.w_done = False
        self.cpl_resp = 0
        self.has_data = 1
        self.cpl_delay = None
        self.cancel_expected = False
        self.w_hold = False
        self.w_limit = None
        self.quar_local = False
        self.cancelled = False


class Part:
    """One line piece of a write."""

    def __init__(self, line, addr, resp):
        self.line = line
        self.addr = addr
        self.resp = resp
        self.slice = line & 1
        self.image = [[0] * 16 for _ in range(4)]
        self.image_strb = [0] * 4
        self.beats_total = 0
        self.beats_sent = 0
        self.presented = False
        self.cpl_sent = False
        self.trk = None
        self.wbuf_line = None


class PortEnv:
    """Drives one port from both sides and checks it against the models."""

    def __init__(self, dut, ace, seed=1, port=0):
        self.dut = dut
        self.ace = ace
        self.port = port
        self.rng = random.Random(seed)
        self.id_bits = 6 if ace else 8
        self.cycle = 0
        self.errors = []
        # Handshake probabilities and delays
        self.p_rready = 0.8
        self.p_bready = 0.8
        self.p_ar_req_ready = 0.7
        self.p_aw_req_ready = 0.7
        self.p_lbr_ready = 0.8
        self.p_acready = 0.7
        self.p_cd_ready = 0.7
        self.p_ar_gap = 0.2
        self.p_w_gap = 0.2
        self.cpl_delay = (1, 20)
        self.ack_delay = (1, 6)
        self.cr_delay = (0, 8)
        self.aw_req_filter = None
        self.ar_req_filter = None
        # The fabric mover reads a buffer beat with this probability, and may start the next
        # line in the cycle it frees one
        self.p_mover = 0.8
        self.mover_overlap = False
        self.hold_rack = False
        self.hold_wack = False
        self.enable = 1
        self.ack_timeout = 0
        self.snoop_timeout = 64
        self.resp_timeout = 0
        self.wdata_timeout = 0
        self.quar = 0
        self.wcancel_log = []
        self.piece_trk = set()
        # The master never sends RACK or WACK, or never takes R or B
        self.ack_lost = False
        self.resp_drop = False
        self.dropped = []
        # Master queues
        self.ar_queue = deque()
        self.aw_queue = deque()
        self.w_queue = deque()
        self.ar_cur = None
        self.aw_cur = None
        self.w_cur = None
        self.rd_by_id = {}
        self.wr_by_id = {}
        self.rd_unpresented = []
        self.wr_unpresented = []
        self.rd_done = []
        self.wr_done = []
        self.rack_queue = deque()
        self.wack_queue = deque()
        # Fabric side
        self.trk_free = [list(range(64)), list(range(64))]
        self.line_data = {}
        # Line buffer writes of read data and their notices
        self.note_sched = []
        self.note_lanes = [[deque(), deque()], [deque(), deque()]]
        self.written = set()
        self.trk_owner = {}
        self.p_note_noise = 0.2
        self.note_delay = None
        self.cpl_sched = [[], []]
        self.lbr_pending = None
        self.mover = deque()
        self.mover_beat = None
        self.mover_free = None
        self.expect_rdone = deque()
        self.expect_bdone = []
        self.expect_rack = deque()
        self.expect_wack = deque()
        self.expect_flt = []
        self.seen_flt = []
        self.ar_req_log = []
        self.aw_req_log = []
        # Barriers: halves taken and not yet released, and the central unit
        self.bar_aw_open = deque()
        self.bar_ar_open = deque()
        self.bar_armed = True
        self.bar_pulse = False
        self.bar_hold = False
        self.bar_log = []
        self.has_bar = hasattr(dut, "i_bar_done")
        self.has_mu_bdone = ace and hasattr(dut, "o_mu_bdone_valid")
        self.mu_bdone_log = []
        # DVM messages taken and not yet sent, the open request, and DVM Complete pulses
        self.has_dvm = ace and hasattr(dut, "i_dvm_done")
        self.dvm_taken = deque()
        self.dvm_open = None
        self.dvm_due = 0
        self.dvm_delay = (1, 30)
        self.p_dvm_ready = 0.6
        self.dvm_log = []
        self.dvm_cpl_expect = []
        # ARs in the AR register of an ACE port, which the read channel takes in order
        self.ar_reg = deque()
        self.dvm_cpl_seen = []
        self.quar_start = None
        self.r_last_log = []
        self.b_log = []
        # R beat and B offered and not yet taken, which must stay until taken,
        # and the held ones taken after their transaction was dropped
        self.r_offer = None
        self.b_offer = None
        self.r_beat_log = []
        self.b_beat_log = []
        self.held_r_log = []
        self.held_b_log = []
        # Snoops
        self.snp_queue = deque()
        self.snp_cur = None
        self.snp_open = None
        self.expect_cr = deque()
        self.cr_log = []
        self.cd_log = []
        # A test may drive the snoop channels itself
        self.snoop_hook = None
        self.snp_take_log = []
        self.rack_cycles = []

    # Set-up

    async def start(self, init_delay=20):
        cocotb.start_soon(clock_task(self.dut))
        if self.has_dvm:
            cocotb.start_soon(self.dvm_cpl_monitor())
        self.drive_idle()
        await self.reset(init_delay)

    def drive_idle(self):
        dut = self.dut
        for name in ("i_arvalid", "i_awvalid", "i_wvalid", "i_rready", "i_bready",
                     "i_ar_req_ready", "i_aw_req_ready", "i_wbuf_rd_valid", "i_wbuf_free_valid",
                     "i_cpl_valid", "i_lbr_ready", "i_lbr_data_valid", "i_init_done",
                     "i_note_valid", "i_note"):
            getattr(dut, name).value = 0
        for name in ("i_arid", "i_araddr", "i_arlen", "i_arsize", "i_arburst", "i_arlock",
                     "i_arcache", "i_arprot", "i_arqos", "i_arsnoop", "i_ardomain", "i_arbar",
                     "i_awid", "i_awaddr", "i_awlen", "i_awsize", "i_awburst", "i_awlock",
                     "i_awcache", "i_awprot", "i_awqos", "i_awsnoop", "i_awdomain", "i_awbar",
                     "i_wdata", "i_wstrb", "i_wlast", "i_wbuf_rd_line", "i_wbuf_rd_beat",
                     "i_wbuf_free_line", "i_cpl", "i_lbr_data"):
            getattr(dut, name).value = 0
        dut.i_enable.value = 1
        dut.i_resp_timeout.value = 0
        dut.i_wdata_timeout.value = 0
        dut.i_quar.value = 0
        dut.i_rd_interleave_off.value = 0
        dut.i_lbr_err.value = 0
        if self.has_bar:
            dut.i_bar_done.value = 0
            dut.i_ack_timeout.value = 0
        if self.ace:
            for name in ("i_rack", "i_wack", "i_acready", "i_crvalid", "i_crresp", "i_cdvalid",
                         "i_cddata", "i_cdlast", "i_snp_valid", "i_snp", "i_cd_ready",
                         "i_snp_timed_out", "i_ack_timeout"):
                getattr(dut, name).value = 0
            dut.i_snoop_timeout.value = self.snoop_timeout
            if self.has_dvm:
                dut.i_dvm_ready.value = 0
                dut.i_dvm_done.value = 0

    async def reset(self, init_delay):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_init_done.value = 0
        for n in range(5):
            await FallingEdge(dut.i_clk)
            self.check_readies_low("reset")
            if n > 0:
                self.check_valids_low("reset")
        dut.i_rst_n.value = 1
        for _ in range(init_delay):
            await FallingEdge(dut.i_clk)
            self.check_readies_low("init")
        dut.i_init_done.value = 1

    def readies(self):
        dut = self.dut
        names = ["o_arready", "o_awready", "o_wready"]
        if self.ace:
            names += ["o_crready", "o_cdready", "o_snp_ready"]
        return {n: int(getattr(dut, n).value) for n in names}

    def check_valids_low(self, phase):
        names = ["o_rvalid", "o_bvalid", "o_ar_req_valid", "o_aw_req_valid", "o_lbr_valid",
                 "o_flt_valid", "o_rdone_valid", "o_bdone_valid"]
        if self.ace:
            names += ["o_acvalid", "o_cr_valid", "o_cd_valid", "o_rack_valid", "o_wack_valid",
                      "o_wcancel_valid"]
        for name in names:
            if int(getattr(self.dut, name).value):
                self.error(f"{name} high during {phase}")

    async def restart(self, init_delay):
        """Reset the port in mid-traffic and return a fresh environment for it."""
        env = PortEnv(self.dut, self.ace, seed=self.rng.randrange(1 << 16), port=self.port)
        env.cycle = self.cycle
        env.drive_idle()
        await env.reset(init_delay)
        return env

    def check_readies_low(self, phase):
        for name, value in self.readies().items():
            if value:
                self.error(f"{name} high during {phase}")

    def error(self, text):
        msg = f"cycle {self.cycle}: {text}"
        self.dut._log.error(msg)
        self.errors.append(msg)

    # Master requests

    def read(self, txn=None, addr=0, length=3, size=4, burst=INCR, rid=0, lock=0, qos=0, prot=0,
             snoop=None, domain=None, bar=0, cpl_delay=None, has_data=1, cpl_resp=None):
        if snoop is None:
            snoop, domain = READ_ENC[txn]
        kind, carried, resp, syn = expect_outcome(
            False, not self.ace, self.enable, snoop, domain, bar, lock, addr, length, size, burst)
        if self.quar:
            carried, resp, syn = False, SLVERR, 0
        answered = carried and kind in PORT_ANSWERED
        if answered:
            carried = False
        rec = Txn(False, id=rid, addr=addr, len=length, size=size, burst=burst, lock=lock,
                  qos=qos, prot=prot, snoop=snoop, domain=domain, bar=bar, txn=kind,
                  carried=carried, resp=resp, syn=syn)
        rec.port_answered = answered
        rec.bar_released = False
        rec.dvm_done = False
        # An INCR ReadNoSnoop over several lines enters the fabric as one piece per line
        rec.rparts = None
        lines = line_pieces(addr, length, size, burst)
        if carried and burst == INCR and len(lines) > 1:
            rec.rparts = [Part(line, addr if n == 0 else line << 6, 0)
                          for n, line in enumerate(lines)]
        rec.cpl_delay = cpl_delay
        rec.has_data = 0 if kind in DATALESS else has_data
        if cpl_resp is None:
            cpl_resp = self.rng.choice([0, 0, 0, 0b1000, 0b0100, 0b1100]) if self.ace else 0
        rec.cpl_resp = cpl_resp
        self.ar_queue.append(rec)
        return rec

    def write(self, txn=None, addr=0, length=3, size=4, burst=INCR, wid=0, lock=0, qos=0, prot=0,
              snoop=None, domain=None, bar=0, strobes=None, cpl_delay=None, cpl_resp=OKAY,
              part_resp=None):
        if snoop is None:
            snoop, domain = WRITE_ENC[txn]
        kind, carried, resp, syn = expect_outcome(
            True, not self.ace, self.enable, snoop, domain, bar, lock, addr, length, size, burst)
        if self.quar:
            carried, resp, syn = False, SLVERR, 0
        rec = Txn(True, id=wid, addr=addr, len=length, size=size, burst=burst, lock=lock,
                  qos=qos, prot=prot, snoop=snoop, domain=domain, bar=bar, txn=kind,
                  carried=carried, resp=resp, syn=syn)
        rec.cpl_delay = cpl_delay
        rec.cpl_resp = cpl_resp
        rec.quar_local = bool(self.quar)
        no_data = bool(bar & 1) or decode(True, snoop, domain, bar) == EV
        rec.beats = []
        lines = [addr >> 6] if no_data else line_pieces(addr, length, size, burst)
        rec.parts = []
        for n, line in enumerate(lines):
            resp = cpl_resp if part_resp is None else part_resp[n]
            rec.parts.append(Part(line, addr if line == addr >> 6 else line << 6, resp))
        if not no_data:
            parts = {part.line: part for part in rec.parts}
            for n, a in enumerate(transfer_addresses(addr, length, size, burst)):
                data = self.rng.getrandbits(128)
                strb = lane_strobe(a, size) if strobes is None else strobes[n]
                last = n == length
                part = parts[a >> 6]
                rec.beats.append((data, strb, last, part))
                part.beats_total += 1
                beat = (a >> 4) & 3
                for b in range(16):
                    if strb >> b & 1:
                        part.image[beat][b] = (data >> (8 * b)) & 0xFF
                part.image_strb[beat] |= strb
        rec.image = rec.parts[0].image
        rec.image_strb = rec.parts[0].image_strb
        self.aw_queue.append(rec)
        return rec

    def snoop(self, addr, snoop=0b0001, prot=0, crresp=0, cd_first=False):
        self.snp_queue.append(dict(addr=addr, snoop=snoop, prot=prot, crresp=crresp,
                                   cd_first=cd_first,
                                   data=[self.rng.getrandbits(128) for _ in range(4)]))

    def idle(self):
        return (not self.ar_queue and not self.aw_queue and self.ar_cur is None
                and self.aw_cur is None and all(not q for q in self.rd_by_id.values())
                and all(not q for q in self.wr_by_id.values()) and not self.rack_queue
                and not self.wack_queue and not self.snp_queue and self.snp_cur is None
                and self.snp_open is None and not self.w_queue and self.w_cur is None)

    async def run(self, cycles=None, until_idle=True, limit=20000):
        count = 0
        while True:
            await self.step()
            count += 1
            if cycles is not None and count >= cycles and not until_idle:
                break
            if until_idle and (cycles is None or count >= cycles) and self.idle():
                for _ in range(10):
                    await self.step()
                break
            if count > limit:
                self.error("traffic did not finish")
                break

    def quarantine(self):
        """Quarantine the port, with the master no longer taking responses in time."""
        self.quar = 1
        self.resp_drop = True

    async def release(self):
        self.quar = 0
        self.resp_drop = False
        await self.step()

    def withdraw_w(self, rec):
        """Drop the W beats that the master still owes for a write."""
        self.w_queue = type(self.w_queue)(item for item in self.w_queue if item[0] is not rec)

    def random_backpressure(self):
        """Hold off the responses and the fabric's request and beat readies at random."""
        self.p_rready = 0.6
        self.p_bready = 0.6
        self.p_ar_req_ready = 0.5
        self.p_aw_req_ready = 0.5
        self.p_lbr_ready = 0.6

    def check_held_barrier(self, held, other, earlier, channel, kind):
        """Check a barrier pair whose half on channel waited behind earlier requests of its kind."""
        gap = held.accept_cycle - other.accept_cycle
        partner = "AW" if channel == "AR" else "AR"
        self.dut._log.info("barrier behind held %ss: %s half taken %d cycles after the %s half, pair "
                           "released in cycle %s", kind, channel, gap, partner, self.bar_log)
        if gap <= 3 * self.ack_timeout:
            self.error(f"{channel} half taken {gap} cycles after the {partner} half, the case is not reached")
        if len(self.bar_log) != 1 or not (held.delivered and other.delivered):
            self.error(f"pair released {len(self.bar_log)} times, halves answered {channel} {held.delivered}, "
                       f"{partner} {other.delivered}")
        if not all(rec.delivered for rec in earlier):
            self.error(f"an earlier {kind} did not finish")
        if self.seen_flt:
            self.error(f"fault events {self.seen_flt} for a correct barrier")

    def finish(self):
        self.check_dvm_cpl()
        for name, q in (("rdone", self.expect_rdone), ("bdone", self.expect_bdone),
                        ("rack", self.expect_rack), ("wack", self.expect_wack),
                        ("cr", self.expect_cr)):
            if q:
                self.error(f"missing {name} events: {list(q)[:4]}")
        missing = list(self.expect_flt)
        if missing:
            self.error(f"missing fault events: {missing[:4]}")
        if self.has_mu_bdone:
            self.check_mu_bdone()
        assert not self.errors, "\n".join(self.errors[:20])

    # One clock cycle

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        if self.ace and self.snoop_hook is None and self.present_snoop():
            await Timer(1, unit="ps")
        self.check_events()
        if self.has_dvm:
            self.read_channel_take()
        if self.has_bar:
            self.write_side_bar_take()
        self.master_ar()
        self.master_aw()
        # Snoop answers see the AW driven in this cycle and the B not yet taken
        if self.ace:
            (self.snoop_hook or self.snoop_side)()
        self.master_w()
        self.master_r()
        self.master_b()
        if self.ace:
            self.master_acks()
        self.fabric_ar()
        self.fabric_aw()
        self.fabric_mover()
        self.fabric_cpl()
        self.fabric_notes()
        self.fabric_lbr()
        if self.has_bar:
            self.bar_unit()
        if self.has_dvm:
            self.dvm_unit()
        dut.i_enable.value = self.enable
        dut.i_resp_timeout.value = self.resp_timeout
        dut.i_wdata_timeout.value = self.wdata_timeout
        dut.i_quar.value = self.quar
        if self.ace or self.has_bar:
            dut.i_ack_timeout.value = self.ack_timeout
        if self.ace:
            dut.i_snoop_timeout.value = self.snoop_timeout

    def check_events(self):
        dut = self.dut
        if int(dut.o_rdone_valid.value):
            ref = TRK_REF.unpack(int(dut.o_rdone.value))
            got = (ref["slice"], ref["trk"])
            rec = None
            if self.resp_drop and got not in self.expect_rdone:
                rec = self.drop_match(self.rd_by_id, got)
            if rec is not None:
                self.rd_done.append(rec)
                if not self.ace or rec.txn not in HOLDS_LINE:
                    self.trk_free[rec.slice].append(rec.trk)
                if self.ace:
                    self.master_rack(rec)
            elif not self.expect_rdone or self.expect_rdone[0] != got:
                self.error(f"unexpected rdone {got}, expected {list(self.expect_rdone)[:2]}")
            else:
                self.expect_rdone.popleft()
            owner = self.trk_owner.get(got)
            if owner is not None:
                owner.quiet = True
        if int(dut.o_bdone_valid.value):
            ref = TRK_REF.unpack(int(dut.o_bdone.value))
            got = (ref["slice"], ref["trk"])
            # Pieces of a split write retire as they complete, so the order is free
            rec = None
            if self.resp_drop and got not in self.expect_bdone:
                rec = self.drop_match(self.wr_by_id, got)
                if rec is not None:
                    self.wr_done.append(rec)
                    self.write_delivered(rec)
            if rec is not None:
                self.expect_bdone.remove(got)
            elif got not in self.expect_bdone:
                self.error(f"unexpected bdone {got}, expected {list(self.expect_bdone)[:2]}")
            else:
                self.expect_bdone.remove(got)
                if got in self.piece_trk:
                    self.piece_trk.remove(got)
                    self.trk_free[got[0]].append(got[1])
        if self.has_mu_bdone and int(dut.o_mu_bdone_valid.value):
            wc = WCANCEL.unpack(int(dut.o_mu_bdone.value))
            self.mu_bdone_log.append((wc["port"], wc["line"], self.cycle))
        if self.ace and int(dut.o_wcancel_valid.value):
            wc = WCANCEL.unpack(int(dut.o_wcancel.value))
            self.wcancel_log.append((wc["port"], wc["line"], self.cycle))
            for queue in self.wr_by_id.values():
                for rec in queue:
                    if rec.cancel_expected and rec.addr >> 6 == wc["line"]:
                        rec.cancelled = True
        if self.ace:
            for sig, val, q, name in ((dut.o_rack_valid, dut.o_rack, self.expect_rack, "rack"),
                                      (dut.o_wack_valid, dut.o_wack, self.expect_wack, "wack")):
                if int(sig.value):
                    ref = TRK_REF.unpack(int(val.value))
                    got = (ref["slice"], ref["trk"])
                    if not q or q[0] != got:
                        self.error(f"unexpected {name} {got}, expected {list(q)[:2]}")
                    else:
                        q.popleft()
        if self.resp_drop:
            self.drop_silent()
            self.drop_port_answered()
        if int(dut.o_flt_valid.value):
            flt = FLT.unpack(int(dut.o_flt.value))
            key = (flt["code"], flt["port"], flt["id"], flt["addr"], flt["chan"])
            self.seen_flt.append(key)
            if key in self.expect_flt:
                self.expect_flt.remove(key)
            else:
                self.error(f"unexpected fault event {key}")

    # Master side

    def master_ar(self):
        dut = self.dut
        ready = int(dut.o_arready.value)
        if self.ar_cur is None and self.ar_queue and self.rng.random() >= self.p_ar_gap:
            self.ar_cur = self.ar_queue.popleft()
        rec = self.ar_cur
        if rec is None:
            dut.i_arvalid.value = 0
            return
        dut.i_arvalid.value = 1
        dut.i_arid.value = rec.id
        dut.i_araddr.value = rec.addr
        dut.i_arlen.value = rec.len
        dut.i_arsize.value = rec.size
        dut.i_arburst.value = rec.burst
        dut.i_arlock.value = rec.lock
        dut.i_arcache.value = 0b0011
        dut.i_arprot.value = rec.prot
        dut.i_arqos.value = rec.qos
        dut.i_arsnoop.value = rec.snoop
        dut.i_ardomain.value = rec.domain
        dut.i_arbar.value = rec.bar
        if ready:
            self.ar_cur = None
            rec.accept_cycle = self.cycle
            if self.has_dvm:
                self.ar_reg.append(rec)
            self.read_taken(rec)
            self.rd_by_id.setdefault(rec.id, deque()).append(rec)
            if rec.carried:
                self.rd_unpresented.append(rec)
            elif rec.syn:
                self.expect_flt.append((rec.syn, self.port, rec.id, rec.addr, CHAN_AR))

    def master_aw(self):
        dut = self.dut
        ready = int(dut.o_awready.value)
        if self.aw_cur is None and self.aw_queue and self.rng.random() >= self.p_ar_gap:
            self.aw_cur = self.aw_queue.popleft()
            for beat in self.aw_cur.beats:
                self.w_queue.append((self.aw_cur, beat))
        rec = self.aw_cur
        if rec is None:
            dut.i_awvalid.value = 0
            return
        dut.i_awvalid.value = 1
        dut.i_awid.value = rec.id
        dut.i_awaddr.value = rec.addr
        dut.i_awlen.value = rec.len
        dut.i_awsize.value = rec.size
        dut.i_awburst.value = rec.burst
        dut.i_awlock.value = rec.lock
        dut.i_awcache.value = 0b0011
        dut.i_awprot.value = rec.prot
        dut.i_awqos.value = rec.qos
        dut.i_awsnoop.value = rec.snoop
        dut.i_awdomain.value = rec.domain
        dut.i_awbar.value = rec.bar
        if ready:
            self.aw_cur = None
            rec.accept_cycle = self.cycle
            rec.aw_done = True
            if not rec.beats:
                rec.w_done = True
            rec.after_bar = self.bar_aw_open[-1] if self.bar_aw_open else None
            if rec.carried and rec.txn == WBAR:
                rec.earlier = [w for q in self.wr_by_id.values() for w in q]
                rec.bar_released = False
                self.bar_aw_open.append(rec)
            self.wr_by_id.setdefault(rec.id, deque()).append(rec)
            if rec.carried and rec.txn != WBAR:
                self.wr_unpresented.append(rec)
            elif rec.syn:
                self.expect_flt.append((rec.syn, self.port, rec.id, rec.addr, CHAN_AW))

    def master_w(self):
        dut = self.dut
        ready = int(dut.o_wready.value)
        if self.w_cur is None and self.w_queue and self.rng.random() >= self.p_w_gap:
            rec = self.w_queue[0][0]
            held = rec.w_hold or (rec.w_limit is not None and rec.wbeats_sent >= rec.w_limit)
            if not held:
                self.w_cur = self.w_queue.popleft()
        if self.w_cur is None:
            dut.i_wvalid.value = 0
            return
        rec, (data, strb, last, part) = self.w_cur
        dut.i_wvalid.value = 1
        dut.i_wdata.value = data
        dut.i_wstrb.value = strb
        dut.i_wlast.value = int(last)
        if ready:
            if not getattr(rec, "aw_done", False):
                self.error("W beat taken before its AW")
            self.w_cur = None
            rec.wbeats_sent += 1
            part.beats_sent += 1
            if rec.wbeats_sent == len(rec.beats):
                rec.w_done = True

    def master_r(self):
        dut = self.dut
        valid = int(dut.o_rvalid.value)
        if valid:
            beat = (int(dut.o_rid.value), int(dut.o_rdata.value), int(dut.o_rresp.value),
                    int(dut.o_rlast.value))
        if self.r_offer is not None:
            if not valid:
                self.error(f"RVALID of ID {self.r_offer[0][0]} lowered without a handshake")
                self.r_offer = None
            elif beat != self.r_offer[0]:
                self.error(f"R beat of ID {self.r_offer[0][0]} changed while offered: "
                           f"{self.r_offer[0]} then {beat}")
        ready = int(self.rng.random() < self.p_rready)
        dut.i_rready.value = ready
        if not valid:
            return
        if not ready:
            if self.r_offer is None:
                queue = self.rd_by_id.get(beat[0])
                self.r_offer = (beat, queue[0] if queue else None)
            return
        offer, self.r_offer = self.r_offer, None
        self.r_beat_log.append((self.cycle, beat))
        if offer is not None and beat == offer[0] and self.held_taken(self.rd_by_id, beat[0], offer[1]):
            self.held_r_log.append((self.cycle, beat))
            # A held last beat taken after the release owes the RACK of a retired read
            if self.ace and beat[3] and not self.resp_drop:
                self.late_ack(CHAN_R)
            return
        rid, data, rresp, rlast = beat
        queue = self.rd_by_id.get(rid)
        if not queue:
            self.error(f"R beat for ID {rid} with no read open")
            return
        rec = queue[0]
        nbeats = 1 if rec.txn in DATALESS else rec.len + 1
        n = rec.beats_seen
        piece = None
        if rec.carried and rec.rparts:
            addrs = transfer_addresses(rec.addr, rec.len, rec.size, rec.burst)
            piece = next(p for p in rec.rparts if p.line == addrs[n] >> 6)
            if not piece.cpl_sent:
                self.error(f"R beat of ID {rid} before the completion of its piece")
            exp_resp = rec.cpl_resp if self.ace else rec.cpl_resp & 3
            exp_data = self.line_data[(piece.slice, piece.trk)][(addrs[n] >> 4) & 3]
            if n == nbeats - 1 or addrs[n + 1] >> 6 != piece.line:
                self.expect_rdone.append((piece.slice, piece.trk))
                self.trk_free[piece.slice].append(piece.trk)
        elif rec.carried:
            if not rec.cpl_sent:
                self.error(f"R beat of ID {rid} before its completion")
            exp_resp = rec.cpl_resp if self.ace else rec.cpl_resp & 3
            if rec.has_data:
                addrs = transfer_addresses(rec.addr, rec.len, rec.size, rec.burst)
                beat = (addrs[n] >> 4) & 3
                exp_data = self.line_data[(rec.slice, rec.trk)][beat]
            else:
                exp_data = 0
        else:
            exp_resp = rec.resp
            exp_data = 0
            if n == 0:
                self.check_port_answer(rec)
        if data != exp_data:
            self.error(f"R data of ID {rid} beat {n} is {data:#x}, expected {exp_data:#x}")
        if rresp != exp_resp:
            self.error(f"RRESP of ID {rid} beat {n} is {rresp:#x}, expected {exp_resp:#x}")
        if rlast != int(n == nbeats - 1):
            self.error(f"RLAST of ID {rid} beat {n} is {rlast}, burst of {nbeats}")
        if n == 0:
            rec.first_cycle = self.cycle
        rec.beats_seen += 1
        if rec.beats_seen == nbeats or rlast:
            queue.popleft()
            rec.delivered = True
            rec.last_cycle = self.cycle
            self.r_last_log.append(rec)
            self.rd_done.append(rec)
            if rec.carried and not rec.rparts:
                self.expect_rdone.append((rec.slice, rec.trk))
                if not self.ace or rec.txn not in HOLDS_LINE:
                    self.trk_free[rec.slice].append(rec.trk)
            if self.ace:
                self.master_rack(rec)

    def master_b(self):
        dut = self.dut
        valid = int(dut.o_bvalid.value)
        if valid:
            resp = (int(dut.o_bid.value), int(dut.o_bresp.value))
        if self.b_offer is not None:
            if not valid:
                self.error(f"BVALID of ID {self.b_offer[0][0]} lowered without a handshake")
                self.b_offer = None
            elif resp != self.b_offer[0]:
                self.error(f"B of ID {self.b_offer[0][0]} changed while offered: "
                           f"{self.b_offer[0]} then {resp}")
        ready = int(self.rng.random() < self.p_bready)
        dut.i_bready.value = ready
        if not valid:
            return
        if not ready:
            if self.b_offer is None:
                queue = self.wr_by_id.get(resp[0])
                self.b_offer = (resp, queue[0] if queue else None)
            return
        offer, self.b_offer = self.b_offer, None
        self.b_beat_log.append((self.cycle, resp))
        if offer is not None and resp == offer[0] and self.held_taken(self.wr_by_id, resp[0], offer[1]):
            self.held_b_log.append((self.cycle, resp))
            if self.ace and not self.resp_drop:
                self.late_ack(CHAN_B)
            return
        bid, bresp = resp
        queue = self.wr_by_id.get(bid)
        if not queue:
            self.error(f"B for ID {bid} with no write open")
            return
        rec = queue.popleft()
        if not rec.w_done and not rec.cancel_expected and not rec.quar_local:
            self.error(f"B of ID {bid} before its W data")
        exp = max(part.resp for part in rec.parts) if rec.carried else rec.resp
        if rec.cancel_expected:
            exp = max([SLVERR] + [part.resp for part in rec.parts if part.presented])
        if rec.carried and any(p.presented and not p.cpl_sent for p in rec.parts):
            self.error(f"B of ID {bid} before its completion")
        if rec.txn == WBAR and rec.carried:
            if not rec.bar_released:
                self.error(f"B of barrier ID {bid} before its pair completed")
        elif rec.carried and not rec.cpl_sent and not rec.cancel_expected:
            self.error(f"B of ID {bid} before all its pieces completed")
        if bresp != exp:
            self.error(f"BRESP of ID {bid} is {bresp}, expected {exp}")
        rec.delivered = True
        rec.last_cycle = self.cycle
        self.b_log.append(rec)
        self.wr_done.append(rec)
        self.write_delivered(rec)

    def held_taken(self, by_id, rid, rec):
        """A held response is one whose transaction the port dropped while it was offered."""
        queue = by_id.get(rid)
        return rec is not None and rec in self.dropped and not (queue and queue[0] is rec)

    def late_ack(self, chan):
        """Acknowledge a held response, which the port absorbs as late."""
        due = self.cycle + self.rng.randint(*self.ack_delay)
        (self.rack_queue if chan == CHAN_R else self.wack_queue).append((due, None))
        self.expect_flt.append((SYN_LATE_ACK, self.port, 0, 0, chan))

    def check_mu_bdone(self):
        """One pulse per memory-update write that entered the fabric, the cycle after its B."""
        expect = sorted((self.port, rec.addr >> 6) for rec in self.wr_done
                        if rec.carried and rec.presented and rec.txn in MEM_UPDATE
                        and not rec.cancel_expected)
        seen = sorted((port, line) for port, line, _ in self.mu_bdone_log)
        if seen != expect:
            self.error(f"memory-update B pulses {seen[:4]}, expected {expect[:4]}")
        cycles = {(self.port, line, cycle) for _, line, cycle in self.mu_bdone_log}
        for rec in self.wr_done:
            if rec.carried and rec.presented and rec.txn in MEM_UPDATE and rec in self.b_log \
                    and not rec.cancel_expected \
                    and (self.port, rec.addr >> 6, rec.last_cycle + 1) not in cycles:
                self.error(f"no memory-update B pulse the cycle after the B of {rec.addr:#x}")

    def drop_silent(self):
        """Count a write as dropped when it gets no B and its port sends no done pulse for it."""
        for queue in self.wr_by_id.values():
            while queue:
                rec = queue[0]
                if rec.txn == WBAR and rec.carried:
                    since = getattr(rec, "release_cycle", None)
                else:
                    silent = rec.carried and rec.presented and rec.txn in RETIRES_AT_B
                    since = rec.cpl_cycle if silent and rec.cpl_sent else None
                if since is None or self.cycle - since <= DROP_GRACE:
                    break
                queue.popleft()
                rec.delivered = True
                rec.last_cycle = self.cycle
                self.dropped.append(rec)
                self.wr_done.append(rec)
                self.write_delivered(rec)

    def write_delivered(self, rec):
        """Expect the done pulse and the acknowledge of a write whose B went out or was dropped."""
        entered = rec.carried and rec.presented
        if entered and len(rec.parts) == 1 and not (self.ace and rec.txn in RETIRES_AT_B):
            self.expect_bdone.append((rec.slice, rec.trk))
            if not self.ace or rec.txn not in HOLDS_LINE:
                self.trk_free[rec.slice].append(rec.trk)
        if not self.ace:
            return
        if self.ack_lost or self.resp_drop:
            if entered and rec.txn in HOLDS_LINE:
                self.expect_wack.append((rec.slice, rec.trk))
                self.trk_free[rec.slice].append(rec.trk)
        else:
            self.wack_queue.append((self.cycle + self.rng.randint(*self.ack_delay), rec))

    def master_rack(self, rec):
        if self.ack_lost or self.resp_drop:
            if rec.carried and rec.txn in HOLDS_LINE:
                self.expect_rack.append((rec.slice, rec.trk))
                self.trk_free[rec.slice].append(rec.trk)
        else:
            self.rack_queue.append((self.cycle + self.rng.randint(*self.ack_delay), rec))

    def drop_match(self, by_id, got):
        """Find the open request whose response the port dropped, by its tracker."""
        for queue in by_id.values():
            if queue and queue[0].carried and queue[0].cpl_sent and not queue[0].delivered \
                    and (queue[0].slice, queue[0].trk) == got:
                rec = queue.popleft()
                rec.delivered = True
                rec.last_cycle = self.cycle
                self.dropped.append(rec)
                return rec
        return None

    def master_acks(self):
        dut = self.dut
        dut.i_rack.value = 0
        dut.i_wack.value = 0
        if self.rack_queue and self.rack_queue[0][0] <= self.cycle and not self.hold_rack:
            _, rec = self.rack_queue.popleft()
            dut.i_rack.value = 1
            self.rack_cycles.append(self.cycle)
            if rec is not None and rec.carried and rec.txn in HOLDS_LINE:
                self.expect_rack.append((rec.slice, rec.trk))
                self.trk_free[rec.slice].append(rec.trk)
        if self.wack_queue and self.wack_queue[0][0] <= self.cycle and not self.hold_wack:
            _, rec = self.wack_queue.popleft()
            dut.i_wack.value = 1
            if rec is not None and rec.carried and rec.presented and rec.txn in HOLDS_LINE:
                self.expect_wack.append((rec.slice, rec.trk))
                self.trk_free[rec.slice].append(rec.trk)

    # Fabric side

    def take_trk(self, rec):
        free = self.trk_free[rec.slice]
        if not free:
            self.error("model ran out of trackers")
            return 0
        trk = free.pop(self.rng.randrange(len(free)))
        self.trk_owner[(rec.slice, trk)] = rec
        self.written -= {(rec.slice, trk, beat) for beat in range(4)}
        return trk

    def schedule_notes(self, owner, slot, span):
        """Write the four beats of a read's line at random times around its completion."""
        owner.quiet = False
        low, high = self.note_delay or (1, span + 6)
        for beat in range(4):
            due = self.cycle + self.rng.randint(low, high)
            self.note_sched.append((due, owner, owner.slice, owner.trk, slot, beat))

    def fabric_notes(self):
        """Write due beats, one per slice and bank a cycle, each with its notice."""
        dut = self.dut
        due = [item for item in self.note_sched if item[0] <= self.cycle]
        for item in due:
            self.note_sched.remove(item)
            self.note_lanes[item[2]][item[5] & 1].append(item)
        valid = 0
        word = 0
        for s in range(2):
            for bank in range(2):
                lane = s * 2 + bank
                note = None
                if self.note_lanes[s][bank]:
                    _, owner, slice_, trk, slot, beat = self.note_lanes[s][bank].popleft()
                    if self.trk_owner.get((slice_, trk)) is owner:
                        self.written.add((slice_, trk, beat))
                        if not owner.quiet:
                            note = NOTE.pack(port=self.port, slot=slot, beat=beat)
                elif self.rng.random() < self.p_note_noise:
                    note = NOTE.pack(port=(self.port + self.rng.randrange(1, 8)) % 8,
                                     slot=self.rng.randrange(32), beat=self.rng.randrange(2) * 2 + bank)
                if note is not None:
                    valid |= 1 << lane
                    word |= note << (NOTE.width * lane)
        dut.i_note_valid.value = valid
        dut.i_note.value = word

    def schedule_cpl(self, rec, part=None):
        delay = rec.cpl_delay if rec.cpl_delay is not None else self.rng.randint(*self.cpl_delay)
        slice_ = rec.slice if part is None else part.slice
        self.cpl_sched[slice_].append((self.cycle + delay, rec, part))

    def fabric_ar(self):
        dut = self.dut
        valid = int(dut.o_ar_req_valid.value)
        req = REQ.unpack(int(dut.o_ar_req.value)) if valid else None
        ready = int(self.rng.random() < self.p_ar_req_ready)
        if req is not None and self.ar_req_filter is not None:
            ready = int(ready and self.ar_req_filter(req))
        dut.i_ar_req_ready.value = ready
        if req is None:
            return
        # Line-holding reads wait while an older same-ID read is open in the other slice
        if self.ace and req["txn"] in HOLDS_LINE:
            slice_ = (req["addr"] >> 6) & 1
            for rec in self.rd_by_id.get(req["id"], []):
                # A split read frees each earlier piece once its beats are read out
                last = rec.rparts[-1] if getattr(rec, "rparts", None) else rec
                if last.presented and not rec.delivered and last.slice != slice_:
                    self.error(f"read ID {req['id']} presented to slice {slice_} while an "
                               f"older one is open in the other slice")
                    break
        if not ready:
            return
        if not self.rd_unpresented:
            self.error(f"unexpected read request {req}")
            return
        rec = self.rd_unpresented[0]
        part = None
        exp_addr = rec.addr
        if rec.rparts:
            part = next(p for p in rec.rparts if not p.presented)
            exp_addr = part.addr
        if part is None or part is rec.rparts[-1]:
            self.rd_unpresented.pop(0)
        if (req["id"], req["addr"], req["txn"]) != (rec.id, exp_addr, rec.txn):
            self.error(f"read request {req} out of order, expected ID {rec.id} "
                       f"addr {exp_addr:#x} type {rec.txn}")
            return
        if (req["port"], req["qos"], req["prot"], req["excl"]) != (self.port, rec.qos, rec.prot,
                                                                   rec.lock):
            self.error(f"read request fields wrong: {req}")
        if rec.after_bar is not None and not rec.after_bar.bar_released:
            self.error(f"read ID {rec.id} at {rec.addr:#x} presented while the barrier before "
                       f"it is pending")
        if part is not None:
            part.presented = True
            part.slot = req["slot"]
            part.trk = self.take_trk(part)
            self.line_data[(part.slice, part.trk)] = [self.rng.getrandbits(128)
                                                      for _ in range(4)]
            self.schedule_notes(part, part.slot, self.cpl_delay[1])
            if not rec.presented:
                rec.present_cycle = self.cycle
                self.ar_req_log.append(rec)
            rec.presented = True
            self.schedule_cpl(rec, part)
            return
        rec.presented = True
        rec.present_cycle = self.cycle
        rec.slot = req["slot"]
        rec.trk = self.take_trk(rec)
        self.line_data[(rec.slice, rec.trk)] = [self.rng.getrandbits(128) for _ in range(4)]
        self.schedule_notes(rec, rec.slot, self.cpl_delay[1])
        self.ar_req_log.append(rec)
        self.schedule_cpl(rec)

    def fabric_aw(self):
        dut = self.dut
        valid = int(dut.o_aw_req_valid.value)
        req = REQ.unpack(int(dut.o_aw_req.value)) if valid else None
        ready = int(self.rng.random() < self.p_aw_req_ready)
        if req is not None and self.aw_req_filter is not None:
            ready = int(ready and self.aw_req_filter(req))
        dut.i_aw_req_ready.value = ready
        if req is None or not ready:
            return
        match = None
        for rec in self.wr_unpresented:
            if (rec.id, rec.txn) != (req["id"], req["txn"]):
                continue
            for part in rec.parts:
                if part.addr == req["addr"] and not part.presented:
                    match = (rec, part)
                    break
            if match is not None:
                break
        if match is None:
            self.error(f"unexpected write request {req}")
            return
        rec, part = match
        index = self.wr_unpresented.index(rec)
        older = self.wr_unpresented[:index]
        mu = rec.txn in MEM_UPDATE
        for old in older:
            if (old.txn in MEM_UPDATE) == mu:
                self.error(f"write {rec.txn} ID {rec.id} passed an older write of its class")
            elif not mu:
                self.error(f"write {rec.txn} ID {rec.id} passed an older memory-update write")
            elif any(p.line == part.line for p in old.parts):
                self.error(f"memory-update write passed an older write to its own line")
        # An ACE write enters once all its data is in, an ACE-Lite piece once its line is
        if self.ace and not rec.w_done:
            self.error(f"write ID {rec.id} presented before its W data was in")
        if part.beats_sent != part.beats_total:
            self.error(f"piece {part.addr:#x} of write ID {rec.id} presented before its data")
        part.presented = True
        if all(p.presented for p in rec.parts):
            self.wr_unpresented.remove(rec)
        full = all(x == 0xFFFF for x in part.image_strb) and rec.txn != EV
        if req["full_line"] != int(full):
            self.error(f"full_line {req['full_line']} for write ID {rec.id} piece "
                       f"{part.addr:#x}, expected {int(full)}")
        if (req["port"], req["qos"], req["prot"], req["excl"]) != (self.port, rec.qos, rec.prot,
                                                                   rec.lock):
            self.error(f"write request fields wrong: {req}")
        held = rec.after_bar
        if held is not None and not held.bar_released and rec.txn not in PASS_BARRIER:
            self.error(f"write {rec.txn} ID {rec.id} presented while the barrier before it is "
                       f"pending")
        if not rec.presented:
            rec.present_cycle = self.cycle
            rec.slot = req["slot"]
        elif rec.slot != req["slot"]:
            self.error(f"pieces of write ID {rec.id} carry different slots")
        rec.presented = True
        part.present_cycle = self.cycle
        part.wbuf_line = req["wbuf_line"]
        part.trk = self.take_trk(part)
        if len(rec.parts) == 1:
            rec.trk = part.trk
            rec.wbuf_line = part.wbuf_line
        self.aw_req_log.append(rec)
        if rec.txn == EV:
            self.schedule_cpl(rec, part)
        else:
            self.mover.append((rec, part))

    def fabric_mover(self):
        dut = self.dut
        dut.i_wbuf_rd_valid.value = 0
        dut.i_wbuf_free_valid.value = 0
        if self.mover_beat is not None:
            rec, part, beat = self.mover_beat
            data = int(dut.o_wbuf_rd_data.value)
            strb = int(dut.o_wbuf_rd_strb.value)
            if strb != part.image_strb[beat]:
                self.error(f"write buffer strobes of ID {rec.id} piece {part.addr:#x} beat "
                           f"{beat}: {strb:#x}, expected {part.image_strb[beat]:#x}")
            for b in range(16):
                if strb >> b & 1 and (data >> (8 * b)) & 0xFF != part.image[beat][b]:
                    self.error(f"write buffer byte {b} of ID {rec.id} beat {beat} wrong")
                    break
            self.mover_beat = None
            if beat == 3:
                self.mover_free = (rec, part)
        if self.mover_free is not None:
            rec, part = self.mover_free
            self.mover_free = None
            dut.i_wbuf_free_valid.value = 1
            dut.i_wbuf_free_line.value = part.wbuf_line
            self.schedule_cpl(rec, part)
            if not self.mover_overlap:
                return
        if self.mover and self.rng.random() < self.p_mover:
            rec, part = self.mover[0]
            beat = getattr(part, "move_beat", 0)
            dut.i_wbuf_rd_valid.value = 1
            dut.i_wbuf_rd_line.value = part.wbuf_line
            dut.i_wbuf_rd_beat.value = beat
            self.mover_beat = (rec, part, beat)
            part.move_beat = beat + 1
            if beat == 3:
                self.mover.popleft()

    def fabric_cpl(self):
        dut = self.dut
        valid = 0
        word = 0
        for s in range(2):
            due = [item for item in self.cpl_sched[s] if item[0] <= self.cycle]
            if not due:
                continue
            item = min(due, key=lambda it: it[0])
            self.cpl_sched[s].remove(item)
            _, rec, part = item
            slot = rec.slot if part is None or rec.write else part.slot
            if part is None:
                trk, resp = rec.trk, rec.cpl_resp
                rec.cpl_sent = True
            elif not rec.write:
                trk, resp = part.trk, rec.cpl_resp
                part.cpl_sent = True
                rec.cpl_sent = all(p.cpl_sent for p in rec.rparts)
            else:
                trk, resp = part.trk, part.resp
                part.cpl_sent = True
                rec.cpl_sent = all(p.cpl_sent for p in rec.parts)
                if len(rec.parts) > 1:
                    self.expect_bdone.append((part.slice, trk))
                    self.piece_trk.add((part.slice, trk))
            rec.cpl_cycle = self.cycle
            if rec.write and rec.txn in RETIRES_AT_B and self.ace:
                self.trk_free[s].append(trk)
            cpl = CPL.pack(port=self.port, slot=slot, trk=trk, is_write=int(rec.write),
                           has_data=0 if rec.write else rec.has_data, resp=resp)
            valid |= 1 << s
            word |= cpl << (CPL.width * s)
        dut.i_cpl_valid.value = valid
        dut.i_cpl.value = word

    def fabric_lbr(self):
        dut = self.dut
        if self.lbr_pending is not None:
            slice_, trk, beat = self.lbr_pending
            dut.i_lbr_data_valid.value = 1
            dut.i_lbr_data.value = self.line_data[(slice_, trk)][beat]
            self.lbr_pending = None
        else:
            dut.i_lbr_data_valid.value = 0
        ready = int(self.rng.random() < self.p_lbr_ready)
        dut.i_lbr_ready.value = ready
        if ready and int(dut.o_lbr_valid.value):
            ref = LBR.unpack(int(dut.o_lbr.value))
            key = (ref["slice"], ref["trk"])
            if key not in self.line_data:
                self.error(f"line buffer read of unknown tracker {key}")
                self.line_data[key] = [0] * 4
            if (ref["slice"], ref["trk"], ref["beat"]) not in self.written:
                self.error(f"line buffer read of beat {ref['beat']} of tracker {key} before it was written")
            self.lbr_pending = (ref["slice"], ref["trk"], ref["beat"])

    # Read side of barriers, DVM messages and DVM Complete

    def read_taken(self, rec):
        """Note the barrier a read is taken behind, and queue barrier and DVM halves."""
        rec.after_bar = self.bar_ar_open[-1] if self.has_bar and self.bar_ar_open else None
        if not rec.port_answered:
            return
        if rec.txn == RBAR:
            rec.earlier = [r for q in self.rd_by_id.values() for r in q]
            self.bar_ar_open.append(rec)
        elif rec.txn == DVMM:
            self.dvm_taken.append(rec)
        else:
            rec.dvm_cpl_owed = True

    def read_channel_take(self):
        """A carried DVM Complete pulses o_dvm_cpl in the cycle after the read channel takes it
        from the AR register, unless the port is quarantined by then."""
        dut = self.dut
        if not int(dut.ar_take.value):
            return
        if not self.ar_reg:
            self.error("read channel took an AR the master never sent")
            return
        rec = self.ar_reg.popleft()
        if getattr(rec, "dvm_cpl_owed", False) and not int(dut.i_quar.value):
            self.dvm_cpl_expect.append(self.cycle + 1)

    def write_side_bar_take(self):
        """The write side takes a barrier AW from the AW register only while no other is pending,
        so a second one waits in the register."""
        dut = self.dut
        if not int(dut.u_core.aw_bar_take.value) or int(dut.u_core.aw_local.value):
            return
        waiting = [rec for rec in self.bar_aw_open if not getattr(rec, "side_taken", False)]
        if not waiting:
            self.error("write side took a barrier AW the master never sent")
            return
        rec = waiting[0]
        if rec is not self.bar_aw_open[0]:
            self.error(f"barrier AW ID {rec.id} taken by the write side while another is pending")
        rec.side_taken = True

    def check_port_answer(self, rec):
        """A barrier or DVM message answers only after its pair or its message completed."""
        if not rec.port_answered or self.quar:
            return
        if rec.txn == RBAR and not rec.bar_released:
            self.error(f"R of barrier ID {rec.id} before its pair completed")
        if rec.txn == DVMM and not rec.dvm_done:
            self.error(f"R of DVM message ID {rec.id} before its message completed")

    def check_bar_rd_ready(self):
        """Every read taken before the pending barrier has returned its last beat or was answered."""
        if not self.bar_ar_open:
            self.error("o_bar_ready high with no barrier pending on AR")
            return
        for rec in self.bar_ar_open[0].earlier:
            if rec.carried and not rec.cpl_sent:
                self.error(f"o_bar_ready high before read {rec.txn} ID {rec.id} "
                           f"at {rec.addr:#x} completed")
            elif rec.carried and not rec.delivered and not self.resp_drop:
                self.error(f"o_bar_ready high before the last beat of read {rec.txn} "
                           f"ID {rec.id} at {rec.addr:#x} was returned")

    def dvm_unit(self):
        """Central DVM unit: takes one message at a time and completes it after a delay."""
        dut = self.dut
        dut.i_dvm_done.value = 0
        if self.quar:
            self.dvm_open = None
            self.dvm_taken.clear()
        if self.dvm_open is not None and self.cycle >= self.dvm_due:
            dut.i_dvm_done.value = 1
            for rec in self.dvm_open:
                rec.dvm_done = True
            self.dvm_open = None
        ready = int(self.rng.random() < self.p_dvm_ready)
        dut.i_dvm_ready.value = ready
        if not (ready and int(dut.o_dvm_valid.value)) or self.quar:
            return
        got = DVM.unpack(int(dut.o_dvm.value))
        if self.dvm_open is not None:
            self.error("DVM request taken while another is open")
        if not self.dvm_taken:
            self.error(f"unexpected DVM request {got}")
            return
        first = self.dvm_taken.popleft()
        recs = [first]
        if first.addr & 1:
            if not self.dvm_taken:
                self.error("two-part DVM message sent before its second part was taken")
                return
            recs.append(self.dvm_taken.popleft())
        exp = dict(addr=first.addr, addr2=recs[1].addr if len(recs) == 2 else 0,
                   two_part=int(len(recs) == 2), prot=first.prot)
        if got != exp:
            self.error(f"DVM request {got}, expected {exp}")
        # A message keeps the place of its first part, so a barrier taken between
        # the two parts does not hold it
        if first.after_bar is not None and not first.after_bar.bar_released:
            self.error(f"DVM message ID {first.id} sent while the barrier before it is pending")
        for rec in recs:
            rec.dvm_cycle = self.cycle
        self.dvm_log.append((self.cycle, recs))
        self.dvm_open = recs
        self.dvm_due = self.cycle + self.rng.randint(*self.dvm_delay)

    async def dvm_cpl_monitor(self):
        """Record the cycles in which o_dvm_cpl pulses, seen after the inputs of the cycle."""
        while True:
            await FallingEdge(self.dut.i_clk)
            await ReadOnly()
            if int(self.dut.o_dvm_cpl.value):
                self.dvm_cpl_seen.append(self.cycle)

    def drop_port_answered(self):
        """Barriers and DVM messages open at a quarantine complete with their R dropped."""
        if not self.quar:
            self.quar_start = None
            return
        if self.quar_start is None:
            self.quar_start = self.cycle
        if self.cycle - self.quar_start < 3:
            return
        for queue in self.rd_by_id.values():
            while queue and queue[0].port_answered and not queue[0].delivered:
                rec = queue.popleft()
                rec.delivered = True
                rec.last_cycle = self.cycle
                self.dropped.append(rec)
                self.rd_done.append(rec)

    def check_dvm_cpl(self):
        """o_dvm_cpl pulsed exactly in the cycles a carried DVM Complete was taken."""
        if self.has_dvm and self.dvm_cpl_seen != self.dvm_cpl_expect:
            self.error(f"o_dvm_cpl in cycles {self.dvm_cpl_seen[:8]}, expected "
                       f"{self.dvm_cpl_expect[:8]}")

    # Snoop engine and master snoop side

    def pending_mu(self, line):
        """A memory-update write is pending from its AWVALID until its B."""
        rec = self.aw_cur
        if rec is not None and rec.carried and rec.txn in MEM_UPDATE and rec.addr >> 6 == line:
            return 1
        for queue in self.wr_by_id.values():
            for rec in queue:
                if rec.carried and rec.txn in MEM_UPDATE and rec.addr >> 6 == line \
                        and not rec.cancelled:
                    return 1
        return 0

    def bar_unit(self):
        """Central barrier unit: a registered done pulse once the port's pair is ready."""
        dut = self.dut
        ready = int(dut.o_bar_ready.value)
        if ready:
            self.check_bar_rd_ready()
            self.check_bar_wr_ready()
        dut.i_bar_done.value = int(self.bar_pulse)
        if self.bar_pulse:
            if not self.bar_ar_open or not self.bar_aw_open:
                self.error("barrier done pulse with a half missing in the model")
            for queue in (self.bar_ar_open, self.bar_aw_open):
                if queue:
                    rec = queue.popleft()
                    rec.bar_released = True
                    rec.release_cycle = self.cycle
            self.bar_log.append(self.cycle)
        self.bar_pulse = False
        # A quarantined port completes its pending halves itself
        if self.quar:
            for queue in (self.bar_ar_open, self.bar_aw_open):
                while queue:
                    rec = queue.popleft()
                    rec.bar_released = True
                    rec.release_cycle = self.cycle
        if not ready:
            self.bar_armed = True
        elif self.bar_armed and not self.bar_hold:
            self.bar_pulse = True
            self.bar_armed = False

    def check_bar_wr_ready(self):
        """Every write taken before the pending barrier has its completion or was answered."""
        if not self.bar_aw_open:
            self.error("o_bar_ready high with no barrier pending on AW")
            return
        bar = self.bar_aw_open[0]
        for rec in bar.earlier:
            if not rec.carried or rec.cancel_expected or rec.txn == WBAR:
                continue
            if not all(part.cpl_sent for part in rec.parts):
                self.error(f"o_bar_ready high before write {rec.txn} ID {rec.id} "
                           f"at {rec.addr:#x} completed")

    def present_snoop(self):
        """Drive a new snoop ahead of the cycle's reads, because its ready depends on its line."""
        if self.snp_cur is not None or not self.snp_queue:
            return False
        self.snp_cur = self.snp_queue.popleft()
        s = self.snp_cur
        self.dut.i_snp_valid.value = 1
        self.dut.i_snp.value = AC.pack(addr=s["addr"], snoop=s["snoop"], prot=s["prot"])
        return True

    def snoop_side(self):
        dut = self.dut
        # Engine: offer the next snoop
        snp_ready = int(dut.o_snp_ready.value)
        if self.snp_cur is None and self.snp_queue:
            self.snp_cur = self.snp_queue.popleft()
        if self.snp_cur is not None:
            s = self.snp_cur
            dut.i_snp_valid.value = 1
            dut.i_snp.value = AC.pack(addr=s["addr"], snoop=s["snoop"], prot=s["prot"])
            if snp_ready:
                if self.snp_open is not None:
                    self.error("port took a snoop while another was open")
                self.snp_open = dict(s, ac_done=False, cr_at=None, cr_done=False, cd_sent=0,
                                     cd_seen=0, cr_seen=False)
                self.snp_take_log.append((self.cycle, s["addr"]))
                self.snp_cur = None
        else:
            dut.i_snp_valid.value = 0
        # Engine: CR pulses and CD beats
        if int(dut.o_cr_valid.value):
            cr = CR.unpack(int(dut.o_cr.value))
            got = (cr["resp"], cr["wpend"])
            if not self.expect_cr:
                self.error(f"unexpected CR {got}")
            else:
                exp = self.expect_cr.popleft()
                if got != exp:
                    self.error(f"CR {got}, expected {exp}")
            self.cr_log.append(got)
            if self.snp_open is not None:
                self.snp_open["cr_seen"] = True
                if not self.snp_open["crresp"] & 1:
                    self.snp_open = None
        cd_ready = int(self.rng.random() < self.p_cd_ready)
        dut.i_cd_ready.value = cd_ready
        if cd_ready and int(dut.o_cd_valid.value):
            cd = CD.unpack(int(dut.o_cd.value))
            o = self.snp_open
            if o is None or not o["cr_seen"]:
                self.error("CD passed on before its CR")
            else:
                n = o["cd_seen"]
                if cd["data"] != o["data"][n] or cd["last"] != int(n == 3):
                    self.error(f"CD beat {n} wrong")
                o["cd_seen"] += 1
                self.cd_log.append(cd["data"])
                if n == 3:
                    self.snp_open = None
        # Master: AC, CR and CD
        o = self.snp_open
        acready = int(self.rng.random() < self.p_acready)
        dut.i_acready.value = acready
        if int(dut.o_acvalid.value) and acready:
            if o is None or o["ac_done"]:
                self.error("AC with no snoop open")
            else:
                got = (int(dut.o_acaddr.value), int(dut.o_acsnoop.value), int(dut.o_acprot.value))
                if got != (o["addr"], o["snoop"], o["prot"]):
                    self.error(f"AC {got} does not match the snoop")
                o["ac_done"] = True
                o["cr_at"] = self.cycle + self.rng.randint(*self.cr_delay)
                o["wpend_ac"] = self.pending_mu(o["addr"] >> 6)
        dut.i_crvalid.value = 0
        dut.i_cdvalid.value = 0
        if o is not None and o["ac_done"] and not o["cr_done"] and self.cycle >= o["cr_at"]:
            if not o["cd_first"] or o["cd_sent"] == 4 or not o["crresp"] & 1:
                dut.i_crvalid.value = 1
                dut.i_crresp.value = o["crresp"]
                if int(dut.o_crready.value):
                    o["cr_done"] = True
                    # Write-pending at the AC handshake, or at the CR handshake without data
                    wpend = o["wpend_ac"] or (self.pending_mu(o["addr"] >> 6) and not o["crresp"] & 1)
                    self.expect_cr.append((o["crresp"], int(wpend)))
        if (o is not None and o["ac_done"] and o["crresp"] & 1 and o["cd_sent"] < 4
                and (o["cr_done"] or o["cd_first"])):
            n = o["cd_sent"]
            dut.i_cdvalid.value = 1
            dut.i_cddata.value = o["data"][n]
            dut.i_cdlast.value = int(n == 3)
            if int(dut.o_cdready.value):
                o["cd_sent"] += 1


async def make_env(dut, seed, ace=True):
    """Start the environment of an ACE port, or of an ACE-Lite port with ace False."""
    env = PortEnv(dut, ace=ace, seed=seed)
    await env.start(20)
    return env


def check_aw_every_cycle(env, recs):
    """The writes' AWs were taken in consecutive cycles."""
    cycles = [r.accept_cycle for r in recs]
    gaps = [b - a for a, b in zip(cycles, cycles[1:])]
    if gaps != [1] * len(gaps):
        env.error(f"AW handshakes in cycles {cycles}, expected one per cycle")
    env.dut._log.info("AW every cycle: handshakes in cycles %s", cycles)


async def reset_mid_traffic(env, read_txn, write_txn, ident):
    """Reset the port 120 cycles into its queued traffic, then check that a read and a write complete."""
    await env.run(120, until_idle=False)
    busy = sum(len(q) for q in list(env.rd_by_id.values()) + list(env.wr_by_id.values()))
    assert not env.errors, "\n".join(env.errors[:20])
    env = await env.restart(init_delay=30)
    env.p_ar_gap = 0.0
    env.read(read_txn, addr=addr_in(1, 150), rid=ident)
    env.write(write_txn, addr=addr_in(0, 151), wid=ident)
    await env.run()
    if len(env.rd_done) != 1 or len(env.wr_done) != 1:
        env.error("accesses after the reset did not finish")
    env.dut._log.info("reset in mid-traffic: %d transactions open at reset, "
                      "first accesses after it done", busy)
    env.finish()


async def clock_task(dut):
    await Clock(dut.i_clk, 2, unit="ns").start()
