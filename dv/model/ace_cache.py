"""Cache state machine of the ACE master model"""

import collections
import dataclasses
import enum
import random

from ace_defs import (
    CR_DATA_TRANSFER, CR_ERROR, CR_IS_SHARED, CR_PASS_DIRTY, CR_WAS_UNIQUE, INVALIDATING_SNOOPS,
    LINE_BYTES, RESP_OKAY, RRESP_IS_SHARED, RRESP_PASS_DIRTY, Snoop, Txn, line_of,
)


class State(enum.Enum):
    I = "I"
    UC = "UC"
    UD = "UD"
    SC = "SC"
    SD = "SD"


UNIQUE = {State.UC, State.UD}
DIRTY = {State.UD, State.SD}
CLEAN = {State.UC, State.SC}
SHARING_SNOOPS = {Snoop.READ_SHARED, Snoop.READ_CLEAN, Snoop.READ_NOT_SHARED_DIRTY}
WRITE_PENDING_TYPES = {Txn.WRITE_BACK, Txn.WRITE_CLEAN, Txn.WRITE_EVICT}


class ProtocolError(Exception):
    """A response that the ACE rules do not allow."""


@dataclasses.dataclass
class SnoopPolicy:
    """Probabilities that steer the legal choices of a snooped cache."""
    keep_on_share: float = 1.0
    pass_dirty: float = 0.0
    clean_data: float = 0.0
    keep_on_clean_shared: float = 1.0
    error_answers: bool = False


@dataclasses.dataclass
class SnoopAnswer:
    crresp: int
    data: bytes | None
    old_state: State
    new_state: State
    write_pending: bool = False


@dataclasses.dataclass
class Line:
    state: State
    data: bytearray


def fill_state(txn, rresp):
    """State after a cache fill, or ProtocolError when RRESP is not allowed for the type."""
    shared = bool(rresp & RRESP_IS_SHARED)
    dirty = bool(rresp & RRESP_PASS_DIRTY)
    if txn == Txn.READ_CLEAN and dirty:
        raise ProtocolError("ReadClean returned PassDirty")
    if txn == Txn.READ_NOT_SHARED_DIRTY and dirty and shared:
        raise ProtocolError("ReadNotSharedDirty returned SharedDirty")
    if txn == Txn.READ_UNIQUE and shared:
        raise ProtocolError("ReadUnique returned IsShared")
    if txn not in (Txn.READ_SHARED, Txn.READ_CLEAN, Txn.READ_NOT_SHARED_DIRTY, Txn.READ_UNIQUE):
        raise ProtocolError(f"{txn.value} does not fill a cache")
    return {
        (False, False): State.UC, (False, True): State.UD,
        (True, False): State.SC, (True, True): State.SD,
    }[(shared, dirty)]


class AceCache:
    """Lines, states and pending memory-update writes of one ACE master."""

    def __init__(self, port, capacity=64, rng=None, policy=None):
        self.port = port
        self.capacity = capacity
        self.rng = rng or random.Random(port)
        self.policy = policy or SnoopPolicy()
        self.lines = collections.OrderedDict()
        self.pending = {}

    # Queries
    def state(self, addr):
        line = self.lines.get(line_of(addr))
        return line.state if line else State.I

    def data(self, addr):
        line = self.lines.get(line_of(addr))
        return bytes(line.data) if line else None

    def holds(self, addr):
        return self.state(addr) != State.I

    def full(self):
        return len(self.lines) >= self.capacity

    def victim(self):
        """Least recently used line, or None when the cache has room."""
        if not self.full():
            return None
        return next(iter(self.lines))

    def load(self, addr, size=LINE_BYTES):
        line = self.lines[line_of(addr)]
        self.lines.move_to_end(line_of(addr))
        offset = addr - line_of(addr)
        return bytes(line.data[offset:offset + size])

    # Fills and stores
    def fill(self, addr, txn, rresp, data):
        """Allocate a line from a read response and return its new state."""
        if rresp & 3 != RESP_OKAY:
            return State.I
        state = fill_state(txn, rresp)
        if len(data) != LINE_BYTES:
            raise ValueError("fill needs a whole line")
        self.lines[line_of(addr)] = Line(state, bytearray(data))
        self.lines.move_to_end(line_of(addr))
        return state

    def upgrade(self, addr, txn, rresp):
        """Apply the response of a CleanUnique or MakeUnique and return the new state.

        A CleanUnique whose copy was invalidated while it was open leaves the line invalid, and the
        master must then reissue ReadUnique. A MakeUnique grants the line without data, so the
        master must overwrite all of it before it sends RACK.
        """
        if rresp & 3 != RESP_OKAY:
            return self.state(addr)
        if rresp & (RRESP_IS_SHARED | RRESP_PASS_DIRTY):
            raise ProtocolError(f"{txn.value} returned RRESP[3:2] = {rresp >> 2 & 3:02b}")
        key = line_of(addr)
        line = self.lines.get(key)
        if txn == Txn.CLEAN_UNIQUE:
            if line is None:
                return State.I
            line.state = State.UD if line.state in DIRTY else State.UC
        elif txn == Txn.MAKE_UNIQUE:
            if line is None:
                line = self.lines[key] = Line(State.UC, bytearray(LINE_BYTES))
            line.state = State.UC
        else:
            raise ProtocolError(f"{txn.value} is not an upgrade")
        self.lines.move_to_end(key)
        return line.state

    def drop(self, addr):
        """Lose a line without a transaction, as a master that failed its snoop does."""
        self.lines.pop(line_of(addr), None)

    def store(self, addr, data):
        line = self.lines.get(line_of(addr))
        if line is None or line.state not in UNIQUE:
            raise ProtocolError(f"store to 0x{addr:x} without a unique copy")
        offset = addr - line_of(addr)
        line.data[offset:offset + len(data)] = data
        line.state = State.UD
        self.lines.move_to_end(line_of(addr))

    # Memory-update writes
    def begin_write(self, addr, txn):
        """Start WriteBack, WriteClean, WriteEvict or Evict; return the line data to write."""
        key = line_of(addr)
        line = self.lines.get(key)
        if line is None:
            raise ProtocolError(f"{txn.value} of a line not held")
        if key in self.pending:
            raise ProtocolError(f"second memory-update write of 0x{key:x}")
        if txn == Txn.WRITE_BACK:
            if line.state not in DIRTY:
                raise ProtocolError("WriteBack of a clean line")
            del self.lines[key]
        elif txn == Txn.WRITE_CLEAN:
            if line.state not in DIRTY:
                raise ProtocolError("WriteClean of a clean line")
            line.state = State.UC if line.state == State.UD else State.SC
        elif txn == Txn.WRITE_EVICT:
            if line.state != State.UC:
                raise ProtocolError("WriteEvict needs UniqueClean")
            del self.lines[key]
        elif txn == Txn.EVICT:
            if line.state not in CLEAN:
                raise ProtocolError("Evict of a dirty line")
            del self.lines[key]
        else:
            raise ProtocolError(f"{txn.value} is not a memory-update write")
        self.pending[key] = txn
        return None if txn == Txn.EVICT else bytes(line.data)

    def end_write(self, addr):
        self.pending.pop(line_of(addr), None)

    def eviction_type(self, addr):
        state = self.state(addr)
        if state in DIRTY:
            return Txn.WRITE_BACK
        if state == State.UC and self.rng.random() < 0.5:
            return Txn.WRITE_EVICT
        return Txn.EVICT

    # Snoops
    def _chance(self, probability):
        return probability >= 1.0 or (probability > 0.0 and self.rng.random() < probability)

    def snoop(self, addr, snoop):
        """Answer a snoop and apply the state change it asks for."""
        key = line_of(addr)
        line = self.lines.get(key)
        old = line.state if line else State.I

        # Answer Error to every snoop and lose the copy, as a broken cluster does
        if self.policy.error_answers:
            self._set(key, State.I)
            return SnoopAnswer(CR_ERROR, None, old, State.I)

        # Answer IsShared without data while the own WriteBack, WriteClean or WriteEvict is open
        if self.pending.get(key) in WRITE_PENDING_TYPES:
            new = old
            if line is not None:
                if snoop in INVALIDATING_SNOOPS:
                    new = State.I
                elif snoop in SHARING_SNOOPS and old == State.UC:
                    new = State.SC
            self._set(key, new)
            return SnoopAnswer(CR_IS_SHARED, None, old, new, write_pending=True)

        if old == State.I or snoop in (Snoop.DVM_MESSAGE, Snoop.DVM_COMPLETE):
            return SnoopAnswer(0, None, old, old)

        crresp = CR_WAS_UNIQUE if old in UNIQUE else 0
        dirty = old in DIRTY
        give_data = dirty or self._chance(self.policy.clean_data)

        if snoop == Snoop.READ_ONCE:
            new = old
            if dirty and self._chance(self.policy.pass_dirty):
                new = State.UC if old == State.UD else State.SC
                crresp |= CR_PASS_DIRTY
            crresp |= CR_IS_SHARED
        elif snoop in SHARING_SNOOPS:
            if self._chance(self.policy.keep_on_share):
                crresp |= CR_IS_SHARED
                if dirty and self._chance(self.policy.pass_dirty):
                    crresp |= CR_PASS_DIRTY
                    new = State.SC
                else:
                    new = State.SD if dirty else State.SC
            else:
                new = State.I
                if dirty:
                    crresp |= CR_PASS_DIRTY
        elif snoop == Snoop.READ_UNIQUE:
            new = State.I
            if dirty:
                crresp |= CR_PASS_DIRTY
        elif snoop == Snoop.CLEAN_INVALID:
            new = State.I
            give_data = dirty
            if dirty:
                crresp |= CR_PASS_DIRTY
        elif snoop == Snoop.MAKE_INVALID:
            new = State.I
            give_data = False
        elif snoop == Snoop.CLEAN_SHARED:
            give_data = dirty
            if dirty:
                crresp |= CR_PASS_DIRTY
            if self._chance(self.policy.keep_on_clean_shared):
                crresp |= CR_IS_SHARED
                new = State.UC if old == State.UD else State.SC if old == State.SD else old
            else:
                new = State.I
        else:
            raise ProtocolError(f"unknown snoop {snoop}")

        data = bytes(line.data) if give_data else None
        if give_data:
            crresp |= CR_DATA_TRANSFER
        self._set(key, new)
        return SnoopAnswer(crresp, data, old, new)

    def _set(self, key, state):
        if state == State.I:
            self.lines.pop(key, None)
        elif key in self.lines:
            self.lines[key].state = state

    def reset(self):
        self.lines.clear()
        self.pending.clear()
