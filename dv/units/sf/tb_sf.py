"""Unit testbench of the snoop filter slice."""

import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
from sf_model import (  # noqa: E402
    ENTRY,
    Packed,
    LKP_REQ,
    LKP_RSP,
    LRU_W,
    SETS,
    SIDE_DEGRADED,
    SIDE_POISON,
    UPD,
    WAYS,
    SliceModel,
    ecc_decode,
    ecc_encode,
    expect_lookup,
    line_of,
    mask_entry,
    plru_touch,
    plru_victim,
)

LATENCY = 3
INIT_BOUND = SETS + 8
ALL_WAYS = (1 << WAYS) - 1
NUM_ACE = 4

# A walk waits this long for an idle macro cycle before it takes one. Under
# full load the next read then waits at most three repair writes, so a set
# costs at most 19 cycles, and the last write lands three cycles after its read.
WALK_WAIT = 15
WALK_BOUND = SETS * (WALK_WAIT + 4) + 3
DRAIN_BOUND = 100_000

SYN_ECC_CORRECTED = 23
SYN_ECC_UNCORRECTABLE = 24
FLT = Packed(("code", 5), ("port", 3), ("id", 8), ("addr", 40), ("chan", 3))


class Lookup:
    def __init__(self, line, lock_mask, trk):
        self.req = {"trk": trk, "line": line, "lock_mask": lock_mask}
        self.set = (line >> 1) & (SETS - 1)
        self.accept = None
        self.words = None
        self.side = None
        self.expect = None
        self.scrub = None
        self.scrubbed = False
        self.new_degraded = False
        self.uncorr_way = None
        self.rsp = None


class Update:
    def __init__(self, set_index, way, entry, touch):
        self.req = {"set": set_index, "way": way, "entry": ENTRY.pack(**entry), "touch": int(touch)}
        self.accept = None
        self.written = None


class Harness:
    """Drives lookups and updates, and checks every cycle against the model."""

    def __init__(self, dut, seed=1, lkp_rate=1.0, upd_rate=1.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.lkp_rate = lkp_rate
        self.upd_rate = upd_rate
        self.model = SliceModel()
        self.lkp_queue = deque()
        self.upd_queue = deque()
        self.inject_queue = deque()
        self.inflight = {}
        self.repairs = {}
        self.taken = {}
        self.upd_pending = None
        self.cycle = 0
        self.done = []
        self.errors = []
        self.lkp_cur = None
        self.upd_cur = None
        self.trk = 0
        self.running = False
        self.counts = dict.fromkeys(
            ("held update", "scrub", "scrub dropped", "degraded write", "late update"), 0
        )
        self.counts.update(dict.fromkeys(
            ("held scrub dropped", "flag written after read", "walker flag planned",
             "found ahead of the clear", "found for the next clear"), 0))
        self.walk_counts = dict.fromkeys(
            ("idle read", "forced read", "write", "cancelled way", "held repair", "masked lookup"), 0
        )
        self.walk_counts.update(dict.fromkeys(
            ("held set kept", "walker found uncorrectable", "walker scrub", "clear spoiled"), 0))
        self.events = []

        # ECC events: the one due next cycle, and corrected words not yet reported
        self.flt_next = None
        self.owed = 0
        self.set_writes = {}
        self.flag_writes = {}
        self.held_sets = []
        self.spoiled = False
        self.next_set = None
        self.next_spoiled = False

        # Quarantine mask and degraded clear driven by the test
        self.quar = 0
        self.clear_pulse = False
        self.quar_at = {}

        # Walker model: sets left per walk, read pointer, the read being
        # checked and the write it plans
        self.port_left = [0] * NUM_ACE
        self.clear_left = 0
        self.quar_seen = 0
        self.walk_ptr = 0
        self.walk_wait = 0
        self.walk_s1 = None
        self.walk_plan = None
        self.walk_reads = 0

    # Test-facing requests

    def lookup(self, set_index, tag, lock_mask=0):
        self.trk = (self.trk + 1) % 64
        item = Lookup(line_of(set_index, tag, self.rng.randrange(2)), lock_mask, self.trk)
        self.lkp_queue.append(item)
        return item

    def update(self, set_index, way, tag=0, presence=0, owner_unique=0, poison=0, touch=True):
        entry = {"tag": tag, "presence": presence, "owner_unique": owner_unique, "poison": poison}
        item = Update(set_index, way, entry, touch)
        self.upd_queue.append(item)
        return item

    def inject(self, way, set_index, bits):
        """Flip bits of a way word at the start of the next cycle."""
        self.inject_queue.append((way, set_index, bits))

    def walk_wanted(self):
        return any(self.port_left) or self.clear_left > 0

    def walk_busy(self):
        return self.walk_wanted() or self.walk_s1 is not None or self.walk_plan is not None

    def check(self, condition, text):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {text}")
            self.dut._log.error("cycle %d: %s", self.cycle, text)

    # Reset and init

    async def reset(self, junk=0):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_lkp_valid.value = 0
        dut.i_upd_valid.value = 0
        dut.i_lkp.value = 0
        dut.i_upd.value = 0
        dut.i_quar.value = 0
        dut.i_degraded_clear.value = 0
        for n in range(4):
            await RisingEdge(dut.i_clk)
            if n:
                await ReadOnly()
                self.check(not int(dut.o_lkp_rsp_valid.value), "response valid in reset")
                await RisingEdge(dut.i_clk)
        for _ in range(junk):
            way, set_index = self.rng.randrange(WAYS), self.rng.randrange(SETS)
            word = self.rng.getrandbits(39) | 1
            dut.g_way[way].u_ram.mem[set_index].value = word
            dut.u_side.mem[set_index].value = self.rng.getrandbits(32)
        if junk:
            await ReadOnly()
            self.check(self.ram_word(way, set_index) == word, "junk word not written")
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        dut._log.info("reset released, waiting for init")

        # Offer requests during most of init to check that none is taken
        dut.i_lkp_valid.value = 1
        dut.i_upd_valid.value = 1
        cycles = 0
        while True:
            await RisingEdge(dut.i_clk)
            if cycles == SETS - 16:
                dut.i_lkp_valid.value = 0
                dut.i_upd_valid.value = 0
            await ReadOnly()
            cycles += 1
            if int(dut.o_init_done.value):
                break
            self.check(not int(dut.o_lkp_ready.value), "lookup ready before init done")
            self.check(not int(dut.o_lkp_rsp_valid.value), "response valid before init done")
            self.check(not int(dut.o_upd_ready.value), "update ready before init done")
            if cycles > INIT_BOUND:
                self.check(False, "init did not finish")
                break
        await RisingEdge(dut.i_clk)
        dut._log.info("init done after %d cycles", cycles)
        return cycles

    def start(self):
        self.running = True
        cocotb.start_soon(self.loop())

    async def drain(self, extra=8):
        start = self.cycle
        while self.lkp_queue or self.upd_queue or self.lkp_cur or self.upd_cur or self.inflight:
            await RisingEdge(self.dut.i_clk)
            if self.cycle - start > DRAIN_BOUND:
                self.check(False, f"requests not drained after {DRAIN_BOUND} cycles")
                break
        for _ in range(extra):
            await RisingEdge(self.dut.i_clk)

    async def stop(self):
        await self.drain()
        self.running = False
        await RisingEdge(self.dut.i_clk)

    # Cycle loop

    async def loop(self):
        dut = self.dut
        while self.running:
            # Present requests for this cycle
            if self.lkp_cur is None and self.lkp_queue and self.rng.random() < self.lkp_rate:
                self.lkp_cur = self.lkp_queue.popleft()
            if self.upd_cur is None and self.upd_queue and self.rng.random() < self.upd_rate:
                self.upd_cur = self.upd_queue.popleft()
            dut.i_lkp_valid.value = int(self.lkp_cur is not None)
            dut.i_lkp.value = LKP_REQ.pack(**self.lkp_cur.req) if self.lkp_cur else 0
            dut.i_upd_valid.value = int(self.upd_cur is not None)
            dut.i_upd.value = UPD.pack(**self.upd_cur.req) if self.upd_cur else 0
            dut.i_quar.value = self.quar
            self.quar_at[self.cycle] = self.quar
            clear = self.clear_pulse
            self.clear_pulse = False
            dut.i_degraded_clear.value = int(clear)

            # Inject errors between clock edges, so that no array write of the edge overwrites them
            await FallingEdge(dut.i_clk)
            injected = []
            while self.inject_queue:
                way, set_index, bits = self.inject_queue.popleft()
                handle = dut.g_way[way].u_ram.mem[set_index]
                handle.value = int(handle.value) ^ bits
                injected.append((way, set_index, bits))

            await ReadOnly()
            self.step(injected, clear)
            await RisingEdge(dut.i_clk)
            self.cycle += 1

    def step(self, injected, clear=False):
        dut = self.dut
        t = self.cycle
        model = self.model
        quar = self.quar_at[t]
        lkp_ready = int(dut.o_lkp_ready.value)
        upd_ready = int(dut.o_upd_ready.value)
        walk_rd = int(dut.walk_rd.value)
        walk_force = int(dut.walk_rd_force.value)
        walk_wr = int(dut.walk_wr.value)
        walk_ptr, clear_left = self.walk_ptr, self.clear_left

        for way, set_index, bits in injected:
            model.words[way][set_index] ^= bits

        self.check(int(dut.o_walk_busy.value) == int(self.walk_busy()), "o_walk_busy")
        self.check_event()

        # Write of this cycle: walker write, then repair, then a registered update
        self.check(walk_wr == int(self.walk_plan is not None), "walker write exactly when planned")
        repair = self.repairs.pop(t, None)
        pending = repair
        rep_valid = repair is not None
        if repair is not None and walk_wr:
            self.check(t + 1 not in self.repairs, "two repairs held at once")
            set_index, scrub, degraded = repair
            # The walker write has rewritten every corrected way of the set it read
            if self.walk_plan["set"] == set_index and scrub is not None:
                scrub = None
                self.counts["held scrub dropped"] += 1
            self.repairs[t + 1] = (set_index, scrub, degraded)
            self.walk_counts["held repair"] += 1
            repair = None
        upd_blocked = rep_valid or walk_wr or walk_force
        if upd_blocked and self.upd_pending is not None:
            self.counts["held update"] += 1
        self.check(
            lkp_ready == int(not rep_valid and self.upd_pending is None and not walk_wr and not walk_force),
            "o_lkp_ready",
        )
        self.check(upd_ready == int(not (upd_blocked and self.upd_pending is not None)), "o_upd_ready")

        # Lookup accepted now reads the arrays before this cycle's write
        if self.lkp_cur is not None and lkp_ready:
            item = self.lkp_cur
            item.accept = t
            item.words, item.side = model.snapshot(item.set)
            self.inflight[t] = item
            self.lkp_cur = None

        # Walker read: only while a walk runs, in an idle cycle or after the wait
        stage = self.walk_s1
        new_read = None
        if walk_rd:
            self.check(self.walk_wanted(), "walker read with no walk running")
            self.check(int(dut.walk_rd_set.value) == self.walk_ptr, "walker reads the sets in turn")
            if walk_force:
                self.check(self.walk_wait >= WALK_WAIT, "walker forced a read before its wait")
                self.walk_counts["forced read"] += 1
            else:
                self.check(int(dut.i_lkp_valid.value) == 0 and not rep_valid and self.upd_pending is None,
                           "walker read in a cycle that a lookup or write wanted")
                self.walk_counts["idle read"] += 1
            words, side = model.snapshot(self.walk_ptr)
            new_read = {"set": self.walk_ptr, "words": words, "degraded": side >> SIDE_DEGRADED & 1,
                        "clearing": self.clear_left > 0, "last": self.clear_left == 1}
            self.walk_reads += 1
            self.walk_ptr = (self.walk_ptr + 1) % SETS
            self.port_left = [max(0, n - 1) for n in self.port_left]
            self.clear_left = max(0, self.clear_left - 1)
            self.walk_wait = 0
        elif self.walk_wanted():
            self.walk_wait = min(WALK_WAIT, self.walk_wait + 1)

        written = set()
        flag_write = None
        added = 0
        walk_event = None
        if walk_wr:
            plan = self.walk_plan
            set_index = plan["set"]
            for way in plan["ways"]:
                entry = mask_entry(plan["entries"][way], quar)
                model.write_entry(set_index, way, entry)
                model.write_poison_copy(set_index, way, entry)
                written.add((set_index, way))
            written.add((set_index, None))
            if plan["deg"] is not None:
                model.set_degraded(set_index, plan["deg"])
                flag_write = (set_index, plan["deg"])
            added = plan["corrected"]
            if plan["event"] is not None:
                walk_event = {"code": SYN_ECC_UNCORRECTABLE, "id": plan["event"],
                              "addr": set_index << 7}
            self.walk_counts["write"] += 1
            self.walk_plan = None
        elif repair is not None:
            set_index, scrub, degraded = repair
            if scrub is not None:
                entry = mask_entry(scrub[1], quar)
                model.write_entry(set_index, scrub[0], entry)
                model.write_poison_copy(set_index, scrub[0], entry)
                written.add((set_index, scrub[0]))
                added = 1
            if degraded:
                model.set_degraded(set_index)
                flag_write = (set_index, 1)
            written.add((set_index, None))
        elif self.upd_pending is not None and not walk_force:
            model.write_update(self.upd_pending.req, quar)
            written.add((self.upd_pending.req["set"], self.upd_pending.req["way"]))
            self.upd_pending.written = t
            self.upd_pending = None
        self.set_writes[t] = {set_index for set_index, _ in written}
        self.flag_writes[t] = flag_write

        # Walker plan from the words and flag read in the previous cycle
        held_hit = False
        if stage is not None:
            set_index, words, clearing = stage["set"], stage["words"], stage["clearing"]
            ways, entries, corrected, uncorr_ways = [], {}, 0, []
            for way in range(WAYS):
                data, corr, uncorr = ecc_decode(words[way])
                if uncorr:
                    uncorr_ways.append(way)
                    continue
                if (set_index, way) in written:
                    self.walk_counts["cancelled way"] += 1
                    continue
                masked = mask_entry(data, quar)
                if corr or masked != data:
                    ways.append(way)
                    entries[way] = masked
                    corrected += int(corr)
            deg_held = pending is not None and pending[2] and pending[0] == set_index
            deg_new = bool(uncorr_ways) and not (stage["degraded"] or deg_held)
            held_hit = clearing and set_index in self.held_sets
            deg_value = int(bool(uncorr_ways) or held_hit)
            deg = None
            if deg_new or (clearing and not deg_held and (deg_value or not self.spoiled)):
                deg = deg_value
            if held_hit:
                self.walk_counts["held set kept"] += 1
            if deg_new:
                self.walk_counts["walker found uncorrectable"] += 1
            if corrected:
                self.walk_counts["walker scrub"] += 1
            if ways or deg is not None:
                self.walk_plan = {"set": set_index, "ways": ways, "entries": entries, "deg": deg,
                                  "corrected": corrected,
                                  "event": uncorr_ways[0] if deg_new else None}
        self.walk_s1 = new_read
        clear_done = stage is not None and stage["last"] and clear_left == 0 and not clear

        # New walks start at the end of the cycle
        for port in range(NUM_ACE):
            if quar >> port & 1 and not self.quar_seen >> port & 1:
                self.port_left[port] = SETS
        self.quar_seen = quar
        if clear:
            self.clear_left = SETS

        if self.upd_cur is not None and upd_ready:
            self.check(self.upd_pending is None, "update accepted while one is held")
            self.upd_cur.accept = t
            self.upd_pending = self.upd_cur
            self.taken[t] = self.upd_cur.req["set"]
            self.upd_cur = None

        # Repair decision of the lookup in its third cycle
        item = self.inflight.get(t - 2)
        lookup_event = None
        found = None
        found_ahead = False
        if item is not None:
            item.expect, item.scrub, _ = expect_lookup(item.req, item.words, item.side, quar)
            if quar:
                self.walk_counts["masked lookup"] += 1
            # The degraded flag as the last write since the read leaves it
            flag = item.side >> SIDE_DEGRADED & 1
            for cycle in (t - 1, t):
                if self.flag_writes.get(cycle) and self.flag_writes[cycle][0] == item.set:
                    flag = self.flag_writes[cycle][1]
                    self.counts["flag written after read"] += 1
            if self.walk_plan is not None and self.walk_plan["set"] == item.set \
                    and self.walk_plan["deg"] is not None:
                flag = self.walk_plan["deg"]
                self.counts["walker flag planned"] += 1
            uncorr = [w for w in range(WAYS) if ecc_decode(item.words[w])[2]]
            item.expect["degraded"] = int(flag or bool(uncorr))
            item.new_degraded = bool(uncorr) and not flag
            # An update taken after the read, or any write to the set, makes the scrub old
            newer = any(self.taken.get(c) == item.set for c in (t - 2, t - 1)) or any(
                item.set in self.set_writes.get(c, ()) for c in (t - 1, t))
            scrub = item.scrub if not newer else None
            item.scrubbed = scrub is not None
            item.uncorr_way = uncorr[0] if uncorr else None
            if item.scrub is not None:
                self.counts["scrub dropped" if newer else "scrub"] += 1
            if item.new_degraded:
                self.counts["degraded write"] += 1
                lookup_event = {"code": SYN_ECC_UNCORRECTABLE, "id": item.uncorr_way,
                                "addr": item.req["line"] << 6}
            if scrub is not None or item.new_degraded:
                self.repairs[t + 1] = (item.set, scrub, item.new_degraded)
            if uncorr:
                found = item.set
                if clear_left and (item.set - walk_ptr) % SETS < clear_left:
                    found_ahead = True
                    self.counts["found ahead of the clear"] += 1
                else:
                    self.counts["found for the next clear"] += 1

        # Sets noted for the running clear walk (two) and for the next one, and whether each is spoiled
        kept = [s for s in self.held_sets if not (held_hit and s == set_index)]
        if clear:
            notes = list(dict.fromkeys(kept + [s for s in (self.next_set, found) if s is not None]))
            self.spoiled = self.spoiled or self.next_spoiled or len(notes) > 2
            self.held_sets = notes[:2]
            self.next_set, self.next_spoiled = None, False
        else:
            if clear_done:
                self.spoiled = False
            if found_ahead and found not in kept:
                if len(kept) < 2:
                    kept.append(found)
                else:
                    self.spoiled = True
                    self.walk_counts["clear spoiled"] += 1
            self.held_sets = kept
            if found is not None and not found_ahead:
                if self.next_set is None:
                    self.next_set = found
                elif self.next_set != found:
                    self.next_spoiled = True
                    self.walk_counts["clear spoiled"] += 1

        # ECC event of the next cycle: an uncorrectable one, else one corrected word owed
        self.check(lookup_event is None or walk_event is None, "two uncorrectable events at once")
        take = lookup_event is None and walk_event is None and self.owed > 0
        self.owed = min(self.owed + added - int(take), 0xFFFF)
        if lookup_event or walk_event:
            self.flt_next = dict(lookup_event or walk_event, port=0, chan=0)
        elif take:
            self.flt_next = {"code": SYN_ECC_CORRECTED, "id": 0, "addr": 0, "port": 0, "chan": 0}
        else:
            self.flt_next = None

        # Response of the lookup accepted three cycles ago
        rsp_valid = int(dut.o_lkp_rsp_valid.value)
        item = self.inflight.pop(t - LATENCY, None)
        self.check(rsp_valid == int(item is not None), "response valid exactly three cycles after acceptance")
        if item is not None and rsp_valid:
            rsp = LKP_RSP.unpack(int(dut.o_lkp_rsp.value))
            item.rsp = rsp
            expect = dict(item.expect)
            expect["stale"] = int(
                item.expect["ecc_corrected"]
                or any(self.taken.get(c) == item.set for c in range(t - 3, t))
            )
            if self.taken.get(t - 1) == item.set:
                self.counts["late update"] += 1
            for name, value in expect.items():
                self.check(
                    rsp[name] == value,
                    f"lookup trk {item.req['trk']} set {item.set}: {name} {rsp[name]} expected {value}",
                )
            self.done.append(item)
        for old in [c for c in self.taken if c < t - 8]:
            del self.taken[old]
        for table in (self.set_writes, self.flag_writes):
            for old in [c for c in table if c < t - 8]:
                del table[old]
        self.quar_at.pop(t - 8, None)

    def check_event(self):
        """Compare the ECC event output with the one the model chose in the previous cycle."""
        dut = self.dut
        flt_valid = int(dut.o_flt_valid.value)
        want = self.flt_next
        self.check(flt_valid == int(want is not None), f"o_flt_valid {flt_valid}, expected {want}")
        if flt_valid:
            flt = FLT.unpack(int(dut.o_flt.value))
            self.events.append(flt)
            if want is not None:
                self.check(flt == want, f"ECC event {flt}, expected {want}")

    def event_count(self, code):
        return sum(1 for event in self.events if event["code"] == code)

    # Direct array reads

    def ram_word(self, way, set_index):
        return int(self.dut.g_way[way].u_ram.mem[set_index].value)

    def side_word(self, set_index):
        return int(self.dut.u_side.mem[set_index].value)


async def setup(dut, seed=1, junk=0, **rates):
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    harness = Harness(dut, seed=seed, **rates)
    await harness.reset(junk=junk)
    harness.start()
    return harness


def finish(harness):
    assert not harness.errors, f"{len(harness.errors)} mismatches, first: {harness.errors[0]}"


def entry_of(word):
    return ENTRY.unpack(word)


@cocotb.test()
async def test_init(dut):
    """Init clears every way word and side word, and nothing is accepted before."""
    harness = Harness(dut, seed=11)
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    cycles = await harness.reset(junk=400)
    assert SETS <= cycles <= INIT_BOUND, f"init took {cycles} cycles"
    dut._log.info("checking every way word and side word")
    bad = 0
    for way in range(WAYS):
        for set_index in range(SETS):
            if harness.ram_word(way, set_index) != ecc_encode(0):
                bad += 1
    for set_index in range(SETS):
        if harness.side_word(set_index) != 0:
            bad += 1
    assert bad == 0, f"{bad} words not cleared by init"

    # Init done stays high
    for _ in range(20):
        await RisingEdge(dut.i_clk)
        assert int(dut.o_init_done.value) == 1
    finish(harness)


@cocotb.test()
async def test_lookup_hit_miss(dut):
    """Hits return the stored entry and way, misses return the first free way."""
    harness = await setup(dut, seed=12)
    dut._log.info("writing entries into three sets")
    for set_index in (0, 5, SETS - 1):
        for way in range(0, WAYS, 3):
            harness.update(set_index, way, tag=0x100 + way, presence=1 << (way % 4), owner_unique=way & 1)
    await harness.drain()
    checks = []
    for set_index in (0, 5, SETS - 1):
        for way in range(0, WAYS, 3):
            checks.append((harness.lookup(set_index, 0x100 + way), way))
        checks.append((harness.lookup(set_index, 0x3ABCD), None))
    await harness.stop()
    for item, way in checks:
        if way is None:
            assert item.rsp["hit"] == 0 and item.rsp["free_valid"] == 1 and item.rsp["free_way"] == 1
        else:
            assert item.rsp["hit"] == 1 and item.rsp["hit_way"] == way
            assert entry_of(item.rsp["hit_entry"])["tag"] == 0x100 + way
    dut._log.info("%d lookups checked", len(harness.done))
    finish(harness)


@cocotb.test()
async def test_free_way(dut):
    """The free way is the lowest invalid way that is not locked."""
    harness = await setup(dut, seed=13)
    set_index = 77
    for way in (0, 1, 2, 4):
        harness.update(set_index, way, tag=way + 1, presence=2)
    harness.update(set_index, 6, tag=9, poison=1)
    await harness.drain()
    cases = [(0, 3), (1 << 3, 5), ((1 << 3) | (1 << 5), 7), (ALL_WAYS & ~(1 << 15), 15)]
    items = [(harness.lookup(set_index, 0x55, lock_mask=lock), way) for lock, way in cases]
    await harness.stop()
    for item, way in items:
        assert item.rsp["free_valid"] == 1 and item.rsp["free_way"] == way, item.rsp
    dut._log.info("free way choice checked for %d lock masks", len(items))
    finish(harness)


@cocotb.test()
async def test_victim(dut):
    """Victims follow the pseudo-LRU model and skip locked and poisoned ways."""
    harness = await setup(dut, seed=14)
    rng = random.Random(14)
    set_index = 300
    tree = 0
    for way in range(WAYS):
        harness.update(set_index, way, tag=0x200 + way, presence=1, poison=int(way in (3, 9)))
        tree = plru_touch(tree, way)
    for way in rng.sample(range(WAYS), 10):
        harness.update(set_index, way, tag=0x200 + way, presence=1, poison=int(way in (3, 9)))
        tree = plru_touch(tree, way)
    await harness.drain()
    assert harness.side_word(set_index) & ((1 << LRU_W) - 1) == tree, "side LRU differs from the model"

    items = []
    for _ in range(40):
        lock = rng.getrandbits(WAYS) & rng.getrandbits(WAYS)
        items.append((harness.lookup(set_index, 0x999, lock_mask=lock), lock))
    items.append((harness.lookup(set_index, 0x999, lock_mask=ALL_WAYS & ~((1 << 3) | (1 << 9))), None))
    await harness.stop()
    for item, lock in items:
        if lock is None:
            assert item.rsp["no_way"] == 1 and item.rsp["victim_valid"] == 0
            continue
        eligible = ALL_WAYS & ~lock & ~((1 << 3) | (1 << 9))
        victim = plru_victim(tree, eligible)
        assert item.rsp["free_valid"] == 0
        assert item.rsp["victim_valid"] == int(victim is not None)
        if victim is not None:
            assert item.rsp["victim_way"] == victim
            assert victim not in (3, 9) and not lock >> victim & 1
    dut._log.info("victim choice checked for %d lock masks", len(items))
    finish(harness)


@cocotb.test()
async def test_poison_copy(dut):
    """A way whose side-array poison copy is set is never a victim."""
    harness = await setup(dut, seed=15)
    set_index = 512
    for way in range(WAYS):
        harness.update(set_index, way, tag=0x40 + way, presence=4, touch=False)
    await harness.drain()
    tree = 0
    first = plru_victim(tree, ALL_WAYS)
    dut.u_side.mem[set_index].value = harness.side_word(set_index) | (1 << (SIDE_POISON + first))
    harness.model.side[set_index] |= 1 << (SIDE_POISON + first)
    item = harness.lookup(set_index, 0x7777)
    await harness.stop()
    assert item.rsp["victim_valid"] == 1 and item.rsp["victim_way"] != first
    assert item.rsp["victim_way"] == plru_victim(tree, ALL_WAYS & ~(1 << first))
    dut._log.info("poison copy of way %d skipped", first)
    finish(harness)


@cocotb.test()
async def test_stale(dut):
    """Lookups are stale when an update to their set is taken from acceptance to response."""
    harness = await setup(dut, seed=16)
    harness.update(10, 2, tag=5, presence=1)
    await harness.drain()

    dut._log.info("update and lookup of one set in the same cycle")
    same = harness.lookup(10, 5)
    harness.update(10, 2, tag=5, presence=3)
    await harness.drain()
    dut._log.info("update and lookup of different sets in the same cycle")
    other = harness.lookup(11, 5)
    harness.update(10, 2, tag=5, presence=1)
    await harness.drain()
    dut._log.info("updates taken zero to four cycles after a lookup of their set")
    pairs = []
    for delay in range(5):
        item = harness.lookup(10, 5)
        for _ in range(delay):
            await RisingEdge(dut.i_clk)
        pairs.append((item, harness.update(10, 4, tag=6, presence=1 + delay)))
        await harness.drain()
    after = harness.lookup(10, 6)
    await harness.stop()

    assert same.rsp["stale"] == 1
    assert other.rsp["stale"] == 0
    offsets = set()
    for item, late in pairs:
        offset = late.accept - item.accept
        offsets.add(offset)
        dut._log.info("update taken %d cycles after the lookup, stale %d", offset, item.rsp["stale"])
        assert item.rsp["stale"] == int(0 <= offset < LATENCY)
    assert {0, 1, 2, 3} <= offsets, offsets
    assert after.rsp["stale"] == 0 and after.rsp["hit"] == 1 and after.rsp["hit_way"] == 4
    finish(harness)


@cocotb.test()
async def test_side_mask(dut):
    """Two updates to one set in consecutive cycles keep each other's side bits."""
    harness = await setup(dut, seed=17)
    set_index = 1000
    harness.update(set_index, 5, tag=1, presence=1, poison=1, touch=True)
    harness.update(set_index, 12, tag=2, presence=2, poison=1, touch=True)
    await harness.drain()
    pairs = [
        harness.update(set_index, 5, tag=1, presence=1, poison=0, touch=True),
        harness.update(set_index, 7, tag=3, presence=1, poison=0, touch=True),
    ]
    await harness.drain()
    await harness.stop()
    tree = plru_touch(plru_touch(plru_touch(plru_touch(0, 5), 12), 5), 7)
    expect = tree | (1 << (SIDE_POISON + 12))
    side = harness.side_word(set_index)
    dut._log.info("side word %08x, model %08x", side, expect)
    assert [item.accept for item in pairs] == [pairs[0].accept, pairs[0].accept + 1]
    assert side == expect == harness.model.side[set_index]
    finish(harness)


@cocotb.test()
async def test_ecc_single(dut):
    """A single-bit error is corrected, marked stale and scrubbed."""
    harness = await setup(dut, seed=18)
    set_index = 1500
    harness.update(set_index, 9, tag=0x2F0F0, presence=5, owner_unique=1)
    await harness.drain()
    clean = ecc_encode(ENTRY.pack(tag=0x2F0F0, presence=5, owner_unique=1))
    assert harness.ram_word(9, set_index) == clean
    for bit in (0, 13, 27, 28, 34):
        dut._log.info("flipping bit %d of way 9", bit)
        harness.inject(9, set_index, 1 << bit)
        await RisingEdge(dut.i_clk)
        first = harness.lookup(set_index, 0x2F0F0)
        await harness.drain()
        second = harness.lookup(set_index, 0x2F0F0)
        await harness.drain()
        assert first.rsp["ecc_corrected"] == 1 and first.rsp["stale"] == 1
        assert first.rsp["hit"] == 1 and first.rsp["hit_way"] == 9
        assert first.rsp["hit_entry"] == clean & ((1 << 28) - 1)
        assert harness.ram_word(9, set_index) == clean, "corrected word not written back"
        assert second.rsp["ecc_corrected"] == 0 and second.rsp["stale"] == 0

    dut._log.info("update of the corrected way taken with the lookup")
    harness.inject(9, set_index, 1 << 7)
    await RisingEdge(dut.i_clk)
    race = harness.lookup(set_index, 0x2F0F0)
    newer = harness.update(set_index, 9, tag=0x2F0F0, presence=1)
    await harness.stop()
    assert race.accept == newer.accept
    assert race.rsp["ecc_corrected"] == 1 and race.rsp["stale"] == 1
    assert harness.ram_word(9, set_index) == ecc_encode(ENTRY.pack(tag=0x2F0F0, presence=1))
    finish(harness)


@cocotb.test()
async def test_ecc_double(dut):
    """A double-bit error marks the set degraded and frees the way unless it held poison."""
    harness = await setup(dut, seed=19)
    set_index = 1600
    harness.update(set_index, 3, tag=0x1234, presence=1)
    await harness.drain()
    harness.inject(3, set_index, (1 << 4) | (1 << 20))
    await RisingEdge(dut.i_clk)
    first = harness.lookup(set_index, 0x1234)
    await harness.drain()
    second = harness.lookup(set_index, 0x1234)
    await harness.drain()
    assert first.rsp["ecc_uncorrectable"] == 1 and first.rsp["degraded"] == 1 and first.rsp["hit"] == 0
    assert first.rsp["stale"] == 0
    assert harness.side_word(set_index) >> SIDE_DEGRADED & 1
    assert second.rsp["degraded"] == 1 and second.rsp["stale"] == 0
    assert second.rsp["free_valid"] == 1 and second.rsp["free_way"] == 0

    dut._log.info("breaking ways of a full set")
    set_index = 1601
    for way in range(WAYS):
        harness.update(set_index, way, tag=0x500 + way, presence=1, poison=int(way == 6))
    await harness.drain()
    harness.inject(6, set_index, (1 << 1) | (1 << 9))
    await RisingEdge(dut.i_clk)
    poisoned = harness.lookup(set_index, 0x999)
    await harness.drain()
    harness.inject(5, set_index, (1 << 30) | (1 << 12))
    await RisingEdge(dut.i_clk)
    plain = harness.lookup(set_index, 0x999)
    await harness.stop()
    assert poisoned.rsp["free_valid"] == 0 and poisoned.rsp["victim_valid"] == 1
    assert poisoned.rsp["victim_way"] != 6
    assert plain.rsp["free_valid"] == 1 and plain.rsp["free_way"] == 5
    finish(harness)


@cocotb.test()
async def test_random(dut):
    """Random lookups, updates and error injection on a few sets against the model."""
    harness = await setup(dut, seed=20, lkp_rate=0.7, upd_rate=0.4)
    rng = random.Random(20)
    sets = [rng.randrange(SETS) for _ in range(4)]
    # Each way of a set only ever holds tags of its own group, so a tag is never in two ways
    for n in range(3000):
        set_index = rng.choice(sets)
        if rng.random() < 0.5:
            way = rng.randrange(WAYS)
            tag = (way << 3) | rng.randrange(4)
            presence = rng.getrandbits(4) if rng.random() < 0.8 else 0
            harness.update(
                set_index,
                way,
                tag=tag,
                presence=presence,
                owner_unique=rng.randrange(2),
                poison=int(rng.random() < 0.1),
                touch=rng.random() < 0.8,
            )
        else:
            tag = (rng.randrange(WAYS + 4) << 3) | rng.randrange(4)
            lock = rng.getrandbits(WAYS) & rng.getrandbits(WAYS) & rng.getrandbits(WAYS)
            harness.lookup(set_index, tag, lock_mask=lock)
        if rng.random() < 0.01:
            way = rng.randrange(WAYS)
            _, corr, uncorr = ecc_decode(harness.model.words[way][set_index])
            if not corr and not uncorr:
                bits = rng.sample(range(35), rng.choice((1, 1, 2)))
                harness.inject(way, set_index, sum(1 << b for b in bits))
        if n % 500 == 0:
            dut._log.info("random: %d requests queued, %d lookups answered", n, len(harness.done))
        start = harness.cycle
        while len(harness.lkp_queue) + len(harness.upd_queue) > 16:
            await RisingEdge(dut.i_clk)
            assert harness.cycle - start <= DRAIN_BOUND, f"requests not taken for {DRAIN_BOUND} cycles"
    await harness.stop()
    stale = sum(item.rsp["stale"] for item in harness.done)
    corrected = sum(item.rsp["ecc_corrected"] for item in harness.done)
    dut._log.info("random: %d lookups, %d stale, %d corrected", len(harness.done), stale, corrected)
    dut._log.info("random: cases hit %s", harness.counts)
    assert len(harness.done) > 1000
    basic = ("held update", "scrub", "scrub dropped", "degraded write", "late update")
    assert all(harness.counts[name] for name in basic), f"a case was never reached: {harness.counts}"
    finish(harness)


@cocotb.test()
async def test_first_cycle(dut):
    """A lookup and an update held valid through init are taken in the first cycle."""
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_lkp_valid.value = 0
    dut.i_upd_valid.value = 0
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    tag, set_index, way = 0x5A5A5, 33, 6
    dut.i_lkp_valid.value = 1
    dut.i_lkp.value = LKP_REQ.pack(trk=9, line=line_of(set_index, tag), lock_mask=0)
    dut.i_upd_valid.value = 1
    dut.i_upd.value = UPD.pack(set=set_index, way=way, entry=ENTRY.pack(tag=tag, presence=2), touch=1)
    cycle = 0
    while True:
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        cycle += 1
        if int(dut.o_init_done.value):
            break
        assert not int(dut.o_lkp_ready.value) and not int(dut.o_upd_ready.value)
        assert cycle <= INIT_BOUND, "init did not finish"
    dut._log.info("init done at cycle %d, lookup and update offered", cycle)
    assert int(dut.o_lkp_ready.value) and int(dut.o_upd_ready.value)
    await RisingEdge(dut.i_clk)
    dut.i_lkp_valid.value = 0
    dut.i_upd_valid.value = 0
    for _ in range(LATENCY - 1):
        await ReadOnly()
        assert not int(dut.o_lkp_rsp_valid.value)
        await RisingEdge(dut.i_clk)
    await ReadOnly()
    assert int(dut.o_lkp_rsp_valid.value)
    rsp = LKP_RSP.unpack(int(dut.o_lkp_rsp.value))
    dut._log.info("first response: %s", rsp)
    assert rsp["trk"] == 9 and rsp["hit"] == 0 and rsp["stale"] == 1
    assert rsp["free_valid"] == 1 and rsp["free_way"] == 0
    word = int(dut.g_way[way].u_ram.mem[set_index].value)
    assert word == ecc_encode(ENTRY.pack(tag=tag, presence=2))
    side = int(dut.u_side.mem[set_index].value)
    assert side == plru_touch(0, way)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset under traffic drops lookups in flight and clears the arrays again."""
    harness = await setup(dut, seed=21, lkp_rate=0.8, upd_rate=0.5)
    rng = random.Random(21)
    for _ in range(200):
        set_index = rng.randrange(4)
        if rng.random() < 0.5:
            way = rng.randrange(WAYS)
            harness.update(set_index, way, tag=way << 3, presence=1 + rng.randrange(15))
        else:
            harness.lookup(set_index, rng.randrange(WAYS) << 3)
    for _ in range(150):
        await RisingEdge(dut.i_clk)
    dut._log.info("reset with %d lookups in flight", len(harness.inflight))
    assert harness.inflight, "no lookup in flight at reset"
    harness.running = False
    await RisingEdge(dut.i_clk)
    finish(harness)

    fresh = Harness(dut, seed=22)
    await fresh.reset()
    fresh.start()
    items = [fresh.lookup(set_index, way << 3) for set_index in range(4) for way in range(WAYS)]
    await fresh.stop()
    assert all(item.rsp["hit"] == 0 and item.rsp["free_way"] == 0 for item in items)
    dut._log.info("%d lookups after reset all miss", len(items))
    finish(fresh)


async def wait_walk(harness, limit):
    """Wait for the walker to finish and return the cycles it took from now."""
    dut = harness.dut
    start = harness.cycle
    await RisingEdge(dut.i_clk)
    while harness.walk_busy():
        await RisingEdge(dut.i_clk)
        if harness.cycle - start > limit + 100:
            harness.check(False, f"walk not finished after {harness.cycle - start} cycles")
            break
    return harness.cycle - start


def check_arrays(harness, walked=0, sets=None):
    """Compare every way word and side word with the model, and check that no
    entry names a walked port."""
    dut = harness.dut
    bad = 0
    for set_index in sets if sets is not None else range(SETS):
        for way in range(WAYS):
            word = harness.ram_word(way, set_index)
            if word != harness.model.words[way][set_index]:
                bad += 1
                if bad <= 5:
                    dut._log.error("set %d way %d: %010x, model %010x", set_index, way, word,
                                   harness.model.words[way][set_index])
            data, _, uncorr = ecc_decode(word)
            entry = entry_of(data)
            if not uncorr and entry["presence"] & walked:
                bad += 1
                dut._log.error("set %d way %d still names a walked port: %s", set_index, way, entry)
        if harness.side_word(set_index) != harness.model.side[set_index]:
            bad += 1
            if bad <= 5:
                dut._log.error("set %d side %08x, model %08x", set_index, harness.side_word(set_index),
                               harness.model.side[set_index])
    return bad


def fill_sets(harness, rng, sets, ports=0xF):
    """Write entries of every kind into the given sets, each way with its own tag group."""
    for set_index in sets:
        for way in range(WAYS):
            presence = rng.getrandbits(4) & ports
            owner = 0
            if rng.random() < 0.4:
                presence = 1 << rng.randrange(4)
                owner = 1
            harness.update(set_index, way, tag=(way << 3) | rng.randrange(4), presence=presence,
                           owner_unique=owner, poison=int(rng.random() < 0.1), touch=rng.random() < 0.5)


@cocotb.test()
async def test_quarantine_mask(dut):
    """Lookups and entry writes see a quarantined port removed, owner-unique copies poisoned."""
    harness = await setup(dut, seed=30)
    rng = random.Random(30)
    set_index = 400
    harness.update(set_index, 0, tag=0x10, presence=0b0010, owner_unique=1)
    harness.update(set_index, 1, tag=0x11, presence=0b0010)
    harness.update(set_index, 2, tag=0x12, presence=0b0110)
    harness.update(set_index, 3, tag=0x13, presence=0b0100, owner_unique=1)
    fill_sets(harness, rng, (401, 402, 1800))
    await harness.drain()

    dut._log.info("quarantining port 1")
    harness.quar = 0b0010
    await RisingEdge(dut.i_clk)
    owner = harness.lookup(set_index, 0x10)
    alone = harness.lookup(set_index, 0x11)
    shared = harness.lookup(set_index, 0x12)
    other = harness.lookup(set_index, 0x13)
    written = harness.update(set_index, 5, tag=0x15, presence=0b0011, owner_unique=0)
    unique = harness.update(set_index, 6, tag=0x16, presence=0b0010, owner_unique=1)
    await harness.drain()
    after = [harness.lookup(set_index, tag) for tag in (0x15, 0x16)]
    for _ in range(300):
        set_pick = rng.choice((400, 401, 402, 1800))
        harness.lookup(set_pick, (rng.randrange(WAYS) << 3) | rng.randrange(4),
                       lock_mask=rng.getrandbits(WAYS) & rng.getrandbits(WAYS))
    cycles = await wait_walk(harness, WALK_BOUND)
    await harness.drain()
    dut._log.info("walk of port 1 took %d cycles, %s", cycles, harness.walk_counts)

    hit_owner = entry_of(owner.rsp["hit_entry"])
    assert owner.rsp["hit"] == 1 and hit_owner["poison"] == 1 and hit_owner["presence"] == 0, owner.rsp
    assert hit_owner["owner_unique"] == 0
    assert alone.rsp["hit"] == 0 and alone.rsp["free_valid"] == 1 and alone.rsp["free_way"] == 1, alone.rsp
    assert shared.rsp["hit"] == 1 and entry_of(shared.rsp["hit_entry"])["presence"] == 0b0100
    assert other.rsp["hit"] == 1 and entry_of(other.rsp["hit_entry"]) == entry_of(
        ENTRY.pack(tag=0x13, presence=0b0100, owner_unique=1))
    assert written.written is not None and unique.written is not None
    assert entry_of(ecc_decode(harness.ram_word(5, set_index))[0])["presence"] == 0b0001
    stored = entry_of(ecc_decode(harness.ram_word(6, set_index))[0])
    assert stored["poison"] == 1 and stored["presence"] == 0 and stored["owner_unique"] == 0
    assert harness.side_word(set_index) >> (SIDE_POISON + 6) & 1, "poison copy of a masked write"
    assert after[1].rsp["hit"] == 1 and entry_of(after[1].rsp["hit_entry"])["poison"] == 1
    assert cycles <= WALK_BOUND

    dut._log.info("checking the walked arrays")
    bad = check_arrays(harness, walked=0b0010)
    assert bad == 0, f"{bad} words differ after the walk"
    assert harness.side_word(set_index) >> (SIDE_POISON + 0) & 1, "poison copy of a walked way"

    dut._log.info("lifting the mask leaves the walked entries as they are")
    harness.quar = 0
    lifted = [harness.lookup(set_index, tag) for tag in (0x10, 0x11, 0x12)]
    await harness.stop()
    assert lifted[0].rsp["hit"] == 1 and entry_of(lifted[0].rsp["hit_entry"])["poison"] == 1
    assert lifted[1].rsp["hit"] == 0
    assert entry_of(lifted[2].rsp["hit_entry"])["presence"] == 0b0100
    assert not int(dut.o_walk_busy.value)
    finish(harness)


@cocotb.test()
async def test_walk_under_load(dut):
    """A walk under a lookup every cycle and steady updates ends within its bound."""
    harness = await setup(dut, seed=31, lkp_rate=1.0, upd_rate=1.0)
    rng = random.Random(31)
    sets = rng.sample(range(SETS), 24)
    fill_sets(harness, rng, sets)
    await harness.drain()

    async def producer():
        while harness.running:
            while len(harness.lkp_queue) < 8:
                harness.lookup(rng.choice(sets), (rng.randrange(WAYS) << 3) | rng.randrange(4),
                               lock_mask=rng.getrandbits(WAYS) & rng.getrandbits(WAYS))
            if len(harness.upd_queue) < 2 and rng.random() < 0.15:
                way = rng.randrange(WAYS)
                owner = int(rng.random() < 0.3)
                presence = 1 << rng.randrange(4) if owner else rng.getrandbits(4)
                harness.update(rng.choice(sets), way, tag=(way << 3) | rng.randrange(4),
                               presence=presence, owner_unique=owner)
            if rng.random() < 0.002:
                way, set_index = rng.randrange(WAYS), rng.choice(sets)
                _, corr, uncorr = ecc_decode(harness.model.words[way][set_index])
                if not corr and not uncorr:
                    harness.inject(way, set_index, 1 << rng.randrange(35))
            await RisingEdge(dut.i_clk)

    feeder = cocotb.start_soon(producer())
    for _ in range(50):
        await RisingEdge(dut.i_clk)
    done_before = len(harness.done)
    start = harness.cycle
    dut._log.info("quarantining port 2 under full lookup load")
    harness.quar = 0b0100
    cycles = await wait_walk(harness, WALK_BOUND)
    answered = len(harness.done) - done_before
    dut._log.info("walk took %d cycles (bound %d), %d lookups answered meanwhile, %s",
                  cycles, WALK_BOUND, answered, harness.walk_counts)
    feeder.cancel()
    await harness.stop()
    assert harness.walk_reads >= SETS
    assert cycles <= WALK_BOUND, f"walk took {cycles} cycles, bound {WALK_BOUND}"
    assert harness.walk_counts["forced read"] > SETS // 2, "load did not force the walker"
    assert answered > 0.75 * (harness.cycle - start - 200), "lookups stalled by the walk"
    bad = check_arrays(harness, walked=0b0100)
    assert bad == 0, f"{bad} words differ after the walk"
    finish(harness)


@cocotb.test()
async def test_second_quarantine(dut):
    """A port quarantined during another port's walk starts its own walk at once and wraps."""
    harness = await setup(dut, seed=32, lkp_rate=0.5, upd_rate=0.5)
    rng = random.Random(32)
    early, late = 5, 1900
    fill_sets(harness, rng, (early, late, 700))
    harness.update(early, 0, tag=0x0, presence=0b1000, owner_unique=1)
    harness.update(early, 1, tag=0x8, presence=0b1001)
    await harness.drain()
    harness.quar = 0b0001
    start = harness.cycle
    while harness.walk_reads < 600:
        await RisingEdge(dut.i_clk)
        assert harness.cycle - start <= WALK_BOUND, "the walker made fewer than 600 reads in a walk's bound"
    first_reads = harness.walk_reads
    harness.quar = 0b1001
    dut._log.info("port 3 quarantined after %d walker reads", first_reads)
    joined = harness.walk_reads
    cycles = await wait_walk(harness, 2 * WALK_BOUND)
    await harness.stop()
    dut._log.info("walks ended after %d more cycles and %d reads", cycles, harness.walk_reads - joined)
    assert harness.walk_reads - joined >= SETS, "second walk ended before it had seen every set"
    assert harness.walk_reads - joined <= SETS + 2, "walk ran on past the second port"
    bad = check_arrays(harness, walked=0b1001)
    assert bad == 0, f"{bad} words differ after the walks"
    owner = entry_of(ecc_decode(harness.ram_word(0, early))[0])
    assert owner["poison"] == 1 and owner["presence"] == 0, owner
    assert entry_of(ecc_decode(harness.ram_word(1, early))[0])["presence"] == 0
    finish(harness)


@cocotb.test()
async def test_lost_poison_and_degraded_clear(dut):
    """lost_poison reports a broken poisoned way, and a clear keeps only sets with broken words."""
    harness = await setup(dut, seed=33)
    kept, fixed, plain = 900, 901, 902
    for set_index in (kept, fixed, plain):
        for way in range(4):
            harness.update(set_index, way, tag=0x40 + way, presence=1, poison=int(way == 2))
    await harness.drain()
    assert not int(dut.o_degraded.value)

    dut._log.info("breaking the poisoned way of two sets and a clean way of a third")
    harness.inject(2, kept, (1 << 3) | (1 << 17))
    harness.inject(2, fixed, (1 << 5) | (1 << 22))
    harness.inject(1, plain, (1 << 0) | (1 << 30))
    await RisingEdge(dut.i_clk)
    first = {s: harness.lookup(s, 0x999) for s in (kept, fixed, plain)}
    await harness.drain()
    for set_index, item in first.items():
        assert item.rsp["degraded"] == 1 and item.rsp["ecc_uncorrectable"] == 1
        assert item.rsp["lost_poison"] == int(set_index != plain), (set_index, item.rsp)
        assert item.rsp["free_valid"] == 1
        assert item.rsp["free_way"] == (1 if set_index == plain else 4)
    codes = [event["code"] for event in harness.events]
    assert codes.count(SYN_ECC_UNCORRECTABLE) == 3, harness.events
    assert int(dut.o_degraded.value)

    dut._log.info("rewriting the broken ways of two sets, then clearing")
    harness.update(fixed, 2, tag=0x42, presence=1, poison=1)
    harness.update(plain, 1, tag=0x41, presence=1)
    await harness.drain()
    harness.clear_pulse = True
    cycles = await wait_walk(harness, WALK_BOUND)
    await harness.drain()
    dut._log.info("clear walk took %d cycles", cycles)
    # Three sets were found broken before the walk, so it holds one and clears no flag
    for set_index in (kept, fixed, plain):
        assert flag_of(harness, set_index), f"set {set_index} cleared by a walk that three finds spoiled"
    assert int(dut.o_degraded.value)

    dut._log.info("clearing again with no new find")
    harness.clear_pulse = True
    await wait_walk(harness, WALK_BOUND)
    await harness.drain()
    for set_index in (kept, fixed, plain):
        side = harness.side_word(set_index)
        assert side >> SIDE_DEGRADED & 1 == int(set_index == kept), (set_index, hex(side))
    assert int(dut.o_degraded.value), "a set with a broken word must keep the slice degraded"
    again = harness.lookup(kept, 0x999)
    await harness.drain()
    assert again.rsp["degraded"] == 1 and again.rsp["lost_poison"] == 1

    dut._log.info("rewriting the last broken way; the next clear keeps the set that the lookup found")
    harness.update(kept, 2, tag=0x42, presence=1, poison=1)
    await harness.drain()
    harness.clear_pulse = True
    await wait_walk(harness, WALK_BOUND)
    await harness.drain()
    assert flag_of(harness, kept), "a clear walk cleared a set found broken since the previous walk"
    assert int(dut.o_degraded.value)
    harness.clear_pulse = True
    await wait_walk(harness, WALK_BOUND)
    await harness.drain()
    assert not int(dut.o_degraded.value)
    assert not harness.model.any_degraded()
    final = harness.lookup(kept, 0x42)
    await harness.stop()
    assert final.rsp["degraded"] == 0 and final.rsp["lost_poison"] == 0 and final.rsp["hit"] == 1
    bad = check_arrays(harness)
    assert bad == 0, f"{bad} words differ after the clear"
    finish(harness)


@cocotb.test()
async def test_walk_races(dut):
    """Updates, repairs and lookups aimed at the sets the walker is reading."""
    harness = await setup(dut, seed=34, lkp_rate=1.0, upd_rate=0.4)
    rng = random.Random(34)
    harness.quar = 0b0001
    harness.clear_pulse = True
    injected = 0
    while harness.walk_busy() or harness.cycle < 50:
        near = [(harness.walk_ptr + d) % SETS for d in (0, 1, 2)]
        if not harness.upd_queue and rng.random() < 0.3:
            set_index = rng.choice(near)
            way = rng.randrange(WAYS)
            owner = int(rng.random() < 0.4)
            presence = 1 << rng.randrange(4) if owner else rng.getrandbits(4)
            harness.update(set_index, way, tag=(way << 3) | rng.randrange(4), presence=presence,
                           owner_unique=owner, poison=int(rng.random() < 0.1))
        if len(harness.lkp_queue) < 2:
            harness.lookup(rng.choice(near), (rng.randrange(WAYS) << 3) | rng.randrange(4))
        if rng.random() < 0.05:
            set_index, way = rng.choice(near), rng.randrange(WAYS)
            _, corr, uncorr = ecc_decode(harness.model.words[way][set_index])
            if not corr and not uncorr:
                bits = rng.sample(range(35), rng.choice((1, 1, 1, 2)))
                harness.inject(way, set_index, sum(1 << b for b in bits))
                injected += 1
        await RisingEdge(dut.i_clk)
        if harness.cycle > 4 * WALK_BOUND:
            harness.check(False, "walks did not end")
            break
    await harness.stop()
    dut._log.info("races: %d errors injected, walker %s, filter %s", injected, harness.walk_counts,
                  harness.counts)
    assert harness.walk_counts["cancelled way"] > 0, "no update landed between a walker read and write"
    assert harness.walk_counts["held repair"] > 0, "no repair was held by a walker write"
    bad = check_arrays(harness, walked=0b0001)
    assert bad == 0, f"{bad} words differ after the walk"
    assert int(dut.o_degraded.value) == int(harness.model.any_degraded())
    finish(harness)


def flag_of(harness, set_index):
    return harness.side_word(set_index) >> SIDE_DEGRADED & 1


@cocotb.test()
async def test_walker_ecc_events(dut):
    """A walk counts the corrected words it writes back and the uncorrectable words it finds."""
    harness = await setup(dut, seed=40)
    rng = random.Random(40)
    sets = (300, 301, 1200)
    fill_sets(harness, rng, sets, ports=0b0111)
    await harness.drain()
    dut._log.info("flipping one bit in five ways and two bits in one way")
    singles = [(2, 300), (9, 300), (15, 300), (0, 301), (7, 1200)]
    for way, set_index in singles:
        harness.inject(way, set_index, 1 << rng.randrange(35))
    harness.inject(4, 1200, (1 << 3) | (1 << 21))
    await RisingEdge(dut.i_clk)
    await RisingEdge(dut.i_clk)
    assert not flag_of(harness, 1200)

    dut._log.info("quarantining port 3, which no entry names, so the walk only scrubs")
    harness.quar = 0b1000
    cycles = await wait_walk(harness, WALK_BOUND)
    await harness.drain()
    corrected = harness.event_count(SYN_ECC_CORRECTED)
    uncorrectable = [e for e in harness.events if e["code"] == SYN_ECC_UNCORRECTABLE]
    dut._log.info("walk took %d cycles: %d corrected events, uncorrectable events %s", cycles,
                  corrected, uncorrectable)
    assert corrected == len(singles), f"{corrected} corrected events for {len(singles)} words"
    assert len(uncorrectable) == 1, uncorrectable
    assert uncorrectable[0]["id"] == 4 and uncorrectable[0]["addr"] == 1200 << 7
    assert flag_of(harness, 1200), "the walker left the broken set not degraded"
    assert int(dut.o_degraded.value)
    for way, set_index in singles:
        assert ecc_decode(harness.ram_word(way, set_index))[1:] == (False, False), (way, set_index)

    dut._log.info("a lookup of the broken set finds it degraded and counts nothing more")
    item = harness.lookup(1200, 0x999)
    await harness.stop()
    assert item.rsp["degraded"] == 1 and item.rsp["ecc_uncorrectable"] == 1
    assert harness.event_count(SYN_ECC_UNCORRECTABLE) == 1
    assert check_arrays(harness) == 0
    finish(harness)


@cocotb.test()
async def test_two_lookups_one_error(dut):
    """Lookups of one set in flight together count each error they both find once."""
    harness = await setup(dut, seed=41)
    for set_index in (610, 611):
        for way in range(6):
            harness.update(set_index, way, tag=0x80 + way, presence=1)
    await harness.drain()

    dut._log.info("two bits of way 3 flipped, then lookups in back-to-back cycles")
    harness.inject(3, 610, (1 << 2) | (1 << 30))
    await RisingEdge(dut.i_clk)
    pair = [harness.lookup(610, 0x999), harness.lookup(610, 0x998)]
    await harness.drain()
    assert pair[1].accept == pair[0].accept + 1, [item.accept for item in pair]
    assert all(item.rsp["ecc_uncorrectable"] == 1 and item.rsp["degraded"] == 1 for item in pair)
    uncorrectable = harness.event_count(SYN_ECC_UNCORRECTABLE)
    dut._log.info("uncorrectable events: %d", uncorrectable)
    assert uncorrectable == 1, f"{uncorrectable} events for one broken word"

    dut._log.info("one bit of way 1 flipped, then lookups in back-to-back cycles")
    harness.inject(1, 611, 1 << 9)
    await RisingEdge(dut.i_clk)
    pair = [harness.lookup(611, 0x81), harness.lookup(611, 0x81)]
    await harness.stop()
    assert pair[1].accept == pair[0].accept + 1, [item.accept for item in pair]
    assert all(item.rsp["ecc_corrected"] == 1 for item in pair)
    corrected = harness.event_count(SYN_ECC_CORRECTED)
    dut._log.info("corrected events: %d", corrected)
    assert corrected == 1, f"{corrected} events for one corrected word"
    assert ecc_decode(harness.ram_word(1, 611))[1] is False, "corrected word not written back"
    finish(harness)


@cocotb.test()
async def test_both_errors_one_lookup(dut):
    """A lookup that finds a corrected and an uncorrectable word counts both."""
    harness = await setup(dut, seed=42)
    set_index = 1700
    for way in range(8):
        harness.update(set_index, way, tag=0x60 + way, presence=2)
    await harness.drain()
    harness.inject(2, set_index, 1 << 11)
    harness.inject(5, set_index, (1 << 0) | (1 << 25))
    await RisingEdge(dut.i_clk)
    item = harness.lookup(set_index, 0x62)
    await harness.stop()
    assert item.rsp["ecc_corrected"] == 1 and item.rsp["ecc_uncorrectable"] == 1
    assert item.rsp["hit"] == 1 and item.rsp["hit_way"] == 2
    codes = [event["code"] for event in harness.events]
    dut._log.info("events: %s", codes)
    assert codes.count(SYN_ECC_UNCORRECTABLE) == 1 and codes.count(SYN_ECC_CORRECTED) == 1, codes
    assert ecc_decode(harness.ram_word(2, set_index))[1] is False, "corrected word not written back"
    finish(harness)


@cocotb.test()
async def test_clear_error_ahead(dut):
    """A word that breaks ahead of a clear walk keeps its set degraded after the way is rewritten."""
    harness = await setup(dut, seed=43)
    rng = random.Random(43)

    async def break_and_rewrite(set_index, way):
        """Break a way, let a lookup find it, then write the way again."""
        harness.inject(way, set_index, (1 << 6) | (1 << 19))
        await RisingEdge(dut.i_clk)
        item = harness.lookup(set_index, 0x999)
        await harness.drain()
        assert item.rsp["ecc_uncorrectable"] == 1 and item.rsp["degraded"] == 1
        harness.update(set_index, way, tag=0x90 + way, presence=1)
        await harness.drain()
        assert ecc_decode(harness.ram_word(way, set_index))[2] is False
        dut._log.info("  set %d: way %d broken, found and written again, walker at set %d",
                      set_index, way, harness.walk_ptr)

    dut._log.info("degrading a set, then repairing its way before the flush")
    old = (harness.walk_ptr + 1500) % SETS
    fill_sets(harness, rng, (old,))
    await harness.drain()
    await break_and_rewrite(old, 3)
    assert flag_of(harness, old)

    dut._log.info("clear walk; the degraded set breaks again ahead of the walker")
    harness.clear_pulse = True
    await RisingEdge(dut.i_clk)
    await RisingEdge(dut.i_clk)
    await break_and_rewrite(old, 8)
    await wait_walk(harness, WALK_BOUND)
    await harness.drain()
    assert flag_of(harness, old), "the clear walk cleared a set that broke ahead of it"
    assert int(dut.o_degraded.value), "the slice reads clean with a degraded set"

    dut._log.info("clear walk; two sets that were not degraded break ahead of the walker")
    first = (harness.walk_ptr + 1000) % SETS
    second = (harness.walk_ptr + 1400) % SETS
    fill_sets(harness, rng, (first, second))
    await harness.drain()
    harness.clear_pulse = True
    await RisingEdge(dut.i_clk)
    await RisingEdge(dut.i_clk)
    await break_and_rewrite(first, 1)
    await break_and_rewrite(second, 12)
    await wait_walk(harness, WALK_BOUND)
    await harness.drain()
    dut._log.info("  flags after the walk: %d %d %d, spoiled walks %d", flag_of(harness, old),
                  flag_of(harness, first), flag_of(harness, second),
                  harness.walk_counts["clear spoiled"])
    assert flag_of(harness, first) and flag_of(harness, second), "a set that broke was cleared"
    assert int(dut.o_degraded.value)

    dut._log.info("a clear walk with no new error clears every set")
    harness.clear_pulse = True
    await wait_walk(harness, WALK_BOUND)
    await harness.stop()
    assert not int(dut.o_degraded.value)
    assert not harness.model.any_degraded()
    assert check_arrays(harness) == 0
    finish(harness)


@cocotb.test()
async def test_clear_restart(dut):
    """A second clear during a walk keeps both noted sets, and a third find spoils the new walk."""
    harness = await setup(dut, seed=47)
    rng = random.Random(47)

    async def break_and_rewrite(set_index, way):
        """Break a way, let a lookup find it, then write the way again."""
        harness.inject(way, set_index, (1 << 4) | (1 << 21))
        await RisingEdge(dut.i_clk)
        item = harness.lookup(set_index, 0x999)
        await harness.drain()
        assert item.rsp["ecc_uncorrectable"] == 1 and item.rsp["degraded"] == 1
        harness.update(set_index, way, tag=0xA0 + way, presence=2)
        await harness.drain()
        assert ecc_decode(harness.ram_word(way, set_index))[2] is False
        dut._log.info("  set %d: way %d broken, found and written again, walker at set %d",
                      set_index, way, harness.walk_ptr)

    async def clear_and_wait():
        harness.clear_pulse = True
        await wait_walk(harness, WALK_BOUND)
        await harness.drain()

    dut._log.info("degrading a set, which the first clear keeps because a lookup found it")
    old = (harness.walk_ptr + 300) % SETS
    fill_sets(harness, rng, (old,))
    await harness.drain()
    await break_and_rewrite(old, 5)
    await clear_and_wait()
    assert flag_of(harness, old), "a clear walk cleared a set found broken before it"

    dut._log.info("clear walk; one set breaks ahead of the walker and one behind it")
    harness.clear_pulse = True
    await RisingEdge(dut.i_clk)
    await RisingEdge(dut.i_clk)
    ahead = (harness.walk_ptr + 1500) % SETS
    behind = (harness.walk_ptr - 200) % SETS
    fill_sets(harness, rng, (ahead, behind))
    await harness.drain()
    await break_and_rewrite(ahead, 2)
    await break_and_rewrite(behind, 9)
    dut._log.info("second clear restarts the walk before it reaches set %d", ahead)
    await clear_and_wait()
    assert flag_of(harness, ahead), "the restarted walk cleared the set noted for the running walk"
    assert flag_of(harness, behind), "the restarted walk cleared the set noted for the next walk"
    assert not flag_of(harness, old), "the restarted walk kept a set that no note holds, so it was spoiled"
    assert int(dut.o_degraded.value)

    dut._log.info("degrading another set; the next clear keeps it and clears the two noted sets")
    spare = (harness.walk_ptr + 1900) % SETS
    fill_sets(harness, rng, (spare,))
    await harness.drain()
    await break_and_rewrite(spare, 11)
    await clear_and_wait()
    assert flag_of(harness, spare)
    assert not flag_of(harness, ahead) and not flag_of(harness, behind)

    dut._log.info("clear walk; two sets break, the walk restarts, and a third set breaks ahead of it")
    harness.clear_pulse = True
    await RisingEdge(dut.i_clk)
    await RisingEdge(dut.i_clk)
    first = (harness.walk_ptr + 1000) % SETS
    second = (harness.walk_ptr - 300) % SETS
    third = (harness.walk_ptr + 1200) % SETS
    fill_sets(harness, rng, (first, second, third))
    await harness.drain()
    await break_and_rewrite(first, 1)
    await break_and_rewrite(second, 13)
    harness.clear_pulse = True
    await RisingEdge(dut.i_clk)
    await RisingEdge(dut.i_clk)
    await break_and_rewrite(third, 7)
    await wait_walk(harness, WALK_BOUND)
    await harness.drain()
    for set_index in (first, second, third):
        assert flag_of(harness, set_index), f"set {set_index} found broken was cleared"
    assert flag_of(harness, spare), "a walk spoiled by a third find cleared a flag"
    assert harness.walk_counts["clear spoiled"] >= 1

    dut._log.info("a clear walk with no new find clears every set")
    harness.clear_pulse = True
    await wait_walk(harness, WALK_BOUND)
    await harness.stop()
    assert not int(dut.o_degraded.value)
    assert not harness.model.any_degraded()
    assert check_arrays(harness) == 0
    finish(harness)


@cocotb.test()
async def test_clear_window(dut):
    """A set found broken before a clear, or behind its walker, stays degraded through that walk."""
    harness = await setup(dut, seed=47)
    rng = random.Random(47)

    async def break_and_rewrite(set_index, way):
        """Break a way, let a lookup find it, then write the way again."""
        harness.inject(way, set_index, (1 << 4) | (1 << 21))
        await RisingEdge(dut.i_clk)
        item = harness.lookup(set_index, 0x999)
        await harness.drain()
        assert item.rsp["ecc_uncorrectable"] == 1 and item.rsp["degraded"] == 1
        harness.update(set_index, way, tag=0xA0 + way, presence=2)
        await harness.drain()
        assert ecc_decode(harness.ram_word(way, set_index))[2] is False

    dut._log.info("a set breaks and its way is written again before the clear")
    before = (harness.walk_ptr + 700) % SETS
    fill_sets(harness, rng, (before,))
    await harness.drain()
    await break_and_rewrite(before, 5)
    harness.clear_pulse = True
    await wait_walk(harness, WALK_BOUND)
    await harness.drain()
    assert flag_of(harness, before), "the clear walk cleared a set found broken before it started"
    assert int(dut.o_degraded.value)

    dut._log.info("a set breaks behind the walker of the next clear")
    behind = harness.walk_ptr
    fill_sets(harness, rng, (behind,))
    await harness.drain()
    harness.clear_pulse = True
    while harness.walk_ptr == behind or (harness.walk_ptr - behind) % SETS < 8:
        await RisingEdge(dut.i_clk)
    await break_and_rewrite(behind, 2)
    await wait_walk(harness, WALK_BOUND)
    await harness.drain()
    assert not flag_of(harness, before), "a clear with no find left the earlier set degraded"
    assert flag_of(harness, behind), "the set found behind the walker lost its flag"
    assert int(dut.o_degraded.value)

    dut._log.info("the next clear keeps the set found behind the last walker")
    harness.clear_pulse = True
    await wait_walk(harness, WALK_BOUND)
    await harness.drain()
    assert flag_of(harness, behind), "a clear walk cleared a set found after the previous walk passed it"

    dut._log.info("a clear with no find since the last one clears every set")
    harness.clear_pulse = True
    await wait_walk(harness, WALK_BOUND)
    await harness.stop()
    assert not int(dut.o_degraded.value)
    assert not harness.model.any_degraded()
    assert check_arrays(harness) == 0
    assert harness.counts["found for the next clear"] > 0
    finish(harness)
