"""Tracker pipelining tests."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parent))
from tb_trk import expect, start  # noqa: E402
from trk_model import (  # noqa: E402
    EVICT, NUM_ACE, NUM_PORTS, NUM_TRK, READ_CLEAN, READ_NO_SNOOP, READ_ONCE, READ_SHARED,
    READ_UNIQUE, SNP_REQ, SNP_RSP, WRITE_BACK, WRITE_CLEAN, WRITE_EVICT, line_of,
)

RESERVE_MU = 4
RESERVE_EVICT = 4
CNT_W = 8
LINE_ADDR_W = 34


def bits(value, index, width):
    return value >> (index * width) & ((1 << width) - 1)


class Monitor:
    """Cycle checks of the counters, the eviction candidate and the snoop wait flags."""

    def __init__(self, h, quota):
        self.h = h
        self.dut = h.dut
        self.quota = quota
        self.cycle = 0
        self.snoops = {}
        self.boundary_cycles = 0
        self.evictions = 0
        self.mu_allocs = 0
        self.port_wait_checks = 0
        self.apply_cycles = 0
        self.line_checks = 0
        self.last_free_allocs = 0

    async def run(self):
        while True:
            await FallingEdge(self.dut.i_clk)
            await Timer(2, "ns")
            self.cycle += 1
            self.check_counts()
            self.check_candidate()
            self.check_lines()
            self.check_port_wait()

    def error(self, text):
        self.h.error(f"monitor cycle {self.cycle}: {text}")

    # Check the class counters against the valid trackers and the reserves
    def check_counts(self):
        dut = self.dut
        valid = int(dut.valid_vec.value)
        busy = bin(valid).count("1")
        free = int(dut.u_alloc.free_cnt_r.value)
        evict = int(dut.u_alloc.evict_cnt_r.value)
        mu = int(dut.u_alloc.mu_cnt_r.value)
        ports = int(dut.u_alloc.port_cnt_r.value)
        normal = [bits(ports, p, CNT_W) for p in range(NUM_PORTS)]
        if free != NUM_TRK - busy:
            self.error(f"free count {free} with {busy} trackers valid")
        if evict + mu + sum(normal) != busy:
            self.error(f"class counts {evict} + {mu} + {normal} with {busy} trackers valid")
        reserve = max(0, RESERVE_EVICT - evict) + max(0, RESERVE_MU - mu)
        if free < reserve:
            self.error(f"free count {free} below the reserves {reserve} ({evict} evictions, {mu} "
                       f"memory updates)")
        if free == reserve and free < NUM_TRK:
            self.boundary_cycles += 1
        for port, count in enumerate(normal):
            if count > self.quota:
                self.error(f"port {port} holds {count} trackers over its quota {self.quota}")
        if int(dut.evict_go.value):
            self.evictions += 1
        if int(dut.i_alloc_valid.value) and int(dut.alloc_mu.value):
            self.mu_allocs += 1
        if int(dut.i_alloc_valid.value) and free == 1:
            self.last_free_allocs += 1
        if int(dut.u_fanout.lkp_cmd_valid_r.value):
            self.apply_cycles += 1

    # Check that the early-loaded eviction candidate is free and not allocated
    def check_candidate(self):
        dut = self.dut
        valid = int(dut.valid_vec.value)
        candidate = int(dut.evict_onehot.value)
        taken = int(dut.alloc_sel.value)
        if candidate & valid:
            self.error(f"eviction candidate {candidate:#x} is a valid tracker")
        if candidate & taken:
            self.error(f"eviction candidate {candidate:#x} is allocated in the same cycle")
        if int(dut.evict_sel.value) & ~candidate:
            self.error("eviction selects a tracker other than the candidate")

    # Check that a live request keeps its line
    def check_lines(self):
        dut = self.dut
        valid = int(dut.valid_vec.value)
        lines = int(dut.line_vec.value)
        for trk, tx in list(self.h.by_trk.items()):
            if not valid >> trk & 1 or tx.alloc_cycle is None or tx.alloc_cycle >= self.h.cycle:
                continue
            self.line_checks += 1
            line = bits(lines, trk, LINE_ADDR_W)
            if line != tx.line:
                self.error(f"tracker {trk} of {tx} shows line {line:#x}")

    # Check that a requester stays in o_port_wait from the cycle after its snoop leaves
    def check_port_wait(self):
        dut = self.dut
        wait = int(dut.o_port_wait.value)
        for trk, (port, issued) in self.snoops.items():
            if self.cycle > issued:
                self.port_wait_checks += 1
                if not wait >> port & 1:
                    self.error(f"o_port_wait {wait:04b} misses port {port} with the snoop of "
                               f"tracker {trk} issued in cycle {issued}")
        if int(dut.i_snp_rsp_valid.value):
            result = SNP_RSP.unpack(int(dut.i_snp_rsp.value))
            self.snoops.pop(result["trk"], None)
        if int(dut.o_snp_valid.value) and int(dut.i_snp_ready.value):
            trk = SNP_REQ.unpack(int(dut.o_snp.value))["trk"]
            tx = self.h.by_trk.get(trk)
            if tx is not None and tx.port < NUM_ACE:
                self.snoops[trk] = (tx.port, self.cycle)

    def report(self):
        self.dut._log.info(
            f"  monitor: {self.cycle} cycles, {self.apply_cycles} decision applications, "
            f"{self.boundary_cycles} cycles at the reserve boundary, {self.mu_allocs} memory-update "
            f"allocations, {self.last_free_allocs} allocations of the last free tracker, "
            f"{self.evictions} evictions, {self.port_wait_checks} wait checks, "
            f"{self.line_checks} line checks")


async def start_with_monitor(dut, quota=32, **kwargs):
    h = await start(dut, **kwargs)
    dut.i_quota.value = quota
    await h.cycles(2)
    monitor = Monitor(h, quota)
    cocotb.start_soon(monitor.run())
    return h, monitor


async def release_after(h, first, second, gap):
    """Let the second request allocate a set number of cycles after the first."""
    while first.alloc_cycle is None:
        await h.cycles(1)
    await h.cycles(gap)
    second.hold = False


@cocotb.test()
async def decision_window_same_line(dut):
    """A request of the same line allocates around the cycle its predecessor applies a decision."""
    h, monitor = await start_with_monitor(dut, snoop_delay=(1, 2), mem_latency=(2, 4))

    # Sweep the gap over a dirty hit, which snoops its owner
    dut._log.info("ReadUnique behind a ReadShared that snoops a dirty owner")
    for gap in range(12):
        line = line_of(7, 0x400 + gap)
        h.preload({1: "UD"}, line)
        first = h.issue(0, READ_SHARED, line)
        second = h.issue(2, READ_UNIQUE, line, hold=True)
        await release_after(h, first, second, gap)
        await h.wait_for([first, second])
        owned = h.cache_state(2, line) in ("UC", "UD")
        dut._log.info(f"  gap {gap}: second tracker allocated {second.alloc_cycle - first.alloc_cycle} "
                      f"cycles later, owner now port 2: {owned}")
        expect(h, owned, f"gap {gap}: port 2 does not own the line")
        expect(h, h.cache_state(0, line) == "I" and h.cache_state(1, line) == "I",
               f"gap {gap}: ports 0 and 1 keep copies")

    # Sweep the gap over a miss, which reads memory straight from the decision
    dut._log.info("ReadShared behind a ReadShared miss")
    for gap in range(12):
        line = line_of(8, 0x500 + gap)
        first = h.issue(0, READ_SHARED, line)
        second = h.issue(3, READ_SHARED, line, hold=True)
        await release_after(h, first, second, gap)
        await h.wait_for([first, second])
        held = h.cache_state(3, line) != "I"
        dut._log.info(f"  gap {gap}: second reader holds the line: {held}")
        expect(h, held, f"gap {gap}: the second reader holds no copy")

    # Sweep the gap over a write-pending answer, which the held WriteBack must bypass
    dut._log.info("WriteBack of the snooped owner released around the reader's decision")
    for gap in range(12):
        line = line_of(9, 0x600 + gap)
        h.preload({1: "UD"}, line)
        first = h.issue(0, READ_SHARED, line)
        await h.cycles(1)
        write = h.issue(1, WRITE_BACK, line, hold=True)
        await release_after(h, first, write, gap)
        await h.wait_for([first, write])
        current = h.mem_value(line) == h.history.latest(line) or h.cache_state(0, line) in ("UD", "SD")
        dut._log.info(f"  gap {gap}: reader completed, memory or reader holds the latest data: "
                      f"{current}")
        expect(h, current, f"gap {gap}: the written data is lost")

    monitor.report()
    expect(h, monitor.apply_cycles >= 36, "too few decisions were applied")
    h.finish()


async def random_traffic(h, rng, cycles, lines, private, rate):
    """Random coherent traffic from the ACE ports and reads from the I/O ports."""
    issued = []
    for cycle in range(cycles):
        await h.cycles(1)
        if cycle % 1000 == 999:
            done = len([tx for tx in issued if tx.retired is not None])
            h.dut._log.info(f"  cycle {cycle + 1}: {len(issued)} issued, {done} retired")
        if rng.random() >= rate or len(h.queue) >= 24:
            continue
        port = rng.randrange(NUM_PORTS)
        if port >= NUM_ACE:
            line = rng.choice(private)
            if line not in h.busy[port]:
                issued.append(h.issue(port, rng.choice((READ_NO_SNOOP, READ_ONCE)), line))
            continue
        line = rng.choice(lines)
        if line in h.busy[port]:
            continue
        choices = {
            "I": (READ_SHARED, READ_CLEAN, READ_UNIQUE, READ_ONCE),
            "SC": (READ_UNIQUE, EVICT),
            "SD": (WRITE_BACK, WRITE_CLEAN),
            "UC": (WRITE_EVICT, EVICT),
            "UD": (WRITE_BACK, WRITE_CLEAN),
        }.get(h.cache_state(port, line))
        if choices:
            issued.append(h.issue(port, rng.choice(choices), line))
    return issued


@cocotb.test()
async def decision_window_random(dut):
    """Random traffic with the shortest snoop and memory answers the harness gives."""
    h, monitor = await start_with_monitor(dut, seed=21, snoop_delay=(1, 3), mem_latency=(2, 5))
    rng = random.Random(21)
    h.store_lines = [line_of(12, 0x40 + i) for i in range(6)] + [line_of(13, 0x50 + i) for i in range(6)]
    h.store_rate = 0.3
    private = [line_of(14, 0x700 + i) for i in range(16)]
    dut._log.info("Random run: seed 21, 4000 cycles, 12 shared lines")
    issued = await random_traffic(h, rng, 4000, h.store_lines, private, rate=0.6)
    h.store_rate = 0.0
    await h.wait_for(issued, limit=20000)
    dut._log.info(f"Random run done: {len(issued)} transactions, {len(h.snoops)} snoops")
    monitor.report()
    expect(h, len(h.snoops) > 200, "too few snoops to exercise the wait flags")
    h.finish()


@cocotb.test()
async def decision_window_evictions(dut):
    """Random misses into one full set with the shortest answers, so lookups replay and evict."""
    h, monitor = await start_with_monitor(dut, seed=22, snoop_delay=(1, 3), mem_latency=(2, 5),
                                          backpressure=0.1)
    rng = random.Random(22)
    h.store_lines = [line_of(25, 0x100 + i) for i in range(20)]
    h.store_rate = 0.3
    private = [line_of(26, 0x700 + i) for i in range(16)]
    dut._log.info("Random run: seed 22, 4000 cycles, 20 lines of one set")
    issued = await random_traffic(h, rng, 4000, h.store_lines, private, rate=0.6)
    h.store_rate = 0.0
    await h.wait_for(issued, limit=20000)
    dut._log.info(f"Random run done: {len(issued)} transactions, {len(h.snoops)} snoops")
    monitor.report()
    expect(h, monitor.evictions > 50, "too few evictions")
    h.finish()


@cocotb.test()
async def reserves_under_churn(dut):
    """Back-to-back allocations at the reserve boundary while trackers retire."""
    h, monitor = await start_with_monitor(dut, quota=12, seed=23, mem_latency=(60, 150),
                                          snoop_delay=(20, 60))
    rng = random.Random(23)

    # Fill two filter sets so that misses there evict
    shared = []
    for set_index in (16, 17):
        for way in range(16):
            line = line_of(set_index, 0x800 + way)
            h.preload({way % NUM_ACE: "UD" if way % 3 == 0 else "SC"}, line, way=way)
            shared.append(line)

    # Give every ACE port dirty lines of its own, so that WriteBacks stay in flight
    dirty = []
    for index in range(64):
        line = line_of(40 + index % 8, 0xB00 + index)
        h.preload({index % NUM_ACE: "UD"}, line)
        dirty.append(line)
    h.store_lines = shared + dirty
    h.store_rate = 0.5
    misses = [line_of(16, 0x900 + i) for i in range(12)] + [line_of(17, 0x900 + i) for i in range(12)]
    private = [line_of(18 + i // 16, 0xA00 + i) for i in range(96)]
    dut._log.info("Churn run: seed 23, 6000 cycles, quota 12, long memory latency")
    issued = await random_traffic(h, rng, 6000, shared + misses + dirty, private, rate=0.9)
    h.store_rate = 0.0
    await h.wait_for(issued, limit=40000)
    dut._log.info(f"Churn run done: {len(issued)} transactions")
    monitor.report()
    expect(h, monitor.boundary_cycles > 100, "the run did not reach the reserve boundary")
    expect(h, monitor.mu_allocs > 20, "too few memory-update allocations")
    expect(h, monitor.evictions > 10, "too few evictions")
    expect(h, monitor.last_free_allocs > 0, "no allocation took the last free tracker")
    h.finish()




@cocotb.test()
async def eviction_lookup_behind_held_update(dut):
    """A failed eviction looks its line up again while the update of the way's new line waits."""
    h = await start(dut)
    set_index = 6
    for way in range(16):
        h.preload({1: "UD"}, line_of(set_index, 0x300 + way), way=way)
    h.error_ports.add(1)

    # Hold every filter update for 40 cycles after the miss is issued
    release = h.cycle + 40

    def hold_updates(ready):
        if h.cycle < release:
            ready["upd"] = 0

    h.upd_on_write_error = True
    h.gate_update = hold_updates
    dut._log.info("Miss in a full set of dirty lines of a port that answers Error, updates held")
    new = line_of(set_index, 0x777)
    rd = h.issue(0, READ_SHARED, new)
    await h.wait_for([rd], limit=20000)
    h.error_ports.clear()
    for line in sorted({line for _, _, line, _, _ in h.snoops if line != new}):
        way, entry = h.filter.find(line)
        dut._log.info(f"  victim {line:#x}: way {way}, entry {entry}")
        expect(h, entry is not None and entry["poison"] == 1,
               f"victim {line:#x} lost its dirty data and is not poisoned: {entry}")
    way, entry = h.filter.find(new)
    state = h.cache_state(0, new)
    dut._log.info(f"  new line {new:#x}: way {way}, entry {entry}, port 0 holds it {state}")
    expect(h, state == "I" or (entry is not None and entry["presence"] & 1),
           f"port 0 holds the new line {state} but the filter entry is {entry}")
    h.finish()


@cocotb.test()
async def eviction_done_lookup_behind_held_update(dut):
    """A request for an evicted line looks it up while the update of the way's new line waits."""
    h = await start(dut)
    set_index = 7
    for way in range(16):
        h.preload({1: "UD"}, line_of(set_index, 0x400 + way), way=way)

    # Hold every filter update for 120 cycles after the miss is issued
    release = h.cycle + 120

    def hold_updates(ready):
        if h.cycle < release:
            ready["upd"] = 0

    h.upd_on_write_error = True
    h.gate_update = hold_updates
    dut._log.info("Miss in a full set of dirty lines, updates held")
    new = line_of(set_index, 0x777)
    rd = h.issue(0, READ_SHARED, new)

    # Wait until the victim's dirty data has its B, then give the eviction tracker time to retire
    victim = None
    while victim is None and h.cycle < release:
        await h.cycles(1)
        victim = next((line for _, _, line in h.mem_b_log if line != new), None)
    expect(h, victim is not None, "the victim write had no B before the updates were released")
    if victim is None:
        h.finish()
        return
    await h.cycles(4)
    dut._log.info(f"  victim {victim:#x} written back by cycle {h.cycle}, ReadShared of it from port 2")
    again = h.issue(2, READ_SHARED, victim)
    while again.alloc_cycle is None:
        await h.cycles(1)
    expect(h, h.cycle < release - 20, "the second request started too late to meet the held update")
    await h.wait_for([rd, again], limit=20000)
    for line, port in ((new, 0), (victim, 2)):
        way, entry = h.filter.find(line)
        state = h.cache_state(port, line)
        dut._log.info(f"  line {line:#x}: way {way}, entry {entry}, port {port} holds it {state}")
        expect(h, state == "I" or (entry is not None and entry["presence"] >> port & 1),
               f"port {port} holds {line:#x} {state} but the filter entry is {entry}")
    h.finish()
