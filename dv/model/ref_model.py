"""Transaction-level reference model of the fabric"""

import dataclasses
import itertools
import random

from ace_cache import DIRTY, UNIQUE, ProtocolError, State
from ace_defs import (
    CR_DATA_TRANSFER, CR_ERROR, INVALIDATING_SNOOPS, LINE_BYTES, RESP_EXOKAY, RESP_OKAY, RRESP_IS_SHARED,
    RRESP_PASS_DIRTY, Snoop, Txn, line_of, slice_of,
)

MONITORS_PER_PORT = 4

# Requests that clear every exclusive monitor of their line at serialization
MONITOR_CLEARING_READS = {
    Txn.READ_CLEAN, Txn.READ_NOT_SHARED_DIRTY, Txn.READ_SHARED, Txn.READ_UNIQUE, Txn.CLEAN_UNIQUE,
    Txn.MAKE_UNIQUE, Txn.MAKE_INVALID,
}
SNOOP_OF_FILL = {
    Txn.READ_CLEAN: Snoop.READ_CLEAN, Txn.READ_NOT_SHARED_DIRTY: Snoop.READ_NOT_SHARED_DIRTY,
    Txn.READ_SHARED: Snoop.READ_SHARED, Txn.READ_UNIQUE: Snoop.READ_UNIQUE,
}
MONITOR_CLEARING_WRITES = {
    Txn.WRITE_NO_SNOOP, Txn.WRITE_UNIQUE, Txn.WRITE_LINE_UNIQUE, Txn.WRITE_BACK, Txn.WRITE_CLEAN,
}


@dataclasses.dataclass
class Version:
    start: int
    end: int
    value: bytes


@dataclasses.dataclass
class FilterEntry:
    presence: set
    owner_unique: bool = False
    poison: bool = False
    maybe: set = dataclasses.field(default_factory=set)


@dataclasses.dataclass
class WritePendingAnswer:
    """A snooped master answered IsShared for its own pending WriteBack, WriteClean or WriteEvict."""
    writer: int
    snoop: Snoop
    time: int | None


@dataclasses.dataclass
class UniqueWrite:
    """A WriteUnique, WriteLineUnique or WriteNoSnoop whose place in the line's order is not yet known."""
    port: int
    txn: Txn
    data: bytes
    strb: int
    start: int
    end: int | None = None
    done: bool = False


def merge(value, data, strb):
    result = bytearray(value)
    for index in range(LINE_BYTES):
        if strb >> index & 1:
            result[index] = data[index]
    return bytes(result)


class ExclusiveMonitors:
    """Exclusive monitors of every port in both slices, each a port, ID and line."""

    def __init__(self, per_port=MONITORS_PER_PORT):
        self.per_port = per_port
        self.reset()

    def reset(self):
        # Each table lists the monitors of one port in one slice, oldest set first
        self.entries = {}

    def _table(self, port, addr):
        key = (port, slice_of(addr))
        return key, self.entries.setdefault(key, [])

    def holds(self, port, ident, addr):
        _, table = self._table(port, addr)
        return (ident, line_of(addr)) in table

    def set(self, port, ident, addr):
        """Reuse the same ID and line, else take a free monitor, else replace the one set longest ago."""
        _, table = self._table(port, addr)
        monitor = (ident, line_of(addr))
        if monitor in table:
            table.remove(monitor)
        elif len(table) == self.per_port:
            table.pop(0)
        table.append(monitor)

    def clear(self, addr):
        for table in self.entries.values():
            table[:] = [monitor for monitor in table if monitor[1] != line_of(addr)]

    def of_line(self, addr):
        return sorted((port, monitor[0]) for (port, _), table in self.entries.items()
                      for monitor in table if monitor[1] == line_of(addr))


def random_line(seed, addr):
    """Initial memory contents of a line, the same for memory and model."""
    return random.Random(f"{seed}:{line_of(addr):x}").randbytes(LINE_BYTES)


class RefModel:
    """Golden memory, cache states of every modeled master and the expected filter."""

    def __init__(self, seed=1, log=None):
        self.seed = seed
        self.log = log
        self.golden = {}
        self.versions = {}
        self.caches = {}
        self.filter = {}
        self.errors = []
        self.checks = 0
        self.write_pending_answers = {}
        self.pending = {}
        self.dropped = set()
        self.read_memory = None
        self.before_reset = {}
        self.monitors = ExclusiveMonitors()

    # Bookkeeping
    def error(self, text):
        self.errors.append(text)
        if self.log:
            self.log.error(text)

    def add_cache(self, cache):
        self.caches[cache.port] = cache

    def value(self, addr):
        key = line_of(addr)
        if key not in self.golden:
            self.golden[key] = random_line(self.seed, key)
            self.versions[key] = [Version(-1, -1, self.golden[key])]
        return self.golden[key]

    def touched(self):
        return sorted(self.golden)

    def entry(self, addr):
        return self.filter.setdefault(line_of(addr), FilterEntry(set()))

    def holders(self, addr):
        return {port: cache.state(addr) for port, cache in self.caches.items() if cache.holds(addr)}

    def reset(self):
        """Forget caches and filter after a fabric reset; memory keeps its contents."""
        self.filter.clear()
        self.write_pending_answers.clear()
        self.pending.clear()
        self.dropped.clear()
        self.monitors.reset()
        for cache in self.caches.values():
            cache.reset()

    def resync(self, read_memory):
        """Take memory as the golden value of every line, as after a reset that dropped the caches."""
        for key in self.golden:
            self.before_reset.setdefault(key, []).extend(version.value for version in self.versions[key])
            self.golden[key] = bytes(read_memory(key))
            self.versions[key] = [Version(-1, -1, self.golden[key])]

    # Line invariants
    def check_line(self, addr, where=""):
        """Single writer, and every valid copy equal to the golden value."""
        self.checks += 1
        key = line_of(addr)
        holders = self.holders(key)
        unique = [port for port, state in holders.items() if state in UNIQUE]
        if unique and len(holders) > 1:
            states = ", ".join(f"M{p}={s.value}" for p, s in sorted(holders.items()))
            self.error(f"single writer broken on 0x{key:x} {where}: {states}")
        golden = self.value(key)
        for port in holders:
            if self.caches[port].data(key) != golden:
                self.error(f"M{port} holds stale data for 0x{key:x} {where}")

    # Events from the masters
    def store(self, port, addr, data, time):
        cache = self.caches[port]
        key = line_of(addr)
        self.value(key)
        cache.store(addr, data)
        self.golden[key] = cache.data(key)
        self.versions[key].append(Version(time, time, self.golden[key]))
        self.check_line(key, f"after M{port} store")

    def fill(self, port, addr, txn, rresp, data, time, issued=None):
        """Check a cache fill against the golden value and update the expected filter.

        issued is the cycle of the read's AR, which ties a write-pending answer to the read that met it.
        """
        self.checks += 1
        key = line_of(addr)
        golden = self.value(key)
        if rresp & 3 != RESP_OKAY:
            self.error(f"M{port} {txn.value} 0x{key:x} got RRESP 0x{rresp:x}")
            return
        if data != golden and not self.commit_pending(key, lambda value: value == data):
            self.error(f"M{port} {txn.value} 0x{key:x} returned stale data at {time}, "
                       f"{self.describe(key, data)}")
        state = self.caches[port].fill(key, txn, rresp, data)
        if txn in MONITOR_CLEARING_READS:
            self.monitors.clear(key)
        entry = self.entry(key)
        answers = self.write_pending_answers.pop(key, [])
        met = [a for a in answers if a.snoop == SNOOP_OF_FILL.get(txn)
               and (issued is None or a.time is None or issued <= a.time)]
        if txn == Txn.READ_UNIQUE:
            entry.presence = {port}
            entry.owner_unique = True
        elif met:
            # Expect IsShared and owner-unique from the holders kept, because the writers are in their end states
            kept = sorted(entry.presence - {port})
            if bool(rresp & RRESP_IS_SHARED) != bool(kept):
                self.error(f"M{port} {txn.value} 0x{key:x} after a write-pending answer of "
                           f"{sorted(a.writer for a in met)} returned IsShared {rresp >> 3 & 1}, "
                           f"expected {int(bool(kept))} with {kept} kept")
            entry.presence.add(port)
            entry.owner_unique = not kept
        else:
            entry.presence.add(port)
            entry.owner_unique = not (rresp & RRESP_IS_SHARED)
        entry.poison = False
        self.check_line(key, f"after M{port} {txn.value} filled {state.value}")

    def snoop(self, port, addr, snoop, answer, time=None):
        """Account for a snoop answered by master port; time is the cycle of its AC handshake."""
        key = line_of(addr)
        entry = self.entry(key)

        # Keep a port that answered Error on a snoop that does not invalidate, and poison its owned line
        if answer.crresp & CR_ERROR:
            if answer.old_state in DIRTY or answer.old_state in UNIQUE:
                entry.poison = True
            if snoop in INVALIDATING_SNOOPS:
                entry.presence.discard(port)
            return
        if answer.data is not None and answer.data != self.value(key):
            self.error(f"M{port} snoop data for 0x{key:x} is stale")

        # Take the memory value once dirty data is dropped, which must be an earlier value of the line
        if snoop == Snoop.MAKE_INVALID and answer.old_state in DIRTY and answer.data is None:
            self.dropped.add(key)
            if self.read_memory:
                self.drop_to(key, bytes(self.read_memory(key)), f"M{port} dropped 0x{key:x}")
        if answer.new_state == State.I:
            entry.presence.discard(port)
        if answer.write_pending:
            self.write_pending_answers.setdefault(key, []).append(WritePendingAnswer(port, snoop, time))
        if snoop in INVALIDATING_SNOOPS and answer.new_state != State.I:
            self.error(f"M{port} kept 0x{key:x} after an invalidating snoop")
        if answer.crresp & CR_DATA_TRANSFER and answer.data is None:
            self.error(f"M{port} set DataTransfer without data")

    def write_done(self, port, addr, txn, bresp):
        key = line_of(addr)
        if bresp != RESP_OKAY:
            self.error(f"M{port} {txn.value} 0x{key:x} got BRESP {bresp}")
        elif txn in MONITOR_CLEARING_WRITES:
            self.monitors.clear(key)
        if txn in (Txn.WRITE_BACK, Txn.WRITE_EVICT, Txn.EVICT):
            self.entry(key).presence.discard(port)
        self.caches[port].end_write(key)

    def memory_write_error(self, addr, dirty, memory):
        """A memory write of the line got an error response.

        Dirty data that existed nowhere else is lost, so the line is poisoned. A failed write of clean
        data changes nothing. The writer's copy must already be gone.
        """
        if dirty:
            self.lose_line(addr, memory)

    def lose_line(self, addr, memory, maybe=()):
        """The line's latest data is lost: it is poisoned with no presence bits (maybe names ports the
        fabric may still list) and falls back to what memory holds."""
        key = line_of(addr)
        self.value(key)
        holders = sorted(self.holders(key))
        if holders:
            self.error(f"0x{key:x} lost its data while {holders} still hold it")
        self.golden[key] = bytes(memory)
        self.versions[key] = [Version(-1, -1, self.golden[key])]
        self.pending.pop(key, None)
        self.dropped.discard(key)
        self.write_pending_answers.pop(key, None)
        self.filter[key] = FilterEntry(set(), None, True, set(maybe))

    def describe(self, addr, data):
        """Where a returned value that the line should not hold comes from, for the error message."""
        key = line_of(addr)
        offset = addr - key
        if any(value[offset:offset + len(data)] == data for value in self.before_reset.get(key, [])):
            return "a value the line held before the last reset"
        if any(version.value[offset:offset + len(data)] == data for version in self.versions.get(key, [])):
            return "an earlier value of the line"
        if self.read_memory and bytes(self.read_memory(key))[offset:offset + len(data)] == data:
            return "the value memory holds now"

        # Name the bytes that differ from the latest value, and whether an older value had them
        golden = self.value(key)[offset:offset + len(data)]
        wrong = [index for index in range(len(data)) if data[index] != golden[index]]
        older = [version.value[offset:] for version in self.versions[key]] + \
            [value[offset:] for value in self.before_reset.get(key, [])]
        stale = [index for index in wrong if any(value[index] == data[index] for value in older)]
        return (f"a value the line never held, bytes {[offset + index for index in wrong]} differ from the "
                f"latest value and {len(stale)} of them match an older value")

    def upgrade(self, port, addr, txn, rresp, data, time):
        """CleanUnique or MakeUnique response: grant, store before RACK, and the entry afterwards.

        Returns False for a CleanUnique that lost its copy while it was open.
        """
        self.checks += 1
        key = line_of(addr)
        self.value(key)
        if rresp & 3 != RESP_OKAY:
            self.error(f"M{port} {txn.value} 0x{key:x} got RRESP 0x{rresp:x}")
            return False
        try:
            state = self.caches[port].upgrade(key, txn, rresp)
        except ProtocolError as exc:
            self.error(f"M{port} {exc}")
            return False
        self.monitors.clear(key)
        entry = self.entry(key)
        entry.presence = {port}
        entry.owner_unique = True
        self.write_pending_answers.pop(key, None)
        if txn == Txn.MAKE_UNIQUE:
            entry.poison = False
            self.dropped.discard(key)
        if state == State.I:
            self.check_line(key, f"after M{port} lost its CleanUnique")
            return False
        if txn == Txn.CLEAN_UNIQUE and self.caches[port].data(key) != self.golden[key]:
            self.error(f"M{port} CleanUnique 0x{key:x} granted on a stale copy")
        self.store(port, addr, data, time)
        return True

    def maintenance(self, port, addr, txn, rresp, time, memory=None, strict=True):
        """Response of CleanShared, CleanInvalid or MakeInvalid from any port."""
        self.checks += 1
        key = line_of(addr)
        self.value(key)
        where = f"{'M' if port < 4 else 'port '}{port} {txn.value} 0x{key:x}"
        if rresp & 3 != RESP_OKAY:
            self.error(f"{where} got RRESP 0x{rresp:x}")
            return
        if txn in MONITOR_CLEARING_READS:
            self.monitors.clear(key)
        others = [p for p, cache in self.caches.items() if p != port and cache.holds(key)]
        if rresp & RRESP_PASS_DIRTY:
            self.error(f"{where} returned PassDirty")
        if txn == Txn.CLEAN_SHARED:
            if strict and port in self.caches and bool(rresp & RRESP_IS_SHARED) != bool(others):
                self.error(f"{where} returned IsShared {rresp >> 3 & 1} with other holders {others}")
        elif rresp & RRESP_IS_SHARED:
            self.error(f"{where} returned IsShared")
        if strict and txn != Txn.CLEAN_SHARED and others:
            self.error(f"{where} left copies in {others}")
        entry = self.entry(key)
        holds = port in self.caches and self.caches[port].holds(key)
        if txn == Txn.CLEAN_SHARED:
            entry.owner_unique = None
        elif strict:
            entry.presence &= {port} if holds else set()
            if not entry.presence:
                entry.owner_unique = False

        if memory is not None and key in self.dropped:
            self.drop_to(key, bytes(memory), where)
        self.dropped.discard(key)
        self.check_line(key, f"after {where}")

    def drop_to(self, key, memory, where):
        """The line falls back to the memory value after its dirty data was dropped."""
        if memory not in [version.value for version in self.versions[key]]:
            self.error(f"{where}: memory holds a value the line never had")
        self.golden[key] = memory
        now = self.versions[key][-1].end
        self.versions[key].append(Version(now, now, memory))

    def begin_unique_write(self, port, addr, txn, data, strb, start):
        """Open a write whose effect is applied when a read shows it or at its B."""
        key = line_of(addr)
        self.value(key)
        write = UniqueWrite(port, txn, bytes(data), strb, start)
        self.pending.setdefault(key, []).append(write)
        return write

    def end_unique_write(self, addr, write, bresp, end, strict=True):
        """B of a write opened by begin_unique_write."""
        key = line_of(addr)
        where = f"{'M' if write.port < 4 else 'port '}{write.port} {write.txn.value} 0x{key:x}"
        write.end = end

        # Take a write that failed as not performed
        if bresp != RESP_OKAY:
            self.error(f"{where} got BRESP {bresp}")
            if write in self.pending.get(key, []):
                self.pending[key].remove(write)
            return
        self.monitors.clear(key)

        # Drop a write that a later grant overwrote, which happens when a MakeUnique is serialized after it
        # and answered before its B. Every holder was invalidated by the write, so a copy at the B was
        # granted later.
        holders = [p for p, cache in self.caches.items() if cache.holds(key)]
        if write in self.pending.get(key, []):
            if holders and write.port not in holders and not strict:
                self.pending[key].remove(write)
                return
            self.commit_pending(key, None, [write])
        if holders and not strict:
            return
        full = write.strb == (1 << LINE_BYTES) - 1
        if write.txn != Txn.WRITE_NO_SNOOP:
            others = [p for p, cache in self.caches.items() if p != write.port and cache.holds(key)]
            if strict and others and bresp == RESP_OKAY:
                self.error(f"{where} left copies in {others}")
            entry = self.entry(key)
            entry.presence &= {write.port} if write.port in self.caches and self.caches[write.port].holds(key) \
                else set()
            entry.owner_unique = False
            if write.txn == Txn.WRITE_LINE_UNIQUE or full:
                entry.poison = False
        elif full:
            self.entry(key).poison = False
        self.dropped.discard(key)

    def _orders(self, key):
        writes = self.pending.get(key, [])
        for count in range(1, min(len(writes), 3) + 1):
            for order in itertools.permutations(writes, count):
                value = self.golden[key]
                for write in order:
                    value = merge(value, write.data, write.strb)
                yield order, value

    def commit_pending(self, key, match, order=None):
        """Apply open writes in the first order whose value satisfies match; True when one did."""
        self.value(key)
        candidates = [(order, None)] if order else self._orders(key)
        for writes, value in candidates:
            if value is None:
                value = self.golden[key]
                for write in writes:
                    value = merge(value, write.data, write.strb)
            if match is None or match(value):
                for write in writes:
                    self.pending[key].remove(write)
                    write.done = True
                end = max((w.end for w in writes if w.end is not None), default=None)
                start = min(w.start for w in writes)
                self.golden[key] = value
                self.versions[key].append(Version(start, end if end is not None else start, value))
                for port, cache in self.caches.items():
                    if cache.holds(key) and cache.data(key) != value:
                        self.error(f"M{port} holds 0x{key:x} across a write that replaced it")
                return True
        return False

    def lite_write(self, addr, data, strb, start, end):
        """Record a non-coherent line write seen between start and its B at end."""
        key = line_of(addr)
        self.monitors.clear(key)
        value = bytearray(self.value(key))
        for index in range(LINE_BYTES):
            if strb >> index & 1:
                value[index] = data[index]
        self.golden[key] = bytes(value)
        self.versions[key].append(Version(start, end, self.golden[key]))

    def read_window(self, addr, data, start, end):
        """True when data is a value the line may hold for a read between start and end."""
        self.checks += 1
        key = line_of(addr)
        self.value(key)
        offset = addr - key
        versions = self.versions[key]
        for version in versions:
            if version.start > end:
                continue
            superseded = any(other.start > version.end and other.end < start for other in versions)
            if not superseded and version.value[offset:offset + len(data)] == data:
                return True
        return any(value[offset:offset + len(data)] == data for _, value in self._orders(key))

    # Exclusive accesses
    def exclusive_read(self, port, ident, addr, txn, resps):
        """Exclusive ReadNoSnoop or ReadOnce: sets the monitor of its port, ID and line, every beat EXOKAY."""
        self.checks += 1
        self.monitors.set(port, ident, addr)
        if any(resp & 3 != RESP_EXOKAY for resp in resps) or not resps:
            self.error(f"port {port} exclusive {txn.value} 0x{addr:x} ID 0x{ident:x} got RRESP "
                       f"{[resp & 3 for resp in resps]}, expected EXOKAY on every beat")

    def exclusive_write(self, port, ident, addr, txn, data, bresp, start, end):
        """B of an exclusive WriteNoSnoop or WriteUnique inside one line; True when it was performed.

        The write passes only when the monitor of its port, ID and line is set. A write that got OKAY
        is taken as not performed, so the golden value and every monitor stay as they are.
        """
        self.checks += 1
        key = line_of(addr)
        self.value(key)
        where = f"port {port} exclusive {txn.value} 0x{addr:x} ID 0x{ident:x}"
        passes = self.monitors.holds(port, ident, key)
        expected = RESP_EXOKAY if passes else RESP_OKAY
        if bresp != expected:
            self.error(f"{where} got BRESP {bresp}, expected {expected} with the monitor "
                       f"{'set' if passes else 'clear'}")
        if bresp != RESP_EXOKAY:
            return False

        # Apply a performed write and clear the line's monitors, its own included
        self.monitors.clear(key)
        offset = addr - key
        strb = ((1 << len(data)) - 1) << offset
        self.golden[key] = merge(self.golden[key], bytes(offset) + bytes(data).ljust(LINE_BYTES - offset, b"\0"),
                                 strb)
        self.versions[key].append(Version(start, end, self.golden[key]))
        full = strb == (1 << LINE_BYTES) - 1
        if txn == Txn.WRITE_UNIQUE:
            others = [p for p, cache in self.caches.items() if p != port and cache.holds(key)]
            if others:
                self.error(f"{where} left copies in {others}")
            entry = self.entry(key)
            entry.presence &= {port}
            entry.owner_unique = False
            if full:
                entry.poison = False
        elif full:
            self.entry(key).poison = False
        return True

    def exclusive_fill(self, port, addr, txn, rresps, data, time, issued=None):
        """Exclusive ReadShared or ReadClean: a normal fill whose beats all return EXOKAY."""
        if any(resp & 3 != RESP_EXOKAY for resp in rresps) or not rresps:
            self.error(f"M{port} exclusive {txn.value} 0x{line_of(addr):x} got RRESP "
                       f"{[resp & 3 for resp in rresps]}, expected EXOKAY on every beat")
            return
        self.fill(port, addr, txn, rresps[-1] & ~3, data, time, issued)

    def exclusive_upgrade(self, port, addr, rresp, data, time):
        """Exclusive CleanUnique response; True when it passed and the store was made.

        It must pass exactly when the requester still holds its shared copy, because a copy is only
        lost to a snoop that completes before the response. A failing one changes no filter entry.
        """
        self.checks += 1
        key = line_of(addr)
        self.value(key)
        held = self.caches[port].state(key) in (State.SC, State.SD)
        where = f"M{port} exclusive CleanUnique 0x{key:x}"
        if rresp & 3 == RESP_EXOKAY:
            if not held:
                self.error(f"{where} got EXOKAY after its copy was invalidated")
                return False
            return self.upgrade(port, addr, Txn.CLEAN_UNIQUE, rresp & ~3, data, time)
        if rresp & 3 != RESP_OKAY:
            self.error(f"{where} got RRESP 0x{rresp:x}")
        elif held:
            self.error(f"{where} got OKAY although the requester still holds the line")
        elif rresp & (RRESP_IS_SHARED | RRESP_PASS_DIRTY):
            self.error(f"{where} failed with RRESP[3:2] = {rresp >> 2 & 3:02b}")
        return False

    # Quiescent checks
    def check_filter(self, addr, actual):
        """Compare a filter entry read from the array (None when absent) with the model."""
        self.checks += 1
        key = line_of(addr)
        holders = self.holders(key)
        expected = self.filter.get(key, FilterEntry(set()))
        presence = actual.presence if actual else set()
        missing = set(holders) - presence
        if missing:
            self.error(f"inclusion broken on 0x{key:x}: holders {sorted(holders)}, presence {sorted(presence)}")
        if not expected.presence <= presence <= expected.presence | expected.maybe:
            self.error(f"filter presence on 0x{key:x} is {sorted(presence)}, expected {sorted(expected.presence)}"
                       + (f" and any of {sorted(expected.maybe)}" if expected.maybe else ""))
        if actual and presence and expected.owner_unique is not None \
                and actual.owner_unique != expected.owner_unique:
            self.error(f"filter owner-unique on 0x{key:x} is {int(actual.owner_unique)}, "
                       f"expected {int(expected.owner_unique)}")
        if any(state in UNIQUE for state in holders.values()) and not (actual and actual.owner_unique):
            self.error(f"unique copy of 0x{key:x} without owner-unique in the filter")
        if actual and actual.poison and expected.poison is False:
            self.error(f"line 0x{key:x} poisoned in the filter")
        if expected.poison is True and not (actual and actual.poison):
            self.error(f"line 0x{key:x} not poisoned in the filter")

    def final_values(self, addr):
        """Values the line may hold once every write has finished; overlapping writes leave a choice."""
        key = line_of(addr)
        self.value(key)
        versions = self.versions[key]
        return [v.value for v in versions if not any(other.start > v.end for other in versions)]

    def check_memory(self, addr, memory):
        """Memory must hold the golden value unless a single holder keeps it dirty."""
        self.checks += 1
        key = line_of(addr)
        holders = self.holders(key)
        dirty = any(state in DIRTY for state in holders.values())
        if dirty and len(holders) == 1:
            return
        finals = self.final_values(key)
        if memory not in finals:
            self.error(f"memory for 0x{key:x} is stale (holders {sorted(holders)})")
        elif len(finals) > 1:
            # Take the order the fabric chose for the overlapping writes
            self.golden[key] = bytes(memory)
            self.versions[key].append(Version(self.versions[key][-1].end, self.versions[key][-1].end, self.golden[key]))
