"""Top-level stress tests of the tracker windows"""

import collections
import contextlib
import os
import random
import re
import sys
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV / "model"))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from ace_cache import DIRTY, SnoopPolicy  # noqa: E402
from ace_defs import LINE_BYTES, RESP_OKAY, Snoop, Txn, line_address, line_of, slice_of, tag_of  # noqa: E402
from tb_top import FULL_STRB, ZciTest  # noqa: E402
from tb_top_review import QUOTA_RESET, REG_QUOTA, TrackerWatch, field  # noqa: E402
from zci_env import RAM_LATENCY, now  # noqa: E402

SEED_VARIABLE = "ZCI_STRESS_SEED"
PROGRESS_CYCLES = 2000
STALL_CYCLES = 4000
HISTORY_ENTRIES = 30

# The reference model tries every order of at most three open unique writes of a line
UNIQUE_WRITES_PER_LINE = 3

# Normal trackers of a slice, the 64 less the memory-update and eviction reserves
NORMAL_TRACKERS = 56

LOADS = (Txn.READ_SHARED, Txn.READ_SHARED, Txn.READ_CLEAN, Txn.READ_NOT_SHARED_DIRTY)
ACE_MAINTENANCE = (Txn.CLEAN_SHARED, Txn.CLEAN_INVALID, Txn.MAKE_INVALID)
LITE_MAINTENANCE = (Txn.CLEAN_SHARED, Txn.CLEAN_INVALID)

# Requests whose own snoop is CleanInvalid, so that such a snoop is not a back-invalidation
CLEAN_INVALID_REQUESTS = {Txn.CLEAN_UNIQUE.value, Txn.CLEAN_INVALID.value, Txn.WRITE_UNIQUE.value}


class TxnLog:
    """Every transaction that finished at the ports, with its issue and end cycles."""

    def __init__(self, env):
        self.entries = []
        for master in env.masters:
            self.wrap_ace(master)
        for lite in env.lite:
            self.wrap_lite(lite)

    def add(self, start, end, port, kind, addr, result):
        self.entries.append((start, end, port, kind, line_of(addr), result))

    def wrap_ace(self, master):
        read, write = master.read, master.write

        async def logged_read(addr, txn, *args, **kwargs):
            op = await read(addr, txn, *args, **kwargs)
            if not op.flushed:
                self.add(op.t_issue, op.t_last, master.port, txn.value, addr, f"RRESP 0x{op.rresp:x}")
            return op

        async def logged_write(addr, txn, *args, **kwargs):
            op = await write(addr, txn, *args, **kwargs)
            if not op.flushed:
                self.add(op.t_issue, op.t_b, master.port, txn.value, addr, f"BRESP {op.bresp}")
            return op
        master.read, master.write = logged_read, logged_write

    def wrap_lite(self, lite):
        read, write, raw_read = lite.read, lite.write, lite.raw_read

        async def logged_read(addr, length, txn=Txn.READ_ONCE, *args, **kwargs):
            resp, data, start, end = await read(addr, length, txn, *args, **kwargs)
            self.add(start, end, lite.port, txn.value, addr, f"RRESP {resp}")
            return resp, data, start, end

        async def logged_write(addr, data, txn=Txn.WRITE_NO_SNOOP, *args, **kwargs):
            resp, start, end = await write(addr, data, txn, *args, **kwargs)
            self.add(start, end, lite.port, txn.value, addr, f"BRESP {resp}")
            return resp, start, end

        async def logged_raw_read(addr, txn, *args, **kwargs):
            beats, start, end = await raw_read(addr, txn, *args, **kwargs)
            self.add(start, end, lite.port, txn.value, addr, f"RRESP {[hex(beat[1]) for beat in beats]}")
            return beats, start, end
        lite.read, lite.write, lite.raw_read = logged_read, logged_write, logged_raw_read

    def kinds(self):
        return collections.Counter(entry[3] for entry in self.entries)

    def peak_overlap(self, line):
        """Most transactions of one line open at once."""
        edges = []
        for start, end, _, _, key, _ in self.entries:
            if key == line:
                edges += [(start, 1), (end + 1, -1)]
        peak = count = 0
        for _, step in sorted(edges):
            count += step
            peak = max(peak, count)
        return peak

    def spans(self, kinds):
        """Issue and end cycles of the given types, per line."""
        result = collections.defaultdict(list)
        for start, end, _, kind, key, _ in self.entries:
            if kind in kinds:
                result[key].append((start, end))
        return result


class LineSlots:
    """At most a few holders per line at once."""

    def __init__(self, clock, count):
        self.clock = clock
        self.count = count
        self.used = collections.Counter()

    @contextlib.asynccontextmanager
    async def take(self, addr):
        key = line_of(addr)
        while self.used[key] >= self.count:
            await RisingEdge(self.clock)
        self.used[key] += 1
        try:
            yield
        finally:
            self.used[key] -= 1


def delay_picker(rng, choices, tally, name):
    """A delay drawn per use, counted as zero or not in tally."""
    def pick():
        value = rng.choice(choices)
        tally[f"{name} {'zero' if value == 0 else 'delayed'}"] += 1
        return value
    return pick


class StressTest(ZciTest):
    """Workers issue back to back on a few lines while the watchers report progress, stalls and failures."""

    timeout_us = 40000
    lifetime = 8000

    def build_phase(self):
        self.seed = int(os.environ.get(SEED_VARIABLE, str(self.seed)), 0)
        super().build_phase()
        self.logger.info(f"seed {self.seed}")

    async def body(self):
        env = self.env
        self.txns = TxnLog(env)
        self.unique_slots = LineSlots(env.dut.clk, UNIQUE_WRITES_PER_LINE)
        self.counts = collections.Counter()
        self.lines_used = set()
        self.stop = False
        self.finished = False
        self.target = 0
        self.deadline = 0
        env.scoreboard.lifetime_limit = self.lifetime
        for master in self.masters:
            master.ack_before_reuse = True
        watchers = [cocotb.start_soon(self.watch_progress()), cocotb.start_soon(self.watch_errors())]
        await self.stress()
        self.finished = True
        for watcher in watchers:
            watcher.cancel()
        self.log(f"seed {self.seed}: {len(self.txns.entries)} transactions retired by cycle {now()}, by type "
                 f"{dict(sorted(self.txns.kinds().items()))}")
        self.log(f"operations {dict(sorted(self.counts.items()))}")

    async def stress(self):
        raise NotImplementedError

    # Rounds of workers
    async def run_round(self, name, steps, transactions, cycles):
        """Run every step back to back until the round has retired its transactions or used its cycles."""
        self.stop = False
        self.target = len(self.txns.entries) + transactions
        self.deadline = now() + cycles
        first = len(self.txns.entries)
        start = now()
        self.log(f"{name}: {len(steps)} workers from cycle {start} until {transactions} more transactions "
                 f"retire or cycle {self.deadline}")
        tasks = [cocotb.start_soon(self.worker(step)) for step in steps]
        for task in tasks:
            await task
        self.log(f"{name}: {len(self.txns.entries) - first} transactions retired in {now() - start} cycles")

    async def worker(self, step):
        while not self.stop:
            await step()

    def open_count(self):
        return sum(len(master.outstanding()) for master in self.masters) + sum(len(lite.open) for lite in self.env.lite)

    async def watch_progress(self):
        """Report progress, end a round at its target and fail when nothing retires for STALL_CYCLES."""
        env = self.env
        last_count, last_change = 0, now()
        next_report = now() + PROGRESS_CYCLES
        while True:
            await ClockCycles(env.dut.clk, 100)
            count = len(self.txns.entries)
            if count != last_count:
                last_count, last_change = count, now()
            elif now() - last_change > STALL_CYCLES and self.open_count():
                env.scoreboard.error(f"seed {self.seed}: no transaction retired from cycle {last_change} to "
                                     f"{now()} with {self.open_count()} open")
                env.dump_open()
                await env.dump_log()
                raise AssertionError(env.ref.errors[-1])
            if not self.stop and (count >= self.target or now() >= self.deadline):
                self.stop = True
            if now() >= next_report:
                next_report += PROGRESS_CYCLES
                self.log(f"cycle {now()}: {count} transactions retired, {self.open_count()} open, "
                         f"{len(env.ref.errors)} errors")

    async def watch_errors(self):
        """Print the history of the lines named by the first failure, then end the traffic."""
        env = self.env
        while not env.ref.errors:
            await ClockCycles(env.dut.clk, 16)
        first = env.ref.errors[0]
        cycle = now()

        # Wait a little, so that the failing transaction is in the log
        await ClockCycles(env.dut.clk, 8)
        self.logger.error(f"seed {self.seed}: first failure near cycle {cycle}: {first}")
        lines = {line_of(int(text, 16)) for text in re.findall(r"0x([0-9a-f]+)", first)} & self.lines_used
        for line in sorted(lines):
            self.history(line)
        env.dump_open()
        self.stop = True

    def history(self, line):
        events = [(start, f"{start:>7} {end:>7}  port {port} {kind} {result}")
                  for start, end, port, kind, key, result in self.txns.entries if key == line]
        for master in self.masters:
            events += [(record.t_ac, f"{record.t_ac:>7}          M{master.port} snooped {record.snoop.name} "
                        f"CRRESP 0x{record.crresp:02x} {record.old_state.value} to {record.new_state.value}"
                        f"{' write-pending' if record.write_pending else ''}")
                       for record in master.snoops if record.addr == line]
        self.logger.error(f"last {HISTORY_ENTRIES} events of line 0x{line:x} (issue, end, port, type, result):")
        for _, text in sorted(events)[-HISTORY_ENTRIES:]:
            self.logger.error(f"  {text}")

    # Operations
    def shared_steps(self, lines, ace_workers, lite_workers, ace_weights, lite_weights):
        """Return workers on the shared lines, ACE masters first, each with a generator of its own."""
        steps = []
        for master in self.masters:
            for _ in range(ace_workers):
                worker_rng = random.Random(self.rng.random())
                steps.append(lambda m=master, r=worker_rng: self.ace_op(m, lines, r, ace_weights))
        for lite in self.env.lite:
            for _ in range(lite_workers):
                worker_rng = random.Random(self.rng.random())
                steps.append(lambda p=lite, r=worker_rng: self.lite_op(p, lines, [], r, lite_weights))
        return steps

    def use(self, lines):
        self.lines_used.update(line_of(addr) for addr in lines)
        return list(lines)

    async def ace_op(self, master, lines, rng, weights):
        addr = rng.choice(lines)
        kind = rng.choices(list(weights), list(weights.values()))[0]
        if kind == "load":
            await master.load(addr, rng.choice(LOADS))
        elif kind == "store":
            offset = rng.randrange(LINE_BYTES)
            await master.store(addr + offset, rng.randbytes(rng.randint(1, LINE_BYTES - offset)))
        elif kind == "line store":
            await master.store(addr, rng.randbytes(LINE_BYTES))
        elif kind == "clean":
            await master.clean(addr)
        elif kind == "evict":
            await master.evict(addr)
        elif kind == "read once":
            await self.ace_read_once(master, addr)
        elif kind == "write unique":
            txn = rng.choice([Txn.WRITE_UNIQUE, Txn.WRITE_LINE_UNIQUE])
            offset, length = (0, LINE_BYTES) if txn == Txn.WRITE_LINE_UNIQUE else \
                rng.choice([(0, LINE_BYTES), (16, 16), (4, 40)])
            async with self.unique_slots.take(addr):
                await master.write_unique(addr, txn, rng.randbytes(LINE_BYTES), strb=((1 << length) - 1) << offset,
                                          strict=False)
        elif kind == "maintenance":
            txn = rng.choice(ACE_MAINTENANCE)
            op = await master.maintain(addr, txn, strict=False)
            if op is not None and not op.flushed:
                self.expect(op.resp == RESP_OKAY, f"M{master.port} {txn.value} 0x{addr:x} RRESP 0x{op.rresp:x} "
                            f"at cycle {op.t_last}")
        self.counts[f"ACE {kind}"] += 1

    async def ace_read_once(self, master, addr):
        key = line_of(addr)
        async with master.line(key):
            if master.cache.holds(key):
                return
            op = await master.read(key, Txn.READ_ONCE)
        if op.flushed:
            return
        data = op.line_data()
        self.expect(op.resp == RESP_OKAY and self.env.ref.read_window(key, data, op.t_issue, op.t_last),
                    f"M{master.port} ReadOnce 0x{key:x} issued at cycle {op.t_issue}, ended at {op.t_last}: RRESP "
                    f"0x{op.rresp:x}, {self.env.ref.describe(key, data)}")

    async def lite_op(self, lite, lines, private, rng, weights):
        env = self.env
        kind = rng.choices(list(weights), list(weights.values()))[0]
        if kind == "read once":
            addr = rng.choice(lines)
            offset = rng.choice([0, 16, 32, 48])
            size = rng.choice([16, LINE_BYTES - offset])
            resp, data, start, end = await lite.read(addr + offset, size, Txn.READ_ONCE)
            if resp is not None:
                self.expect(resp == RESP_OKAY and env.ref.read_window(addr + offset, data, start, end),
                            f"port {lite.port} ReadOnce 0x{addr + offset:x} of {size} bytes from cycle {start} to "
                            f"{end}: RRESP {resp}, {env.ref.describe(addr + offset, data)}")
        elif kind == "write unique":
            addr = rng.choice(lines)
            txn = rng.choice([Txn.WRITE_UNIQUE, Txn.WRITE_LINE_UNIQUE])
            offset, length = (0, LINE_BYTES) if txn == Txn.WRITE_LINE_UNIQUE else \
                rng.choice([(0, LINE_BYTES), (16, 32), (8, 8)])
            payload = rng.randbytes(length)
            line = bytes(offset) + payload + bytes(LINE_BYTES - offset - length)
            async with self.unique_slots.take(addr):
                write = env.ref.begin_unique_write(lite.port, addr, txn, line, ((1 << length) - 1) << offset, now())
                resp, _, end = await lite.write(addr + offset, payload, txn)
                if resp is not None:
                    self.expect(resp == RESP_OKAY, f"port {lite.port} {txn.value} 0x{addr:x} BRESP {resp} at {end}")
                    env.ref.end_unique_write(addr, write, resp, end, strict=False)
        elif kind == "maintenance":
            addr = rng.choice(lines)
            txn = rng.choice(LITE_MAINTENANCE)
            beats, _, end = await lite.raw_read(addr, txn)
            if beats:
                self.expect(len(beats) == 1 and beats[0][1] & 3 == RESP_OKAY,
                            f"port {lite.port} {txn.value} 0x{addr:x} ended at cycle {end} with beats {beats}")
                env.ref.maintenance(lite.port, addr, txn, beats[0][1] & 3, end, strict=False)
        elif kind == "read no snoop":
            addr = rng.choice(private)
            resp, data, start, end = await lite.read(addr, LINE_BYTES, Txn.READ_NO_SNOOP)
            if resp is not None:
                self.expect(resp == RESP_OKAY and env.ref.read_window(addr, data, start, end),
                            f"port {lite.port} ReadNoSnoop 0x{addr:x} from cycle {start} to {end}: RRESP {resp}, "
                            f"{env.ref.describe(addr, data)}")
        elif kind == "write no snoop":
            addr = rng.choice(private)
            payload = rng.randbytes(LINE_BYTES)
            resp, start, end = await lite.write(addr, payload)
            if resp is not None:
                self.expect(resp == RESP_OKAY, f"port {lite.port} WriteNoSnoop 0x{addr:x} BRESP {resp} at {end}")
                env.ref.lite_write(addr, payload, FULL_STRB, start, end)
        self.counts[f"ACE-Lite {kind}"] += 1

    # Setup
    def ready_delays(self, busy_ports=0.25, busy_memory=0.2, agents=None):
        """Random ready and valid delays on every channel of the given agents and both memory ports."""
        for agent in agents if agents is not None else self.env.ace + self.env.lite:
            agent.backpressure(self.rng, busy=busy_ports)
        if busy_memory:
            self.env.mem.backpressure(self.rng, busy=busy_memory)

    def snoop_delays(self, master, cr_choices=(0, 0, 1, 3, 12), cd_choices=(0, 0, 2, 7)):
        rng = random.Random(self.rng.random())
        master.cr_delay = delay_picker(rng, cr_choices, self.counts, "CR")
        master.cd_delay = delay_picker(rng, cd_choices, self.counts, "CD")
        master.rack_delay = lambda: rng.choice([0, 0, 1, 5, 20])
        master.wack_delay = lambda: rng.choice([0, 1, 9])

    def back_invalidations(self):
        """CleanInvalid snoops that no CleanUnique, CleanInvalid or WriteUnique of their line was open for."""
        spans = self.txns.spans(CLEAN_INVALID_REQUESTS)
        return [record for master in self.masters for record in master.snoops
                if record.snoop == Snoop.CLEAN_INVALID
                and not any(start <= record.t_ac <= end for start, end in spans.get(record.addr, ()))]


# Same-line contention
@pyuvm.test()
class SameLineStressTest(StressTest):
    """All eight ports on one to four lines with every request type and random delays on every channel."""

    seed = 101
    cache_lines = 2

    async def stress(self):
        env = self.env
        self.ready_delays()
        for master in self.masters:
            master.cache.policy = SnoopPolicy(keep_on_share=0.6, pass_dirty=0.5, clean_data=0.5)
            master.wrap_fills = 0.5
            master.clean_unique = 0.6
            master.make_unique = 0.6
            self.snoop_delays(master)
        ace_weights = {"load": 3, "store": 2.5, "line store": 1.5, "clean": 1, "evict": 1.5, "read once": 0.5,
                       "write unique": 0.5, "maintenance": 0.5}
        lite_weights = {"read once": 4, "write unique": 2, "maintenance": 1}

        # Use one line, then two of one set, then four over both slices, each for its transactions or cycles
        rounds = (
            ("one line", [line_address(0, 0x0C3, 0x210)], 150, 3500),
            ("two lines of one set", [line_address(1, 0x1D4, 0x220 + t) for t in range(2)], 300, 4000),
            ("four lines in both slices", [line_address(s, 0x0E5 + t % 2, 0x230 + t) for s in range(2)
                                           for t in range(2)], 700, 6000),
        )
        for name, lines, transactions, cycles in rounds:
            lines = self.use(lines)
            steps = self.shared_steps(lines, 2, 3, ace_weights, lite_weights)
            await self.run_round(name, steps, transactions, cycles)
            peaks = {f"0x{line:x}": self.txns.peak_overlap(line) for line in lines}
            self.log(f"{name}: most transactions of a line open at once {peaks}")
            self.expect(max(peaks.values()) >= 6, f"{name}: at most {max(peaks.values())} transactions of a line "
                        f"were open at once, so the round did not contend")
            await env.check_quiescent(lines)
        upgrades = [record for master in self.masters for record in master.upgrades]
        lost = sum(1 for record in upgrades if record.txn == Txn.CLEAN_UNIQUE and not record.won)
        self.log(f"{len(upgrades)} CleanUnique and MakeUnique, {lost} CleanUnique lost and reissued as ReadUnique")
        for kind in (Txn.CLEAN_UNIQUE, Txn.MAKE_UNIQUE, Txn.WRITE_BACK, Txn.EVICT, Txn.READ_UNIQUE):
            self.expect(self.txns.kinds()[kind.value] > 0, f"no {kind.value} was issued")


# Set conflicts
@pyuvm.test()
class SetConflictStressTest(StressTest):
    """The four ACE ports on 24 lines of one filter set in each slice, so back-invalidations meet lookups."""

    seed = 202
    cache_lines = 48
    transactions = 1500
    cycles = 8000
    waves = 20

    async def stress(self):
        env = self.env
        rng = self.rng
        self.ready_delays(busy_ports=0.2, busy_memory=0.15)
        for master in self.masters:
            master.cache.policy = SnoopPolicy(keep_on_share=0.8, pass_dirty=0.3, clean_data=0.3)
            master.clean_unique = 0.3
            master.make_unique = 0.5
            self.snoop_delays(master)
        lines = self.use([line_address(s, (0x155, 0x2AA)[s], 0x300 + 5 * t) for s in range(2) for t in range(24)])
        ace_weights = {"load": 3, "store": 3, "line store": 1, "clean": 0.5, "evict": 0.7}
        lite_weights = {"read once": 3, "write unique": 1}
        steps = self.shared_steps(lines, 4, 1, ace_weights, lite_weights)
        await self.run_round("set conflicts", steps, self.transactions, self.cycles)
        await env.check_quiescent(lines)

        # Send waves of misses to new lines of the same sets, so lookups race for free ways and victims
        start = now()
        wave_weights = {"load": 2, "store": 2, "line store": 1}
        for wave in range(self.waves):
            fresh = self.use([line_address(s, (0x155, 0x2AA)[s], 0x800 + 12 * wave + t) for s in range(2)
                              for t in range(12)])
            tasks = [cocotb.start_soon(self.ace_op(master, [addr], random.Random(rng.random()), wave_weights))
                     for master in self.masters for addr in rng.sample(fresh, 6)]
            for task in tasks:
                await task
        self.log(f"{self.waves} waves of misses done in {now() - start} cycles")

        # Require back-invalidations of dirty victims
        back = self.back_invalidations()
        dirty = [record for record in back if record.old_state in DIRTY]
        per_slice = collections.Counter(slice_of(record.addr) for record in back)
        self.log(f"{len(back)} back-invalidation snoops, {len(dirty)} of them to a dirty victim, per slice "
                 f"{dict(sorted(per_slice.items()))}")
        for slice_index in range(2):
            self.expect(per_slice[slice_index] >= 50, f"only {per_slice[slice_index]} back-invalidation snoops in "
                        f"slice {slice_index}")
        self.expect(len(dirty) >= 20, f"only {len(dirty)} back-invalidations of a dirty victim")


# Allocation pressure
PRESSURE_TAG = 0xA00
PRESSURE_PHASES = (("QUOTA 32", QUOTA_RESET, 1500), ("QUOTA 7", 7, 1200), ("QUOTA 8", 8, 1200),
                   ("QUOTA 2", 2, 1000), ("QUOTA 1", 1, 2000), ("QUOTA toggled", None, 1500),
                   ("QUOTA 32 again", QUOTA_RESET, 600))
TOGGLED_QUOTAS = (1, 2, 3, 7, 8, 16)


@pyuvm.test()
class AllocationPressureTest(StressTest):
    """Non-snooping streams from all eight ports fill slice 0 while WriteBacks and evictions use the reserves."""

    seed = 303
    mem_latency = 150
    cache_lines = 32
    lite_workers = 24
    ace_workers = 8
    lifetime = 12000

    def owner(self, addr):
        if addr is None:
            return None
        port = tag_of(addr) - PRESSURE_TAG
        return port if 0 <= port < 8 else None

    def private_lines(self, port, worker):
        """Two lines of the worker alone, in slice 0 except for every eighth worker."""
        slice_index = int(worker % 8 == 7)
        return self.use([line_address(slice_index, 0x040 + 2 * worker + k, PRESSURE_TAG + port) for k in range(2)])

    async def ace_no_snoop(self, master, lines, rng, watch):
        """ReadNoSnoop or WriteNoSnoop of a full line from an ACE port, checked like the ACE-Lite ones."""
        env = self.env
        addr = rng.choice(lines)
        async with master.line(addr):
            watch.requested[addr] = now()
            if rng.random() < 0.6:
                op = await master.read(addr, Txn.READ_NO_SNOOP)
                if not op.flushed:
                    data = op.line_data()
                    self.expect(op.resp == RESP_OKAY and env.ref.read_window(addr, data, op.t_issue, op.t_last),
                                f"M{master.port} ReadNoSnoop 0x{addr:x} from cycle {op.t_issue} to {op.t_last}: "
                                f"RRESP 0x{op.rresp:x}, {env.ref.describe(addr, data)}")
                self.counts["ACE read no snoop"] += 1
            else:
                payload = rng.randbytes(LINE_BYTES)
                start = now()
                op = await master.write(addr, Txn.WRITE_NO_SNOOP, payload)
                if not op.flushed:
                    self.expect(op.bresp == RESP_OKAY, f"M{master.port} WriteNoSnoop 0x{addr:x} BRESP {op.bresp} at "
                                f"cycle {op.t_b}")
                    env.ref.lite_write(addr, payload, FULL_STRB, start, op.t_b)
                self.counts["ACE write no snoop"] += 1

    async def toggle_quota(self, watch, rng, cycles):
        """Write a new QUOTA every 20 to 200 cycles."""
        end = now() + cycles
        writes = 0
        while now() < end:
            value = rng.choice(TOGGLED_QUOTAS)
            await self.env.regs.write(REG_QUOTA, value)
            watch.set_quota(value)
            writes += 1
            await ClockCycles(self.env.dut.clk, rng.randint(20, 200))
        self.log(f"QUOTA written {writes} times with values of {TOGGLED_QUOTAS}")

    async def watch_occupancy(self, watch, mu_lines, conflict):
        """Tracker indices of slice 0 at the memory port, after every edge.

        Normal requests and memory-update writes take the lowest free tracker and evictions the highest, so a
        memory read from tracker n, which only a normal tracker sends, was allocated while every tracker below
        n was busy, and a memory-update write from tracker 56 or above took one that no normal request could
        have had. An eviction's index says nothing about the reserve, so an eviction write is counted only
        while a read of tracker 55 or above is open.
        """
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            key = watch.phase
            reads = [index for index in watch.reads[0] if index is not None]
            self.busy[key] = max(self.busy[key], len(set(reads) | set(watch.writes[0])))
            top = max(reads, default=0)
            self.highest[key] = max(self.highest[key], top)
            saturated = top >= NORMAL_TRACKERS - 1
            if saturated:
                self.full[key] += 1

            # Sort the memory writes of slice 0 into memory-update writes and evictions
            if int(dut.mem_awvalid.value) & int(dut.mem_awready.value) & 1:
                line = field(dut.mem_awaddr, 0, 40)
                index = field(dut.mem_awid, 0, 6)
                if line in mu_lines and index is not None and index >= NORMAL_TRACKERS:
                    self.reserved[(key, "memory-update")] += 1
                elif line in conflict and index is not None and index >= NORMAL_TRACKERS + 4 and saturated:
                    self.reserved[(key, "eviction")] += 1

    async def stress(self):
        env = self.env
        rng = self.rng
        watch = TrackerWatch(env.dut, self.owner)
        self.ready_delays(busy_ports=0.1, busy_memory=0.0)
        for master in self.masters:
            master.cache.policy = SnoopPolicy(keep_on_share=0.7, pass_dirty=0.3, clean_data=0.3)
            self.snoop_delays(master)
        shared = self.use([line_address(0, 0x0F0 + t, 0x240 + t) for t in range(4)])
        conflict = self.use([line_address(0, 0x3C1, 0x400 + 3 * t) for t in range(32)])

        # Fill every way of the conflict set with dirty lines first, so that later misses need a dirty victim
        tasks = [cocotb.start_soon(self.masters[index % 4].store(addr, rng.randbytes(LINE_BYTES)))
                 for index, addr in enumerate(conflict[:16])]
        for task in tasks:
            await task
        self.log(f"conflict set filled with 16 dirty lines by cycle {now()}")

        # Stream non-snooping lines of one worker alone from every ACE-Lite port
        steps = []
        mu_lines = set()
        lite_weights = {"read no snoop": 6, "write no snoop": 3, "read once": 1}
        for lite in env.lite:
            for worker in range(self.lite_workers):
                worker_rng = random.Random(rng.random())
                own = self.private_lines(lite.port, worker)
                steps.append(lambda p=lite, r=worker_rng, lines=own: self.lite_op(p, shared, lines, r, lite_weights))

        # Stream from the ACE ports too, write back own lines and make dirty victims in one set of slice 0
        for master in self.masters:
            for worker in range(self.ace_workers):
                worker_rng = random.Random(rng.random())
                own = self.private_lines(master.port, worker)
                steps.append(lambda m=master, r=worker_rng, lines=own: self.ace_no_snoop(m, lines, r, watch))
            own = self.use([line_address(0, 0x080 + 4 * k + master.port, 0x250 + master.port) for k in range(8)])
            mu_lines.update(own)
            for _ in range(2):
                worker_rng = random.Random(rng.random())
                steps.append(lambda m=master, r=worker_rng, lines=own: self.ace_op(
                    m, lines, r, {"store": 2, "line store": 1, "evict": 2, "clean": 1}))
            for _ in range(2):
                worker_rng = random.Random(rng.random())
                steps.append(lambda m=master, r=worker_rng: self.ace_op(
                    m, conflict, r, {"load": 2, "store": 3, "evict": 1}))

        # Step QUOTA while the workers run
        self.busy, self.highest, self.full, self.reserved = (collections.Counter() for _ in range(4))
        sampler = cocotb.start_soon(self.watch_occupancy(watch, mu_lines, set(conflict)))
        total = sum(cycles for _, _, cycles in PRESSURE_PHASES)
        traffic = cocotb.start_soon(self.run_round("allocation pressure", steps, 10**6, total + 100))
        spans = {}
        for name, value, cycles in PRESSURE_PHASES:
            watch.phase = name
            start = now()
            done = len(self.txns.entries)
            if value is None:
                await self.toggle_quota(watch, random.Random(rng.random()), cycles)
            else:
                await env.regs.write(REG_QUOTA, value)
                watch.set_quota(value)
                await ClockCycles(env.dut.clk, cycles)
            spans[name] = (start, now())
            self.log(f"{name}: {len(self.txns.entries) - done} transactions retired; in slice 0 at most "
                     f"{self.busy[name]} trackers with a memory request open, highest read tracker "
                     f"{self.highest[name]}, {self.full[name]} cycles with a read of tracker {NORMAL_TRACKERS - 1} or "
                     f"above open, {self.reserved[(name, 'memory-update')]} memory-update writes from tracker "
                     f"{NORMAL_TRACKERS} or above and {self.reserved[(name, 'eviction')]} eviction writes in those "
                     f"cycles")
        self.stop = True
        await traffic
        sampler.cancel()
        watch.task.cancel()

        # Check the quota of every port on its own lines
        self.log(f"memory requests checked against each QUOTA {dict(sorted(watch.checked.items()))}")
        self.expect(not watch.violations, f"{len(watch.violations)} memory requests found their port above QUOTA "
                    f"in the slice, as (cycle, port handshake, port, slice, trackers, QUOTA, kind, line): "
                    f"{watch.violations[:12]}")
        for value in (1, 2, 7, 8):
            self.expect(watch.checked.get(value, 0) >= 20, f"only {watch.checked.get(value, 0)} memory requests were "
                        f"checked against QUOTA {value}")

        # Require a full slice, memory-update writes above the normal trackers and evictions while full
        for name in ("QUOTA 32", "QUOTA 8"):
            self.expect(self.full[name] > 0, f"no read of tracker {NORMAL_TRACKERS - 1} or above in slice 0 with "
                        f"{name}, so the normal trackers were never all busy")
        used = sum(self.reserved[(name, "memory-update")] for name in ("QUOTA 32", "QUOTA 8"))
        self.expect(used > 0, f"no memory-update write from tracker {NORMAL_TRACKERS} or above in slice 0 with "
                    f"QUOTA 32 or 8")
        used = sum(self.reserved[(name, "eviction")] for name in ("QUOTA 32", "QUOTA 8"))
        self.expect(used > 0, f"no eviction write in slice 0 while a read of tracker {NORMAL_TRACKERS - 1} or above "
                    f"was open, with QUOTA 32 or 8")
        start, end = spans["QUOTA 32"]
        write_backs = [entry for entry in self.txns.entries
                       if entry[3] == Txn.WRITE_BACK.value and start <= entry[0] <= end]
        back = [record for record in self.back_invalidations() if start <= record.t_ac <= end]
        self.log(f"QUOTA 32: {len(write_backs)} WriteBacks and {len(back)} back-invalidations issued")
        self.expect(write_backs and back, "no WriteBack or no back-invalidation while slice 0 was saturated")


# Snoop answers racing lookups
@pyuvm.test()
class SnoopRaceStressTest(StressTest):
    """Two ACE ports answer snoops at once and two answer at random, so snoop results race same-line lookups."""

    seed = 404
    cache_lines = 3
    lifetime = 12000
    transactions = 800
    cycles = 12000

    async def stress(self):
        env = self.env
        rng = self.rng
        fast, slow = self.masters[:2], self.masters[2:]

        # Leave the fast ports without any delay and slow the others at random
        self.ready_delays(busy_ports=0.2, busy_memory=0.1, agents=env.ace[2:] + env.lite)
        for master in fast:
            master.cr_delay = delay_picker(random.Random(rng.random()), (0,), self.counts, "CR")
            master.cd_delay = 0
            master.rack_delay = 0
            master.wack_delay = 0
        for master in slow:
            self.snoop_delays(master, cr_choices=(0, 0, 0, 1, 40, 90, 150), cd_choices=(0, 0, 30))
        for master in self.masters:
            master.cache.policy = SnoopPolicy(keep_on_share=0.5, pass_dirty=0.5, clean_data=0.5)
            master.clean_unique = 0.7
            master.make_unique = 0.7
        lines = self.use([line_address(0, 0x1A7, 0x260 + t) for t in range(2)] + [line_address(1, 0x1A7, 0x262)])
        ace_weights = {"load": 3, "store": 3, "line store": 1, "clean": 1, "evict": 1.5, "read once": 0.5}
        lite_weights = {"read once": 3, "maintenance": 1, "write unique": 1}
        steps = self.shared_steps(lines, 3, 2, ace_weights, lite_weights)
        await self.run_round("snoop races", steps, self.transactions, self.cycles)

        # Require both kinds of answer and report the write-pending ones
        pending = sum(1 for master in self.masters for record in master.snoops if record.write_pending)
        drawn = {key: value for key, value in sorted(self.counts.items()) if key.startswith(("CR", "CD"))}
        self.log(f"snoop delays drawn {drawn}, {pending} write-pending answers")
        self.expect(self.counts["CR zero"] >= 200 and self.counts["CR delayed"] >= 50,
                    f"{self.counts['CR zero']} snoops answered without delay and {self.counts['CR delayed']} late")


# Memory response delays
MEMORY_DELAYS = (0, 0, 0, 2, 8, 30, 90)

# Latency that reads of the delayed round must reach, and a bound on the median of the round without delays
LONG_LATENCY = 60
SHORT_LATENCY = 12


class MemoryLatency:
    """Cycles from each memory AR handshake of the fabric to the first R beat of its ID, per round."""

    def __init__(self, dut):
        self.dut = dut
        self.open = {}
        self.samples = collections.defaultdict(list)
        self.round = None
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = now()
            for slice_index in range(2):
                bit = 1 << slice_index
                if int(dut.mem_rvalid.value) & int(dut.mem_rready.value) & bit:
                    start = self.open.pop((slice_index, field(dut.mem_rid, slice_index, 6)), None)
                    if start is not None and self.round is not None:
                        self.samples[self.round].append(cycle - start)
                if int(dut.mem_arvalid.value) & int(dut.mem_arready.value) & bit:
                    self.open[(slice_index, field(dut.mem_arid, slice_index, 6))] = cycle

    def summary(self, name):
        values = sorted(self.samples[name])
        if not values:
            return "no memory read"
        return (f"{len(values)} memory reads, latency {values[0]} to {values[-1]} cycles, median "
                f"{values[len(values) // 2]}, {sum(value >= LONG_LATENCY for value in values)} of "
                f"{LONG_LATENCY} cycles or more")


@pyuvm.test()
class MemoryDelayStressTest(StressTest):
    """Coherent and ACE-Lite traffic with every answer at once, then with random memory latency and stalls."""

    seed = 505
    mem_latency = RAM_LATENCY
    cache_lines = 24
    transactions = 1000
    round_cycles = 6000

    async def vary_latency(self, rng):
        dut = self.env.dut
        current = 0
        while True:
            # Hold each delay at least as long as itself, because a lower delay releases every AR it held
            await ClockCycles(dut.clk, rng.randint(1, 24) + current)
            delay = rng.choice(MEMORY_DELAYS)

            # Raise the delay only after a cycle in which no delayed AR waited for ARREADY, because the delay
            # stage must keep an offered AR valid and a longer delay would withdraw it
            while delay > current:
                await ReadOnly()
                stalled = any(int(getattr(dut, f"mem{index}_arvalid").value)
                              and not int(getattr(dut, f"mem{index}_arready").value) for index in range(2))
                await RisingEdge(dut.clk)
                if not stalled:
                    break
            self.env.mem.set_latency(RAM_LATENCY + delay)
            current = delay

    async def stress(self):
        env = self.env
        rng = self.rng
        for master in self.masters:
            master.cache.policy = SnoopPolicy(keep_on_share=0.6, pass_dirty=0.5, clean_data=0.5)
            master.clean_unique = 0.5
            master.make_unique = 0.5
            master.cr_delay = delay_picker(random.Random(rng.random()), (0,), self.counts, "CR")
        contended = self.use([line_address(s, 0x2E1, 0x270 + t) for s in range(2) for t in range(2)])
        conflict = self.use([line_address(1, 0x5B3, 0x500 + 7 * t) for t in range(20)])
        private = self.use([line_address(s, 0x611, 0x280 + t) for s in range(2) for t in range(4)])
        ace_weights = {"load": 3, "store": 3, "line store": 1, "clean": 1, "evict": 1.5, "maintenance": 0.3}
        lite_weights = {"read once": 3, "write unique": 1, "read no snoop": 2, "write no snoop": 2}

        def steps():
            result = []
            for master in self.masters:
                for lines in (contended, contended, conflict):
                    worker_rng = random.Random(rng.random())
                    result.append(lambda m=master, r=worker_rng, ls=lines: self.ace_op(m, ls, r, ace_weights))
            for lite in env.lite:
                for _ in range(3):
                    worker_rng = random.Random(rng.random())
                    result.append(lambda p=lite, r=worker_rng: self.lite_op(p, contended, private, r, lite_weights))
            return result

        # Answer everything at once, memory included
        latency = MemoryLatency(env.dut)
        env.mem.set_latency(RAM_LATENCY)
        latency.round = "no delays"
        await self.run_round("no delays", steps(), self.transactions, self.round_cycles)
        latency.round = None
        await env.check_quiescent()

        # Answer after random memory latencies, with random stalls on every channel
        self.ready_delays(busy_ports=0.15, busy_memory=0.4)
        for master in self.masters:
            self.snoop_delays(master)
        varying = cocotb.start_soon(self.vary_latency(random.Random(rng.random())))
        latency.round = "random delays"
        await self.run_round("random delays", steps(), self.transactions, self.round_cycles)
        latency.round = None
        varying.cancel()
        latency.task.cancel()
        env.mem.set_latency(RAM_LATENCY)
        back = self.back_invalidations()
        self.log(f"{len(back)} back-invalidation snoops, {sum(r.old_state in DIRTY for r in back)} to a dirty victim")

        # Require short latencies in the first round and long ones in the second
        for name in ("no delays", "random delays"):
            self.log(f"{name}: {latency.summary(name)}")
        quick, slow = latency.samples["no delays"], latency.samples["random delays"]
        self.expect(len(quick) >= 100 and sorted(quick)[len(quick) // 2] < SHORT_LATENCY,
                    f"no delays: {latency.summary('no delays')}, expected 100 reads or more with a median under "
                    f"{SHORT_LATENCY} cycles")
        self.expect(sum(value >= LONG_LATENCY for value in slow) >= 50, f"random delays: "
                    f"{latency.summary('random delays')}, expected 50 reads or more of {LONG_LATENCY} cycles")
        self.expect(len(back) >= 20, f"only {len(back)} back-invalidation snoops")
