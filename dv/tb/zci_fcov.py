"""Functional coverage of the top-level tests"""

import collections
import dataclasses
import json
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from ace_cache import UNIQUE, State
from ace_defs import (
    CR_DATA_TRANSFER, CR_ERROR, CR_IS_SHARED, CR_PASS_DIRTY, CR_WAS_UNIQUE, IRQ_OVERFLOW, NUM_ACE, NUM_LITE,
    REG_ECC_CORRECTED, REG_IRQ_STATUS, REG_POLICY, REG_QUARANTINE, REG_RELEASE, REG_STATUS, REG_SYN_COUNT,
    REG_SYN_INFO, REG_SYN_POP, RESP_EXOKAY, RESP_OKAY, SYN_ECC_CORRECTED, SYN_ECC_UNCORRECTABLE, SYN_PORT_DISABLED,
    Txn, decode_read, line_of, set_of, slice_of,
)

LINE_STATES = ("miss", "shared clean", "owner-unique clean", "owner-unique dirty", "poisoned", "degraded set")
NO_LINE_TYPES = {Txn.DVM_COMPLETE, Txn.DVM_MESSAGE, Txn.READ_BARRIER, Txn.WRITE_BARRIER}
MEMORY_UPDATES = {Txn.WRITE_BACK, Txn.WRITE_CLEAN, Txn.WRITE_EVICT, Txn.EVICT}
LOCK_ALLOWED = {Txn.READ_NO_SNOOP, Txn.READ_ONCE, Txn.READ_CLEAN, Txn.READ_SHARED, Txn.CLEAN_UNIQUE,
                Txn.WRITE_NO_SNOOP, Txn.WRITE_UNIQUE}
LINE_SIZED = {Txn.READ_CLEAN, Txn.READ_NOT_SHARED_DIRTY, Txn.READ_SHARED, Txn.READ_UNIQUE, Txn.CLEAN_UNIQUE,
              Txn.MAKE_UNIQUE, Txn.CLEAN_SHARED, Txn.CLEAN_INVALID, Txn.MAKE_INVALID, Txn.WRITE_LINE_UNIQUE,
              Txn.WRITE_BACK, Txn.WRITE_CLEAN, Txn.WRITE_EVICT, Txn.EVICT}
BURST_FIXED, BURST_INCR, BURST_WRAP = 0, 1, 2
BEAT_SIZE = 4
PAGE_BYTES = 4096
REG_PORT_ENABLE = 0x008
ALL_PORTS = 0xFF
POLICY_RESET = 0x00473800
FILTER_EVENTS = {SYN_ECC_CORRECTED, SYN_ECC_UNCORRECTABLE}
LOG_DEPTH = 16
WRITE_TABLE = {0b000: Txn.WRITE_UNIQUE, 0b001: Txn.WRITE_LINE_UNIQUE, 0b010: Txn.WRITE_CLEAN,
               0b011: Txn.WRITE_BACK, 0b100: Txn.EVICT, 0b101: Txn.WRITE_EVICT}
FILE_NAME = "fcov.json"


def decode_write(bar, snoop, domain):
    """Type of an AW encoding, or None when it is illegal."""
    if bar & 1:
        return Txn.WRITE_BARRIER if snoop == 0 and domain != 0b11 else None
    if domain in (0b01, 0b10):
        return WRITE_TABLE.get(snoop)
    return Txn.WRITE_NO_SNOOP if snoop == 0 else None


def carried(txn, ace, addr, length, size, burst, lock):
    """False when the port's checks answer the request itself, so that it never meets the filter."""
    beats = length + 1
    span = beats << size
    first, last = addr, addr - addr % (1 << size) + span - 1
    if burst == BURST_WRAP:
        first = addr - addr % span
        last = first + span - 1
    if lock and txn not in LOCK_ALLOWED:
        return False
    if txn in LINE_SIZED:
        return length == 3 and size == BEAT_SIZE and burst in (BURST_INCR, BURST_WRAP) and addr % 16 == 0 \
            and line_of(first) == line_of(last)
    if size > BEAT_SIZE or burst == 3 or burst == BURST_FIXED:
        return False
    if burst == BURST_WRAP and (beats not in (2, 4, 8, 16) or addr % (1 << size)):
        return False
    if burst == BURST_INCR and first // PAGE_BYTES != last // PAGE_BYTES:
        return False
    one_line = line_of(first) == line_of(last)
    if txn in (Txn.READ_ONCE, Txn.WRITE_UNIQUE) and (beats > 1 and size < BEAT_SIZE or not one_line):
        return False
    if ace and txn == Txn.WRITE_NO_SNOOP and burst == BURST_INCR and line_of(last) - line_of(first) >= 4 * 64:
        return False
    return not (lock and not one_line)


def crresp_bin(crresp):
    """Name of a CRRESP combination; any answer with Error set is one bin."""
    if crresp & CR_ERROR:
        return "Error"
    names = [name for bit, name in ((CR_DATA_TRANSFER, "DataTransfer"), (CR_PASS_DIRTY, "PassDirty"),
                                    (CR_IS_SHARED, "IsShared"), (CR_WAS_UNIQUE, "WasUnique")) if crresp & bit]
    return "+".join(names) or "none"


@dataclasses.dataclass
class Request:
    """A request taken at a port, with the bin it counts for once it is known to have met the filter."""
    bin: tuple | None
    taken: int
    answered: int | None = None


class FunctionalCoverage:
    """Samples request types against line states, CRRESP answers and syndrome codes.

    A quarantined port answers every new request with SLVERR and drops its open responses, so a request
    counts for its bin at an OKAY or EXOKAY answer, and at an error answer only once the port is shown not
    to have been quarantined since the request was taken.
    """

    def __init__(self, env, now):
        self.env = env
        self.now = now
        self.requests = set()
        self.crresp = set()
        self.syndromes = set()
        self.degraded = set()
        self.writers = {}
        self.left_out = collections.Counter()
        self.clear_ports()

    def clear_ports(self):
        """Register and port state as after a fabric reset."""
        self.enabled = ALL_PORTS
        self.policy = POLICY_RESET
        self.policy_before = 0
        self.policy_written = -1
        self.quarantined = 0
        self.released = collections.defaultdict(lambda: -1)
        self.open = collections.defaultdict(collections.deque)
        self.suspects = collections.defaultdict(list)
        self.burst_resp = {}
        self.log_tainted = False
        self.log_drain = None
        self.info_read = False
        self.count_read = -1
        self.pop_starts = []

    def reset(self):
        """Drop what a fabric reset leaves undecided, then start afresh."""
        self.drop_undecided("open or not shown outside quarantine at a fabric reset")
        self.clear_ports()

    def drop_undecided(self, reason):
        for queue in self.open.values():
            self.left_out[reason] += sum(request.bin is not None for request in queue)
            queue.clear()
        for port in list(self.suspects):
            self.left_out[reason] += len(self.suspects.pop(port))

    # Registers
    def sample_register(self, addr, value, start=None):
        """Count every syndrome code a test reads from the log, whichever reader pops it, and follow the
        quarantine state that the read shows.

        An empty log reads code 0, which is no event. A corrected filter error is never logged, so it
        counts when a test reads a nonzero ECC_CORRECTED. start is the cycle in which the read began.
        """
        start = self.now() if start is None else start
        if addr == REG_SYN_INFO and value & 0x1F:
            code, port = value & 0x1F, value >> 8 & 7
            self.syndromes.add(code)
            self.info_read = True
            if code not in FILTER_EVENTS and (self.policy | self.policy_before) >> code & 1:
                self.quarantine_seen(port, f"quarantining code {code} in the log")
            elif code == SYN_PORT_DISABLED:
                self.drop_suspects(port, "answered while the port was disabled")
        if addr == REG_ECC_CORRECTED and value & 0xFFFF:
            self.syndromes.add(SYN_ECC_CORRECTED)
        if addr == REG_SYN_COUNT:
            count = value & 0x1F
            if self.log_may_have_dropped(count, start):
                self.log_tainted = True
            self.log_drain = [start, count]
            if count == 0:
                self.drained()
        if addr == REG_IRQ_STATUS and value & IRQ_OVERFLOW:
            self.log_tainted = True
        if addr == REG_STATUS:
            self.quarantine_read(value >> 8 & ALL_PORTS, start)
        if addr == REG_QUARANTINE:
            self.quarantine_read(value & ALL_PORTS, start)

    def register_write(self, addr, value, done):
        """Follow a register write, at its start (done False) and once it has completed (done True)."""
        if addr == REG_PORT_ENABLE:
            self.enabled = value & ALL_PORTS if done else self.enabled & value
        if done:
            return
        if addr == REG_POLICY:
            self.policy_before |= self.policy
            self.policy = value
            self.policy_written = self.now()
        elif addr == REG_QUARANTINE:
            for port in range(NUM_ACE + NUM_LITE):
                if value >> port & 1:
                    self.quarantine_seen(port, "quarantined by a QUARANTINE write")
        elif addr == REG_RELEASE:
            for port in range(NUM_ACE + NUM_LITE):
                if value >> port & 1:
                    self.released[port] = self.now()
        elif addr == REG_SYN_POP:
            self.pop_starts.append(self.now())

            # An entry popped unread may have named a quarantine
            if not self.info_read:
                self.log_tainted = True
            self.info_read = False
            if self.log_drain is not None:
                self.log_drain[1] -= 1
                if self.log_drain[1] <= 0:
                    self.drained()

    def log_may_have_dropped(self, count, start):
        """True when the log may have been full since the previous count read, which began at count_read.

        A dropped event leaves no trace in the count. Every entry held in between was counted by the previous
        read or logged since, and together those are the count now plus the entries popped in between, so
        that sum bounds the fill of the log. A pop that began in the cycle of a read or later may have taken
        effect on either side of it, so it is counted in both windows.
        """
        popped = sum(cycle >= self.count_read for cycle in self.pop_starts)
        self.pop_starts = [cycle for cycle in self.pop_starts if cycle >= start]
        self.count_read = start
        return count + popped >= LOG_DEPTH - 1

    def drained(self):
        """Every event logged before the count read has been read, so a port without a quarantining one was
        not quarantined then. An event logged under an earlier POLICY has been read too."""
        start = self.log_drain[0]
        self.log_drain = None
        if start > self.policy_written:
            self.policy_before = 0
        if self.log_tainted:
            return
        for port in list(self.suspects):
            if not self.quarantined >> port & 1:
                self.commit_suspects(port, start)

    def quarantine_read(self, mask, start):
        for port in range(NUM_ACE + NUM_LITE):
            if mask >> port & 1:
                self.quarantine_seen(port, "quarantined in a STATUS or QUARANTINE read")
                continue
            if self.quarantined >> port & 1:
                self.quarantined &= ~(1 << port)
                self.forget_dropped(port)
            self.commit_suspects(port, start)

    def quarantine_seen(self, port, reason):
        """Drop every request of the port that may have been answered in quarantine."""
        self.quarantined |= 1 << port
        self.drop_suspects(port, reason)
        for queue in self.open_of(port):
            for request in queue:
                if request.bin is not None:
                    self.left_out[reason] += 1
                    request.bin = None

    def drop_suspects(self, port, reason):
        self.left_out[reason] += len(self.suspects.pop(port, []))

    def commit_suspects(self, port, cycle):
        """Count the error answers of the port given before cycle, when no RELEASE was written since their
        request was taken, because the port cannot have been quarantined in between."""
        kept = []
        for request in self.suspects.get(port, []):
            if request.answered < cycle and self.released[port] < request.taken:
                self.requests.add(request.bin)
            else:
                kept.append(request)
        self.suspects[port] = kept

    def open_of(self, port):
        return [queue for (owner, _, _), queue in self.open.items() if owner == port]

    def forget_dropped(self, port):
        """Forget the requests taken before the RELEASE write, because a released port has answered them or
        dropped their responses."""
        for queue in self.open_of(port):
            kept = [request for request in queue if request.taken >= self.released[port]]
            queue.clear()
            queue.extend(kept)

    def line_state(self, addr, writer=None):
        """State the reference model holds for the line, with sets made degraded by the testbench first.

        A memory-update write meets the line as its writer held it before the write began, as long as the
        filter still names the writer.
        """
        key = line_of(addr)
        before = self.writers.pop((writer, key), None)
        if (slice_of(key), set_of(key)) in self.degraded:
            return "degraded set"
        ref = self.env.ref
        entry = ref.filter.get(key)
        if entry is not None and entry.poison:
            return "poisoned"
        holders = ref.holders(key)
        if before is not None and entry is not None and writer in entry.presence:
            holders[writer] = before
        if not holders:
            return "miss"
        if len(holders) == 1:
            state = next(iter(holders.values()))
            if state in UNIQUE:
                return "owner-unique dirty" if state == State.UD else "owner-unique clean"
        return "shared clean"

    # Ports
    def sample_request(self, port, txn, sig, channel):
        """Queue every request on its ID, with the bin it counts for once its answer is known."""
        queue = self.open[(port, channel, int(sig[f"{channel}id"].value))]
        sampled = txn is not None and txn not in NO_LINE_TYPES and self.enabled >> port & 1 \
            and not self.quarantined >> port & 1
        addr = int(sig[f"{channel}addr"].value)
        if sampled and carried(txn, port < NUM_ACE, addr, *(int(sig[f"{channel}{name}"].value)
                                                            for name in ("len", "size", "burst", "lock"))):
            kind = "ACE" if port < NUM_ACE else "ACE-Lite"
            writer = port if txn in MEMORY_UPDATES else None
            queue.append(Request((txn.value, self.line_state(addr, writer), kind), self.now()))
        else:
            queue.append(Request(None, self.now()))

    def sample_response(self, port, channel, ident, resp, last, offered):
        """Take the answer of the oldest open request on the ID once its last beat is taken.

        An OKAY or EXOKAY beat offered at the port shows that it was not quarantined then.
        """
        key = (port, channel, ident)
        worst = max(self.burst_resp.pop(key, RESP_OKAY), resp & 3)
        if not last:
            self.burst_resp[key] = worst
        elif self.open[key]:
            request = self.open[key].popleft()
            if request.bin is not None:
                if worst in (RESP_OKAY, RESP_EXOKAY):
                    self.requests.add(request.bin)
                else:
                    request.answered = self.now()
                    self.suspects[port].append(request)
        if resp & 3 in (RESP_OKAY, RESP_EXOKAY) and not self.quarantined >> port & 1:
            self.commit_suspects(port, offered)

    def watch_writes(self):
        """Note each cache's state of a line as it starts a memory-update write, which drops or cleans it."""
        for cache in self.env.ref.caches.values():
            begin = cache.begin_write

            def noted(addr, txn, cache=cache, begin=begin):
                if cache.holds(addr):
                    self.writers[(cache.port, line_of(addr))] = cache.state(addr)
                return begin(addr, txn)
            cache.begin_write = noted

    def watch_responses(self, port, sig, offers):
        """Sample the R beats and B taken at a port, with the cycle in which each was first offered."""
        for channel, valid, ready, ident, resp, last in (("ar", "rvalid", "rready", "rid", "rresp", "rlast"),
                                                         ("aw", "bvalid", "bready", "bid", "bresp", None)):
            if not int(sig[valid].value):
                offers.pop(channel, None)
                continue
            offered = offers.setdefault(channel, self.now())
            if int(sig[ready].value):
                offers.pop(channel)
                self.sample_response(port, channel, int(sig[ident].value), int(sig[resp].value),
                                     last is None or int(sig[last].value), offered)

    async def run(self):
        """Watch AR, AW, R, B and CR handshakes at every port."""
        dut = self.env.dut
        burst = [f"{channel}{name}" for channel in ("ar", "aw") for name in ("len", "size", "burst", "lock")]
        responses = ["arid", "awid", "rvalid", "rready", "rid", "rresp", "rlast", "bvalid", "bready", "bid", "bresp"]
        ace = [{name: getattr(dut, f"ace{p}_{name}") for name in [
            "arvalid", "arready", "araddr", "arsnoop", "ardomain", "arbar", "awvalid", "awready", "awaddr",
            "awsnoop", "awdomain", "awbar", "crvalid", "crready", "crresp"] + burst + responses}
            for p in range(NUM_ACE)]
        lite = [{name: getattr(dut, f"lite{index}_{name}") for name in [
            "arvalid", "arready", "araddr", "aruser", "awvalid", "awready", "awaddr", "awuser"] + burst + responses}
            for index in range(NUM_LITE)]
        offers = [{} for _ in range(NUM_ACE + NUM_LITE)]
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if self.env.in_reset:
                continue
            for port, sig in enumerate(ace + lite):
                self.watch_responses(port, sig, offers[port])
            for port, sig in enumerate(ace):
                if int(sig["arvalid"].value) and int(sig["arready"].value):
                    txn = decode_read(int(sig["arbar"].value), int(sig["arsnoop"].value), int(sig["ardomain"].value))
                    self.sample_request(port, txn, sig, "ar")
                if int(sig["awvalid"].value) and int(sig["awready"].value):
                    txn = decode_write(int(sig["awbar"].value), int(sig["awsnoop"].value),
                                       int(sig["awdomain"].value))
                    self.sample_request(port, txn, sig, "aw")
                if int(sig["crvalid"].value) and int(sig["crready"].value):
                    self.crresp.add(crresp_bin(int(sig["crresp"].value)))
            for index, sig in enumerate(lite):
                port = NUM_ACE + index
                if int(sig["arvalid"].value) and int(sig["arready"].value):
                    user = int(sig["aruser"].value)
                    txn = decode_read(user >> 6 & 3, user & 0xF, user >> 4 & 3)
                    self.sample_request(port, txn, sig, "ar")
                if int(sig["awvalid"].value) and int(sig["awready"].value):
                    user = int(sig["awuser"].value)
                    txn = decode_write(user >> 5 & 3, user & 7, user >> 3 & 3)
                    self.sample_request(port, txn, sig, "aw")

    def start(self):
        self.watch_writes()
        cocotb.start_soon(self.run())

    def write(self, folder="."):
        """Write the bins hit by this run, for the coverage report to merge."""
        self.drop_undecided("open or not shown outside quarantine at the end")
        for reason, count in sorted(self.left_out.items()):
            if count:
                self.env.logger.info(f"functional coverage: {count} request(s) left out, {reason}")
        data = {"requests": sorted(list(item) for item in self.requests), "crresp": sorted(self.crresp),
                "syndromes": sorted(self.syndromes)}
        (Path(folder) / FILE_NAME).write_text(json.dumps(data, indent=1) + "\n")
