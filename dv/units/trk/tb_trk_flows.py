"""Tracker tests of the upgrade, cache maintenance and unique write flows, and of filter faults."""

import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
from tb_trk import FULL_STRB, LINE_A, LINE_B, LINE_C, expect, fill_set, merge, start  # noqa: E402
from trk_model import (  # noqa: E402
    CLEAN_INVALID, CLEAN_SHARED, CLEAN_UNIQUE, MAKE_INVALID, MAKE_UNIQUE, OKAY, READ_NO_SNOOP,
    READ_ONCE, READ_SHARED, READ_UNIQUE, SLVERR, SNP_CLEAN_INVALID, SNP_CLEAN_SHARED,
    SNP_MAKE_INVALID, SYN_MEM_WRITE_ERROR, SYN_POISON_READ, WRITE_BACK, WRITE_CLEAN, WRITE_EVICT,
    WRITE_LINE_UNIQUE, WRITE_NO_SNOOP, WRITE_UNIQUE, EVICT,
    line_data, line_of, set_of,
)

LINE_D = line_of(17, 0x3000)
CHAN_AW = 1
CHAN_W = 2


def entry_of(h, line):
    return h.filter.find(line)[1]


def make_dirty(h, line, ports):
    """Give the listed ports a shared copy that is newer than memory."""
    value = line_data(line, h.new_version())
    h.history.store(line, h.cycle, value)
    for port in ports:
        h.cache[port][line][1] = value
    return value


def snoops_of(h, line):
    return [(kind, targets) for _, _, snooped, kind, targets in h.snoops if snooped == line]


def writes_of(h, line):
    return [cycle for cycle, _, written in h.mem_writes if written == line]


def expect_entry(h, line, presence, owner_unique):
    """Check the filter entry of a line for its presence bits and owner-unique flag, and return it."""
    entry = entry_of(h, line)
    expect(h, entry is not None and entry["presence"] == presence and entry["owner_unique"] == owner_unique,
           f"entry {entry}")
    return entry


def dataless_ok(h, tx):
    expect(h, tx.cpl is not None and tx.cpl["resp"] & 3 == OKAY and tx.cpl["has_data"] == 0,
           f"{tx} completion {tx.cpl}")


def answered_after_b(h, tx):
    """The response of a transaction that wrote memory comes after that write's B."""
    bs = [cycle for cycle, trk, line in h.mem_b_log if line == tx.line and trk == tx.trk]
    expect(h, bs and tx.cpl_cycle is not None and tx.cpl_cycle > max(bs),
           f"{tx} answered at {tx.cpl_cycle}, memory B at {bs}")


@cocotb.test()
async def clean_unique_flows(dut):
    """CleanUnique invalidates the other holders, writes dirty data and leaves the requester owner."""
    h = await start(dut)
    dut._log.info("CleanUnique with a clean sharer")
    h.preload({0: "SC", 1: "SC"}, LINE_A)
    cu = await h.run_one(0, CLEAN_UNIQUE, LINE_A)
    dataless_ok(h, cu)
    expect(h, snoops_of(h, LINE_A) == [(SNP_CLEAN_INVALID, 0b0010)], f"snoops {snoops_of(h, LINE_A)}")
    expect(h, h.cache_state(1, LINE_A) == "I", "sharer kept its copy")
    expect(h, entry_of(h, LINE_A) == {"tag": LINE_A >> 12, "presence": 1, "owner_unique": 1,
                                     "poison": 0}, f"entry {entry_of(h, LINE_A)}")
    expect(h, not writes_of(h, LINE_A), "a clean CleanUnique wrote memory")

    dut._log.info("CleanUnique with a dirty sharer")
    h.preload({2: "SC", 3: "SD"}, LINE_B)
    dirty = make_dirty(h, LINE_B, (2, 3))
    cu = await h.run_one(2, CLEAN_UNIQUE, LINE_B)
    dataless_ok(h, cu)
    expect(h, h.mem_value(LINE_B) == dirty, "dirty data not written to memory")
    answered_after_b(h, cu)
    expect(h, h.cache_state(3, LINE_B) == "I", "dirty sharer kept its copy")
    expect_entry(h, LINE_B, 0b100, 1)

    dut._log.info("CleanUnique from the only holder sends no snoop")
    h.preload({1: "SC"}, LINE_C)
    cu = await h.run_one(1, CLEAN_UNIQUE, LINE_C)
    dataless_ok(h, cu)
    expect(h, not snoops_of(h, LINE_C), f"snoops {snoops_of(h, LINE_C)}")
    expect_entry(h, LINE_C, 0b10, 1)
    h.finish()


@cocotb.test()
async def clean_unique_race(dut):
    """Two sharers upgrade at once; the loser completes OKAY with no copy and reissues ReadUnique."""
    h = await start(dut)
    dut._log.info("CleanUnique from ports 1 and 2 of one shared line")
    h.preload({1: "SC", 2: "SC"}, LINE_A)
    first = h.issue(1, CLEAN_UNIQUE, LINE_A)
    second = h.issue(2, CLEAN_UNIQUE, LINE_A)
    await h.wait_for([first, second])
    winner, loser = sorted((first, second), key=lambda tx: tx.alloc_cycle)
    dataless_ok(h, winner)
    dataless_ok(h, loser)
    dut._log.info(f"  winner port {winner.port}, loser port {loser.port}")
    expect(h, h.cache_state(loser.port, LINE_A) == "I", "loser still holds the line")
    expect(h, h.cache_state(winner.port, LINE_A) == "I", "winner kept its copy after the loser's snoop")
    expect(h, h.mem_value(LINE_A) == h.history.latest(LINE_A), "winner's store not in memory")
    answered_after_b(h, loser)
    entry = entry_of(h, LINE_A)
    expect(h, entry is not None and entry["presence"] == 1 << loser.port
           and entry["owner_unique"] == 1, f"entry {entry}")

    dut._log.info("The loser reissues ReadUnique and sees the winner's store")
    ru = await h.run_one(loser.port, READ_UNIQUE, LINE_A)
    expect(h, ru.data == h.history.latest(LINE_A), "ReadUnique after the race returned stale data")
    expect(h, h.cache_state(loser.port, LINE_A) == "UC", f"loser {h.cache_state(loser.port, LINE_A)}")

    dut._log.info("CleanUnique whose requester lost the line and whose entry is gone")
    cu = await h.run_one(3, CLEAN_UNIQUE, LINE_B)
    dataless_ok(h, cu)
    expect_entry(h, LINE_B, 0b1000, 1)
    expect(h, h.cache_state(3, LINE_B) == "I", "requester without a copy made a store")
    h.finish()


@cocotb.test()
async def make_unique_flows(dut):
    """MakeUnique drops dirty copies without a memory write and clears poison."""
    h = await start(dut)
    dut._log.info("MakeUnique against a dirty owner")
    h.preload({2: "UD"}, LINE_A)
    mu = await h.run_one(0, MAKE_UNIQUE, LINE_A)
    dataless_ok(h, mu)
    expect(h, snoops_of(h, LINE_A) == [(SNP_MAKE_INVALID, 0b0100)], f"snoops {snoops_of(h, LINE_A)}")
    expect(h, not writes_of(h, LINE_A), "MakeUnique wrote the dropped dirty data")
    expect(h, h.cache_state(2, LINE_A) == "I" and h.cache_state(0, LINE_A) == "UD",
           "states after MakeUnique")
    expect(h, entry_of(h, LINE_A) == {"tag": LINE_A >> 12, "presence": 1, "owner_unique": 1,
                                     "poison": 0}, f"entry {entry_of(h, LINE_A)}")

    dut._log.info("MakeUnique of a poisoned line")
    h.preload({}, LINE_B, poison=1)
    mu = await h.run_one(1, MAKE_UNIQUE, LINE_B)
    dataless_ok(h, mu)
    expect(h, entry_of(h, LINE_B) == {"tag": LINE_B >> 12, "presence": 2, "owner_unique": 1,
                                     "poison": 0}, f"entry {entry_of(h, LINE_B)}")
    rd = await h.run_one(3, READ_SHARED, LINE_B)
    expect(h, rd.cpl["resp"] & 3 == OKAY and rd.data == h.history.latest(LINE_B),
           f"read after MakeUnique {rd.cpl}")

    dut._log.info("MakeUnique miss in a full set evicts a way")
    lines = fill_set(h, 5)
    new = line_of(5, 0x777)
    mu = await h.run_one(0, MAKE_UNIQUE, new)
    dataless_ok(h, mu)
    way, entry = h.filter.find(new)
    expect(h, entry is not None and entry["presence"] == 1 and entry["owner_unique"] == 1,
           f"new entry {entry}")
    expect(h, h.cache_state(1, lines[0]) == "I", "victim holder kept its copy")
    expect(h, h.mem_value(lines[0]) == h.history.latest(lines[0]), "dirty victim lost")
    h.finish()


@cocotb.test()
async def clean_shared_flows(dut):
    """CleanShared writes dirty data to memory and keeps the holders that keep a copy."""
    h = await start(dut)
    dut._log.info("ACE-Lite CleanShared of a dirty line")
    h.preload({1: "UD"}, LINE_A)
    dirty = h.history.latest(LINE_A)
    cs = await h.run_one(5, CLEAN_SHARED, LINE_A)
    dataless_ok(h, cs)
    expect(h, snoops_of(h, LINE_A) == [(SNP_CLEAN_SHARED, 0b0010)], f"snoops {snoops_of(h, LINE_A)}")
    expect(h, h.mem_value(LINE_A) == dirty, "dirty data not written")
    answered_after_b(h, cs)
    expect(h, h.cache_state(1, LINE_A) == "UC", f"holder {h.cache_state(1, LINE_A)}")
    expect_entry(h, LINE_A, 0b10, 1)

    dut._log.info("ACE CleanShared from a sharer answers IsShared")
    h.preload({0: "SC", 3: "SC"}, LINE_B)
    cs = await h.run_one(0, CLEAN_SHARED, LINE_B)
    expect(h, cs.cpl["resp"] == 0b1000 and cs.cpl["has_data"] == 0, f"completion {cs.cpl}")
    expect(h, snoops_of(h, LINE_B) == [(SNP_CLEAN_SHARED, 0b1000)], f"snoops {snoops_of(h, LINE_B)}")
    entry = entry_of(h, LINE_B)
    expect(h, entry is not None and entry["presence"] == 0b1001, f"entry {entry}")

    dut._log.info("CleanShared of a line nobody holds")
    cs = await h.run_one(6, CLEAN_SHARED, LINE_C)
    dataless_ok(h, cs)
    expect(h, not snoops_of(h, LINE_C) and not writes_of(h, LINE_C), "work for an uncached line")
    h.finish()


@cocotb.test()
async def invalidate_flows(dut):
    """CleanInvalid writes dirty data and MakeInvalid drops it; both remove the other holders."""
    h = await start(dut)
    dut._log.info("ACE-Lite CleanInvalid of a line with a dirty and a clean sharer")
    h.preload({1: "SD", 2: "SC"}, LINE_A)
    dirty = make_dirty(h, LINE_A, (1, 2))
    ci = await h.run_one(4, CLEAN_INVALID, LINE_A)
    dataless_ok(h, ci)
    expect(h, snoops_of(h, LINE_A) == [(SNP_CLEAN_INVALID, 0b0110)], f"snoops {snoops_of(h, LINE_A)}")
    expect(h, h.mem_value(LINE_A) == dirty, "dirty data not written")
    answered_after_b(h, ci)
    expect(h, entry_of(h, LINE_A) is None, f"entry {entry_of(h, LINE_A)}")

    dut._log.info("ACE-Lite MakeInvalid of a dirty line")
    h.preload({3: "UD"}, LINE_B)
    mi = await h.run_one(5, MAKE_INVALID, LINE_B)
    dataless_ok(h, mi)
    expect(h, snoops_of(h, LINE_B) == [(SNP_MAKE_INVALID, 0b1000)], f"snoops {snoops_of(h, LINE_B)}")
    expect(h, not writes_of(h, LINE_B), "MakeInvalid wrote the dropped dirty data")
    expect(h, entry_of(h, LINE_B) is None, f"entry {entry_of(h, LINE_B)}")
    h.history.store(LINE_B, h.cycle, h.mem_value(LINE_B))

    dut._log.info("ACE CleanInvalid and MakeInvalid keep the requester")
    for txn, line in ((CLEAN_INVALID, LINE_C), (MAKE_INVALID, LINE_D)):
        h.preload({0: "SC", 1: "SC"}, line)
        tx = await h.run_one(0, txn, line)
        dataless_ok(h, tx)
        expect_entry(h, line, 1, 0)
        expect(h, h.cache_state(1, line) == "I", "sharer kept its copy")
    h.finish()


@cocotb.test()
async def write_unique_merge(dut):
    """A partial WriteUnique is merged over the dirty data that came in on CD."""
    h = await start(dut)
    strobes = [0x00FF, 0, 0xF0F0, FULL_STRB]
    for index in range(6):
        line = line_of(50 + index, 0x40)
        port = 4 + index % 4 if index < 4 else index - 4
        dut._log.info(f"Partial WriteUnique from port {port} over a dirty line, try {index}")
        h.preload({2: "UD"}, line)
        dirty = h.history.latest(line)
        wu = await h.run_one(port, WRITE_UNIQUE, line, strobes=strobes)
        expected = tuple(merge(dirty[b], wu.value[b], strobes[b]) for b in range(4))
        expect(h, wu.cpl["resp"] & 3 == OKAY, f"B response {wu.cpl}")
        expect(h, snoops_of(h, line) == [(SNP_CLEAN_INVALID, 0b0100)], f"snoops {snoops_of(h, line)}")
        expect(h, h.mem_value(line) == expected, "memory is not the write merged over dirty data")
        expect(h, h.cache_state(2, line) == "I", "owner kept its copy")
        expect(h, entry_of(h, line) is None, f"entry {entry_of(h, line)}")

    dut._log.info("WriteUnique with no holder writes memory")
    wu = h.issue(5, WRITE_UNIQUE, LINE_A, strobes=strobes)
    old = h.mem_value(LINE_A)
    await h.wait_for([wu])
    expect(h, h.mem_value(LINE_A) == tuple(merge(old[b], wu.value[b], strobes[b]) for b in range(4)),
           "uncached partial write")
    expect(h, not snoops_of(h, LINE_A), "snoop for an uncached line")

    dut._log.info("Partial WriteUnique to a poisoned line keeps the poison, a full one clears it")
    h.preload({}, LINE_B, poison=1)
    wu = await h.run_one(6, WRITE_UNIQUE, LINE_B, strobes=strobes)
    entry = entry_of(h, LINE_B)
    expect(h, entry is not None and entry["poison"] == 1, f"poison lost: {entry}")
    wu = await h.run_one(6, WRITE_UNIQUE, LINE_B)
    expect(h, entry_of(h, LINE_B) is None, f"full write left {entry_of(h, LINE_B)}")
    h.finish()


@cocotb.test()
async def write_line_unique_flows(dut):
    """WriteLineUnique invalidates the holders with MakeInvalid and clears poison."""
    h = await start(dut)
    dut._log.info("WriteLineUnique of a poisoned line")
    h.preload({}, LINE_A, poison=1)
    wlu = await h.run_one(4, WRITE_LINE_UNIQUE, LINE_A)
    expect(h, wlu.cpl["resp"] & 3 == OKAY, f"B response {wlu.cpl}")
    expect(h, entry_of(h, LINE_A) is None, f"poison not cleared: {entry_of(h, LINE_A)}")
    rd = await h.run_one(4, READ_NO_SNOOP, LINE_A)
    expect(h, rd.cpl["resp"] & 3 == OKAY and rd.data == wlu.value, f"read after the write {rd.cpl}")

    dut._log.info("ACE WriteLineUnique over a dirty owner")
    h.preload({2: "UD"}, LINE_B)
    wlu = await h.run_one(0, WRITE_LINE_UNIQUE, LINE_B)
    expect(h, snoops_of(h, LINE_B) == [(SNP_MAKE_INVALID, 0b0100)], f"snoops {snoops_of(h, LINE_B)}")
    expect(h, h.mem_value(LINE_B) == wlu.value, "memory is not the written line")
    expect(h, len(writes_of(h, LINE_B)) == 1, f"memory writes {writes_of(h, LINE_B)}")
    expect(h, h.cache_state(2, LINE_B) == "I" and entry_of(h, LINE_B) is None, "owner left")
    h.finish()


@cocotb.test()
async def failed_eviction_free_way(dut):
    """A failed eviction of an owned line is installed again as poisoned in a way that became free."""
    h = await start(dut, snoop_delay=(40, 40))
    lines = fill_set(h, 5)
    victim = lines[0]
    h.timeout_ports.add(1)
    dut._log.info("Miss in a full set whose victim owner times out, while another way is evicted")
    rd = h.issue(0, READ_SHARED, line_of(5, 0x777))
    await h.cycles(2)
    ev = h.issue(1, EVICT, lines[5])
    await h.wait_for([rd, ev])
    h.timeout_ports.clear()
    entry = entry_of(h, victim)
    expect(h, entry is not None and entry["poison"] == 1 and entry["presence"] == 0,
           f"victim entry {entry}")
    way, _ = h.filter.find(victim)
    expect(h, way == 5, f"victim installed in way {way}, expected the freed way 5")
    expect(h, entry_of(h, line_of(5, 0x777))["presence"] == 1, "miss entry")
    h.cache[1].pop(victim)
    h.finish()


@cocotb.test()
async def failed_eviction_handover(dut):
    """In a full set the failing tracker hands the poisoned line over and evicts the next way."""
    h = await start(dut)
    lines = fill_set(h, 5)
    victim = lines[0]
    h.timeout_ports.add(1)
    dut._log.info("Miss in a full set whose victim owner times out")
    new = line_of(5, 0x777)
    rd = await h.run_one(0, READ_SHARED, new)
    h.timeout_ports.clear()
    entry = entry_of(h, victim)
    expect(h, entry is not None and entry["poison"] == 1 and entry["presence"] == 0,
           f"victim entry {entry}")
    evicted = [line for line in lines[1:] if entry_of(h, line) is None]
    expect(h, len(evicted) == 1, f"lines evicted by the hand-over: {evicted}")
    if evicted:
        expect(h, any(s == (SNP_CLEAN_INVALID, 0b10) for s in snoops_of(h, evicted[0])),
               "no CleanInvalid for the handed-over line")
        h.cache[1].pop(evicted[0], None)
    expect(h, entry_of(h, new)["presence"] == 1, "miss entry")
    h.cache[1].pop(victim)

    dut._log.info("A read of the failed victim line is answered SLVERR")
    rd = await h.run_one(2, READ_SHARED, victim)
    expect(h, rd.cpl["resp"] & 3 == SLVERR, f"read of the poisoned victim {rd.cpl}")
    h.finish()


@cocotb.test()
async def failed_eviction_write_error(dut):
    """An eviction whose dirty-data write fails installs the victim again as poisoned."""
    h = await start(dut)
    lines = fill_set(h, 5)
    victim = lines[0]
    h.write_error_lines.add(victim)
    dut._log.info("Miss in a full set whose dirty victim gets a memory write error")
    rd = await h.run_one(0, READ_SHARED, line_of(5, 0x777))
    entry = entry_of(h, victim)
    expect(h, entry is not None and entry["poison"] == 1 and entry["presence"] == 0,
           f"victim entry {entry}")
    expect(h, h.cache_state(1, victim) == "I", "victim holder kept its copy")
    for line in lines[1:]:
        if entry_of(h, line) is None:
            h.cache[1].pop(line, None)
    h.finish()


@cocotb.test()
async def failed_eviction_write_error_queued(dut):
    """A failed eviction's write error that waits behind other events names the victim line."""
    h = await start(dut, mem_latency=(60, 60))
    lines = fill_set(h, 5)
    victim = lines[0]
    h.write_error_lines.add(victim)
    dut._log.info("Dirty victim write fails behind 28 failing reads and 24 failing writes")

    # Queue the victim's memory B behind the others, so that its event waits in the picker
    txs = []
    for index in range(28):
        read_line = line_of(40 + index, 0x900)
        h.read_error_lines.add(read_line)
        txs.append(h.issue(4 + index % 4, READ_NO_SNOOP, read_line))
        if index < 24:
            write_line = line_of(80 + index, 0xA00)
            h.write_error_lines.add(write_line)
            txs.append(h.issue(4 + (index + 1) % 4, WRITE_NO_SNOOP, write_line))
    txs.append(h.issue(0, READ_SHARED, line_of(5, 0x777)))

    # Time the victim's event from its memory B to the fault output
    failed = None
    logged = []
    while not logged and h.cycle < 4000:
        await h.cycles(1)
        if failed is None:
            failed = next(((cycle, trk) for cycle, trk, line in h.mem_b_log if line == victim), None)
        logged = [f for f in h.faults if f["code"] == SYN_MEM_WRITE_ERROR and f["addr"] >> 6 == victim]
    expect(h, failed is not None and len(logged) == 1, f"victim write B {failed}, events {logged}")
    if failed is not None and logged:
        cycle, trk = failed
        wait = h.cycle - cycle
        dut._log.info(f"  tracker {trk}: write error at cycle {cycle}, logged {wait} cycles later")
        event = logged[0]
        expect(h, event["port"] == 1 and event["chan"] == CHAN_AW and event["id"] == trk,
               f"event of the failed eviction {event}")

    await h.wait_for(txs, limit=6000)
    entry = entry_of(h, victim)
    expect(h, entry is not None and entry["poison"] == 1 and entry["presence"] == 0,
           f"victim entry {entry}")
    evicted = [line for line in lines[1:] if entry_of(h, line) is None]
    expect(h, len(evicted) == 1, f"lines evicted by the hand-over: {evicted}")
    for line in evicted:
        h.cache[1].pop(line, None)
    h.finish()


@cocotb.test()
async def update_write_error_lock(dut):
    """A hand-over's write error in the cycle its filter update lands poisons the right lines."""
    h = await start(dut, mem_latency=(20, 20))
    set_index = 5
    lines = []
    for way in range(16):
        line = line_of(set_index, 0x300 + way)
        h.preload({1: "UD" if way < 2 else "SC"}, line, way=way)
        lines.append(line)
    victim = lines[0]
    h.write_error_lines.add(victim)
    dut._log.info("Miss in a full set whose first two lines are dirty; the victim's write-back fails")
    dut._log.info("  filter updates are taken only in cycles that deliver a write error")
    h.upd_on_write_error = True
    rd = h.issue(0, READ_SHARED, line_of(set_index, 0x777))

    # Fail the write-back of the first line the hand-over evicts as well
    handed = None
    while h.update_error_meet is None and h.cycle < 4000:
        await h.cycles(1)
        if handed is None:
            evicted = [line for _, _, line, kind, _ in h.snoops
                       if kind == SNP_CLEAN_INVALID and line != victim]
            if evicted:
                handed = evicted[0]
                h.write_error_lines.add(handed)
                dut._log.info(f"  hand-over evicts line {handed:#x}, whose write-back fails too")
                expect(h, handed == lines[1], "the hand-over evicted a clean line")
    expect(h, h.update_error_meet is not None,
           "no tracker's filter update met its own write error")
    if h.update_error_meet is not None:
        cycle, trk = h.update_error_meet
        dut._log.info(f"  tracker {trk}: update done and write error together at cycle {cycle}")
    h.upd_on_write_error = False
    await h.wait_for([rd], limit=20000)

    # Both failed lines stay in the filter as poisoned, and the rest of the set is intact
    failed = {line for _, _, line in h.mem_writes if line in h.write_error_lines}
    dut._log.info(f"  failed write-backs: {sorted(hex(line) for line in failed)}")
    expect(h, failed == {victim, handed}, f"failed write-backs {failed}")
    for line in failed:
        _, entry = h.filter.find(line)
        expect(h, entry is not None and entry["poison"] == 1,
               f"line {line:#x} not poisoned after its failed write: {entry}")
    for line in lines:
        if line not in failed and h.filter.find(line)[1] is None:
            h.cache[1].pop(line, None)
    h.finish()


@cocotb.test()
async def four_failed_evictions(dut):
    """Four evictions fail at once against one port that answers every snoop with an error."""
    h = await start(dut)
    sets = (5, 6, 7, 8)
    filled = {}
    for set_index in sets:
        filled[set_index] = []
        for way in range(16):
            line = line_of(set_index, 0x300 + way)
            h.preload({1: "UC"}, line, way=way)
            filled[set_index].append(line)
    h.error_ports.add(1)
    dut._log.info("Four misses into four full sets owned by a failing port")
    misses = [h.issue(0, READ_SHARED, line_of(s, 0x777)) for s in sets]
    await h.wait_for(misses, limit=20000)
    for tx in misses:
        expect(h, tx.cpl is not None and tx.cpl["resp"] & 3 == OKAY, f"{tx} completion {tx.cpl}")
    for set_index in sets:
        poisoned = sum(1 for line in filled[set_index]
                       if entry_of(h, line) is not None and entry_of(h, line)["poison"])
        dut._log.info(f"  set {set_index}: {poisoned} lines poisoned")
        expect(h, poisoned == 16, f"set {set_index}: {poisoned} of 16 failed lines poisoned")
    dut._log.info("Reads of a line in a set of poisoned ways are answered SLVERR")
    rd = await h.run_one(2, READ_SHARED, line_of(5, 0x778))
    expect(h, rd.cpl["resp"] & 3 == SLVERR, f"read {rd.cpl}")
    h.error_ports.clear()
    h.finish()


@cocotb.test()
async def degraded_rebuild(dut):
    """A miss in a degraded set snoops every other ACE port and rebuilds the entry."""
    h = await start(dut)
    dut._log.info("ReadShared miss in a degraded set, two clean sharers")
    h.preload({1: "SC", 2: "SC"}, LINE_A)
    h.filter.lose(LINE_A)
    rd = await h.run_one(0, READ_SHARED, LINE_A)
    expect(h, rd.cpl["resp"] & 3 == OKAY and rd.data == h.history.latest(LINE_A), f"read {rd.cpl}")
    expect(h, snoops_of(h, LINE_A) == [(1, 0b1110)], f"snoops {snoops_of(h, LINE_A)}")
    kept = sum(1 << p for p in (1, 2) if h.cache_state(p, LINE_A) != "I")
    entry = entry_of(h, LINE_A)
    expect(h, entry is not None and entry["presence"] == kept | 1 and entry["poison"] == 0,
           f"rebuilt entry {entry}, kept {kept:04b}")

    dut._log.info("Miss in a degraded set whose lost way was poisoned")
    h.preload({3: "UD"}, LINE_C)
    h.filter.lose(LINE_C, lost_poison=1)
    rd = await h.run_one(0, READ_SHARED, LINE_C)
    expect(h, rd.cpl["resp"] & 3 == SLVERR, f"read {rd.cpl}")
    entry = entry_of(h, LINE_C)
    expect(h, entry is not None and entry["poison"] == 1, f"rebuilt entry {entry}")

    dut._log.info("Miss in a degraded set where a port times out")
    line = line_of(set_of(LINE_A), 0x4444)
    h.preload({2: "SC"}, line)
    h.filter.lose(line, lost_poison=0)
    h.timeout_ports.add(3)
    rd = await h.run_one(4, READ_ONCE, line)
    h.timeout_ports.clear()
    expect(h, rd.cpl["resp"] & 3 == SLVERR, f"read {rd.cpl}")
    entry = entry_of(h, line)
    expect(h, entry is not None and entry["poison"] == 1 and entry["presence"] == 0b100,
           f"rebuilt entry {entry}")

    dut._log.info("Miss in a full degraded set takes a victim and broadcasts")
    lines = fill_set(h, 11, dirty_way=None)
    h.cache[1].pop(lines[15])
    lost = line_of(11, 0x999)
    h.preload({3: "SC"}, lost, way=15)
    h.filter.lose(lost)
    h.preload({1: "SC"}, line_of(11, 0x998), way=15)
    rd = await h.run_one(0, READ_UNIQUE, lost)
    expect(h, rd.cpl["resp"] & 3 == OKAY and rd.data == h.history.latest(lost), f"read {rd.cpl}")
    expect(h, h.cache_state(3, lost) == "I", "lost holder kept its copy after ReadUnique")
    entry = entry_of(h, lost)
    expect(h, entry is not None and entry["presence"] == 1 and entry["owner_unique"] == 1,
           f"rebuilt entry {entry}")
    expect(h, h.cache_state(1, lines[0]) == "I", "victim holder kept its copy")

    dut._log.info("WriteBack whose entry was lost in a degraded set is written")
    line = line_of(set_of(LINE_A), 0x5555)
    h.preload({2: "UD"}, line)
    h.filter.lose(line)
    wb = await h.run_one(2, WRITE_BACK, line)
    expect(h, wb.cpl["resp"] & 3 == OKAY and h.mem_value(line) == h.history.latest(line),
           f"WriteBack in a degraded set {wb.cpl}")

    dut._log.info("WriteUnique miss in a degraded set with no holder")
    h.filter.lose(LINE_D)
    wu = await h.run_one(5, WRITE_UNIQUE, LINE_D)
    expect(h, wu.cpl["resp"] & 3 == OKAY and h.mem_value(LINE_D) == wu.value, f"write {wu.cpl}")
    expect(h, snoops_of(h, LINE_D) == [(SNP_CLEAN_INVALID, 0b1111)], f"snoops {snoops_of(h, LINE_D)}")
    h.finish()


async def degraded_miss(h, port, txn, line, holders=None, lost_poison=0):
    """Lose the line's entry with the given holders, then send one request that misses and rebuilds it."""
    h.preload(holders or {}, line)
    h.filter.lose(line, lost_poison=lost_poison)
    tx = await h.run_one(port, txn, line)
    expect(h, tx.cpl is not None and tx.cpl["resp"] & 3 == OKAY, f"{tx} in a degraded set: {tx.cpl}")
    snooped = [targets for kind, targets in snoops_of(h, line)]
    expect(h, snooped and snooped[-1] == 0b1111 & ~(1 << port),
           f"{tx} in a degraded set snooped {snooped}")
    return entry_of(h, line)


@cocotb.test()
async def degraded_miss_requester(dut):
    """A rebuild names its ACE requester only when the request can leave the requester a copy."""
    h = await start(dut)
    base = 72
    names = {READ_ONCE: "ReadOnce", CLEAN_INVALID: "CleanInvalid", MAKE_INVALID: "MakeInvalid",
             WRITE_UNIQUE: "WriteUnique", WRITE_LINE_UNIQUE: "WriteLineUnique", CLEAN_UNIQUE: "CleanUnique",
             MAKE_UNIQUE: "MakeUnique"}

    # Check the types that leave the requester nothing
    for number, code in enumerate((READ_ONCE, CLEAN_INVALID, MAKE_INVALID, WRITE_UNIQUE, WRITE_LINE_UNIQUE)):
        txn = names[code]
        line = line_of(base + number, 0xA100)
        dut._log.info(f"Degraded miss of {txn} from port 0 with no holder")
        entry = await degraded_miss(h, 0, code, line)
        expect(h, entry is None, f"{txn} from port 0 left entry {entry}, expected none")

        line = line_of(base + number, 0xA101)
        dut._log.info(f"Degraded miss of {txn} from port 1 while port 3 holds the line")
        entry = await degraded_miss(h, 1, code, line, {3: "UC"})
        kept = 0b1000 if h.cache_state(3, line) != "I" else 0
        expect(h, (entry["presence"] if entry else 0) == kept,
               f"{txn} from port 1 left entry {entry}, expected presence {kept:04b}")
        if kept:
            expect(h, entry["owner_unique"] == 1, f"{txn} from port 1 left the unique holder shared: {entry}")

    # Keep a clean entry with no holder after a full-line write over a lost poisoned way
    line = line_of(base + 5, 0xA200)
    dut._log.info("Degraded miss of a full-line WriteLineUnique from port 2 over a lost poisoned way")
    await degraded_miss(h, 2, WRITE_LINE_UNIQUE, line, lost_poison=1)
    await expect_cleared(h, line, "ACE WriteLineUnique miss")

    # Check that CleanShared keeps a requester that may hold a clean copy
    line = line_of(base + 6, 0xA300)
    dut._log.info("Degraded miss of CleanShared from port 0, which holds the line shared")
    entry = await degraded_miss(h, 0, CLEAN_SHARED, line, {0: "SC", 2: "SC"})
    expect(h, entry is not None and entry["presence"] == 0b0101 and entry["owner_unique"] == 0,
           f"CleanShared from a sharer left entry {entry}")
    line = line_of(base + 6, 0xA301)
    dut._log.info("Degraded miss of CleanShared from port 0 with no holder")
    entry = await degraded_miss(h, 0, CLEAN_SHARED, line)
    expect(h, entry is not None and entry["presence"] == 0b0001 and entry["owner_unique"] == 1,
           f"CleanShared from port 0 left entry {entry}")
    line = line_of(base + 9, 0xA302)
    dut._log.info("Degraded miss of CleanShared from port 0, which holds the line unique")
    entry = await degraded_miss(h, 0, CLEAN_SHARED, line, {0: "UC"})
    expect(h, entry is not None and entry["presence"] == 0b0001 and entry["owner_unique"] == 1,
           f"CleanShared from a unique holder left entry {entry}")

    # Leave the requester out of a CleanShared rebuild when a snooped port was unique
    for number, port in enumerate((0, 4)):
        line = line_of(base + 9, 0xA310 + number)
        dut._log.info(f"Degraded miss of CleanShared from port {port} while port 2 holds the line dirty")
        entry = await degraded_miss(h, port, CLEAN_SHARED, line, {2: "UD"})
        expect(h, entry is not None and entry["presence"] == 0b0100 and entry["owner_unique"] == 1,
               f"CleanShared from port {port} after a unique answer left entry {entry}")
        expect(h, h.mem_value(line) == h.history.latest(line), f"CleanShared from port {port} left memory stale")

    # Check the upgrades, which leave the requester unique
    for number, code in enumerate((CLEAN_UNIQUE, MAKE_UNIQUE)):
        txn = names[code]
        line = line_of(base + 7 + number, 0xA400)
        dut._log.info(f"Degraded miss of {txn} from port 3")
        entry = await degraded_miss(h, 3, code, line, {3: "SC", 1: "SC"} if code == CLEAN_UNIQUE else {1: "SC"})
        expect(h, entry is not None and entry["presence"] == 0b1000 and entry["owner_unique"] == 1,
               f"{txn} from port 3 left entry {entry}")
        expect(h, h.cache_state(1, line) == "I", f"{txn} left port 1 a copy")
    h.finish()


async def rebuild_poisoned(h, line, holders=None):
    """Lose a poisoned way in the line's set, then rebuild the line poisoned through a ReadOnce miss."""
    h.preload(holders or {}, line)
    h.filter.lose(line, lost_poison=1)
    rd = await h.run_one(4, READ_ONCE, line)
    expect(h, rd.cpl is not None and rd.cpl["resp"] & 3 == SLVERR, f"rebuilding ReadOnce {rd.cpl}")
    entry = entry_of(h, line)
    kept = sum(1 << p for p in (holders or {}) if h.cache_state(p, line) != "I")
    expect(h, entry is not None and entry["poison"] == 1 and entry["presence"] == kept,
           f"rebuilt entry of {line:#x} is {entry}, expected poisoned with presence {kept:04b}")


async def expect_cleared(h, line, what, presence=0):
    """The entry is kept unpoisoned, and a ReadOnce returns the latest data with OKAY."""
    entry = entry_of(h, line)
    expect(h, entry is not None and entry["poison"] == 0 and entry["presence"] == presence,
           f"{what}: entry {entry}, expected a clean entry with presence {presence:04b}")
    rd = await h.run_one(5, READ_ONCE, line)
    expect(h, rd.cpl is not None and rd.cpl["resp"] & 3 == OKAY
           and rd.data == h.history.latest(line), f"{what}: ReadOnce afterwards {rd.cpl}")


async def expect_still_lost(h, line, what):
    """Another line of the set still misses into the lost poisoned way and reads SLVERR."""
    rd = await h.run_one(6, READ_ONCE, line)
    expect(h, rd.cpl is not None and rd.cpl["resp"] & 3 == SLVERR,
           f"{what}: ReadOnce of another line of the set {rd.cpl}, expected SLVERR")


async def full_write(h, port, txn, line, what):
    tx = h.issue(port, txn, line)
    if txn == WRITE_NO_SNOOP:
        h.history.store(line, h.cycle, tx.value)
    await h.wait_for([tx])
    expect(h, tx.cpl is not None and tx.cpl["resp"] & 3 == OKAY, f"{what}: write {tx.cpl}")
    expect(h, h.mem_value(line) == tx.value, f"{what}: memory does not hold the written line")
    return tx


@cocotb.test()
async def degraded_clear_write_line_unique(dut):
    """WriteLineUnique clears a poisoned line in a set with a lost poisoned way, on every path."""
    h = await start(dut)
    base = 40
    dut._log.info("Hit on a rebuilt poisoned entry with no holder")
    line = line_of(base, 0x6100)
    await rebuild_poisoned(h, line)
    await full_write(h, 5, WRITE_LINE_UNIQUE, line, "WriteLineUnique hit")
    await expect_cleared(h, line, "WriteLineUnique hit")
    await expect_still_lost(h, line_of(base, 0x6101), "WriteLineUnique hit")

    dut._log.info("Hit on a rebuilt poisoned entry with a holder, which is snooped")
    line = line_of(base + 1, 0x6200)
    await rebuild_poisoned(h, line, {2: "SC"})
    mark = len(h.snoops)
    await full_write(h, 6, WRITE_LINE_UNIQUE, line, "WriteLineUnique over a holder")
    expect(h, [(s[3], s[4]) for s in h.snoops[mark:]] == [(SNP_MAKE_INVALID, 0b0100)],
           f"snoops {h.snoops[mark:]}")
    await expect_cleared(h, line, "WriteLineUnique over a holder")

    dut._log.info("Miss in the degraded set, rebuilt by the write's own broadcast")
    line = line_of(base + 2, 0x6300)
    h.filter.lose(line, lost_poison=1)
    mark = len(h.snoops)
    await full_write(h, 7, WRITE_LINE_UNIQUE, line, "WriteLineUnique miss")
    expect(h, [(s[3], s[4]) for s in h.snoops[mark:]] == [(SNP_MAKE_INVALID, 0b1111)],
           f"snoops {h.snoops[mark:]}")
    await expect_cleared(h, line, "WriteLineUnique miss")

    dut._log.info("WriteLineUnique from an ACE port that does not hold the line")
    line = line_of(base + 3, 0x6400)
    await rebuild_poisoned(h, line)
    await full_write(h, 1, WRITE_LINE_UNIQUE, line, "ACE WriteLineUnique")
    await expect_cleared(h, line, "ACE WriteLineUnique")
    h.finish()


@cocotb.test()
async def degraded_clear_write_unique(dut):
    """A full-strobe WriteUnique clears a rebuilt poisoned line; a partial one leaves it poisoned."""
    h = await start(dut)
    base = 48
    dut._log.info("Partial WriteUnique on a rebuilt poisoned entry")
    line = line_of(base, 0x7100)
    await rebuild_poisoned(h, line)
    part = await h.run_one(5, WRITE_UNIQUE, line, strobes=[FULL_STRB, 0x00FF, 0, 0])
    entry = entry_of(h, line)
    expect(h, entry is not None and entry["poison"] == 1, f"partial WriteUnique left entry {entry}")
    rd = await h.run_one(4, READ_ONCE, line)
    expect(h, rd.cpl["resp"] & 3 == SLVERR, f"ReadOnce after a partial write {rd.cpl}")

    dut._log.info("Full-strobe WriteUnique on the same entry")
    await full_write(h, 6, WRITE_UNIQUE, line, "WriteUnique hit")
    await expect_cleared(h, line, "WriteUnique hit")
    await expect_still_lost(h, line_of(base, 0x7101), "WriteUnique hit")

    dut._log.info("Full-strobe WriteUnique over a holder of a rebuilt poisoned entry")
    line = line_of(base + 1, 0x7200)
    await rebuild_poisoned(h, line, {3: "SC"})
    await full_write(h, 7, WRITE_UNIQUE, line, "WriteUnique over a holder")
    await expect_cleared(h, line, "WriteUnique over a holder")

    dut._log.info("Full-strobe WriteUnique miss in the degraded set")
    line = line_of(base + 2, 0x7300)
    h.filter.lose(line, lost_poison=1)
    await full_write(h, 5, WRITE_UNIQUE, line, "WriteUnique miss")
    await expect_cleared(h, line, "WriteUnique miss")
    h.finish()


@cocotb.test()
async def degraded_clear_make_unique(dut):
    """MakeUnique clears a rebuilt poisoned line and leaves its requester owner-unique."""
    h = await start(dut)
    base = 56
    dut._log.info("MakeUnique hit on a rebuilt poisoned entry")
    line = line_of(base, 0x8100)
    await rebuild_poisoned(h, line)
    mu = await h.run_one(0, MAKE_UNIQUE, line)
    expect(h, mu.cpl["resp"] & 3 == OKAY, f"MakeUnique {mu.cpl}")
    await expect_cleared(h, line, "MakeUnique hit", presence=0b0001)
    await expect_still_lost(h, line_of(base, 0x8101), "MakeUnique hit")

    dut._log.info("MakeUnique over a holder of a rebuilt poisoned entry")
    line = line_of(base + 1, 0x8200)
    await rebuild_poisoned(h, line, {2: "SC"})
    mu = await h.run_one(1, MAKE_UNIQUE, line)
    expect(h, mu.cpl["resp"] & 3 == OKAY, f"MakeUnique {mu.cpl}")
    expect(h, h.cache_state(2, line) == "I", "holder kept its copy")
    await expect_cleared(h, line, "MakeUnique over a holder", presence=0b0010)

    dut._log.info("MakeUnique miss in the degraded set")
    line = line_of(base + 2, 0x8300)
    h.filter.lose(line, lost_poison=1)
    mu = await h.run_one(3, MAKE_UNIQUE, line)
    expect(h, mu.cpl["resp"] & 3 == OKAY, f"MakeUnique {mu.cpl}")
    await expect_cleared(h, line, "MakeUnique miss", presence=0b1000)
    h.finish()


@cocotb.test()
async def degraded_clear_write_no_snoop(dut):
    """A full-line WriteNoSnoop clears a rebuilt poisoned line; a partial one leaves it poisoned."""
    h = await start(dut)
    base = 64
    line = line_of(base, 0x9100)
    await rebuild_poisoned(h, line)
    dut._log.info("Partial WriteNoSnoop on a rebuilt poisoned entry")
    strobes = [0, 0, FULL_STRB, 0x0F0F]
    part = h.issue(7, WRITE_NO_SNOOP, line, strobes=strobes)
    old = h.history.latest(line)
    h.history.store(line, h.cycle, tuple(merge(old[b], part.value[b], strobes[b]) for b in range(4)))
    await h.wait_for([part])
    entry = entry_of(h, line)
    expect(h, entry is not None and entry["poison"] == 1, f"partial WriteNoSnoop left entry {entry}")

    dut._log.info("Full-line WriteNoSnoop on the same entry")
    await full_write(h, 7, WRITE_NO_SNOOP, line, "WriteNoSnoop hit")
    await expect_cleared(h, line, "WriteNoSnoop hit")
    await expect_still_lost(h, line_of(base, 0x9101), "WriteNoSnoop hit")
    h.finish()



@cocotb.test()
async def degraded_lost_no_snoop(dut):
    """In a set with a lost poisoned way, a ReadNoSnoop miss is refused and a full-line WriteNoSnoop clears it."""
    h = await start(dut)
    base = 96

    def poison_reads():
        return [f for f in h.faults if f["code"] == SYN_POISON_READ]

    dut._log.info("ReadNoSnoop miss in a set with a lost poisoned way")
    line = line_of(base, 0xB100)
    h.filter.lose(line, lost_poison=1)
    reads, snoops, logged = len(h.mem_reads), len(h.snoops), len(poison_reads())
    rd = await h.run_one(4, READ_NO_SNOOP, line)
    expect(h, rd.cpl is not None and rd.cpl["resp"] & 3 == SLVERR, f"ReadNoSnoop miss {rd.cpl}, expected SLVERR")
    expect(h, len(h.mem_reads) == reads and len(h.snoops) == snoops,
           f"ReadNoSnoop miss read memory {h.mem_reads[reads:]} or snooped {h.snoops[snoops:]}")
    expect(h, entry_of(h, line) is None, f"ReadNoSnoop miss left entry {entry_of(h, line)}")
    expect(h, len(poison_reads()) == logged, f"ReadNoSnoop miss logged {poison_reads()[logged:]}")

    dut._log.info("Full-line WriteNoSnoop miss in the set broadcasts MakeInvalid and takes a free way")
    snoops = len(h.snoops)
    await full_write(h, 7, WRITE_NO_SNOOP, line, "WriteNoSnoop miss")
    sent = [(s[3], s[4]) for s in h.snoops[snoops:]]
    expect(h, sent == [(SNP_MAKE_INVALID, 0b1111)], f"WriteNoSnoop miss snooped {sent}")
    await expect_cleared(h, line, "WriteNoSnoop miss")
    rd = await h.run_one(5, READ_NO_SNOOP, line)
    expect(h, rd.cpl["resp"] & 3 == OKAY and rd.data == h.history.latest(line),
           f"ReadNoSnoop after the WriteNoSnoop {rd.cpl}")
    await expect_still_lost(h, line_of(base, 0xB101), "WriteNoSnoop miss")

    dut._log.info("Partial WriteNoSnoop miss leaves the line refused")
    line = line_of(base, 0xB102)
    strobes = [FULL_STRB, 0, 0x00FF, 0]
    part = h.issue(6, WRITE_NO_SNOOP, line, strobes=strobes)
    old = h.history.latest(line)
    h.history.store(line, h.cycle, tuple(merge(old[b], part.value[b], strobes[b]) for b in range(4)))
    await h.wait_for([part])
    expect(h, part.cpl["resp"] & 3 == OKAY and entry_of(h, line) is None,
           f"partial WriteNoSnoop {part.cpl}, entry {entry_of(h, line)}")
    rd = await h.run_one(4, READ_NO_SNOOP, line)
    expect(h, rd.cpl["resp"] & 3 == SLVERR, f"ReadNoSnoop after a partial WriteNoSnoop {rd.cpl}")

    dut._log.info("Full-line WriteNoSnoop miss in a full set takes a victim")
    lines = fill_set(h, base + 1, dirty_way=None)
    line = line_of(base + 1, 0xB200)
    h.filter.lose(line, lost_poison=1)
    snoops = len(h.snoops)
    await full_write(h, 5, WRITE_NO_SNOOP, line, "WriteNoSnoop over a victim")
    own = [(s[3], s[4]) for s in h.snoops[snoops:] if s[2] == line]
    expect(h, own == [(SNP_MAKE_INVALID, 0b1111)], f"WriteNoSnoop over a victim snooped its own line {own}")
    evicted = [old for old in lines if entry_of(h, old) is None]
    expect(h, len(evicted) == 1 and h.cache_state(1, evicted[0]) == "I",
           f"victims {evicted}, expected one line evicted from port 1")
    await expect_cleared(h, line, "WriteNoSnoop over a victim")

    dut._log.info("Failed full-line WriteNoSnoop miss leaves the line poisoned")
    line = line_of(base, 0xB103)
    h.write_error_lines.add(line)
    wr = await h.run_one(7, WRITE_NO_SNOOP, line)
    h.write_error_lines.clear()
    expect(h, wr.cpl["resp"] & 3 == SLVERR, f"failed WriteNoSnoop {wr.cpl}")
    entry = entry_of(h, line)
    expect(h, entry is not None and entry["poison"] == 1 and entry["presence"] == 0,
           f"failed WriteNoSnoop left entry {entry}, expected poisoned with no holder")
    logged = len(poison_reads())
    rd = await h.run_one(4, READ_NO_SNOOP, line)
    expect(h, rd.cpl["resp"] & 3 == SLVERR and len(poison_reads()) == logged + 1,
           f"ReadNoSnoop of the poisoned line {rd.cpl}, POISON_READ {poison_reads()[logged:]}")
    h.finish()

@cocotb.test()
async def lost_no_snoop_holder(dut):
    """A full-line WriteNoSnoop miss over a lost poisoned way invalidates a holder whose entry was lost."""
    h = await start(dut)
    base = 104
    for number, (holder, path) in enumerate(((1, "a free way"), (2, "a victim"))):
        line = line_of(base + number, 0xB400)
        dut._log.info(f"Port {holder} holds the line dirty, its entry is lost with a poisoned way, "
                      f"WriteNoSnoop takes {path}")
        h.preload({holder: "UD"}, line)
        if path == "a victim":
            fill_set(h, base + number, dirty_way=None, holder=3)
        h.filter.lose(line, lost_poison=1)
        snoops = len(h.snoops)
        await full_write(h, 6, WRITE_NO_SNOOP, line, f"WriteNoSnoop over {path}")
        own = [(s[3], s[4]) for s in h.snoops[snoops:] if s[2] == line]
        expect(h, own == [(SNP_MAKE_INVALID, 0b1111)], f"WriteNoSnoop over {path} snooped {own}")
        expect(h, h.cache_state(holder, line) == "I",
               f"port {holder} kept the line in state {h.cache_state(holder, line)} after the WriteNoSnoop")
        await expect_cleared(h, line, f"WriteNoSnoop over {path}")

        dut._log.info(f"ReadUnique from port 0 after the WriteNoSnoop over {path}")
        ru = await h.run_one(0, READ_UNIQUE, line)
        expect(h, ru.cpl is not None and ru.cpl["resp"] & 3 == OKAY and ru.data == h.history.latest(line),
               f"ReadUnique after the WriteNoSnoop {ru.cpl}")
        expect(h, h.cache_state(holder, line) == "I" and h.cache_state(0, line) != "I",
               f"port {holder} in state {h.cache_state(holder, line)}, port 0 in {h.cache_state(0, line)}")
        expect_entry(h, line, 0b0001, 1)
    h.finish()


def write_errors(h, line):
    return [f for f in h.faults if f["code"] == SYN_MEM_WRITE_ERROR and f["addr"] >> 6 == line]


@cocotb.test()
async def memory_write_error_outcomes(dut):
    """Syndrome fields and filter outcome of failed memory writes by type."""
    h = await start(dut)
    dut._log.info("Dirty victim of a back-invalidation fails in memory")
    lines = fill_set(h, 72)
    victim = lines[0]
    h.write_error_lines.add(victim)
    rd = await h.run_one(0, READ_SHARED, line_of(72, 0x777))
    h.write_error_lines.clear()
    evictions = [trk for _, trk, line, _, _ in h.snoops if line == victim]
    logged = write_errors(h, victim)
    expect(h, len(logged) == 1 and evictions and logged[0]["port"] == 1 and logged[0]["chan"] == CHAN_AW
           and logged[0]["id"] == evictions[-1], f"victim syndromes {logged}, eviction tracker {evictions}")
    for line in lines[1:]:
        if entry_of(h, line) is None:
            h.cache[1].pop(line, None)

    dut._log.info("WriteBack that bypasses a waiting ReadShared fails in memory")
    line = line_of(73, 0xA100)
    h.preload({1: "UD"}, line)
    h.write_error_lines.add(line)
    rd = h.issue(0, READ_SHARED, line)
    await h.cycles(1)
    wb = h.issue(1, WRITE_BACK, line)
    await h.wait_for([rd, wb])
    h.write_error_lines.clear()
    expect(h, h.wpend_results > 0, "the snoop never found the write pending")
    expect(h, rd.cpl["resp"] & 3 == SLVERR and wb.cpl["resp"] & 3 == SLVERR,
           f"reader {rd.cpl}, writer {wb.cpl}")
    logged = write_errors(h, line)
    expect(h, len(logged) == 1 and logged[0]["port"] == 1 and logged[0]["chan"] == CHAN_AW
           and logged[0]["id"] == wb.id, f"bypass syndromes {logged}, AWID {wb.id}")

    dut._log.info("Full-line WriteNoSnoop and partial WriteUnique with no entry fail in memory")
    for txn, port, strobes in ((WRITE_NO_SNOOP, 5, None), (WRITE_UNIQUE, 6, [FULL_STRB, 0x00FF, 0, 0])):
        line = line_of(74, 0xA200 + port)
        old = h.mem_value(line)
        h.write_error_lines.add(line)
        wr = await h.run_one(port, txn, line, strobes=strobes)
        h.write_error_lines.clear()
        expect(h, wr.cpl["resp"] & 3 == SLVERR, f"{wr} answered {wr.cpl}")
        expect(h, entry_of(h, line) is None, f"{wr} left entry {entry_of(h, line)}")
        logged = write_errors(h, line)
        expect(h, len(logged) == 1 and logged[0]["port"] == port and logged[0]["chan"] == CHAN_AW
               and logged[0]["id"] == wr.id, f"{wr} syndromes {logged}")
        rd = await h.run_one(7, READ_ONCE, line)
        expect(h, rd.cpl["resp"] & 3 == OKAY and rd.data == old, f"ReadOnce after {wr}: {rd.cpl}")

    dut._log.info("Partial WriteUnique that snoops a holder fails in memory")
    line = line_of(75, 0xA300)
    h.preload({2: "SC"}, line)
    h.write_error_lines.add(line)
    wu = await h.run_one(5, WRITE_UNIQUE, line, strobes=[0, FULL_STRB, 0, 0])
    h.write_error_lines.clear()
    expect(h, wu.cpl["resp"] & 3 == SLVERR, f"WriteUnique {wu.cpl}")
    entry = entry_of(h, line)
    expect(h, entry is not None and entry["poison"] == 1, f"entry after the failed WriteUnique {entry}")
    rd = await h.run_one(7, READ_ONCE, line)
    expect(h, rd.cpl["resp"] & 3 == SLVERR, f"ReadOnce after the failed WriteUnique {rd.cpl}")
    h.finish()


async def cancel_run(dut, before_result):
    h = await start(dut, snoop_delay=(30, 30) if before_result else (2, 8), clock=not before_result)
    h.preload({1: "UD"}, LINE_A)
    rd = h.issue(0, READ_SHARED, LINE_A)
    wb = h.issue(1, WRITE_BACK, LINE_A, hold=True)
    while not snoops_of(h, LINE_A):
        await h.cycles(1)
    if not before_result:
        while h.snoop_results_sent == 0:
            await h.cycles(1)
    dut._log.info("Cancel of the same line in the other slice is ignored")
    h.cancels.append((1, LINE_A ^ 1))
    await h.cycles(10)
    expect(h, rd.cpl is None, f"reader answered before the cancel: {rd.cpl}")
    dut._log.info("Cancel of the pending WriteBack")
    h.queue.remove(wb)
    h.pending[1].pop(LINE_A)
    h.busy[1].discard(LINE_A)
    h.cancels.append((1, LINE_A))
    h.errors_sent[SYN_MEM_WRITE_ERROR] += 1
    await h.wait_for([rd])
    expect(h, rd.cpl["resp"] & 3 == SLVERR and rd.cpl["has_data"] == 0, f"reader {rd.cpl}")
    entry = entry_of(h, LINE_A)
    expect(h, entry is not None and entry["poison"] == 1 and not entry["presence"] & 1,
           f"entry {entry}")
    expect(h, not [line for _, _, line in h.mem_reads if line == LINE_A], "memory read after cancel")
    logged = [f for f in h.faults if f["code"] == SYN_MEM_WRITE_ERROR]
    expect(h, len(logged) == 1 and logged[0]["port"] == 1 and logged[0]["chan"] == CHAN_W
           and logged[0]["id"] == rd.trk and logged[0]["addr"] >> 6 == LINE_A,
           f"syndromes {logged}")
    h.finish()
    return h


@cocotb.test()
async def write_cancel(dut):
    """A reader waiting on a cancelled write-pending WriteBack answers SLVERR and poisons the line."""
    dut._log.info("Cancel while the reader waits for the bypass")
    h = await cancel_run(dut, before_result=False)
    h.task.cancel()
    dut._log.info("Cancel before the snoop result reaches the reader")
    await cancel_run(dut, before_result=True)


@cocotb.test()
async def random_all_types(dut):
    """Random traffic of every carried type on six lines of one set."""
    seed = 21
    h = await start(dut, seed=seed, backpressure=0.1, b_delay=(1, 20))
    rng = random.Random(seed)
    lines = [line_of(26, 0x500 + i) for i in range(6)]
    h.store_lines = lines
    h.store_rate = 0.2
    for line in lines:
        h.mem_value(line)
    issued = []
    ace_choices = {
        "I": (READ_SHARED, READ_UNIQUE, READ_ONCE, MAKE_UNIQUE, CLEAN_UNIQUE, CLEAN_SHARED,
              CLEAN_INVALID, WRITE_UNIQUE, WRITE_LINE_UNIQUE),
        "SC": (READ_UNIQUE, EVICT, CLEAN_UNIQUE, MAKE_UNIQUE, CLEAN_SHARED),
        "SD": (WRITE_BACK, WRITE_CLEAN, CLEAN_UNIQUE),
        "UC": (WRITE_EVICT, EVICT, CLEAN_SHARED),
        "UD": (WRITE_BACK, WRITE_CLEAN),
    }
    lite_choices = (READ_ONCE, CLEAN_SHARED, CLEAN_INVALID, MAKE_INVALID, WRITE_UNIQUE,
                    WRITE_LINE_UNIQUE)
    dut._log.info(f"Random run of every type: seed {seed}, 4000 cycles")
    for cycle in range(4000):
        await h.cycles(1)
        if rng.random() < 0.5 and len(h.queue) < 16:
            port = rng.randrange(8)
            line = rng.choice(lines)
            if line in h.busy[port]:
                continue
            if port >= 4:
                txn = rng.choice(lite_choices)
            else:
                txn = rng.choice(ace_choices[h.cache_state(port, line)])
            strobes = None
            if txn == WRITE_UNIQUE and rng.random() < 0.7:
                strobes = [rng.choice((0, 0x00FF, 0xFF00, FULL_STRB)) for _ in range(4)]
            issued.append(h.issue(port, txn, line, strobes=strobes))
        if cycle % 1000 == 999:
            dut._log.info(f"  cycle {cycle + 1}: {len([t for t in issued if t.retired])} retired")
    h.store_rate = 0.0
    await h.wait_for(issued, limit=20000)
    counts = {}
    for tx in issued:
        counts[tx.txn] = counts.get(tx.txn, 0) + 1
    dut._log.info(f"Random run done: {len(issued)} transactions by type {counts}, "
                  f"{len(h.snoops)} snoops, {h.wpend_results} write-pending results")
    expect(h, all(tx.cpl is not None for tx in issued), "lost completions")
    expect(h, all(tx.cpl["resp"] & 3 == OKAY for tx in issued if tx.cpl is not None),
           "error response without a fault")
    h.finish()
