"""Tracker tests of exclusive accesses, memory-update retirement and the snoop wait flags."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parent))
from tb_trk import LINE_A, LINE_B, LINE_C, expect, fill_set, start  # noqa: E402
from trk_model import (  # noqa: E402
    CLEAN_INVALID, CLEAN_SHARED, CLEAN_UNIQUE, EVICT, EXOKAY, MAKE_INVALID, MAKE_UNIQUE, NUM_TRK,
    OKAY, READ_CLEAN, READ_NO_SNOOP, READ_NOT_SHARED_DIRTY, READ_ONCE, READ_SHARED, READ_UNIQUE,
    SLVERR, SNP_CLEAN_INVALID, SNP_READ_ONCE, SNP_READ_SHARED, SYN_MEM_READ_ERROR,
    SYN_POISON_READ, WRITE_BACK, WRITE_CLEAN, WRITE_EVICT, WRITE_LINE_UNIQUE, WRITE_NO_SNOOP,
    WRITE_UNIQUE, MonitorModel, line_data, line_of, set_of,
)


def resp_of(tx):
    return None if tx.cpl is None else tx.cpl["resp"] & 3


def snoops_of(h, line):
    return [(kind, targets) for _, _, snooped, kind, targets in h.snoops if snooped == line]


def writes_by(h, tx):
    """Memory writes of a transaction's tracker while it held that tracker."""
    end = tx.retired if tx.retired is not None else h.cycle
    return [cycle for cycle, trk, line in h.mem_writes if line == tx.line and trk == tx.trk
            and tx.alloc_cycle <= cycle <= end]


def entry_of(h, line):
    return h.filter.find(line)[1]


async def exclusive_write(h, port, txn, line, ident, expect_pass, text):
    """Issue an exclusive write and check its response and whether memory took it."""
    before = h.mem_value(line)
    wr = await h.run_one(port, txn, line, excl=True, ident=ident)
    expected = EXOKAY if expect_pass else OKAY
    h.dut._log.info(f"  {text}: BRESP {resp_of(wr)}, expected {expected}")
    expect(h, resp_of(wr) == expected, f"{text}: BRESP {resp_of(wr)}, expected {expected}")
    if expect_pass:
        expect(h, h.mem_value(line) == wr.value, f"{text}: memory does not hold the write")
    else:
        expect(h, h.mem_value(line) == before, f"{text}: a failing write changed memory")
        expect(h, not writes_by(h, wr), f"{text}: a failing write reached memory")
    return wr


async def exclusive_read(h, port, txn, line, ident, expected=EXOKAY, text="exclusive read"):
    rd = await h.run_one(port, txn, line, excl=True, ident=ident)
    expect(h, resp_of(rd) == expected, f"{text}: RRESP {resp_of(rd)}, expected {expected}")
    return rd


@cocotb.test()
async def exclusive_pairs(dut):
    """Undisturbed exclusive pairs pass, and a second write of the pair fails."""
    h = await start(dut)
    dut._log.info("ACE-Lite ReadNoSnoop then WriteNoSnoop, same ID")
    rd = await exclusive_read(h, 5, READ_NO_SNOOP, LINE_A, 7)
    expect(h, rd.cpl["has_data"] == 1 and rd.data == h.history.latest(LINE_A), "read data")
    await exclusive_write(h, 5, WRITE_NO_SNOOP, LINE_A, 7, True, "first write")
    await exclusive_write(h, 5, WRITE_NO_SNOOP, LINE_A, 7, False, "second write, monitor cleared")

    dut._log.info("ACE-Lite ReadOnce then WriteUnique of a line no cluster holds")
    await exclusive_read(h, 6, READ_ONCE, LINE_B, 200)
    wr = await exclusive_write(h, 6, WRITE_UNIQUE, LINE_B, 200, True, "WriteUnique")
    expect(h, not snoops_of(h, LINE_B), f"snoops {snoops_of(h, LINE_B)}")
    expect(h, wr.cpl["has_data"] == 0, f"completion {wr.cpl}")

    dut._log.info("ACE ReadNoSnoop then WriteNoSnoop from port 3")
    await exclusive_read(h, 3, READ_NO_SNOOP, LINE_C, 12)
    await exclusive_write(h, 3, WRITE_NO_SNOOP, LINE_C, 12, True, "ACE write")
    h.finish()


@cocotb.test()
async def exclusive_write_matching(dut):
    """A write passes only on a monitor of its own port, ID and line."""
    h = await start(dut)
    h.preload({2: "UD"}, LINE_A)
    entry = dict(entry_of(h, LINE_A))
    dut._log.info("Exclusive WriteUnique with no monitor at all")
    await exclusive_write(h, 6, WRITE_UNIQUE, LINE_A, 3, False, "no monitor")
    expect(h, not snoops_of(h, LINE_A), f"a failing write snooped: {snoops_of(h, LINE_A)}")
    expect(h, entry_of(h, LINE_A) == entry, f"a failing write changed the entry {entry_of(h, LINE_A)}")
    expect(h, h.cache_state(2, LINE_A) == "UD", "owner lost its copy to a failing write")

    dut._log.info("Monitor of ID 4 on port 6, writes with another ID, port and line")
    await exclusive_read(h, 6, READ_NO_SNOOP, LINE_A, 4)
    await exclusive_write(h, 6, WRITE_UNIQUE, LINE_A, 3, False, "other ID")
    await exclusive_write(h, 5, WRITE_UNIQUE, LINE_A, 4, False, "other port")
    await exclusive_write(h, 6, WRITE_UNIQUE, LINE_B, 4, False, "other line")
    expect(h, h.cache_state(2, LINE_A) == "UD", "owner lost its copy to a failing write")

    dut._log.info("The matching write passes, snoops the owner and merges")
    wr = await exclusive_write(h, 6, WRITE_UNIQUE, LINE_A, 4, True, "matching write")
    expect(h, snoops_of(h, LINE_A) == [(SNP_CLEAN_INVALID, 0b0100)], f"snoops {snoops_of(h, LINE_A)}")
    expect(h, h.cache_state(2, LINE_A) == "I", "owner kept its copy")
    expect(h, entry_of(h, LINE_A) is None, f"entry {entry_of(h, LINE_A)}")
    expect(h, wr.cpl_cycle > max(c for c, trk, _ in h.mem_b_log if trk == wr.trk),
           "EXOKAY before the memory B")
    h.finish()


# Requests placed between an exclusive read and its write, with the cache state they need, and
# whether the specification has them clear the monitors of the line
CLEAR_CASES = (
    ("ReadShared", 0, READ_SHARED, {}, True),
    ("ReadClean", 0, READ_CLEAN, {}, True),
    ("ReadNotSharedDirty", 0, READ_NOT_SHARED_DIRTY, {}, True),
    ("ReadUnique", 0, READ_UNIQUE, {1: "SC"}, True),
    ("CleanUnique", 1, CLEAN_UNIQUE, {1: "SC"}, True),
    ("MakeUnique", 0, MAKE_UNIQUE, {}, True),
    ("MakeInvalid", 5, MAKE_INVALID, {}, True),
    ("WriteNoSnoop", 5, WRITE_NO_SNOOP, {}, True),
    ("WriteUnique", 6, WRITE_UNIQUE, {}, True),
    ("WriteLineUnique", 7, WRITE_LINE_UNIQUE, {}, True),
    ("WriteBack", 1, WRITE_BACK, {1: "UD"}, True),
    ("WriteClean", 1, WRITE_CLEAN, {1: "UD"}, True),
    ("ReadOnce", 6, READ_ONCE, {1: "SC"}, False),
    ("ReadNoSnoop", 7, READ_NO_SNOOP, {}, False),
    ("CleanShared", 5, CLEAN_SHARED, {1: "SC"}, False),
    ("CleanInvalid", 5, CLEAN_INVALID, {1: "SC"}, False),
    ("WriteEvict", 1, WRITE_EVICT, {1: "UC"}, False),
    ("Evict", 1, EVICT, {1: "SC"}, False),
)


@cocotb.test()
async def monitor_clear_rules(dut):
    """Each type clears the monitors of its line, or leaves them, as specified."""
    h = await start(dut)
    for index, (name, port, txn, states, clears) in enumerate(CLEAR_CASES):
        line = line_of(60 + index, 0x700)
        dut._log.info(f"{name} from port {port} between the exclusive read and write")
        if states:
            h.preload(states, line)
        await exclusive_read(h, 4, READ_NO_SNOOP, line, 9, text=f"{name} case read")
        mid = h.issue(port, txn, line)
        if txn == WRITE_NO_SNOOP:
            h.history.store(line, h.cycle, mid.value)
        await h.wait_for([mid])
        await exclusive_write(h, 4, WRITE_NO_SNOOP, line, 9, not clears, f"write after {name}")

    dut._log.info("A failing exclusive write and a WriteBack of a writer gone from the filter")
    line = line_of(90, 0x700)
    await exclusive_read(h, 4, READ_NO_SNOOP, line, 9)
    await exclusive_write(h, 5, WRITE_NO_SNOOP, line, 2, False, "failing write of another port")
    h.cache[2][line] = ["UD", line_data(line, h.new_version())]
    wb = await h.run_one(2, WRITE_BACK, line)
    expect(h, not writes_by(h, wb), "a WriteBack of a writer gone from the filter was written")
    await exclusive_write(h, 4, WRITE_NO_SNOOP, line, 9, True, "write after both")
    h.finish()


@cocotb.test()
async def exclusive_read_once(dut):
    """An exclusive ReadOnce snoops with ReadShared, so the holder's next store needs a grant."""
    h = await start(dut, seed=3)
    dut._log.info("Plain ReadOnce of a UniqueClean line snoops with ReadOnce")
    h.preload({1: "UC"}, LINE_C)
    ro = await h.run_one(4, READ_ONCE, LINE_C)
    expect(h, snoops_of(h, LINE_C) == [(SNP_READ_ONCE, 0b10)], f"snoops {snoops_of(h, LINE_C)}")
    expect(h, resp_of(ro) == OKAY, f"plain ReadOnce answered {resp_of(ro)}")

    for attempt, state in enumerate(("UC", "UD", "UD", "UD")):
        line = line_of(70 + attempt, 0x100)
        dut._log.info(f"Exclusive ReadOnce of a {state} line, try {attempt}")
        h.preload({1: state}, line)
        ro = await exclusive_read(h, 4, READ_ONCE, line, 5)
        expect(h, snoops_of(h, line) == [(SNP_READ_SHARED, 0b10)], f"snoops {snoops_of(h, line)}")
        expect(h, ro.data == h.history.latest(line), "exclusive ReadOnce data")
        holder = h.cache_state(1, line)
        entry = entry_of(h, line)
        dut._log.info(f"  holder ends {holder}, entry {entry}")
        expect(h, holder not in ("UC", "UD"), f"holder still unique ({holder})")
        if holder == "I":
            expect(h, entry is None or not entry["presence"] & 0b10, f"entry {entry}")
        else:
            expect(h, entry is not None and entry["presence"] == 0b10
                   and entry["owner_unique"] == 0, f"entry {entry}")
            expect(h, h.mem_value(line) == h.history.latest(line),
                   "memory not updated from the copy the holder kept")
        if holder == "I":
            continue

        dut._log.info("  the holder upgrades before its store, which breaks the pair")
        cu = await h.run_one(1, CLEAN_UNIQUE, line)
        expect(h, h.cache_state(1, line) == "UD", f"holder after its upgrade {h.cache_state(1, line)}")
        await exclusive_write(h, 4, WRITE_UNIQUE, line, 5, False, "write after the upgrade")
    h.finish()


@cocotb.test()
async def exclusive_clean_unique(dut):
    """CleanUnique exclusives pass while the requester is present and change nothing otherwise."""
    h = await start(dut)
    dut._log.info("Exclusive CleanUnique of a present requester")
    h.preload({1: "SC", 2: "SC"}, LINE_A)
    await exclusive_read(h, 5, READ_NO_SNOOP, LINE_A, 1)
    cu = await h.run_one(1, CLEAN_UNIQUE, LINE_A, excl=True)
    expect(h, resp_of(cu) == EXOKAY and cu.cpl["has_data"] == 0, f"completion {cu.cpl}")
    expect(h, snoops_of(h, LINE_A) == [(SNP_CLEAN_INVALID, 0b100)], f"snoops {snoops_of(h, LINE_A)}")
    expect(h, entry_of(h, LINE_A) == {"tag": LINE_A >> 12, "presence": 0b10, "owner_unique": 1,
                                     "poison": 0}, f"entry {entry_of(h, LINE_A)}")
    await exclusive_write(h, 5, WRITE_NO_SNOOP, LINE_A, 1, False, "write after the CleanUnique")

    dut._log.info("Two sharers race exclusive CleanUniques")
    h.preload({1: "SC", 2: "SC"}, LINE_B)
    first = h.issue(1, CLEAN_UNIQUE, LINE_B, excl=True)
    second = h.issue(2, CLEAN_UNIQUE, LINE_B, excl=True)
    await h.wait_for([first, second])
    winner, loser = sorted((first, second), key=lambda tx: tx.alloc_cycle)
    dut._log.info(f"  winner port {winner.port} {resp_of(winner)}, loser port {loser.port} "
                  f"{resp_of(loser)}")
    expect(h, resp_of(winner) == EXOKAY, f"winner {winner.cpl}")
    expect(h, resp_of(loser) == OKAY, f"loser {loser.cpl}")
    expect(h, len(snoops_of(h, LINE_B)) == 1, f"snoops {snoops_of(h, LINE_B)}")
    expect(h, h.cache_state(loser.port, LINE_B) == "I", "loser kept a copy")
    expect(h, entry_of(h, LINE_B) == {"tag": LINE_B >> 12, "presence": 1 << winner.port,
                                     "owner_unique": 1, "poison": 0},
           f"the failing CleanUnique changed the entry: {entry_of(h, LINE_B)}")

    dut._log.info("Exclusive CleanUnique of a line with no entry")
    cu = await h.run_one(3, CLEAN_UNIQUE, LINE_C, excl=True)
    expect(h, resp_of(cu) == OKAY, f"completion {cu.cpl}")
    expect(h, entry_of(h, LINE_C) is None, f"a failing CleanUnique made an entry {entry_of(h, LINE_C)}")
    expect(h, not snoops_of(h, LINE_C), "a failing CleanUnique snooped")

    dut._log.info("Exclusive CleanUnique of a poisoned line")
    line = line_of(40, 0x11)
    h.preload({1: "SC"}, line, poison=1)
    cu = await h.run_one(1, CLEAN_UNIQUE, line, excl=True)
    expect(h, resp_of(cu) == SLVERR, f"completion {cu.cpl}")
    expect(h, any(f["code"] == SYN_POISON_READ and f["id"] == cu.id for f in h.faults),
           "no POISON_READ syndrome")
    h.cache[1].pop(line)
    h.finish()


@cocotb.test()
async def exclusive_shared_reads(dut):
    """Exclusive ReadShared and ReadClean answer EXOKAY on every path, errors excepted."""
    h = await start(dut)
    dut._log.info("Exclusive ReadShared miss")
    rd = await exclusive_read(h, 0, READ_SHARED, LINE_A, 2)
    expect(h, rd.cpl["resp"] >> 2 == 0 and rd.data == h.history.latest(LINE_A), f"read {rd.cpl}")
    dut._log.info("Exclusive ReadClean hit on a shared line")
    h.preload({1: "SC"}, LINE_B)
    rd = await exclusive_read(h, 2, READ_CLEAN, LINE_B, 2)
    kept = h.cache_state(1, LINE_B) != "I"
    expect(h, (rd.cpl["resp"] >> 3 & 1) == int(kept), f"IsShared {rd.cpl}")
    dut._log.info("Exclusive ReadShared miss in a full set")
    fill_set(h, 5)
    line = line_of(5, 0x777)
    await exclusive_read(h, 3, READ_SHARED, line, 2, text="victim path")
    # A memory read error goes out on its own beat from the line buffer flag, so the
    # completion keeps EXOKAY
    dut._log.info("Exclusive ReadShared with a memory read error")
    h.read_error_lines.add(LINE_C)
    await exclusive_read(h, 0, READ_SHARED, LINE_C, 2, expected=EXOKAY, text="read error")
    h.read_error_lines.clear()
    expect(h, any(f["code"] == SYN_MEM_READ_ERROR for f in h.faults), "no MEM_READ_ERROR")
    h.finish()


@cocotb.test()
async def monitor_replacement(dut):
    """A port's fifth monitor in a slice replaces its oldest, and other ports keep theirs."""
    h = await start(dut)
    model = MonitorModel()
    lines = [line_of(80 + i, 0x10) for i in range(5)]
    dut._log.info("Port 6 sets a monitor on the first line, port 5 sets five")
    await exclusive_read(h, 6, READ_NO_SNOOP, lines[0], 1)
    model.set(6, 1, lines[0])
    for ident, line in enumerate(lines, start=1):
        await exclusive_read(h, 5, READ_NO_SNOOP, line, ident)
        model.set(5, ident, line)
    dut._log.info("Port 5 reads its second line again, which reuses that monitor")
    await exclusive_read(h, 5, READ_NO_SNOOP, lines[1], 2)
    model.set(5, 2, lines[1])
    for port, ident, line in [(5, 1, lines[0]), (6, 1, lines[0])] + [
            (5, ident, line) for ident, line in enumerate(lines[1:], start=2)]:
        passes = model.check(port, ident, line)
        await exclusive_write(h, port, WRITE_NO_SNOOP, line, ident, passes,
                              f"port {port} ID {ident} line {line:#x}")
        if passes:
            model.clear(line)
    h.finish()


@cocotb.test()
async def monitor_set_on_error(dut):
    """An exclusive read answered with an error still sets its monitor."""
    h = await start(dut)
    dut._log.info("Exclusive ReadNoSnoop with a memory read error")
    h.read_error_lines.add(LINE_A)
    await exclusive_read(h, 4, READ_NO_SNOOP, LINE_A, 3, expected=EXOKAY)
    h.read_error_lines.clear()
    await exclusive_write(h, 4, WRITE_NO_SNOOP, LINE_A, 3, True, "write after the error")

    dut._log.info("Exclusive ReadOnce of a poisoned line")
    h.preload({}, LINE_B, poison=1)
    await exclusive_read(h, 7, READ_ONCE, LINE_B, 8, expected=SLVERR)
    await exclusive_write(h, 7, WRITE_NO_SNOOP, LINE_B, 8, True, "write after the poison")
    expect(h, entry_of(h, LINE_B) is None, f"full write left poison {entry_of(h, LINE_B)}")
    h.finish()


@cocotb.test()
async def memory_update_retire(dut):
    """Memory-update trackers retire once their completion is taken, long before their B."""
    h = await start(dut, b_delay=(300, 300))
    for txn, state, line in ((WRITE_BACK, "UD", LINE_A), (WRITE_CLEAN, "UD", LINE_B),
                             (WRITE_EVICT, "UC", LINE_C), (EVICT, "SC", line_of(33, 0x44))):
        dut._log.info(f"Type {txn} from port 2 with its B held for 300 cycles")
        h.preload({2: state}, line)
        wr = await h.run_one(2, txn, line)
        held = wr.retired - wr.cpl_cycle
        dut._log.info(f"  completion at {wr.cpl_cycle}, retired {held} cycles later")
        expect(h, 0 < held <= 4, f"retired {held} cycles after its completion")
        expect(h, h.cycle - wr.cpl_cycle >= 300, "the B of the write was not held")
    h.finish()


@cocotb.test()
async def reserved_trackers_reused(dut):
    """With every normal tracker taken, WriteBacks whose B is held still pass through the reserve."""
    h = await start(dut, snoop_delay=(500, 500), b_delay=(400, 400))
    dut.i_quota.value = 127
    dut._log.info("A ReadUnique waits 500 cycles for its snoop, with 59 reads chained behind it")
    hot = line_of(31, 0x55)
    h.preload({1: "SC"}, hot)
    reads = [h.issue(0, READ_UNIQUE, hot)]
    reads += [h.issue(4 + i % 4, READ_NO_SNOOP, hot) for i in range(59)]
    await h.cycles(100)
    expect(h, len(h.by_trk) == NUM_TRK - 8, f"{len(h.by_trk)} normal trackers in use")
    dut._log.info("Twelve WriteBacks of other lines, each B held for 400 cycles")
    wbs = []
    for i in range(12):
        line = line_of(32, i)
        h.preload({i % 4: "UD"}, line)
        wbs.append(h.issue(i % 4, WRITE_BACK, line))
    await h.cycles(350)
    done = [wb for wb in wbs if wb.retired is not None]
    dut._log.info(f"  {len(done)} of 12 WriteBacks retired before any B was given")
    expect(h, len(done) == 12, f"only {len(done)} WriteBacks retired within 350 cycles")
    await h.wait_for(reads + wbs, limit=8000)
    h.finish()


@cocotb.test()
async def retired_write_clean_snooped(dut):
    """A snoop that meets a retired WriteClean whose B is still held does not wait for it."""
    h = await start(dut, b_delay=(200, 200))
    dut._log.info("WriteClean retires, then two readers snoop the writer before its B")
    h.preload({1: "UD"}, LINE_A)
    wc = h.issue(1, WRITE_CLEAN, LINE_A)
    while wc.retired is None:
        await h.cycles(1)
    rd = h.issue(0, READ_SHARED, LINE_A)
    ru = h.issue(2, READ_UNIQUE, LINE_A)
    await h.wait_for([wc, rd, ru], limit=1500)
    expect(h, h.wpend_results >= 1, "no write-pending answer was seen")
    expect(h, rd.cpl_cycle is not None and rd.cpl_cycle < wc.cpl_cycle + 200,
           "the reader waited for the held B")
    expect(h, rd.data == h.history.latest(LINE_A) and ru.data == h.history.latest(LINE_A),
           "reader data")
    expect(h, h.cache_state(1, LINE_A) == "I", f"writer {h.cache_state(1, LINE_A)}")

    dut._log.info("WriteBack retires, then a degraded-set miss broadcasts to the writer")
    line = line_of(set_of(LINE_A), 0x4321)
    h.preload({3: "UD"}, line)
    wb = h.issue(3, WRITE_BACK, line)
    while wb.retired is None:
        await h.cycles(1)
    h.filter.lose(line)
    rd = h.issue(0, READ_SHARED, line)
    await h.wait_for([wb, rd], limit=1500)
    expect(h, rd.cpl is not None and rd.data == h.history.latest(line), f"reader {rd.cpl}")
    expect(h, rd.cpl_cycle < wb.cpl_cycle + 200, "the reader waited for the held B")

    dut._log.info("The writer of the retired WriteClean stores and writes back again")
    h.preload({1: "UD"}, LINE_B)
    wc = await h.run_one(1, WRITE_CLEAN, LINE_B)
    h.store(1, LINE_B)
    wb = h.issue(1, WRITE_BACK, LINE_B, hold=True)
    rd = h.issue(0, READ_SHARED, LINE_B)
    while not snoops_of(h, LINE_B):
        await h.cycles(1)
    wb.hold = False
    await h.wait_for([wb, rd], limit=1500)
    expect(h, rd.data == h.history.latest(LINE_B), "reader missed the second write-back")
    h.finish()


@cocotb.test()
async def port_wait_flags(dut):
    """o_port_wait shows each ACE requester while its snoop result is outstanding."""
    h = await start(dut, snoop_delay=(30, 30))
    h.preload({1: "UD"}, LINE_A)
    rd = h.issue(0, READ_SHARED, LINE_A)
    lite = h.issue(5, READ_ONCE, LINE_B)
    h.preload({2: "SC"}, LINE_B)
    seen = []
    while rd.cpl is None:
        await h.cycles(1)
        seen.append(int(dut.o_port_wait.value))
    await h.wait_for([rd, lite])
    for _ in range(3):
        await h.cycles(1)
    dut._log.info(f"o_port_wait values while the snoop was open: {sorted(set(seen))}")
    expect(h, seen.count(0b0001) >= 25, f"port 0 flagged in {seen.count(0b0001)} cycles")
    expect(h, all(value & ~0b0001 == 0 for value in seen), f"other ports flagged: {set(seen)}")
    expect(h, int(dut.o_port_wait.value) == 0, "flag left set after the result")
    h.finish()


# Types that clear the monitors of their line when performed
CLEARING = (READ_CLEAN, READ_NOT_SHARED_DIRTY, READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE, MAKE_UNIQUE,
            MAKE_INVALID, WRITE_NO_SNOOP, WRITE_UNIQUE, WRITE_LINE_UNIQUE, WRITE_BACK, WRITE_CLEAN)


def performed(tx):
    if tx.excl and tx.txn in (CLEAN_UNIQUE, WRITE_NO_SNOOP, WRITE_UNIQUE):
        return resp_of(tx) == EXOKAY
    return True


def judge_pair(h, read, write, issued):
    """Check an exclusive write against what the allocation order fixes about its monitor."""
    between = [tx for tx in issued if tx.line == write.line and tx.txn in CLEARING
               and tx is not write and tx.alloc_cycle is not None]
    # Allocated after the read was answered and answered before the write was allocated
    must_fail = [tx for tx in between if tx.alloc_cycle > read.cpl_cycle
                 and tx.cpl_cycle is not None and tx.cpl_cycle < write.alloc_cycle and performed(tx)]
    # Nothing that could clear was allocated while the pair was open, and no replacement
    overlap = [tx for tx in between if read.alloc_cycle <= tx.alloc_cycle <= write.cpl_cycle]
    others = [tx for tx in issued if tx.port == write.port and tx.excl
              and tx.txn in (READ_NO_SNOOP, READ_ONCE) and tx is not read
              and read.alloc_cycle <= tx.alloc_cycle <= write.alloc_cycle]
    must_pass = not overlap and len(others) < MonitorModel.PER_PORT
    got = resp_of(write)
    h.judged["fail" if must_fail else "pass" if must_pass else "open"] += 1
    if must_fail:
        expect(h, got == OKAY, f"{write} passed after {must_fail[0]} cleared its monitor")
    if must_pass:
        expect(h, got == EXOKAY, f"{write} failed with no clear or replacement since {read}")
    if got == OKAY:
        expect(h, not writes_by(h, write), f"failing {write} reached memory")
    return got


@cocotb.test()
async def random_exclusives(dut):
    """Random coherent traffic with exclusive pairs from every port on six lines."""
    seed = 31
    h = await start(dut, seed=seed, backpressure=0.1, b_delay=(1, 20))
    rng = random.Random(seed)
    lines = [line_of(27, 0x600 + i) for i in range(6)]
    private = [line_of(28, 0x600 + i) for i in range(2)]
    h.store_lines = lines
    h.store_rate = 0.2
    for line in lines + private:
        h.mem_value(line)
    issued = []
    pairs = []
    open_pair = {}
    write_at = {}
    h.judged = {"fail": 0, "pass": 0, "open": 0}
    ace_choices = {
        "I": (READ_SHARED, READ_SHARED, READ_SHARED, READ_UNIQUE, READ_ONCE, MAKE_UNIQUE,
              CLEAN_SHARED, WRITE_UNIQUE),
        "SC": (READ_UNIQUE, EVICT, CLEAN_UNIQUE, CLEAN_UNIQUE, CLEAN_UNIQUE, MAKE_UNIQUE),
        "SD": (WRITE_BACK, WRITE_CLEAN, CLEAN_UNIQUE),
        "UC": (WRITE_EVICT, EVICT, CLEAN_SHARED),
        "UD": (WRITE_BACK, WRITE_CLEAN),
    }
    dut._log.info(f"Random run with exclusives: seed {seed}, 4000 cycles")
    for cycle in range(4000):
        await h.cycles(1)

        # Finish exclusive reads with their writes, same port, ID and line, after a random gap
        for port, (read, write_txn) in list(open_pair.items()):
            if read.retired is not None and port not in write_at:
                write_at[port] = h.cycle + rng.randrange(40)
            if read.retired is not None and read.line not in h.busy[port] and (
                    h.cycle >= write_at[port]):
                del write_at[port]
                wr = h.issue(port, write_txn, read.line, excl=True, ident=read.id)
                issued.append(wr)
                pairs.append((read, wr))
                del open_pair[port]
        if rng.random() >= 0.5 or len(h.queue) >= 16:
            continue
        port = rng.randrange(8)
        if port in open_pair:
            continue
        if port >= 4:
            # ACE-Lite: coherent pairs on shared lines, non-coherent pairs and writes on private ones
            choice = rng.random()
            line = rng.choice(lines if choice < 0.6 else private)
            if line in h.busy[port]:
                continue
            if choice < 0.4:
                read = h.issue(port, READ_ONCE, line, excl=True, ident=rng.randrange(4))
                open_pair[port] = (read, WRITE_UNIQUE)
                issued.append(read)
            elif choice < 0.6:
                issued.append(h.issue(port, rng.choice((READ_ONCE, WRITE_UNIQUE, MAKE_INVALID)), line))
            elif choice < 0.85:
                read = h.issue(port, READ_NO_SNOOP, line, excl=True, ident=rng.randrange(4))
                open_pair[port] = (read, WRITE_NO_SNOOP)
                issued.append(read)
            else:
                wr = h.issue(port, WRITE_NO_SNOOP, line)
                h.history.store(line, h.cycle, wr.value)
                issued.append(wr)
            continue
        line = rng.choice(lines)
        if line in h.busy[port]:
            continue
        txn = rng.choice(ace_choices[h.cache_state(port, line)])
        excl = txn in (CLEAN_UNIQUE, READ_SHARED, READ_ONCE) and rng.random() < 0.7
        issued.append(h.issue(port, txn, line, excl=excl))
        if cycle % 1000 == 999:
            dut._log.info(f"  cycle {cycle + 1}: {len([t for t in issued if t.retired])} retired")
    h.store_rate = 0.0
    for _ in range(200):
        await h.cycles(1)
        for port, (read, write_txn) in list(open_pair.items()):
            if read.retired is not None and read.line not in h.busy[port]:
                write_at.pop(port, None)
                wr = h.issue(port, write_txn, read.line, excl=True, ident=read.id)
                issued.append(wr)
                pairs.append((read, wr))
                del open_pair[port]
    await h.wait_for(issued, limit=20000)

    # A passing write of a private line was taken into the history at its completion
    outcomes = {OKAY: 0, EXOKAY: 0}
    for read, write in pairs:
        got = judge_pair(h, read, write, issued)
        outcomes[got] = outcomes.get(got, 0) + 1
    cu = [tx for tx in issued if tx.excl and tx.txn == CLEAN_UNIQUE]
    dut._log.info(f"Random run done: {len(issued)} transactions, {len(pairs)} exclusive pairs "
                  f"({outcomes[EXOKAY]} passed, {outcomes[OKAY]} failed), {len(cu)} exclusive "
                  f"CleanUniques ({sum(1 for tx in cu if resp_of(tx) == EXOKAY)} passed); "
                  f"outcome fixed by the allocation order: {h.judged}")
    expect(h, outcomes[EXOKAY] > 0 and outcomes[OKAY] > 0, f"pair outcomes {outcomes}")
    expect(h, h.judged["fail"] > 0 and h.judged["pass"] > 0, f"judged pairs {h.judged}")
    expect(h, all(tx.cpl is not None for tx in issued), "lost completions")
    h.finish()


@cocotb.test()
async def bypass_clears_monitor(dut):
    """A WriteBack that bypasses a ReadOnce waiting for it clears the monitors of its line."""
    for early in (True, False):
        h = await start(dut, snoop_delay=(20, 20) if early else (2, 4), clock=early)
        line = line_of(45, 0x123)
        dut._log.info(f"Monitor on the line, then a ReadOnce meets the owner's pending WriteBack "
                      f"({'before' if early else 'after'} its snoop result)")
        h.preload({1: "UD"}, line)
        await exclusive_read(h, 4, READ_NO_SNOOP, line, 6)
        ro = h.issue(6, READ_ONCE, line)
        wb = h.issue(1, WRITE_BACK, line, hold=True)
        while not snoops_of(h, line):
            await h.cycles(1)
        if not early:
            while h.snoop_results_sent == 0:
                await h.cycles(1)
            await h.cycles(4)
        wb.hold = False
        await h.wait_for([ro, wb])
        expect(h, h.wpend_results > 0, "the snoop did not find the write pending")
        expect(h, ro.data == h.history.latest(line), "ReadOnce data")
        await exclusive_write(h, 4, WRITE_NO_SNOOP, line, 6, False, "write after the bypass")
        h.finish()
        h.task.cancel()


@cocotb.test()
async def bypass_clear_under_clearing_decisions(dut):
    """A bypassing WriteBack's monitor clear is taken within its bound while lookup
    decisions clear monitors in every cycle."""
    bound = NUM_TRK
    h = await start(dut, snoop_delay=(250, 250), mem_latency=(6, 8))
    dut.i_quota.value = 127
    line = line_of(45, 0x123)
    h.preload({1: "UD"}, line)
    await exclusive_read(h, 4, READ_NO_SNOOP, line, 6)

    # The WriteBack is allocated behind the ReadOnce before the stream, so that its
    # allocation leaves no gap in the stream, and bypasses when the snoop result arrives
    dut._log.info("Monitor on the line, then a ReadOnce meets the owner's pending WriteBack")
    ro = h.issue(6, READ_ONCE, line)
    wb = h.issue(1, WRITE_BACK, line, hold=True)
    while not snoops_of(h, line):
        await h.cycles(1)
    wb.hold = False
    await h.cycles(20)

    dut._log.info("A stream of full-line WriteNoSnoops, whose decisions clear monitors, "
                  "meets the snoop result")
    stream = [h.issue(4 + n % 4, WRITE_NO_SNOOP, line_of(100 + n % 900, 0x40 + n // 900))
              for n in range(500)]
    for wr in stream:
        h.history.store(wr.line, h.cycle, wr.value)
    trace = []

    # Record the bypass clear requests and grants and the decision clears of every cycle
    while (ro.retired is None or wb.retired is None) and h.cycle < 20000:
        await h.cycles(1)
        await ReadOnly()
        trace.append((int(dut.req_clr.value), int(dut.grant_clr.value), int(dut.mon_clr.value)))
    first = next((n for n, (requests, _, _) in enumerate(trace) if requests), None)
    granted = next((n for n, (_, grants, _) in enumerate(trace) if grants), None)
    expect(h, first is not None and granted is not None, "no bypass clear was requested and taken")
    if first is not None and granted is not None:
        # The waiting ReadOnce decides once the clear is taken, so look up to the grant only
        window = trace[max(0, first - 8):min(granted + 1, first + bound)]
        dut._log.info(f"  bypass clear requested at trace cycle {first}, taken "
                      f"{granted - first} cycles later; decision clears in "
                      f"{sum(c for _, _, c in window)} of the {len(window)} cycles from eight "
                      "before the request to the grant or the bound")
        expect(h, first >= 8 and all(clear for _, _, clear in window),
               "the stream left a cycle without a decision clear")
        after = trace[first:first + bound]
        dut._log.info(f"  decision clears in {sum(c for _, _, c in after)} of the {len(after)} "
                      "cycles from the request")
    waits = {}
    longest = 0
    for requests, grants, _ in trace:
        for trk in range(NUM_TRK):
            if requests >> trk & 1 and not grants >> trk & 1:
                waits[trk] = waits.get(trk, 0) + 1
                longest = max(longest, waits[trk])
            else:
                waits.pop(trk, None)
    dut._log.info(f"  longest wait of a bypass clear {longest} cycles, bound {bound}")
    expect(h, longest < bound, f"a bypass clear waited {longest} cycles")
    await h.wait_for([ro, wb] + stream, limit=20000)
    expect(h, h.wpend_results > 0, "the snoop did not find the write pending")
    await exclusive_write(h, 4, WRITE_NO_SNOOP, line, 6, False, "write after the bypass")
    h.finish()


@cocotb.test()
async def held_write_replayed(dut):
    """An exclusive WriteUnique held for its victim check in a degraded set survives a replay."""
    h = await start(dut, mem_latency=(150, 150))
    set_index = 21
    lines = fill_set(h, set_index, dirty_way=None)
    line = line_of(set_index, 0x777)

    dut._log.info("Port 5 sets its monitor with an exclusive ReadOnce, then the set is degraded")
    await exclusive_read(h, 5, READ_ONCE, line, 9)
    h.filter.lose(line)
    expect(h, entry_of(h, line) is None, f"line already in the filter: {entry_of(h, line)}")
    first = lines[h.filter.order[set_index][0]]
    second = lines[h.filter.order[set_index][1]]

    dut._log.info("A ReadNoSnoop keeps the first victim line in flight during the write's check")
    blocker = h.issue(6, READ_NO_SNOOP, first)
    await h.cycles(20)
    expect(h, blocker.cpl is None, "the victim line left flight before the write")
    wr = await exclusive_write(h, 5, WRITE_UNIQUE, line, 9, True, "held write after a replay")
    await h.wait_for([blocker])
    evicted = [snooped for _, _, snooped, kind, _ in h.snoops if kind == SNP_CLEAN_INVALID]
    dut._log.info(f"  CleanInvalid snoops to lines {[hex(snooped) for snooped in evicted]}")
    expect(h, first not in evicted, "the victim line in flight was back-invalidated")
    expect(h, second in evicted, "the victim check did not replay onto the next way")
    write_bs = [c for c, trk, _ in h.mem_b_log if trk == wr.trk and c >= wr.alloc_cycle]
    expect(h, write_bs and wr.cpl_cycle > max(write_bs), "EXOKAY before the memory B")

    dut._log.info("The passing write cleared the monitor, so a second write fails")
    await exclusive_write(h, 5, WRITE_UNIQUE, line, 9, False, "second write")
    h.finish()


@cocotb.test()
async def held_write_no_evict_room(dut):
    """An exclusive WriteUnique whose victim check waits for a back-invalidation tracker passes."""
    h = await start(dut, snoop_delay=(300, 300))
    dut.i_quota.value = 127
    set_index = 22
    fill_set(h, set_index, dirty_way=None)
    line = line_of(set_index, 0x777)

    dut._log.info("Port 5 sets its monitor with an exclusive ReadOnce, then the set is degraded")
    await exclusive_read(h, 5, READ_ONCE, line, 9)
    h.filter.lose(line)

    dut._log.info("Four misses in full sets start four evictions, each snoop held 300 cycles")
    misses = []
    for set_offset in range(4):
        fill_set(h, 40 + set_offset, dirty_way=None)
        misses.append(h.issue(0, READ_SHARED, line_of(40 + set_offset, 0x777)))
    await h.cycles(20)

    dut._log.info("A ReadUnique and 54 reads chained behind it fill the normal trackers")
    hot = line_of(50, 0x55)
    h.preload({2: "SC"}, hot)
    blockers = [h.issue(0, READ_UNIQUE, hot)]
    blockers += [h.issue((4, 6, 7)[i % 3], READ_NO_SNOOP, hot) for i in range(54)]
    await h.cycles(80)
    busy = len(h.by_trk)
    dut._log.info(f"  {busy} trackers in use before the exclusive write")

    start_cycle = h.cycle
    wr = await exclusive_write(h, 5, WRITE_UNIQUE, line, 9, True, "write held for evict room")
    victim_snoops = [cycle for cycle, _, snooped, kind, _ in h.snoops
                     if kind == SNP_CLEAN_INVALID and set_of(snooped) == set_index
                     and snooped != line and cycle >= start_cycle]
    dut._log.info(f"  victim of the write's set snooped at {victim_snoops}, write issued at "
                  f"{start_cycle}, completed at {wr.cpl_cycle}")
    expect(h, victim_snoops and victim_snoops[0] - start_cycle > 100,
           "the victim check did not wait for a back-invalidation tracker")
    await h.wait_for(misses + blockers, limit=8000)

    dut._log.info("The passing write cleared the monitor, so a second write fails")
    await exclusive_write(h, 5, WRITE_UNIQUE, line, 9, False, "second write")
    h.finish()


@cocotb.test()
async def held_write_clears_other_monitors(dut):
    """An exclusive write that passes its victim check clears every other monitor of its line."""
    h = await start(dut)

    dut._log.info("Ports 5 and 6 set monitors on a line of a full set, then the set is degraded")
    set_index = 23
    fill_set(h, set_index, dirty_way=None)
    line = line_of(set_index, 0x777)
    await exclusive_read(h, 5, READ_ONCE, line, 9)
    await exclusive_read(h, 6, READ_ONCE, line, 4)
    h.filter.lose(line)
    await exclusive_write(h, 5, WRITE_UNIQUE, line, 9, True, "WriteUnique over a victim")
    await exclusive_write(h, 6, WRITE_UNIQUE, line, 4, False, "port 6 write after port 5 wrote the line")

    dut._log.info("The same with a full-line WriteNoSnoop in a full set whose lost way held poison")
    set_index = 24
    fill_set(h, set_index, dirty_way=None)
    line = line_of(set_index, 0x778)
    h.filter.lose(line, lost_poison=1)
    await exclusive_read(h, 5, READ_NO_SNOOP, line, 9, expected=SLVERR, text="ReadNoSnoop of a lost line")
    await exclusive_read(h, 6, READ_NO_SNOOP, line, 4, expected=SLVERR, text="ReadNoSnoop of a lost line")
    await exclusive_write(h, 5, WRITE_NO_SNOOP, line, 9, True, "WriteNoSnoop over a victim")
    await exclusive_write(h, 6, WRITE_NO_SNOOP, line, 4, False, "port 6 write after port 5 wrote the line")
    h.finish()
