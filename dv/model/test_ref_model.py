"""Reference model and cache model against a transaction-level fabric"""

import dataclasses
import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from ace_cache import DIRTY, AceCache, ProtocolError, SnoopPolicy, State, fill_state  # noqa: E402
from ace_defs import (  # noqa: E402
    CR_DATA_TRANSFER, CR_ERROR, CR_IS_SHARED, CR_PASS_DIRTY, CR_WAS_UNIQUE, RRESP_IS_SHARED,
    RRESP_PASS_DIRTY, Snoop, Txn, decode_read, line_address, secded, set_of, slice_of, tag_of,
)
from ref_model import ExclusiveMonitors, FilterEntry, RefModel, random_line  # noqa: E402

SHARING = {Txn.READ_SHARED: Snoop.READ_SHARED, Txn.READ_CLEAN: Snoop.READ_CLEAN,
           Txn.READ_NOT_SHARED_DIRTY: Snoop.READ_NOT_SHARED_DIRTY}


class TinyFabric:
    """Atomic fabric that follows the outcome tables, with optional injected faults."""

    def __init__(self, ref, caches, seed, fault=None):
        self.ref = ref
        self.caches = caches
        self.seed = seed
        self.fault = fault
        self.memory = {}
        self.presence = {}
        self.owner_unique = {}
        self.time = 0

    def mem(self, addr):
        return self.memory.setdefault(addr, random_line(self.seed, addr))

    def read(self, port, addr, txn):
        self.time += 1
        holders = self.presence.get(addr, set()) - {port}
        snoop = Snoop.READ_UNIQUE if txn == Txn.READ_UNIQUE else SHARING[txn]
        if self.fault == "skip_sharers" and txn == Txn.READ_UNIQUE:
            holders = {h for h in holders if self.caches[h].state(addr) in DIRTY}
        kept, dirty_passed, data = set(), False, None
        for holder in sorted(holders):
            answer = self.caches[holder].snoop(addr, snoop)
            self.ref.snoop(holder, addr, snoop, answer)
            if answer.crresp & CR_IS_SHARED:
                kept.add(holder)
            if answer.crresp & CR_DATA_TRANSFER:
                data = answer.data
                passes = answer.crresp & CR_PASS_DIRTY
                keeps_unique = answer.crresp & CR_WAS_UNIQUE and answer.crresp & CR_IS_SHARED
                if txn != Txn.READ_UNIQUE and (passes or keeps_unique):
                    self.memory[addr] = data
                dirty_passed |= bool(passes)
        if data is None or self.fault == "ignore_cd":
            data = self.mem(addr)
        if txn == Txn.READ_UNIQUE:
            rresp = RRESP_PASS_DIRTY if dirty_passed else 0
            self.presence[addr] = {port}
        else:
            rresp = RRESP_IS_SHARED if kept else 0
            self.presence[addr] = kept | {port}
        if self.fault == "forget_requester":
            self.presence[addr].discard(port)
        self.ref.fill(port, addr, txn, rresp, data, self.time)

    def write(self, port, addr, txn):
        self.time += 1
        data = self.caches[port].begin_write(addr, txn)
        if data is not None and self.fault != "drop_writeback":
            self.memory[addr] = data
        if txn != Txn.WRITE_CLEAN:
            self.presence.get(addr, set()).discard(port)
        self.ref.write_done(port, addr, txn, 0)

    def read_once(self, addr):
        self.time += 1
        data = None
        for holder in sorted(self.presence.get(addr, set())):
            answer = self.caches[holder].snoop(addr, Snoop.READ_ONCE)
            self.ref.snoop(holder, addr, Snoop.READ_ONCE, answer)
            if answer.data is not None:
                data = answer.data
                if answer.crresp & CR_PASS_DIRTY:
                    self.memory[addr] = data
        return data if data is not None else self.mem(addr), self.time


def run_random(fault=None, seed=3, steps=3000):
    rng = random.Random(seed)
    ref = RefModel(seed=seed)
    policy = SnoopPolicy(keep_on_share=0.5, pass_dirty=0.5, clean_data=0.5)
    caches = {p: AceCache(p, capacity=3, rng=random.Random(seed * 10 + p), policy=policy) for p in range(4)}
    for cache in caches.values():
        ref.add_cache(cache)
    fabric = TinyFabric(ref, caches, seed, fault)
    lines = [line_address(s, 5, t) for s in range(2) for t in range(3)]
    for _ in range(steps):
        port = rng.randrange(4)
        addr = rng.choice(lines)
        cache = caches[port]
        action = rng.random()
        if action < 0.1:
            data, time = fabric.read_once(addr)
            if not ref.read_window(addr, data, time, time):
                ref.error(f"ReadOnce 0x{addr:x} returned a value the line never held")
            continue
        if not cache.holds(addr) and cache.full():
            victim = cache.victim()
            fabric.write(port, victim, cache.eviction_type(victim))
        if action < 0.45:
            if not cache.holds(addr):
                fabric.read(port, addr, rng.choice(list(SHARING)))
        elif action < 0.85:
            if cache.state(addr) in DIRTY and cache.state(addr) != State.UD:
                fabric.write(port, addr, Txn.WRITE_CLEAN)
            if cache.state(addr) not in (State.UC, State.UD):
                if cache.holds(addr):
                    fabric.write(port, addr, cache.eviction_type(addr))
                fabric.read(port, addr, Txn.READ_UNIQUE)
            offset = rng.randrange(64)
            ref.store(port, addr + offset, rng.randbytes(rng.randint(1, 64 - offset)), fabric.time)
        elif cache.holds(addr):
            fabric.write(port, addr, cache.eviction_type(addr))
    for addr in lines:
        entry = fabric.presence.get(addr, set())
        actual = FilterEntry(set(entry), ref.filter.get(addr, FilterEntry(set())).owner_unique) if entry else None
        ref.check_filter(addr, actual)
        ref.check_memory(addr, fabric.mem(addr))
    return ref


def test_clean_fabric_passes():
    ref = run_random()
    assert ref.checks > 3000
    assert ref.errors == []


@pytest.mark.parametrize("fault", ["skip_sharers", "ignore_cd", "forget_requester", "drop_writeback"])
def test_faulty_fabric_is_caught(fault):
    ref = run_random(fault)
    print(f"{fault}: {len(ref.errors)} errors, first: {ref.errors[0] if ref.errors else None}")
    assert ref.errors


def test_fill_states():
    assert fill_state(Txn.READ_SHARED, 0) == State.UC
    assert fill_state(Txn.READ_SHARED, RRESP_IS_SHARED | RRESP_PASS_DIRTY) == State.SD
    assert fill_state(Txn.READ_UNIQUE, RRESP_PASS_DIRTY) == State.UD
    assert fill_state(Txn.READ_CLEAN, RRESP_IS_SHARED) == State.SC
    with pytest.raises(ProtocolError):
        fill_state(Txn.READ_CLEAN, RRESP_PASS_DIRTY)
    with pytest.raises(ProtocolError):
        fill_state(Txn.READ_UNIQUE, RRESP_IS_SHARED)
    with pytest.raises(ProtocolError):
        fill_state(Txn.READ_NOT_SHARED_DIRTY, RRESP_IS_SHARED | RRESP_PASS_DIRTY)


def test_snoop_answers():
    cache = AceCache(0, policy=SnoopPolicy(keep_on_share=1.0, pass_dirty=0.0))
    cache.fill(0x1000, Txn.READ_UNIQUE, RRESP_PASS_DIRTY, bytes(64))
    answer = cache.snoop(0x1000, Snoop.READ_SHARED)
    assert answer.crresp == CR_DATA_TRANSFER | CR_IS_SHARED | CR_WAS_UNIQUE
    assert cache.state(0x1000) == State.SD
    answer = cache.snoop(0x1000, Snoop.READ_UNIQUE)
    assert answer.crresp == CR_DATA_TRANSFER | CR_PASS_DIRTY
    assert cache.state(0x1000) == State.I
    assert cache.snoop(0x1000, Snoop.READ_UNIQUE).crresp == 0

    cache.fill(0x2000, Txn.READ_SHARED, 0, bytes(64))
    answer = cache.snoop(0x2000, Snoop.MAKE_INVALID)
    assert answer.crresp == CR_WAS_UNIQUE and answer.data is None
    assert not cache.holds(0x2000)


def test_snoop_meets_pending_writeback():
    cache = AceCache(1)
    cache.fill(0x40, Txn.READ_UNIQUE, 0, bytes(64))
    cache.store(0x48, b"\x55")
    cache.begin_write(0x40, Txn.WRITE_BACK)
    answer = cache.snoop(0x40, Snoop.READ_SHARED)
    assert answer.crresp == CR_IS_SHARED and answer.data is None and answer.write_pending
    cache.end_write(0x40)
    assert cache.snoop(0x40, Snoop.READ_SHARED).crresp == 0

    cache.fill(0x80, Txn.READ_UNIQUE, 0, bytes(64))
    cache.store(0x80, b"\x01")
    cache.begin_write(0x80, Txn.WRITE_CLEAN)
    assert cache.state(0x80) == State.UC
    assert cache.snoop(0x80, Snoop.READ_SHARED).crresp == CR_IS_SHARED
    assert cache.state(0x80) == State.SC
    assert cache.snoop(0x80, Snoop.READ_UNIQUE).crresp == CR_IS_SHARED
    assert cache.state(0x80) == State.I


def test_snoop_meets_pending_write_evict():
    cache = AceCache(1)
    cache.fill(0xC0, Txn.READ_SHARED, 0, bytes(64))
    cache.begin_write(0xC0, Txn.WRITE_EVICT)
    answer = cache.snoop(0xC0, Snoop.READ_SHARED)
    assert answer.crresp == CR_IS_SHARED and answer.data is None and answer.write_pending
    assert answer.new_state == State.I
    cache.end_write(0xC0)
    assert cache.snoop(0xC0, Snoop.READ_SHARED).crresp == 0


def test_pending_write_answers_every_snoop():
    # IsShared without data or PassDirty for each memory-update write with a copy kept or dropped
    for txn, fill_rresp, store in ((Txn.WRITE_EVICT, 0, False), (Txn.WRITE_BACK, 0, True),
                                   (Txn.WRITE_CLEAN, 0, True)):
        for snoop in (Snoop.READ_ONCE, Snoop.READ_SHARED, Snoop.READ_CLEAN, Snoop.READ_NOT_SHARED_DIRTY,
                      Snoop.READ_UNIQUE, Snoop.CLEAN_SHARED, Snoop.CLEAN_INVALID, Snoop.MAKE_INVALID):
            cache = AceCache(2)
            cache.fill(0x200, Txn.READ_UNIQUE, fill_rresp, bytes(64))
            if store:
                cache.store(0x200, b"\x07")
            cache.begin_write(0x200, txn)
            answer = cache.snoop(0x200, snoop)
            where = f"{txn.value} met by {snoop.name}"
            assert answer.crresp == CR_IS_SHARED and answer.data is None and answer.write_pending, where
            if txn == Txn.WRITE_CLEAN and snoop not in (Snoop.READ_UNIQUE, Snoop.CLEAN_INVALID, Snoop.MAKE_INVALID):
                assert cache.state(0x200) == (State.UC if snoop in (Snoop.READ_ONCE, Snoop.CLEAN_SHARED)
                                              else State.SC), where
            else:
                assert not cache.holds(0x200), where


def write_pending_pair(txn, snoop, seed=3):
    """M0 writes a dirty line with txn while M1's read snoops it; returns the model and the line."""
    ref = RefModel(seed=seed)
    caches = [AceCache(p) for p in range(2)]
    for cache in caches:
        ref.add_cache(cache)
    key = 0x600
    ref.fill(0, key, Txn.READ_UNIQUE, 0, ref.value(key), 1)
    ref.store(0, key, b"\x11", 2)
    caches[0].begin_write(key, txn)
    ref.snoop(0, key, snoop, caches[0].snoop(key, snoop), 5)
    return ref, key


def test_fill_after_write_pending_answer():
    # A WriteClean writer keeps a clean copy, so the reader shares and the entry is not owner-unique
    ref, key = write_pending_pair(Txn.WRITE_CLEAN, Snoop.READ_SHARED)
    ref.fill(1, key, Txn.READ_SHARED, RRESP_IS_SHARED, ref.value(key), 9, issued=4)
    ref.write_done(0, key, Txn.WRITE_CLEAN, 0)
    assert ref.errors == []
    ref.check_filter(key, FilterEntry({0, 1}, False))
    assert ref.errors == []
    ref.check_filter(key, FilterEntry({0, 1}, True))
    assert any("owner-unique" in e for e in ref.errors)

    # IsShared 0 with the writer kept is caught at the fill
    ref, key = write_pending_pair(Txn.WRITE_CLEAN, Snoop.READ_CLEAN)
    ref.fill(1, key, Txn.READ_CLEAN, 0, ref.value(key), 9, issued=4)
    assert any("after a write-pending answer" in e for e in ref.errors)

    # A WriteBack writer is gone, so the reader is owner-unique
    ref, key = write_pending_pair(Txn.WRITE_BACK, Snoop.READ_SHARED)
    ref.fill(1, key, Txn.READ_SHARED, 0, ref.value(key), 9, issued=4)
    ref.write_done(0, key, Txn.WRITE_BACK, 0)
    ref.check_filter(key, FilterEntry({1}, True))
    assert ref.errors == []
    ref.check_filter(key, FilterEntry({1}, False))
    assert any("owner-unique" in e for e in ref.errors)


def test_owner_unique_checked_after_write_pending_answer():
    # Calls without cycles, as a caller that has none makes them: the fill that follows is still compared
    ref = RefModel(seed=5)
    caches = [AceCache(p) for p in range(2)]
    for cache in caches:
        ref.add_cache(cache)
    key = 0x640
    ref.fill(0, key, Txn.READ_UNIQUE, 0, ref.value(key), 1)
    ref.store(0, key, b"\x22", 2)
    caches[0].begin_write(key, Txn.WRITE_CLEAN)
    ref.snoop(0, key, Snoop.READ_SHARED, caches[0].snoop(key, Snoop.READ_SHARED))
    ref.fill(1, key, Txn.READ_SHARED, RRESP_IS_SHARED, ref.value(key), 9)
    ref.write_done(0, key, Txn.WRITE_CLEAN, 0)
    assert ref.errors == []
    ref.check_filter(key, FilterEntry({0, 1}, True))
    assert any("owner-unique" in e for e in ref.errors)

    # A WriteEvict writer leaves the line, so the reader is owner-unique
    ref = RefModel(seed=5)
    caches = [AceCache(p) for p in range(2)]
    for cache in caches:
        ref.add_cache(cache)
    ref.fill(0, key, Txn.READ_UNIQUE, 0, ref.value(key), 1)
    caches[0].begin_write(key, Txn.WRITE_EVICT)
    answer = caches[0].snoop(key, Snoop.READ_SHARED)
    assert answer.crresp == CR_IS_SHARED and answer.write_pending
    ref.snoop(0, key, Snoop.READ_SHARED, answer)
    ref.fill(1, key, Txn.READ_SHARED, 0, ref.value(key), 9)
    ref.write_done(0, key, Txn.WRITE_EVICT, 0)
    ref.check_filter(key, FilterEntry({1}, True))
    assert ref.errors == []
    ref.check_filter(key, FilterEntry({1}, False))
    assert any("owner-unique" in e for e in ref.errors)


def test_write_pending_mark_of_read_once():
    # The writer stays owner-unique after a ReadOnce snoop, and a later fill is compared as usual
    ref, key = write_pending_pair(Txn.WRITE_CLEAN, Snoop.READ_ONCE)
    ref.write_done(0, key, Txn.WRITE_CLEAN, 0)
    ref.check_filter(key, FilterEntry({0}, True))
    assert ref.errors == []
    answer = ref.caches[0].snoop(key, Snoop.READ_SHARED)
    ref.snoop(0, key, Snoop.READ_SHARED, answer, 20)
    ref.fill(1, key, Txn.READ_SHARED, RRESP_IS_SHARED, ref.value(key), 30, issued=18)
    assert ref.errors == [] and ref.write_pending_answers == {}
    ref.check_filter(key, FilterEntry({0, 1}, True))
    assert any("owner-unique" in e for e in ref.errors)


def test_store_needs_unique():
    cache = AceCache(2)
    cache.fill(0x100, Txn.READ_SHARED, RRESP_IS_SHARED, bytes(64))
    with pytest.raises(ProtocolError):
        cache.store(0x100, b"\x00")
    with pytest.raises(ProtocolError):
        cache.begin_write(0x100, Txn.WRITE_BACK)


def test_single_writer_check_fires():
    ref = RefModel(seed=7)
    caches = [AceCache(p) for p in range(2)]
    for cache in caches:
        ref.add_cache(cache)
    value = ref.value(0x200)
    ref.fill(0, 0x200, Txn.READ_SHARED, 0, value, 1)
    assert ref.errors == []
    ref.fill(1, 0x200, Txn.READ_SHARED, 0, value, 2)
    assert any("single writer" in e for e in ref.errors)


def test_stale_fill_is_caught():
    ref = RefModel(seed=7)
    cache = AceCache(0)
    ref.add_cache(cache)
    ref.fill(0, 0x300, Txn.READ_SHARED, 0, bytes(64), 1)
    assert any("stale data" in e for e in ref.errors)


def test_read_window():
    ref = RefModel(seed=9)
    old = ref.value(0x400)
    new = bytes(64)
    ref.lite_write(0x400, new, (1 << 64) - 1, start=10, end=20)
    assert ref.read_window(0x400, old, 5, 15)
    assert ref.read_window(0x400, new, 5, 15)
    assert not ref.read_window(0x400, new, 2, 8)
    assert not ref.read_window(0x400, old, 25, 30)
    assert ref.read_window(0x400, new[:16], 25, 30)


def test_filter_checks():
    ref = RefModel(seed=1)
    cache = AceCache(3)
    ref.add_cache(cache)
    ref.fill(3, 0x500, Txn.READ_UNIQUE, 0, ref.value(0x500), 1)
    ref.check_filter(0x500, FilterEntry({3}, True))
    assert ref.errors == []
    ref.check_filter(0x500, FilterEntry(set(), False))
    assert any("inclusion" in e for e in ref.errors)
    ref.errors.clear()
    ref.check_filter(0x500, FilterEntry({3}, False))
    assert any("owner-unique" in e for e in ref.errors)


def test_address_fields():
    addr = line_address(1, 0x5A5, 0x12345)
    assert slice_of(addr) == 1 and set_of(addr) == 0x5A5 and tag_of(addr) == 0x12345
    assert decode_read(0, 0b0001, 0b01) == Txn.READ_SHARED
    assert decode_read(0, 0b0001, 0b00) is None
    assert decode_read(0, 0b0000, 0b11) == Txn.READ_NO_SNOOP
    assert decode_read(0, 0b0100, 0b01) is None
    assert decode_read(1, 0b0000, 0b11) is None
    assert decode_read(3, 0b0000, 0b01) == Txn.READ_BARRIER
    assert decode_read(2, 0b0001, 0b01) == Txn.READ_SHARED


def shared_pair(seed=5, addr=0x600):
    ref = RefModel(seed=seed)
    caches = [AceCache(p) for p in range(4)]
    for cache in caches:
        ref.add_cache(cache)
    value = ref.value(addr)
    ref.fill(0, addr, Txn.READ_SHARED, 0, value, 1)
    answer = caches[0].snoop(addr, Snoop.READ_SHARED)
    ref.snoop(0, addr, Snoop.READ_SHARED, answer)
    ref.fill(1, addr, Txn.READ_SHARED, RRESP_IS_SHARED, value, 2)
    return ref, caches


def test_clean_unique_race():
    ref, caches = shared_pair()
    addr = 0x600

    # Winner M0 snoops M1 with CleanInvalid, then stores
    ref.snoop(1, addr, Snoop.CLEAN_INVALID, caches[1].snoop(addr, Snoop.CLEAN_INVALID))
    assert ref.upgrade(0, addr, Txn.CLEAN_UNIQUE, 0, b"\xAA" * 8, 3)
    assert caches[0].state(addr) == State.UD

    # Loser M1 snoops the winner, completes without a copy and stays owner-unique in the entry
    answer = caches[0].snoop(addr, Snoop.CLEAN_INVALID)
    assert answer.crresp & CR_PASS_DIRTY and answer.data[:8] == b"\xAA" * 8
    ref.snoop(0, addr, Snoop.CLEAN_INVALID, answer)
    assert not ref.upgrade(1, addr, Txn.CLEAN_UNIQUE, 0, b"\xBB", 4)
    assert ref.filter[addr] == FilterEntry({1}, True, False)
    ref.fill(1, addr, Txn.READ_UNIQUE, 0, ref.value(addr), 5)
    assert ref.errors == []


def test_upgrade_rejects_shared_response():
    ref, caches = shared_pair()
    ref.upgrade(0, 0x600, Txn.CLEAN_UNIQUE, RRESP_IS_SHARED, b"\x00", 3)
    assert any("RRESP[3:2]" in e for e in ref.errors)


def test_make_unique_drops_dirty_data():
    ref = RefModel(seed=2)
    caches = [AceCache(p) for p in range(2)]
    for cache in caches:
        ref.add_cache(cache)
    addr = 0x700
    ref.fill(1, addr, Txn.READ_UNIQUE, 0, ref.value(addr), 1)
    ref.store(1, addr, b"\x11" * 64, 2)
    answer = caches[1].snoop(addr, Snoop.MAKE_INVALID)
    assert answer.data is None and not caches[1].holds(addr)
    ref.snoop(1, addr, Snoop.MAKE_INVALID, answer)
    assert ref.upgrade(0, addr, Txn.MAKE_UNIQUE, 0, b"\x22" * 64, 3)
    assert caches[0].state(addr) == State.UD and ref.value(addr) == b"\x22" * 64
    assert ref.errors == []


def test_make_invalid_takes_memory_value():
    ref = RefModel(seed=2)
    cache = AceCache(1)
    ref.add_cache(cache)
    addr = 0x740
    old = ref.value(addr)
    ref.fill(1, addr, Txn.READ_UNIQUE, 0, old, 1)
    ref.store(1, addr, b"\x33" * 64, 2)
    ref.snoop(1, addr, Snoop.MAKE_INVALID, cache.snoop(addr, Snoop.MAKE_INVALID))
    ref.maintenance(5, addr, Txn.MAKE_INVALID, 0, 3, memory=old)
    assert ref.value(addr) == old and ref.errors == []
    ref.maintenance(5, addr, Txn.MAKE_INVALID, 0, 4, memory=bytes(64))
    assert ref.errors == []
    ref.dropped.add(addr)
    ref.maintenance(5, addr, Txn.MAKE_INVALID, 0, 5, memory=b"\x44" * 64)
    assert any("never had" in e for e in ref.errors)


def test_error_answer_poisons_owned_line():
    ref = RefModel(seed=3)
    cache = AceCache(3, policy=SnoopPolicy(error_answers=True))
    ref.add_cache(cache)
    addr = 0x780
    ref.fill(3, addr, Txn.READ_UNIQUE, 0, ref.value(addr), 1)
    answer = cache.snoop(addr, Snoop.READ_SHARED)
    assert answer.crresp == CR_ERROR and not cache.holds(addr)
    ref.snoop(3, addr, Snoop.READ_SHARED, answer)
    assert ref.filter[addr].poison and ref.filter[addr].presence == {3}
    ref.check_filter(addr, FilterEntry({3}, True, False))
    assert any("not poisoned" in e for e in ref.errors)


def test_memory_write_error_loses_dirty_data():
    ref = RefModel(seed=4)
    cache = AceCache(2)
    ref.add_cache(cache)
    addr = 0x7C0
    old = ref.value(addr)
    ref.fill(2, addr, Txn.READ_UNIQUE, 0, old, 1)
    ref.store(2, addr, bytes(64), 2)
    cache.begin_write(addr, Txn.WRITE_BACK)
    cache.end_write(addr)

    # Take the memory value as the line's value, poisoned with no presence
    ref.memory_write_error(addr, True, old)
    assert ref.errors == [] and ref.value(addr) == old
    ref.check_filter(addr, FilterEntry(set(), False, True))
    ref.check_memory(addr, old)
    assert ref.errors == []
    ref.check_filter(addr, FilterEntry(set(), False, False))
    assert any("not poisoned" in e for e in ref.errors)

    # A failed write of clean data changes nothing
    ref.errors.clear()
    other = 0x800
    ref.memory_write_error(other, False, bytes(64))
    assert other not in ref.filter and ref.value(other) != bytes(64)


def test_lost_line_with_a_holder_is_caught():
    ref = RefModel(seed=4)
    cache = AceCache(1)
    ref.add_cache(cache)
    addr = 0x840
    ref.fill(1, addr, Txn.READ_SHARED, 0, ref.value(addr), 1)
    ref.lose_line(addr, bytes(64))
    assert any("still hold" in e for e in ref.errors)


def test_unique_write_applied_when_seen():
    ref = RefModel(seed=4)
    cache = AceCache(0)
    ref.add_cache(cache)
    addr = 0x800
    old = ref.value(addr)
    write = ref.begin_unique_write(5, addr, Txn.WRITE_UNIQUE, b"\x55" * 64, 0xFF, 10)
    new = b"\x55" * 8 + old[8:]
    assert ref.read_window(addr, new[:16], 11, 12)
    ref.fill(0, addr, Txn.READ_SHARED, 0, new, 13)
    assert ref.value(addr) == new and ref.errors == []
    ref.end_unique_write(addr, write, 0, 20, strict=False)
    assert ref.value(addr) == new and not ref.pending[addr]


def test_unique_write_applied_at_b():
    ref = RefModel(seed=4)
    addr = 0x840
    old = ref.value(addr)
    write = ref.begin_unique_write(5, addr, Txn.WRITE_LINE_UNIQUE, b"\x66" * 64, (1 << 64) - 1, 10)
    ref.entry(addr).poison = True
    ref.end_unique_write(addr, write, 0, 20)
    assert ref.value(addr) == b"\x66" * 64 != old
    assert not ref.entry(addr).poison


def test_secded():
    # Check single data bits at Hamming positions 3, 5 and 7
    assert secded(1 << 0) == 0b1000011
    assert secded(1 << 1) == 0b1000101
    assert secded(1 << 3) == 0b0000111
    assert secded(0) == 0

    # Check that data, check bits and overall parity have even weight
    for word in (0x1234567, 0xFFFFFFF, 0xA5A5A5A):
        assert (bin(word).count("1") + bin(secded(word)).count("1")) % 2 == 0


# Exclusive monitors
def slice_lines(slice_index, count, set_index=0x20):
    return [line_address(slice_index, set_index, 0x300 + number) for number in range(count)]


def test_monitor_set_reuse_and_check():
    monitors = ExclusiveMonitors()
    addr = slice_lines(0, 1)[0]
    monitors.set(4, 0x81, addr + 16)
    assert monitors.holds(4, 0x81, addr) and monitors.holds(4, 0x81, addr + 63)
    assert not monitors.holds(4, 0x82, addr) and not monitors.holds(5, 0x81, addr)
    assert not monitors.holds(4, 0x81, addr + 64)

    # Repeat a set, which takes no second monitor
    lines = slice_lines(0, 4)
    for _ in range(3):
        monitors.set(4, 0x81, lines[0])
    for line in lines[1:]:
        monitors.set(4, 0x81, line)
    assert all(monitors.holds(4, 0x81, line) for line in lines)


def test_monitor_replacement_oldest_first_per_slice():
    monitors = ExclusiveMonitors()
    lines = slice_lines(0, 9)
    for index, line in enumerate(lines[:5]):
        monitors.set(6, index, line)
    assert not monitors.holds(6, 0, lines[0])
    assert all(monitors.holds(6, index, lines[index]) for index in range(1, 5))
    for index in range(5, 9):
        monitors.set(6, index, lines[index])
    assert [index for index in range(9) if monitors.holds(6, index, lines[index])] == [5, 6, 7, 8]

    # Fill the four monitors of the other slice
    other = slice_lines(1, 4)
    for index, line in enumerate(other):
        monitors.set(6, 0x10 + index, line)
    assert all(monitors.holds(6, 0x10 + index, line) for index, line in enumerate(other))
    assert all(monitors.holds(6, index, lines[index]) for index in range(5, 9))


def test_monitor_free_before_replace_and_ports_isolated():
    monitors = ExclusiveMonitors()
    lines = slice_lines(1, 7)
    for index in range(4):
        monitors.set(4, index, lines[index])
        monitors.set(5, index, lines[index])

    # Free a monitor of every port with a clear, and take it with the next set
    monitors.clear(lines[1])
    assert monitors.of_line(lines[1]) == []
    monitors.set(4, 9, lines[4])
    assert all(monitors.holds(4, index, lines[index]) for index in (0, 2, 3))

    # Churn port 4, which leaves port 5 alone
    for number in range(10):
        monitors.set(4, 0x40 + number, lines[5 + number % 2])
    assert all(monitors.holds(5, index, lines[index]) for index in (0, 2, 3))


def test_monitor_refilled_after_clear_is_newest():
    monitors = ExclusiveMonitors()
    lines = slice_lines(0, 6)
    for index in range(4):
        monitors.set(4, index, lines[index])

    # Refill the monitor freed by a clear, then replace: the oldest set goes
    monitors.clear(lines[0])
    monitors.set(4, 4, lines[4])
    monitors.set(4, 5, lines[5])
    assert not monitors.holds(4, 1, lines[1])
    assert all(monitors.holds(4, index, lines[index]) for index in (2, 3, 4, 5))


def lite_pair_ref(seed=6):
    ref = RefModel(seed=seed)
    caches = [AceCache(p) for p in range(4)]
    for cache in caches:
        ref.add_cache(cache)
    return ref, caches


def test_exclusive_write_needs_its_monitor():
    ref, _ = lite_pair_ref()
    addr = slice_lines(0, 1)[0]
    old = ref.value(addr)
    ref.exclusive_read(4, 0x81, addr, Txn.READ_NO_SNOOP, [1, 1, 1, 1])

    # Write with another ID and from another port, which fail and change nothing
    assert not ref.exclusive_write(4, 0x82, addr, Txn.WRITE_NO_SNOOP, b"\x11" * 64, 0, 1, 2)
    assert not ref.exclusive_write(5, 0x81, addr, Txn.WRITE_NO_SNOOP, b"\x11" * 64, 0, 3, 4)
    assert ref.value(addr) == old and ref.monitors.holds(4, 0x81, addr) and ref.errors == []

    # Finish the pair, which writes its bytes and clears the monitor
    assert ref.exclusive_write(4, 0x81, addr + 8, Txn.WRITE_NO_SNOOP, b"\x22" * 4, 1, 5, 6)
    assert ref.value(addr) == old[:8] + b"\x22" * 4 + old[12:]
    assert not ref.monitors.holds(4, 0x81, addr) and ref.errors == []

    # Write the pair a second time, which fails
    assert not ref.exclusive_write(4, 0x81, addr, Txn.WRITE_NO_SNOOP, b"\x33" * 64, 0, 7, 8)
    assert ref.errors == []


def test_failing_exclusive_write_changes_nothing():
    ref, _ = lite_pair_ref()
    addr = slice_lines(1, 1)[0]
    old = ref.value(addr)
    versions = list(ref.versions[addr])
    assert not ref.exclusive_write(7, 3, addr, Txn.WRITE_UNIQUE, b"\x44" * 64, 0, 1, 2)
    assert ref.value(addr) == old and ref.versions[addr] == versions and addr not in ref.filter
    assert ref.errors == []


def test_exclusive_response_mismatch_is_caught():
    ref, _ = lite_pair_ref()
    addr = slice_lines(0, 1)[0]
    old = ref.value(addr)

    # Return EXOKAY without a monitor, which then counts as performed
    assert ref.exclusive_write(4, 1, addr, Txn.WRITE_NO_SNOOP, b"\x55" * 64, 1, 1, 2)
    assert any("expected 0" in e for e in ref.errors) and ref.value(addr) != old

    # Return OKAY with the monitor set
    ref.errors.clear()
    ref.exclusive_read(4, 1, addr, Txn.READ_ONCE, [1, 1, 1, 1])
    assert not ref.exclusive_write(4, 1, addr, Txn.WRITE_NO_SNOOP, b"\x66" * 64, 0, 3, 4)
    assert any("expected 1" in e for e in ref.errors)

    # Return a read beat without EXOKAY
    ref.errors.clear()
    ref.exclusive_read(4, 2, addr, Txn.READ_NO_SNOOP, [1, 0, 1, 1])
    assert any("EXOKAY on every beat" in e for e in ref.errors)


@pytest.mark.parametrize("txn", [Txn.READ_SHARED, Txn.READ_CLEAN, Txn.READ_UNIQUE])
def test_coherent_reads_clear_monitors(txn):
    ref, _ = lite_pair_ref()
    addr = slice_lines(0, 1)[0]
    ref.exclusive_read(4, 1, addr, Txn.READ_NO_SNOOP, [1])
    ref.exclusive_read(5, 2, addr, Txn.READ_ONCE, [1])
    ref.fill(0, addr, txn, 0, ref.value(addr), 3)
    assert ref.monitors.of_line(addr) == [] and ref.errors == []


def test_stores_and_writes_clear_monitors():
    ref, caches = lite_pair_ref()
    addr, other = slice_lines(0, 2)
    ref.exclusive_read(4, 1, addr, Txn.READ_NO_SNOOP, [1])
    ref.exclusive_read(4, 1, other, Txn.READ_NO_SNOOP, [1])

    # Keep the monitors through a WriteEvict and a failing exclusive write
    ref.fill(2, other, Txn.READ_SHARED, 0, ref.value(other), 1)
    ref.exclusive_read(4, 1, other, Txn.READ_NO_SNOOP, [1])
    caches[2].begin_write(other, Txn.WRITE_EVICT)
    ref.write_done(2, other, Txn.WRITE_EVICT, 0)
    assert not ref.exclusive_write(4, 2, other, Txn.WRITE_NO_SNOOP, b"\x01" * 64, 0, 2, 3)
    assert ref.monitors.holds(4, 1, other)

    # Clear them with a performed WriteNoSnoop and a WriteBack
    ref.lite_write(addr, b"\x02" * 64, (1 << 64) - 1, 4, 5)
    assert not ref.monitors.holds(4, 1, addr)
    ref.fill(1, addr, Txn.READ_UNIQUE, 0, ref.value(addr), 6)
    ref.store(1, addr, b"\x03" * 8, 7)
    ref.exclusive_read(4, 1, addr, Txn.READ_NO_SNOOP, [1])
    caches[1].begin_write(addr, Txn.WRITE_BACK)
    ref.write_done(1, addr, Txn.WRITE_BACK, 0)
    assert not ref.monitors.holds(4, 1, addr) and ref.errors == []

    # Reset, which clears every monitor
    ref.reset()
    assert not ref.monitors.holds(4, 1, other)


def test_exclusive_clean_unique_race_and_retry():
    ref, caches = shared_pair()
    addr = 0x600
    old = ref.value(addr)

    # Pass M0 and invalidate M1, whose CleanUnique then fails and leaves the entry
    ref.snoop(1, addr, Snoop.CLEAN_INVALID, caches[1].snoop(addr, Snoop.CLEAN_INVALID))
    assert ref.exclusive_upgrade(0, addr, 1, b"\xAA" * 16, 3)
    entry = dataclasses.replace(ref.filter[addr], presence=set(ref.filter[addr].presence))
    assert not ref.exclusive_upgrade(1, addr + 8, 0, b"\xBB" * 16, 4)
    assert ref.filter[addr] == entry == FilterEntry({0}, True, False)
    assert ref.errors == []

    # Read again exclusive in M1 and pass, leaving both stores in order
    answer = caches[0].snoop(addr, Snoop.READ_SHARED)
    ref.snoop(0, addr, Snoop.READ_SHARED, answer)
    ref.exclusive_fill(1, addr, Txn.READ_SHARED, [1 | RRESP_IS_SHARED] * 4, ref.value(addr), 5)
    ref.snoop(0, addr, Snoop.CLEAN_INVALID, caches[0].snoop(addr, Snoop.CLEAN_INVALID))
    assert ref.exclusive_upgrade(1, addr + 8, 1, b"\xBB" * 16, 6)
    assert ref.value(addr) == b"\xAA" * 8 + b"\xBB" * 16 + old[24:]
    assert ref.errors == []


def test_exclusive_clean_unique_mismatch_is_caught():
    ref, caches = shared_pair()
    addr = 0x600

    # Return OKAY while the copy is still held
    assert not ref.exclusive_upgrade(0, addr, 0, b"\x01", 3)
    assert any("still holds" in e for e in ref.errors)

    # Return EXOKAY after the copy was lost
    ref.errors.clear()
    ref.snoop(1, addr, Snoop.CLEAN_INVALID, caches[1].snoop(addr, Snoop.CLEAN_INVALID))
    assert not ref.exclusive_upgrade(1, addr, 1, b"\x01", 4)
    assert any("invalidated" in e for e in ref.errors)
