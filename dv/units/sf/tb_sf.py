"""Unit testbench of the snoop filter slice."""

import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
from sf_model import (  # noqa: E402
    ENTRY,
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
    plru_touch,
    plru_victim,
)

LATENCY = 3
INIT_BOUND = SETS + 8
ALL_WAYS = (1 << WAYS) - 1


class Lookup:
    def __init__(self, line, lock_mask, trk):
        self.req = {"trk": trk, "line": line, "lock_mask": lock_mask}
        self.set = (line >> 1) & (SETS - 1)
        self.accept = None
        self.words = None
        self.side = None
        self.expect = None
        self.scrub = None
        self.new_degraded = False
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
        while self.lkp_queue or self.upd_queue or self.lkp_cur or self.upd_cur or self.inflight:
            await RisingEdge(self.dut.i_clk)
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
            # Inject errors and present requests for this cycle
            injected = []
            while self.inject_queue:
                way, set_index, bits = self.inject_queue.popleft()
                handle = dut.g_way[way].u_ram.mem[set_index]
                handle.value = int(handle.value) ^ bits
                injected.append((way, set_index, bits))
            if self.lkp_cur is None and self.lkp_queue and self.rng.random() < self.lkp_rate:
                self.lkp_cur = self.lkp_queue.popleft()
            if self.upd_cur is None and self.upd_queue and self.rng.random() < self.upd_rate:
                self.upd_cur = self.upd_queue.popleft()
            dut.i_lkp_valid.value = int(self.lkp_cur is not None)
            dut.i_lkp.value = LKP_REQ.pack(**self.lkp_cur.req) if self.lkp_cur else 0
            dut.i_upd_valid.value = int(self.upd_cur is not None)
            dut.i_upd.value = UPD.pack(**self.upd_cur.req) if self.upd_cur else 0

            await ReadOnly()
            self.step(injected)
            await RisingEdge(dut.i_clk)
            self.cycle += 1

    def step(self, injected):
        dut = self.dut
        t = self.cycle
        model = self.model
        lkp_ready = int(dut.o_lkp_ready.value)
        upd_ready = int(dut.o_upd_ready.value)

        for way, set_index, bits in injected:
            model.words[way][set_index] ^= bits

        # Write of this cycle: a repair goes ahead of a registered update
        repair = self.repairs.pop(t, None)
        if repair is not None and self.upd_pending is not None:
            self.counts["held update"] += 1
        self.check(lkp_ready == int(repair is None and self.upd_pending is None), "o_lkp_ready")
        self.check(
            upd_ready == int(not (repair is not None and self.upd_pending is not None)), "o_upd_ready"
        )

        # Lookup accepted now reads the arrays before this cycle's write
        if self.lkp_cur is not None and lkp_ready:
            item = self.lkp_cur
            item.accept = t
            item.words, item.side = model.snapshot(item.set)
            self.inflight[t] = item
            self.lkp_cur = None

        if repair is not None:
            set_index, scrub, degraded = repair
            if scrub is not None:
                model.write_entry(set_index, scrub[0], scrub[1])
            if degraded:
                model.set_degraded(set_index)
        elif self.upd_pending is not None:
            model.write_update(self.upd_pending.req)
            self.upd_pending.written = t
            self.upd_pending = None

        if self.upd_cur is not None and upd_ready:
            self.check(self.upd_pending is None, "update accepted while one is held")
            self.upd_cur.accept = t
            self.upd_pending = self.upd_cur
            self.taken[t] = self.upd_cur.req["set"]
            self.upd_cur = None

        # Repair decision of the lookup in its third cycle
        item = self.inflight.get(t - 2)
        if item is not None:
            item.expect, item.scrub, item.new_degraded = expect_lookup(item.req, item.words, item.side)
            # An update taken after the read makes the scrub word old
            newer = any(self.taken.get(c) == item.set for c in (t - 2, t - 1))
            scrub = item.scrub if not newer else None
            if item.scrub is not None:
                self.counts["scrub dropped" if newer else "scrub"] += 1
            if item.new_degraded:
                self.counts["degraded write"] += 1
            if scrub is not None or item.new_degraded:
                self.repairs[t + 1] = (item.set, scrub, item.new_degraded)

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
        while len(harness.lkp_queue) + len(harness.upd_queue) > 16:
            await RisingEdge(dut.i_clk)
    await harness.stop()
    stale = sum(item.rsp["stale"] for item in harness.done)
    corrected = sum(item.rsp["ecc_corrected"] for item in harness.done)
    dut._log.info("random: %d lookups, %d stale, %d corrected", len(harness.done), stale, corrected)
    dut._log.info("random: cases hit %s", harness.counts)
    assert len(harness.done) > 1000
    assert all(harness.counts.values()), f"a case was never reached: {harness.counts}"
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
