"""More top-level tests of the fabric"""

import random
import sys
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, with_timeout

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV / "model"))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from ace_cache import SnoopPolicy, State  # noqa: E402
from ace_defs import (  # noqa: E402
    CR_PASS_DIRTY, LINE_BYTES, REG_SNOOP_TIMEOUT, RESP_OKAY, RESP_SLVERR, Snoop, Txn,
    line_address,
)
from ref_model import FilterEntry, Version  # noqa: E402
from tb_top import FULL_STRB, RandomTraffic, ZciTest, random_delays  # noqa: E402
from zci_env import now  # noqa: E402

THROUGHPUT_TARGET = 0.90
THROUGHPUT_WINDOW = 20000
THROUGHPUT_WARMUP = 1000
SYN_SNOOP_TIMEOUT = 13
SYN_POISON_READ = 19
CHAN_CR = 6
CHAN_CD = 7


class AckMonitor:
    """Cycles in which each ACE port drives RACK."""

    def __init__(self, dut):
        self.dut = dut
        self.rack = {port: [] for port in range(4)}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        signals = [(port, getattr(self.dut, f"ace{port}_rack")) for port in range(4)]
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            cycle = now()
            for port, rack in signals:
                if int(rack.value):
                    self.rack[port].append(cycle)

    def first_rack(self, port, after):
        return next((cycle for cycle in self.rack[port] if cycle >= after), None)


def filler(env, master, txn):
    """Completion callback that fills the cache of a raw read as load() would."""
    def complete(op):
        if op.resp == RESP_OKAY and not master.cache.holds(op.addr):
            env.ref.fill(master.port, op.addr, txn, op.rresp, op.line_data(), now(), op.t_issue)
    return complete


async def wait_until(clock, condition, limit):
    """Wait for condition() for at most limit cycles and return whether it held."""
    for _ in range(limit):
        if condition():
            return True
        await RisingEdge(clock)
    return condition()


# Throughput
@pyuvm.test()
class ThroughputTest(ZciTest):
    """ReadNoSnoop and ReadOnce streams from the four ACE-Lite ports keep both memory R channels busy."""

    seed = 3
    mem_latency = 100
    timeout_us = 6000
    workers = 24

    async def reader(self, lite, lines, rng, stats):
        while not self.stop:
            addr = rng.choice(lines)
            txn = Txn.READ_NO_SNOOP if rng.random() < 0.5 else Txn.READ_ONCE
            resp, data, start, end = await lite.read(addr, LINE_BYTES, txn)
            stats[lite.port] = stats.get(lite.port, 0) + 1
            if self.window_start is not None and start >= self.window_start:
                self.latencies.append(end - start)
            self.expect(resp == RESP_OKAY, f"port {lite.port} {txn.value} 0x{addr:x} resp {resp}")
            if resp == RESP_OKAY and not self.env.ref.read_window(addr, data, start, end):
                self.expect(False, f"port {lite.port} {txn.value} 0x{addr:x} returned wrong data")

    async def track_open(self):
        """Reads open at each memory port, from the fabric's AR handshake to the last R beat."""
        dut = self.env.dut
        rvalid, rready, rlast = dut.mem_rvalid, dut.mem_rready, dut.mem_rlast
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            handshakes = int(dut.mem_arvalid.value) & int(dut.mem_arready.value)
            lasts = int(rvalid.value) & int(rready.value) & int(rlast.value)
            for index in range(2):
                self.open_reads[index] += (handshakes >> index & 1) - (lasts >> index & 1)

    async def count_busy(self, busy, cycles, detail):
        dut = self.env.dut
        memory = [(getattr(dut, f"mem{s}_rvalid"), getattr(dut, f"mem{s}_rready")) for s in range(2)]
        lites = [(getattr(dut, f"lite{l}_arvalid"), getattr(dut, f"lite{l}_arready")) for l in range(4)]
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            for index, (valid, ready) in enumerate(memory):
                if int(valid.value) and int(ready.value):
                    busy[index] += 1
                elif int(valid.value):
                    detail["r_stall"][index] += 1
                detail["open_sum"][index] += self.open_reads[index]
            for index, (valid, ready) in enumerate(lites):
                if int(valid.value) and not int(ready.value):
                    detail["ar_stall"][index] += 1
            arvalid, arready = int(dut.mem_arvalid.value), int(dut.mem_arready.value)
            for index in range(2):
                if arvalid >> index & 1:
                    detail["mem_ar"][index] += 1
                    if not arready >> index & 1:
                        detail["mem_ar_stall"][index] += 1

    async def body(self):
        env = self.env
        self.stop = False
        stats = {}

        # Start the read streams
        self.window_start = None
        self.latencies = []
        self.open_reads = [0, 0]
        tracker = cocotb.start_soon(self.track_open())
        tasks = []
        for lite in env.lite:
            lines = [line_address(s, 0x400 + 32 * lite.index + k, 0x300 + lite.index)
                     for s in range(2) for k in range(32)]
            for _ in range(self.workers):
                rng = random.Random(self.rng.random())
                tasks.append(cocotb.start_soon(self.reader(lite, lines, rng, stats)))
        self.log(f"{len(tasks)} read streams started, memory latency {self.mem_latency}")

        # Let the streams fill the pipeline
        await ClockCycles(env.dut.clk, THROUGHPUT_WARMUP)
        self.log(f"measuring from cycle {now()} for {THROUGHPUT_WINDOW} cycles")
        self.window_start = now()

        # Count busy cycles on both memory ports
        busy = [0, 0]
        detail = {"open_sum": [0, 0], "r_stall": [0, 0], "ar_stall": [0, 0, 0, 0], "mem_ar": [0, 0],
                  "mem_ar_stall": [0, 0]}
        done = 0
        step = THROUGHPUT_WINDOW // 4
        while done < THROUGHPUT_WINDOW:
            await self.count_busy(busy, step, detail)
            done += step
            self.log(f"{done} cycles: memory R busy {busy[0]} and {busy[1]}, reads done {sum(stats.values())}")

        # Drain the streams
        self.stop = True
        for task in tasks:
            await task
        tracker.cancel()
        self.log(f"reads per port: {dict(sorted(stats.items()))}")

        # Report what limited the streams
        for index in range(2):
            self.log(f"mem{index}: {detail['open_sum'][index] / THROUGHPUT_WINDOW:.1f} reads open at the memory "
                     f"port on average, RVALID without RREADY in "
                     f"{detail['r_stall'][index]} cycles, ARVALID in {detail['mem_ar'][index]} cycles of which "
                     f"{detail['mem_ar_stall'][index]} without ARREADY")
        self.log(f"ACE-Lite ARVALID without ARREADY, cycles per port: {detail['ar_stall']}")
        if self.latencies:
            ordered = sorted(self.latencies)
            self.log(f"ACE-Lite read latency from issue to last beat: mean "
                     f"{sum(ordered) / len(ordered):.0f}, median {ordered[len(ordered) // 2]}, "
                     f"min {ordered[0]}, max {ordered[-1]} cycles over {len(ordered)} reads")

        self.log("memory port  busy cycles  share   target")
        for index in range(2):
            share = busy[index] / THROUGHPUT_WINDOW
            self.log(f"mem{index}         {busy[index]:>11}  {share:6.1%}  {THROUGHPUT_TARGET:6.0%}")
            self.expect(share >= THROUGHPUT_TARGET, f"memory port {index} R channel busy {share:.1%} of "
                        f"{THROUGHPUT_WINDOW} cycles, target {THROUGHPUT_TARGET:.0%}")


# Victim races
@pyuvm.test()
class VictimRaceTest(ZciTest):
    """All four ACE masters on 22 lines of one filter set, so back-invalidations race other requests."""

    seed = 23
    cache_lines = 64
    timeout_us = 8000
    operations = 200

    async def master_traffic(self, master, lines, rng, counts):
        for _ in range(self.operations):
            addr = rng.choice(lines)
            action = rng.random()
            if action < 0.35:
                await master.load(addr)
                kind = "ReadShared"
            elif action < 0.50:
                await master.store(addr, rng.randbytes(LINE_BYTES))
                kind = "ReadUnique"
            elif action < 0.75:
                offset = rng.randrange(LINE_BYTES)
                await master.store(addr + offset, rng.randbytes(rng.randint(1, LINE_BYTES - offset)))
                kind = "store"
            else:
                await master.evict(addr)
                kind = "evict"
            counts[kind] = counts.get(kind, 0) + 1
            await ClockCycles(self.env.dut.clk, rng.choice([0, 0, 1, 2, 4, 7]))

    async def body(self):
        env = self.env
        rng = self.rng
        counts = {}

        # Pick 22 lines of one set of slice 1
        lines = [line_address(1, 0x2A5, 0x100 + 7 * k) for k in range(22)]
        for master in self.masters:
            master.cache.policy = SnoopPolicy(keep_on_share=0.6, pass_dirty=0.5, clean_data=0.5)
            random_delays(master, random.Random(rng.random()))

        # Run the masters together
        tasks = [cocotb.start_soon(self.master_traffic(master, lines, random.Random(rng.random()), counts))
                 for master in self.masters]
        for task in tasks:
            await task
        self.log(f"victim race traffic done at cycle {now()}: {counts}")

        # Require back-invalidations to have happened
        back = sum(1 for master in self.masters for record in master.snoops
                   if record.snoop == Snoop.CLEAN_INVALID)
        self.log(f"{back} back-invalidation snoops seen at the masters")
        self.expect(back > 0, "no back-invalidation snoop reached a master, so no victim race was exercised")


@pyuvm.test()
class VictimRaceDirectedTest(ZciTest):
    """M0's ReadShared meets M1's pending WriteBack, then M1 reads the line again at once."""

    timeout_us = 6000

    async def round(self, slice_index, number, rack_delay, hold):
        env = self.env
        m0, m1 = self.masters[0], self.masters[1]
        acks = self.acks
        x = self.line(slice_index, number, set_index=0xD0)
        await m1.store(x, self.rng.randbytes(LINE_BYTES))
        what = f"0x{x:x} slice {slice_index}, M0 RACK delay {rack_delay}, memory writes held {hold}"

        # Start M0's ReadShared and hold M1's answer
        m1.cr_delay = 30
        m0.rack_delay = rack_delay
        if hold:
            env.mem.hold_writes(slice_index, True)
        mark = now()
        read0 = cocotb.start_soon(m0.read(x, Txn.READ_SHARED, on_complete=filler(env, m0, Txn.READ_SHARED)))
        snooped = await wait_until(env.dut.clk, lambda: m1.snoop_busy and m1.snoop_line == x, 2000)
        self.expect(snooped, f"{what}: M1 was not snooped")

        # Issue M1's WriteBack while its CR is still open
        data = m1.cache.begin_write(x, Txn.WRITE_BACK)

        def written(op):
            env.ref.write_done(1, x, Txn.WRITE_BACK, op.bresp)
        write = cocotb.start_soon(m1.write(x, Txn.WRITE_BACK, data, on_complete=written))
        if hold:
            await ClockCycles(env.dut.clk, 100)
            env.mem.hold_writes(slice_index, False)
        await write

        # Read the line again as soon as the WACK is out
        m1.cr_delay = 0
        await wait_until(env.dut.clk, lambda: not m1.wack_pending, 50)
        reread = await m1.read(x, Txn.READ_SHARED, on_complete=filler(env, m1, Txn.READ_SHARED))
        op0 = await read0
        m0.rack_delay = 0
        await ClockCycles(env.dut.clk, 30)

        # Check the write-pending answer and the order of the two reads
        met = [r for r in m1.snoops if r.addr == x and r.write_pending and r.t_ac >= mark]
        self.expect(bool(met), f"{what}: M1's snoop did not see its WriteBack pending")
        rack = acks.first_rack(0, op0.t_last or mark)
        self.expect(op0.resp == RESP_OKAY and reread.resp == RESP_OKAY,
                    f"{what}: RRESP M0 0x{op0.rresp:x}, M1 0x{reread.rresp:x}")
        self.expect(rack is not None and reread.t_first is not None and reread.t_first > rack,
                    f"{what}: M1's second ReadShared returned data at cycle {reread.t_first}, M0's RACK "
                    f"for its ReadShared was at cycle {rack}")
        overlapped = rack is not None and reread.t_issue < rack
        self.overlaps += overlapped
        self.log(f"{what}: M0 R at {op0.t_first}, M0 RACK at {rack}, M1 reread issued at {reread.t_issue}, "
                 f"R at {reread.t_first}")
        await env.check_quiescent()

    async def body(self):
        self.acks = AckMonitor(self.env.dut)
        self.overlaps = 0
        number = 0
        for slice_index in range(2):
            for rack_delay in (0, 20, 80):
                for hold in (False, True):
                    number += 1
                    await self.round(slice_index, number, rack_delay, hold)
        self.acks.task.cancel()

        # Require rounds where the reread was issued while M0's tracker still held the line
        self.log(f"{self.overlaps} of {number} rereads were issued before M0's RACK")
        self.expect(self.overlaps > 0, "no reread was issued before M0's RACK, so the race was not exercised")


# Clean-on-share against a later ReadOnce
@pyuvm.test()
class ReadOnceAfterCleanShareTest(ZciTest):
    """A PassDirty clean-on-share with memory writes held, then an ACE-Lite ReadOnce of the line."""

    timeout_us = 4000

    async def body(self):
        env = self.env
        m0, m1 = self.masters[0], self.masters[1]
        acks = AckMonitor(env.dut)
        number = 0
        for slice_index in range(2):
            for keep in (False, True):
                number += 1
                x = self.line(slice_index, number, set_index=0xE0)
                lite = env.lite[number % 4]
                what = f"0x{x:x} slice {slice_index}, M1 keeps a copy {keep}"

                # Make M1 the dirty owner
                m1.cache.policy = SnoopPolicy(keep_on_share=1.0 if keep else 0.0, pass_dirty=1.0)
                await m1.store(x, self.rng.randbytes(LINE_BYTES))

                # Share the line to M0 with memory writes held
                env.mem.hold_writes(slice_index, True)
                mark = now()
                load = cocotb.start_soon(m0.read(x, Txn.READ_SHARED, on_complete=filler(env, m0, Txn.READ_SHARED)))
                early = await wait_until(env.dut.clk, load.done, 400)
                if early:
                    rack = await wait_until(env.dut.clk, lambda: acks.first_rack(0, mark) is not None, 50)
                    self.log(f"{what}: M0's R arrived with the memory write held, RACK sent {rack}")
                else:
                    self.log(f"{what}: M0's R waited for the held memory write")
                passed = [r for r in m1.snoops if r.addr == x and r.t_ac >= mark and r.crresp & CR_PASS_DIRTY]
                self.expect(bool(passed), f"{what}: M1 did not pass its dirty data")

                # Read once from an ACE-Lite port, then release memory
                await ClockCycles(env.dut.clk, 5)
                read = cocotb.start_soon(lite.read(x, LINE_BYTES, Txn.READ_ONCE))
                await ClockCycles(env.dut.clk, 300)
                released = now()
                env.mem.hold_writes(slice_index, False)
                await load
                resp, data, issued, finished = await read
                self.expect(resp == RESP_OKAY and data == env.ref.value(x),
                            f"{what}: ReadOnce from port {lite.port} after M0's RACK returned "
                            f"{'stale' if data != env.ref.value(x) else 'correct'} data with RRESP {resp}")
                m0_answers = [r for r in m0.snoops if r.addr == x and r.t_ac >= mark]
                self.log(f"{what}: ReadOnce issued at {issued}, memory writes released at {released}, ReadOnce "
                         f"done at {finished} with {'new' if data == env.ref.value(x) else 'stale'} data, "
                         f"M0 snoop answers {[hex(r.crresp) for r in m0_answers]}")
                await env.check_quiescent()
        acks.task.cancel()


# Reserved trackers
@pyuvm.test()
class ReservedTrackerTest(ZciTest):
    """ReadOnce polls hold the unreserved trackers while port 0 writes Z and then writes back X."""

    timeout_us = 6000
    polls = 40

    async def poll(self, lite, x, count):
        tasks = [cocotb.start_soon(lite.read(x, LINE_BYTES, Txn.READ_ONCE)) for _ in range(count)]
        results = []
        for task in tasks:
            results.append(await task)
        return results

    async def round(self, slice_index, number, same_id):
        env = self.env
        m0 = self.masters[0]
        x = self.line(slice_index, number, set_index=0x1F0)
        z = self.line(slice_index, number, set_index=0x1F1)
        what = f"slice {slice_index}, {'same' if same_id else 'different'} AWID"

        # Make X dirty in port 0 and slow its snoop answers
        await m0.store(x, self.rng.randbytes(LINE_BYTES))
        m0.cr_delay = 60

        # Poll X from two ACE-Lite ports
        pollers = [cocotb.start_soon(self.poll(env.lite[index], x, self.polls)) for index in (0, 1)]
        await ClockCycles(env.dut.clk, 200)
        open_reads = len(env.lite[0].open) + len(env.lite[1].open)
        self.log(f"{what}: {open_reads} ReadOnce of 0x{x:x} open")
        self.expect(open_reads >= 56, f"{what}: only {open_reads} ReadOnce open, 56 needed")

        # Write Z, then write back X
        payload = self.rng.randbytes(LINE_BYTES)
        start = now()
        write_z = cocotb.start_soon(m0.write(z, Txn.WRITE_NO_SNOOP, payload, awid=4))
        data = m0.cache.begin_write(x, Txn.WRITE_BACK)

        def written(op):
            env.ref.write_done(0, x, Txn.WRITE_BACK, op.bresp)
        write_x = cocotb.start_soon(m0.write(x, Txn.WRITE_BACK, data, awid=4 if same_id else 5,
                                             on_complete=written))

        # Wait for every transaction to finish
        op_z = await write_z
        env.ref.lite_write(z, payload, FULL_STRB, start, now())
        op_x = await write_x
        self.expect(op_z.bresp == RESP_OKAY, f"{what}: WriteNoSnoop Z BRESP {op_z.bresp}")
        bad = 0
        for poller in pollers:
            for resp, got, begin, end in await poller:
                if resp != RESP_OKAY or not env.ref.read_window(x, got, begin, end):
                    bad += 1
        self.expect(bad == 0, f"{what}: {bad} ReadOnce of 0x{x:x} returned an error or wrong data")
        m0.cr_delay = 0
        self.log(f"{what}: Z written at {op_z.t_b}, X written back at {op_x.t_b}, {bad} bad reads")
        await env.check_quiescent()

    async def body(self):
        await self.round(0, 1, True)
        await self.round(1, 2, False)


# Snoop timeout
@pyuvm.test()
class SnoopTimeoutTest(ZciTest):
    """Port 3 stops answering snoops; its lines are read by others while the other seven ports run traffic."""

    seed = 7
    cache_lines = 16
    timeout_us = 8000
    snoop_timeout = 200

    async def body(self):
        env = self.env
        rng = self.rng
        m0, m1, m2, m3 = self.masters
        await env.regs.syndromes()
        await env.regs.write(REG_SNOOP_TIMEOUT, self.snoop_timeout)
        self.expect(await env.regs.read(REG_SNOOP_TIMEOUT) == self.snoop_timeout, "SNOOP_TIMEOUT not written")

        # Give port 3 a dirty line and a shared clean one
        dirty = self.line(0, 1, set_index=0x3A0)
        clean = self.line(1, 2, set_index=0x3A1)
        await m3.store(dirty, rng.randbytes(LINE_BYTES))
        await m2.load(clean)
        await m3.load(clean)
        self.expect(m3.cache.state(dirty) == State.UD and m3.cache.state(clean) == State.SC,
                    f"port 3 holds {m3.cache.state(dirty).value} and {m3.cache.state(clean).value}")

        # Run the other seven ports on their own lines
        coherent = [line_address(s, 0x3B0 + t, 0x60 + t) for s in range(2) for t in range(4)]
        private = [line_address(s, 0x3C0, 0xA0 + t) for s in range(2) for t in range(2)]
        traffic = RandomTraffic(self, coherent, private, random.Random(rng.random()))
        tasks = [cocotb.start_soon(traffic.ace(master, 80)) for master in (m0, m1, m2)]
        tasks += [cocotb.start_soon(traffic.lite(lite, 40)) for lite in env.lite]

        # Silence port 3 and drop its cache
        m3.respond_to_snoops = False
        m3.cache.reset()
        mark = now()

        # Read the dirty line that only port 3 held
        op = await m0.read(dirty, Txn.READ_SHARED, on_complete=filler(env, m0, Txn.READ_SHARED))
        self.log(f"ReadShared of port 3's dirty line 0x{dirty:x} finished after {op.t_last - mark} cycles "
                 f"with RRESP 0x{op.rresp:x}")
        self.expect(op.resp == RESP_SLVERR, f"ReadShared of 0x{dirty:x}, dirty only in the silent port 3: "
                    f"RRESP {op.resp}, expected SLVERR (line poisoned by the snoop timeout)")
        second = await m1.read(dirty, Txn.READ_SHARED, on_complete=filler(env, m1, Txn.READ_SHARED))
        self.expect(second.resp == RESP_SLVERR, f"second ReadShared of poisoned 0x{dirty:x}: RRESP {second.resp}")

        # Take the shared clean line unique
        stored = await m0.store(clean, rng.randbytes(8))
        self.expect(stored, f"M0 could not store to 0x{clean:x} held shared by the silent port 3")
        self.expect(m2.cache.state(clean) == State.I, f"M2 kept 0x{clean:x} after M0's ReadUnique")
        self.log(f"port 3's shared clean line 0x{clean:x} taken unique by M0 at cycle {now()}")

        for task in tasks:
            await task
        self.log(f"traffic of the other ports done: {traffic.counts}")

        # Check the syndrome log
        entries = await env.regs.syndromes()
        timeouts = [e for e in entries if e["code"] == SYN_SNOOP_TIMEOUT]
        self.log(f"syndrome log: {entries}")
        self.expect(any(e["port"] == 3 and e["chan"] in (CHAN_CR, CHAN_CD) and e["addr"] == dirty for e in timeouts),
                    f"no SNOOP_TIMEOUT syndrome for port 3 and 0x{dirty:x}, log holds {entries}")
        self.expect(all(e["port"] == 3 for e in timeouts), f"SNOOP_TIMEOUT on a port other than 3: {timeouts}")
        self.expect(any(e["code"] == SYN_POISON_READ and e["port"] == 1 and e["addr"] == dirty for e in entries),
                    f"no POISON_READ syndrome for M1's read of 0x{dirty:x}, log holds {entries}")

        # Record the dirty data as lost and the line as poisoned with no holder
        key = dirty
        env.ref.golden[key] = bytes(env.mem.line(key))
        env.ref.versions[key] = [Version(-1, -1, env.ref.golden[key])]
        env.ref.filter[key] = FilterEntry(set(), None, True)
        entry = env.ref.entry(clean)
        entry.presence.discard(3)


# Readies through reset and init
@pyuvm.test()
class ReadyInInitTest(ZciTest):
    """Every ready of every port stays low in reset and init, and the first access is taken at once."""

    timeout_us = 4000

    READIES = [f"ace{p}_{c}ready" for p in range(4) for c in ("ar", "aw", "w", "cr", "cd")] + \
              [f"lite{l}_{c}ready" for l in range(4) for c in ("ar", "aw", "w")]
    HANDSHAKES = [f"{kind}{p}_{c}" for kind in ("ace", "lite") for p in range(4) for c in ("ar", "aw", "w")]

    async def monitor(self):
        dut = self.env.dut
        readies = [(name, getattr(dut, name)) for name in self.READIES]
        handshakes = [(name, getattr(dut, f"{name}valid"), getattr(dut, f"{name}ready")) for name in self.HANDSHAKES]
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = now()
            for name, signal in readies:
                if int(signal.value) and name not in self.first_high:
                    self.first_high[name] = (cycle, self.env.in_reset)
            for name, valid, ready in handshakes:
                if int(valid.value) and int(ready.value) and name not in self.first_handshake:
                    self.first_handshake[name] = cycle

    async def queue_accesses(self, round_index):
        """Queue a read and a write on every port while the fabric is still in init."""
        env = self.env
        tasks = []
        for master in self.masters:
            addr = self.line(master.port % 2, 10 * round_index + master.port, set_index=0x500)
            private = self.line(master.port % 2, 10 * round_index + master.port, set_index=0x501)
            tasks.append(cocotb.start_soon(master.load(addr)))
            tasks.append(cocotb.start_soon(self.write(master.write, private, Txn.WRITE_NO_SNOOP)))
        for lite in env.lite:
            addr = self.line(lite.index % 2, 10 * round_index + lite.index, set_index=0x502)
            tasks.append(cocotb.start_soon(lite.read(addr, LINE_BYTES, Txn.READ_NO_SNOOP)))
            tasks.append(cocotb.start_soon(self.write(lite.write, addr + 0x10000, None)))
        return tasks

    async def write(self, method, addr, txn):
        payload = self.rng.randbytes(LINE_BYTES)
        start = now()
        if txn is None:
            await method(addr, payload)
        else:
            await method(addr, txn, payload)
        self.env.ref.lite_write(addr, payload, FULL_STRB, start, now())

    def check_round(self, round_index):
        env = self.env
        zero, done = env.status_zero_cycle, env.init_done_cycle
        early = {name: cycle for name, (cycle, in_reset) in self.first_high.items()
                 if in_reset or zero is None or cycle <= zero}
        self.expect(not early, f"reset {round_index}: readies high in reset or while STATUS.INIT_DONE read 0 "
                    f"(last at cycle {zero}): {early}")
        first = min((cycle for cycle, _ in self.first_high.values()), default=None)
        self.log(f"reset {round_index}: STATUS read INIT_DONE = 0 at cycle {zero} and 1 at cycle {done}, "
                 f"first ready at cycle {first}")
        missing = [name for name in self.HANDSHAKES if name not in self.first_handshake]
        self.expect(not missing, f"reset {round_index}: no handshake on {missing}")
        late = {name: cycle for name, cycle in self.first_handshake.items()
                if not name.endswith("_w") and (cycle != first or done is None or cycle > done + 1)}
        self.expect(not late, f"reset {round_index}: AR or AW not taken in the first cycle after init "
                    f"(cycle {first}): {late}")

    async def run_phase(self):
        self.raise_objection()
        env = self.env
        self.first_high = {}
        self.first_handshake = {}

        # Queue accesses during init of the first reset
        async def early():
            await ClockCycles(env.dut.clk, 100)
            return await self.queue_accesses(0)
        cocotb.start_soon(self.monitor())
        queued = cocotb.start_soon(early())
        await env.start()
        for task in await queued:
            await task
        self.check_round(0)

        # Reset again after some traffic, with accesses queued in init
        await ClockCycles(env.dut.clk, 50)
        env.begin_reset()

        # Start watching at the first edge that samples reset, because readies are still high before it
        await RisingEdge(env.dut.clk)
        self.first_high = {}
        self.first_handshake = {}
        await ClockCycles(env.dut.clk, 20)
        env.ref.resync(env.mem.line)
        env.dut.rst_n.value = 1
        env.in_reset = False
        await ClockCycles(env.dut.clk, 100)
        tasks = await self.queue_accesses(1)
        await with_timeout(env.wait_init(), self.timeout_us, "us")
        for task in tasks:
            await task
        self.check_round(1)

        await env.check_quiescent()
        self.log(f"done at cycle {now()}, {env.ref.checks} model checks")
        self.drop_objection()
