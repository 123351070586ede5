"""Transaction-level reference model of the fabric"""

import dataclasses
import random

from ace_cache import DIRTY, UNIQUE, State
from ace_defs import (
    CR_DATA_TRANSFER, INVALIDATING_SNOOPS, LINE_BYTES, RESP_OKAY, RRESP_IS_SHARED, Txn, line_of,
)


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
        self.write_pending_answers = set()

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
        for cache in self.caches.values():
            cache.reset()

    def resync(self, read_memory):
        """Take memory as the golden value of every line, as after a reset that dropped the caches."""
        for key in self.golden:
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

    def fill(self, port, addr, txn, rresp, data, time):
        """Check a cache fill against the golden value and update the expected filter."""
        self.checks += 1
        key = line_of(addr)
        golden = self.value(key)
        if rresp & 3 != RESP_OKAY:
            self.error(f"M{port} {txn.value} 0x{key:x} got RRESP 0x{rresp:x}")
            return
        if data != golden:
            self.error(f"M{port} {txn.value} 0x{key:x} returned stale data at {time}")
        state = self.caches[port].fill(key, txn, rresp, data)
        entry = self.entry(key)
        if txn == Txn.READ_UNIQUE:
            entry.presence = {port}
            entry.owner_unique = True
        else:
            entry.presence.add(port)
            entry.owner_unique = not (rresp & RRESP_IS_SHARED)
            # A write-pending answer leaves owner-unique to the fabric's choice
            if key in self.write_pending_answers:
                entry.owner_unique = None
        self.write_pending_answers.discard(key)
        entry.poison = False
        self.check_line(key, f"after M{port} {txn.value} filled {state.value}")

    def snoop(self, port, addr, snoop, answer):
        """Account for a snoop answered by master port."""
        key = line_of(addr)
        entry = self.entry(key)
        if answer.data is not None and answer.data != self.value(key):
            self.error(f"M{port} snoop data for 0x{key:x} is stale")
        if answer.new_state == State.I:
            entry.presence.discard(port)
        if answer.write_pending:
            self.write_pending_answers.add(key)
        if snoop in INVALIDATING_SNOOPS and answer.new_state != State.I:
            self.error(f"M{port} kept 0x{key:x} after an invalidating snoop")
        if answer.crresp & CR_DATA_TRANSFER and answer.data is None:
            self.error(f"M{port} set DataTransfer without data")

    def write_done(self, port, addr, txn, bresp):
        key = line_of(addr)
        if bresp != RESP_OKAY:
            self.error(f"M{port} {txn.value} 0x{key:x} got BRESP {bresp}")
        if txn in (Txn.WRITE_BACK, Txn.WRITE_EVICT, Txn.EVICT):
            self.entry(key).presence.discard(port)
        self.caches[port].end_write(key)

    def lite_write(self, addr, data, strb, start, end):
        """Record a non-coherent line write seen between start and its B at end."""
        key = line_of(addr)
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
        if presence != expected.presence:
            self.error(f"filter presence on 0x{key:x} is {sorted(presence)}, expected {sorted(expected.presence)}")
        if actual and presence and expected.owner_unique is not None \
                and actual.owner_unique != expected.owner_unique:
            self.error(f"filter owner-unique on 0x{key:x} is {int(actual.owner_unique)}, "
                       f"expected {int(expected.owner_unique)}")
        if any(state in UNIQUE for state in holders.values()) and not (actual and actual.owner_unique):
            self.error(f"unique copy of 0x{key:x} without owner-unique in the filter")
        if actual and actual.poison and not expected.poison:
            self.error(f"line 0x{key:x} poisoned in the filter")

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
