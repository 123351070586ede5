"""Top-level DVM tests"""

import itertools
import random
import sys
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV / "model"))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from ace_defs import (  # noqa: E402
    CHAN_AC, CHAN_AR, CHAN_CR, LINE_BYTES, NUM_ACE, RESP_DECERR, RESP_OKAY, RESP_SLVERR, SYN_DVM_TIMEOUT,
    SYN_SNOOP_TIMEOUT, SYN_TYPE_NOT_ALLOWED, Snoop, Txn, line_address,
)
from ace_master import DVM_TYPE_SHIFT, DVM_TYPE_SYNC, dvm_is_sync  # noqa: E402
from fault_ace import Fault  # noqa: E402
from tb_top_faults import (  # noqa: E402
    LOG_SLACK, REG_PORT_FAULTS, REG_QUARANTINE, FaultTest, TimeoutQuarantineTest, describe,
)
from zci_env import now  # noqa: E402

REG_DVM_TIMEOUT = 0x01C
DVM_TLBI = 0b000
ALL_ACE = set(range(NUM_ACE))

# Cycles the fabric may take from a timer expiry to the log, beyond the collector's polling
TIMER_SLACK = 8


def message_addr(number, kind=DVM_TLBI):
    """ARADDR of a one-part DVM message; the number keeps messages apart at the targets."""
    return (number << 20) | (kind << DVM_TYPE_SHIFT) | 0x2A0


def second_part(number):
    """Second part of a two-part message, a virtual address with [14:12] kept clear of the Sync type."""
    return (0x5A << 32) | (number << 16) | 0x0C0


def sync_addr(orig, number):
    """ARADDR of a DVM Sync; only [14:12] is read by the fabric, the rest names the Sync in the trace."""
    return (number << 20) | (orig << 16) | (DVM_TYPE_SYNC << DVM_TYPE_SHIFT)


class PortTrace:
    def __init__(self):
        self.ar = []
        self.ac = []
        self.cr = []
        self.r = []
        self.rack = []


class DvmMonitor:
    """Handshake cycles of AR, AC, CR, R and RACK at every ACE port."""

    def __init__(self, dut):
        self.clock = dut.clk
        self.ports = [PortTrace() for _ in range(NUM_ACE)]
        self.signals = []
        names = ("arvalid", "arready", "arid", "araddr", "arsnoop", "acvalid", "acready", "acaddr", "acsnoop",
                 "crvalid", "crready", "rvalid", "rready", "rid", "rresp", "rlast", "rack")
        for port in range(NUM_ACE):
            self.signals.append({name: getattr(dut, f"ace{port}_{name}") for name in names})
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.clock)
            await ReadOnly()
            cycle = now()
            for trace, sig in zip(self.ports, self.signals):
                if int(sig["arvalid"].value) and int(sig["arready"].value):
                    trace.ar.append((cycle, int(sig["arid"].value), int(sig["araddr"].value),
                                     int(sig["arsnoop"].value)))
                if int(sig["acvalid"].value) and int(sig["acready"].value):
                    trace.ac.append((cycle, int(sig["acaddr"].value), int(sig["acsnoop"].value)))
                if int(sig["crvalid"].value) and int(sig["crready"].value):
                    trace.cr.append(cycle)
                if int(sig["rvalid"].value) and int(sig["rready"].value):
                    trace.r.append((cycle, int(sig["rid"].value), int(sig["rresp"].value),
                                    int(sig["rlast"].value)))
                if int(sig["rack"].value):
                    trace.rack.append(cycle)

    def cr_of(self, port, ac_cycle):
        """Cycle of the CR that answers the snoop handshaken at ac_cycle, or None."""
        return next((cycle for cycle in self.ports[port].cr if cycle > ac_cycle), None)

    def dvm_acs(self, port, since, snoop=Snoop.DVM_MESSAGE):
        return [(cycle, addr) for cycle, addr, code in self.ports[port].ac if cycle > since and code == snoop]

    def completes_sent(self, port, since):
        return [cycle for cycle, _, _, code in self.ports[port].ar if cycle > since and code == Snoop.DVM_COMPLETE]


class DvmTest(FaultTest):
    """Fault test set-up with DVM_TIMEOUT programmed and a handshake trace of the ACE ports."""

    dvm_timeout = 2000

    async def setup(self):
        await super().setup()
        await self.regs.write(REG_DVM_TIMEOUT, self.dvm_timeout)
        got = await self.regs.read(REG_DVM_TIMEOUT)
        self.expect(got == self.dvm_timeout, f"DVM_TIMEOUT reads {got} after writing {self.dvm_timeout}")
        self.monitor = DvmMonitor(self.env.dut)
        self.windows = []

    async def send(self, orig, number, two_part=False, arid=None):
        """Send a DVM message from a port and check its delivery; return the cycles of the last CR and R."""
        master = self.masters[orig]
        arid = 0x30 + orig if arid is None else arid
        first = message_addr(number)
        parts = [first | 1, second_part(number)] if two_part else [first]
        since = now()
        ops = await master.dvm_message(first, parts[1] if two_part else None, arid=arid)
        return self.check_delivery(orig, parts, ops, since, self.live_targets(orig))

    def live_targets(self, orig):
        return sorted(ALL_ACE - {orig} - self.quarantined)

    @property
    def quarantined(self):
        return getattr(self, "_quarantined", set())

    @quarantined.setter
    def quarantined(self, ports):
        self._quarantined = set(ports)

    def check_delivery(self, orig, parts, ops, since, targets, silent=()):
        """Every target got the parts back to back on AC, and the originator's R came after every CR.

        A port in silent never answers, so it gets the first part only and has no CR.
        """
        monitor = self.monitor
        what = f"M{orig} DVM message 0x{parts[0]:x}" + (" (two parts)" if len(parts) > 1 else "")
        last_cr = since
        first_ac = None
        for port in range(NUM_ACE):
            acs = [(cycle, addr, code) for cycle, addr, code in monitor.ports[port].ac if cycle > since]
            hits = [index for index, (_, addr, code) in enumerate(acs)
                    if addr == parts[0] and code == Snoop.DVM_MESSAGE]
            if port in silent:
                self.expect(len(hits) == 1, f"{what}: silent port {port} got it {len(hits)} times on AC")
                later = [addr for _, addr, _ in acs[hits[0] + 1:]] if hits else []
                self.expect(not set(parts[1:]) & set(later), f"{what}: port {port} got the second part after "
                            f"its snoop timed out")
                continue
            if port not in targets:
                self.expect(not hits, f"{what}: port {port} got it on AC at cycle {acs[hits[0]][0] if hits else 0}, "
                            f"but it is not a target")
                continue
            if len(hits) != 1:
                self.expect(False, f"{what}: port {port} got it {len(hits)} times on AC, expected once")
                continue
            index = hits[0]
            for offset, part in enumerate(parts):
                if index + offset >= len(acs):
                    self.expect(False, f"{what}: port {port} never got part {offset + 1}")
                    break
                cycle, addr, code = acs[index + offset]
                if addr != part or code != Snoop.DVM_MESSAGE:
                    self.expect(False, f"{what}: AC {offset + 1} at port {port} is ACSNOOP {code:04b} ACADDR "
                                f"0x{addr:x}, expected ACSNOOP 1111 ACADDR 0x{part:x} with no other snoop in between")
                    break
                first_ac = cycle if first_ac is None else min(first_ac, cycle)
                cr = monitor.cr_of(port, cycle)
                if cr is None:
                    self.expect(False, f"{what}: port {port} has no CR for part {offset + 1}")
                else:
                    last_cr = max(last_cr, cr)
        for index, op in enumerate(ops):
            self.expect(op.resp == RESP_OKAY and len(op.beats) == 1, f"{what}: part {index + 1} got "
                        f"{len(op.beats)} beats with RRESP {[hex(r) for _, r in op.beats]}, expected one OKAY beat")
            if op.t_last is not None and op.t_last <= last_cr:
                self.expect(False, f"{what}: R of part {index + 1} at cycle {op.t_last}, not after the last "
                            f"target CR at cycle {last_cr}")
        if first_ac is not None and not silent:
            self.windows.append((first_ac, last_cr, what))
        return last_cr, max((op.t_last or 0) for op in ops)

    def check_one_at_a_time(self):
        """No DVM message reaches a target before every target has answered the one before it."""
        windows = sorted(self.windows)
        for (start, end, what), (next_start, _, next_what) in zip(windows, windows[1:]):
            self.expect(next_start > end, f"{next_what} reached AC at cycle {next_start}, before the last CR of "
                        f"{what} at cycle {end}")
        self.log(f"{len(windows)} DVM messages on AC one at a time")

    def check_syncs(self, since, syncs, exempt=()):
        """Each originator's AC DVM Complete follows the DVM Completes its Sync needs.

        syncs lists (originator, ARADDR, targets) in the order sent from each port. A target's n-th DVM
        Complete after since counts for the n-th Sync it received. Ports in exempt may owe for ever.
        """
        monitor = self.monitor
        received = {port: [addr for _, addr in monitor.dvm_acs(port, since) if dvm_is_sync(addr)]
                    for port in range(NUM_ACE)}
        completes = {port: monitor.completes_sent(port, since) for port in range(NUM_ACE)}
        seen = {port: monitor.dvm_acs(port, since, Snoop.DVM_COMPLETE) for port in range(NUM_ACE)}
        order = {port: 0 for port in range(NUM_ACE)}
        for orig, addr, targets in syncs:
            needed = since
            for target in targets:
                if addr not in received[target]:
                    self.expect(False, f"Sync 0x{addr:x} of M{orig} never reached port {target}")
                    continue
                index = received[target].index(addr)
                if index < len(completes[target]):
                    needed = max(needed, completes[target][index])
                elif target not in exempt:
                    self.expect(False, f"port {target} sent no DVM Complete for Sync 0x{addr:x}")
            position = order[orig]
            order[orig] += 1
            if position >= len(seen[orig]):
                self.expect(False, f"M{orig} got no AC DVM Complete for Sync 0x{addr:x}")
                continue
            cycle = seen[orig][position][0]
            self.expect(cycle > needed, f"M{orig} got the AC DVM Complete of Sync 0x{addr:x} at cycle {cycle}, "
                        f"not after the last DVM Complete it needs at cycle {needed}")
            self.log(f"Sync 0x{addr:x} of M{orig}: last DVM Complete needed at {needed}, AC DVM Complete at {cycle}")
        for port in range(NUM_ACE):
            extra = seen[port][order[port]:]
            self.expect(not extra, f"M{port} got AC DVM Completes at {[c for c, _ in extra]} with no Sync sent")

    async def sync(self, orig, number, arid=None, targets=None, silent=()):
        """Send a DVM Sync and wait for its R; return (ARADDR, targets, cycle of the last target CR)."""
        master = self.masters[orig]
        addr = sync_addr(orig, number)
        since = now()
        targets = self.live_targets(orig) if targets is None else targets
        op = await master.dvm_sync(arid=0x30 + orig if arid is None else arid, addr=addr)
        answering = [port for port in targets if port not in silent]
        last_cr, _ = self.check_delivery(orig, [addr], [op], since, answering, silent)
        return addr, targets, last_cr

    async def dvm_complete_at(self, orig, count, limit):
        cycle = await self.masters[orig].wait_dvm_complete(count, limit)
        self.expect(cycle is not None, f"M{orig} got no AC DVM Complete number {count} within {limit} cycles")
        return cycle

    def timeout_fault(self, port, addr, start):
        """The DVM_TIMEOUT syndrome a target must log for a Sync whose last CR was at start."""
        return Fault("DVM Complete missing", SYN_DVM_TIMEOUT, port, CHAN_AC, 0, addr, start, self.dvm_timeout)

    def dvm_timeouts(self, port=None):
        return self.syndromes.find(lambda e: e["code"] == SYN_DVM_TIMEOUT and (port is None or e["port"] == port))


@pyuvm.test()
class DvmMessageTest(DvmTest):
    """DVM messages from every port reach every other port unchanged, and the R follows every CR."""

    async def body(self):
        await self.setup()
        delays = {0: 3, 1: 25, 2: 60, 3: 11}
        for port, master in enumerate(self.masters):
            master.dvm_cr_delay = delays[port]

        # One port at a time
        since = now()
        number = 0
        for orig in range(NUM_ACE):
            for two_part in (False, True):
                number += 1
                last_cr, r_cycle = await self.send(orig, number, two_part)
                self.log(f"M{orig} {'two-part' if two_part else 'one-part'} message {number}: last CR at "
                         f"{last_cr}, R at {r_cycle}")

        # All four ports at once, while coherent traffic snoops the same ports
        lines = [line_address(index % 2, 0x150 + index, 0x600 + index) for index in range(8)]

        async def coherent():
            for index, addr in enumerate(lines):
                await self.masters[index % 4].store(addr, self.rng.randbytes(16))
                await self.masters[(index + 1) % 4].load(addr)
                await self.masters[(index + 2) % 4].load(addr)

        async def messages(orig, first):
            for step in range(4):
                await self.send(orig, first + step, two_part=step % 2 == 0, arid=0x38 + orig)

        traffic = cocotb.start_soon(coherent())
        tasks = [cocotb.start_soon(messages(orig, 100 + 10 * orig)) for orig in range(NUM_ACE)]
        for task in tasks:
            await task
        await traffic
        self.log(f"16 concurrent messages delivered with coherent traffic on {len(lines)} lines")
        self.check_one_at_a_time()
        self.check_syncs(since, [])
        await self.finish(lines)
        TimeoutQuarantineTest.check_other_syndromes(self)


@pyuvm.test()
class DvmSyncTest(DvmTest):
    """Each originator's DVM Complete comes only after the last of its targets' DVM Completes."""

    async def body(self):
        await self.setup()

        # A DVM Complete from a port that owes none is answered and ignored
        op = await self.masters[3].dvm_complete()
        self.expect(op.resp == RESP_OKAY and len(op.beats) == 1, f"M3 DVM Complete owing none got "
                    f"{[hex(r) for _, r in op.beats]}, expected one OKAY beat")
        since = now()
        syncs = []
        for orig in range(NUM_ACE):
            targets = self.live_targets(orig)
            for index, port in enumerate(targets):
                self.masters[port].dvm_complete_delay = (20, 90, 200)[(index + orig) % 3]
            count = len(self.masters[orig].dvm_complete_seen)
            addr, targets, last_cr = await self.sync(orig, orig)
            syncs.append((orig, addr, targets))
            cycle = await self.dvm_complete_at(orig, count + 1, 2000)
            self.log(f"M{orig} Sync: last CR at {last_cr}, AC DVM Complete at {cycle}")

        # Syncs from every port at once, each target owing them in the order received
        for master in self.masters:
            master.dvm_complete_delay = lambda: self.rng.randint(1, 120)
        for round_number in range(3):
            counts = [len(master.dvm_complete_seen) for master in self.masters]
            tasks = [cocotb.start_soon(self.sync(orig, 16 + 4 * round_number + orig)) for orig in range(NUM_ACE)]
            for orig, task in enumerate(tasks):
                addr, targets, _ = await task
                syncs.append((orig, addr, targets))
            for orig in range(NUM_ACE):
                await self.dvm_complete_at(orig, counts[orig] + 1, 3000)
            self.log(f"round {round_number}: four Syncs at once completed")
        await ClockCycles(self.clock, 50)
        self.check_one_at_a_time()
        self.check_syncs(since, syncs)
        await self.finish([])
        TimeoutQuarantineTest.check_other_syndromes(self)


@pyuvm.test()
class DvmSnoopTimeoutTest(DvmTest):
    """A target that answers no DVM snoop times out as for any snoop, and the message completes without it."""

    snoop_timeout = 300

    async def body(self):
        await self.setup()
        m0, m1, m2, m3 = self.masters
        self.ref.faulty = {m2.port, m3.port}
        for orig, silent, two_part in ((0, m2, True), (1, m3, False)):
            port = silent.port
            silent.respond_to_snoops = False
            since = now()
            if two_part:
                first = message_addr(10 + orig) | 1
                parts = [first, second_part(10 + orig)]
                ops = await self.masters[orig].dvm_message(first, parts[1], arid=0x30 + orig)
                self.check_delivery(orig, parts, ops, since, [p for p in self.live_targets(orig) if p != port],
                                    silent=[port])
                syncs = []
            else:
                addr, targets, _ = await self.sync(orig, 11, silent=[port])
                parts = [addr]
                ops = []
                syncs = [(orig, addr, targets)]
            acs = self.monitor.dvm_acs(port, since)
            if acs:
                fault = Fault("DVM CR missing", SYN_SNOOP_TIMEOUT, port, CHAN_CR, 0, parts[0], acs[0][0],
                              self.snoop_timeout)
                await self.expect_logged(fault)
                for op in ops:
                    self.expect(op.t_last >= acs[0][0] + self.snoop_timeout,
                                f"R of the message at {op.t_last}, before port {port}'s snoop timed out")
            quarantined = await self.wait_quarantine(port, LOG_SLACK)
            self.expect(quarantined is not None, f"port {port} not quarantined after its DVM snoop timed out")
            if syncs:
                await self.dvm_complete_at(orig, 1, 1000)
                self.check_syncs(since, syncs, exempt={port})
            self.log(f"M{orig} {'two-part message' if two_part else 'Sync'}: port {port} timed out and was "
                     f"quarantined, the others answered")
            silent.master_reset()
            self.ref.release(port)
            await self.release(port)
        await self.send(3, 12, two_part=True)
        await self.finish([])
        TimeoutQuarantineTest.check_other_syndromes(self, m2.port, m3.port)


@pyuvm.test()
class DvmRandomTest(DvmTest):
    """Random DVM messages and Syncs from every ACE port, mixed with coherent traffic on shared lines."""

    steps = 24

    async def body(self):
        await self.setup()
        lines = [line_address(index % 2, 0x2A0 + index, 0x740 + index) for index in range(12)]
        for master in self.masters:
            rng = random.Random(f"{self.seed}:dvm-target{master.port}")
            master.dvm_cr_delay = lambda rng=rng: rng.randint(0, 20)
            master.dvm_complete_delay = lambda rng=rng: rng.randint(0, 100)
        numbers = itertools.count(1000)
        since = now()
        syncs = []

        async def dvm(orig):
            rng = random.Random(f"{self.seed}:dvm{orig}")
            master = self.masters[orig]
            for _ in range(self.steps):
                choice = rng.random()
                number = next(numbers)
                if choice < 0.3:
                    count = len(master.dvm_complete_seen)
                    addr, targets, _ = await self.sync(orig, number)
                    syncs.append((orig, addr, targets))
                    await self.dvm_complete_at(orig, count + 1, 3000)
                else:
                    await self.send(orig, number, two_part=choice < 0.65)
                await ClockCycles(self.clock, rng.randint(0, 30))

        async def coherent(master):
            rng = random.Random(f"{self.seed}:coherent{master.port}")
            for _ in range(3 * self.steps):
                addr = rng.choice(lines)
                if rng.random() < 0.5:
                    await master.load(addr)
                else:
                    await master.store(addr + 8 * rng.randrange(8), rng.randbytes(8))

        tasks = [cocotb.start_soon(dvm(orig)) for orig in range(NUM_ACE)]
        tasks += [cocotb.start_soon(coherent(master)) for master in self.masters]
        for task in tasks:
            await task
        self.log(f"{NUM_ACE * self.steps} DVM operations, {len(syncs)} of them Syncs, with coherent traffic")
        await ClockCycles(self.clock, 50)
        self.check_one_at_a_time()
        self.check_syncs(since, syncs)
        await self.finish(lines)
        TimeoutQuarantineTest.check_other_syndromes(self)


# Design review case DR-7
@pyuvm.test()
class DvmTimeoutTest(DvmTest):
    """A target that never sends its DVM Complete is logged and quarantined, and the originator completes."""

    dvm_timeout = 300

    async def body(self):
        await self.setup()
        m0, m1, m2, hung = self.masters
        port = hung.port
        self.ref.faulty = {port}
        m1.dvm_complete_delay = 10
        m2.dvm_complete_delay = 40
        hung.dvm_complete_hang = True
        since = now()

        addr, targets, last_cr = await self.sync(0, 1)
        fault = self.timeout_fault(port, addr, last_cr)
        cycle = await self.dvm_complete_at(0, 1, self.dvm_timeout + LOG_SLACK)
        self.expect(await self.expect_logged(fault), f"no DVM_TIMEOUT logged for port {port}")
        quarantined = await self.wait_quarantine(port, LOG_SLACK)
        self.expect(quarantined is not None, f"port {port} not quarantined after DVM_TIMEOUT")
        faults = await self.regs.read(REG_PORT_FAULTS + 4 * port) & 0xFFFF
        self.expect(faults == 1, f"PORT_FAULTS{port} reads {faults} after one DVM_TIMEOUT")
        entries = self.dvm_timeouts(port)
        if entries:
            self.log(f"DVM_TIMEOUT logged: {describe(entries[0])}, last CR at {last_cr}")
            self.expect(entries[0]["cycle"] >= last_cr + self.dvm_timeout - TIMER_SLACK,
                        f"DVM_TIMEOUT seen at cycle {entries[0]['cycle']}, before the last CR at {last_cr} plus "
                        f"DVM_TIMEOUT {self.dvm_timeout}")
        if cycle is not None:
            self.expect(cycle >= last_cr + self.dvm_timeout - TIMER_SLACK,
                        f"M0 got its AC DVM Complete at {cycle}, before port {port}'s DVM_TIMEOUT ran out")
            self.log(f"M0 AC DVM Complete at {cycle}, {cycle - last_cr} cycles after the last CR")
        self.check_syncs(since, [(0, addr, targets)], exempt={port})

        # The quarantined port gets no DVM messages
        self.quarantined = {port}
        await self.send(0, 2, two_part=True)
        await self.send(1, 3)
        self.log(f"messages skip quarantined port {port}")

        # Released, it is a target again
        hung.master_reset()
        hung.dvm_complete_hang = False
        self.ref.release(port)
        await self.release(port)
        self.quarantined = set()
        await self.send(2, 4, two_part=True)
        since = now()
        addr, targets, _ = await self.sync(1, 5)
        await self.dvm_complete_at(1, 1, 1000)
        self.check_syncs(since, [(1, addr, targets)])
        await self.finish([])
        TimeoutQuarantineTest.check_other_syndromes(self, port)


# Design review case SR-6
@pyuvm.test()
class DvmWaitPauseTest(DvmTest):
    """A target whose read waits on a dead cluster sends its DVM Complete late, and is not quarantined for it."""

    snoop_timeout = 600
    dvm_timeout = 300

    async def body(self):
        await self.setup()
        m0, m1, target, dead = self.masters
        self.ref.faulty = {dead.port}
        x = line_address(0, 0x260, 0x700)
        await dead.store(x, self.rng.randbytes(LINE_BYTES))
        self.ref.expose([x])
        target.dvm_complete_hang = True

        # The Sync has every CR before the dead cluster stops answering
        since = now()
        addr, targets, last_cr = await self.sync(0, 1)
        dead.arm_drop_cr()
        read = cocotb.start_soon(self.read_line(target, x))
        op = await read
        self.expect(op.resp == RESP_SLVERR, f"M{target.port} read of the dead owner's 0x{x:x} got RRESP "
                    f"{op.resp}, expected SLVERR")
        complete_ar = now()
        await target.dvm_complete()
        late = complete_ar - last_cr
        self.log(f"M{target.port} read ended {op.t_last - last_cr} cycles after the Sync's last CR, "
                 f"DVM Complete sent {late} cycles after it")
        self.expect(late > self.dvm_timeout, f"the DVM Complete was only {late} cycles late, so the pause was "
                    f"not exercised (DVM_TIMEOUT {self.dvm_timeout})")

        # The dead cluster is caught, the waiting target is not
        fault = dead.faults[-1]
        fault.timeout = self.snoop_timeout
        await self.expect_logged(fault)
        cycle = await self.dvm_complete_at(0, 1, 1000)
        await ClockCycles(self.clock, LOG_SLACK)
        self.expect(not self.dvm_timeouts(), f"DVM_TIMEOUT logged: {[describe(e) for e in self.dvm_timeouts()]}")
        quarantine = await self.regs.read(REG_QUARANTINE)
        self.expect(not quarantine >> target.port & 1, f"port {target.port} quarantined, QUARANTINE 0x{quarantine:x}")
        self.log(f"M0 AC DVM Complete at {cycle}, QUARANTINE 0x{quarantine:x}")
        self.check_syncs(since, [(0, addr, targets)])

        dead.master_reset()
        self.ref.release(dead.port)
        await self.release(dead.port)
        await self.finish([x])
        TimeoutQuarantineTest.check_other_syndromes(self, dead.port)


# Design review case DR-14
@pyuvm.test()
class DvmPauseCapTest(DvmTest):
    """A target that always has a read waiting on a slow peer and never sends DVM Complete is still caught."""

    snoop_timeout = 400
    dvm_timeout = 300

    async def body(self):
        await self.setup()
        m0, slow, target, m3 = self.masters
        self.ref.faulty = {target.port}
        lines = [line_address(index % 2, 0x270 + index, 0x710 + index) for index in range(8)]
        for addr in lines:
            await slow.load(addr)
        target.dvm_complete_hang = True

        since = now()
        addr, targets, last_cr = await self.sync(0, 1)
        slow.cr_delay = self.snoop_timeout - 120
        running = {"on": True}

        async def reader(offset):
            index = offset
            while running["on"]:
                await target.read(lines[index % len(lines)], Txn.READ_ONCE)
                index += 4

        readers = [cocotb.start_soon(reader(offset)) for offset in range(4)]
        fault = self.timeout_fault(target.port, addr, last_cr)
        fault.timeout = self.dvm_timeout + self.snoop_timeout
        logged = await self.expect_logged(fault, "DR-14: ")
        running["on"] = False
        entries = self.dvm_timeouts(target.port)
        if logged and entries:
            seen = entries[0]["cycle"] - last_cr
            self.log(f"DVM_TIMEOUT of port {target.port} seen {seen} cycles after the last CR, bound "
                     f"{self.dvm_timeout} + {self.snoop_timeout}")
            self.expect(seen >= self.dvm_timeout + self.snoop_timeout - 100,
                        f"DVM_TIMEOUT seen {seen} cycles after the last CR, so the timer did not pause while "
                        f"port {target.port} waited")
        quarantined = await self.wait_quarantine(target.port, LOG_SLACK)
        self.expect(quarantined is not None, f"port {target.port} not quarantined after DVM_TIMEOUT")
        await self.dvm_complete_at(0, 1, LOG_SLACK)
        self.check_syncs(since, [(0, addr, targets)], exempt={target.port})

        # Responses to a quarantined port are dropped, so its master must be reset before the readers can end
        slow.cr_delay = 0
        if quarantined is not None:
            target.master_reset()
        for task in readers:
            await task
        if quarantined is not None:
            self.ref.release(target.port)
            await self.release(target.port)
        await self.finish(lines)
        TimeoutQuarantineTest.check_other_syndromes(self, target.port)


# Design review case DR-15
@pyuvm.test()
class DvmCompleteOrderTest(DvmTest):
    """A DVM Complete with the ARID of a read waiting on memory is taken at once and answered after it."""

    async def body(self):
        await self.setup()
        env = self.env
        m0, target, m2, m3 = self.masters
        env.mem.set_latency(400)
        target.dvm_complete_hang = True
        target.rack_delay = 50
        lines = [line_address(index % 2, 0x280 + index, 0x720 + index) for index in range(16)]
        shared_id = 5

        # Hold every normal read slot of the target with reads waiting on memory
        since = now()
        reads = [cocotb.start_soon(self.read_line(target, addr, arid=index)) for index, addr in enumerate(lines)]
        while len([a for a in self.monitor.ports[target.port].ar if a[0] > since]) < len(lines):
            await RisingEdge(self.clock)
        addr, targets, last_cr = await self.sync(0, 1)
        complete = cocotb.start_soon(target.dvm_complete(arid=shared_id))
        originator = await self.dvm_complete_at(0, 1, 1000)
        results = [await task for task in reads]
        op = await complete

        # The DVM Complete was taken while all sixteen reads were open
        trace = self.monitor.ports[target.port]
        complete_ar = [c for c, _, _, code in trace.ar if c > since and code == Snoop.DVM_COMPLETE]
        first_r = min(op_read.t_first for op_read in results)
        self.expect(complete_ar and complete_ar[0] < first_r, f"DVM Complete AR taken at {complete_ar}, not "
                    f"before the first R of the sixteen open reads at {first_r}")
        self.expect(originator is not None and originator < results[shared_id].t_first,
                    f"M0 AC DVM Complete at {originator}, not before the R of read ID {shared_id} at "
                    f"{results[shared_id].t_first}, so the Complete was not counted when its AR was taken")

        # Same-ID order: the read's four beats, then the DVM Complete's one
        beats = [(c, last) for c, rid, _, last in trace.r if rid == shared_id and c > since]
        self.expect([last for _, last in beats] == [0, 0, 0, 1, 1], f"R beats with ID {shared_id}: RLAST "
                    f"{[last for _, last in beats]}, expected the read's four beats then the DVM Complete's")
        self.expect(op.resp == RESP_OKAY and op.t_last > results[shared_id].t_last,
                    f"DVM Complete R at {op.t_last} with RRESP {op.resp}, read ID {shared_id} last beat at "
                    f"{results[shared_id].t_last}")
        self.log(f"DVM Complete AR at {complete_ar[:1]}, M0 AC DVM Complete at {originator}, read ID {shared_id} "
                 f"R at {results[shared_id].t_first} to {results[shared_id].t_last}, DVM Complete R at {op.t_last}")

        # RACK in R order: the line of the shared-ID read is released by its own RACK
        await m2.store(lines[shared_id], self.rng.randbytes(16))
        await ClockCycles(self.clock, 200)
        racks = [c for c in trace.rack if c > since]
        self.expect(len(racks) == len(lines) + 1, f"{len(racks)} RACKs from M{target.port}, expected "
                    f"{len(lines) + 1}")
        self.check_syncs(since, [(0, addr, targets)])
        env.mem.set_latency(env.mem_latency)
        await self.finish(lines)
        TimeoutQuarantineTest.check_other_syndromes(self)


@pyuvm.test()
class DvmQuarantineSyncTest(DvmTest):
    """Quarantine settles the Syncs a target owes at once and drops the quarantined originator's open Sync."""

    async def body(self):
        await self.setup()
        m0, m1, m2, m3 = self.masters
        self.ref.faulty = {m1.port, m2.port}

        # A target quarantined while it owes a DVM Complete
        m2.dvm_complete_hang = True
        since = now()
        addr, targets, last_cr = await self.sync(0, 1)
        await ClockCycles(self.clock, 100)
        self.expect(not m0.dvm_complete_seen, "M0 got its AC DVM Complete while M2 still owes its DVM Complete")
        written = now()
        await self.regs.write(REG_QUARANTINE, 1 << m2.port)
        cycle = await self.dvm_complete_at(0, 1, 200)
        self.log(f"M2 quarantined at {written}, M0 AC DVM Complete at {cycle}")
        self.check_syncs(since, [(0, addr, targets)], exempt={m2.port})
        m2.master_reset()
        m2.dvm_complete_hang = False
        self.ref.release(m2.port)
        await self.release(m2.port)

        # An originator quarantined while its Sync waits gets no DVM Complete
        m3.dvm_complete_hang = True
        addr, targets, _ = await self.sync(1, 2)
        await self.regs.write(REG_QUARANTINE, 1 << m1.port)
        written = now()
        await ClockCycles(self.clock, 20)
        await m3.dvm_complete()
        m3.dvm_complete_hang = False
        await ClockCycles(self.clock, 200)
        acs = [ac for ac in self.monitor.ports[m1.port].ac if ac[0] > written]
        self.expect(not acs, f"quarantined M1 got snoops {acs}")
        self.log("M1 quarantined with its Sync open: no DVM Complete sent to it")
        m1.master_reset()
        self.ref.release(m1.port)
        await self.release(m1.port)

        # Released, the originator's next Sync completes on its own targets' DVM Completes
        m3.dvm_complete_delay = 150
        since = now()
        addr, targets, _ = await self.sync(1, 3)
        cycle = await self.dvm_complete_at(1, 1, 1000)
        self.check_syncs(since, [(1, addr, targets)])
        self.log(f"released M1: next Sync completed at {cycle}")

        # A message waiting behind a slow one is not forwarded once its port is quarantined
        m2.dvm_cr_delay = 250
        first = cocotb.start_soon(self.send(0, 4))
        await ClockCycles(self.clock, 20)
        waiting = message_addr(5)
        second = cocotb.start_soon(m1.dvm_message(waiting, arid=0x31, check=False))
        await ClockCycles(self.clock, 20)
        await self.regs.write(REG_QUARANTINE, 1 << m1.port)
        await first
        await ClockCycles(self.clock, 300)
        reached = [port for port in range(NUM_ACE) if any(addr == waiting for _, addr in
                                                           self.monitor.dvm_acs(port, since))]
        self.expect(not reached, f"the waiting message of quarantined M1 reached ports {reached}")
        if second.done():
            ops = second.result()
            self.expect(ops[0].resp == RESP_SLVERR, f"the waiting message of quarantined M1 got RRESP "
                        f"{ops[0].resp}, expected SLVERR or no answer")
        self.log(f"message of M1 waiting at its quarantine: {'SLVERR' if second.done() else 'no answer'}, "
                 f"not forwarded")
        m2.dvm_cr_delay = 0
        m1.master_reset()
        await second
        self.ref.release(m1.port)
        await self.release(m1.port)
        self.expect(not self.dvm_timeouts(), f"DVM_TIMEOUT logged: {[describe(e) for e in self.dvm_timeouts()]}")
        await self.finish([])
        TimeoutQuarantineTest.check_other_syndromes(self)


# Design review case SR-6, barrier part
@pyuvm.test()
class DvmCompleteBarrierTest(DvmTest):
    """A DVM Complete passes a read barrier that waits for the memory B of an earlier write."""

    async def body(self):
        await self.setup()
        env = self.env
        m0, m1, target, m3 = self.masters
        target.dvm_complete_hang = True
        x = line_address(0, 0x290, 0x730)
        y = line_address(1, 0x291, 0x731)

        # Hold the write's memory B, so that the barrier behind it stays pending
        env.mem.hold_writes(0, True)
        write = cocotb.start_soon(target.write_unique(x, Txn.WRITE_UNIQUE, self.rng.randbytes(LINE_BYTES)))
        await ClockCycles(self.clock, 50)
        barrier = cocotb.start_soon(target.barrier(arid=9, awid=9))
        await ClockCycles(self.clock, 20)
        later = cocotb.start_soon(self.read_line(target, y, arid=10))
        await ClockCycles(self.clock, 20)

        since = now()
        addr, targets, _ = await self.sync(0, 1)
        complete = await target.dvm_complete(arid=11)
        cycle = await self.dvm_complete_at(0, 1, 500)
        pending = not write.done() and not barrier.done() and not later.done()
        self.expect(pending, "the write, the barrier or the read behind it finished while the memory B was held")
        self.expect(complete.resp == RESP_OKAY and len(complete.beats) == 1,
                    f"DVM Complete behind a pending barrier got {[hex(r) for _, r in complete.beats]}")
        self.log(f"DVM Complete R at {complete.t_last} and M0 AC DVM Complete at {cycle} while the barrier waits")

        # Let the write finish; the barrier and the read behind it follow
        env.mem.hold_writes(0, False)
        await write
        bar_read, bar_write = await barrier
        op = await later
        self.expect(bar_read.resp == RESP_OKAY and bar_write.bresp == RESP_OKAY and op.resp == RESP_OKAY,
                    f"barrier RRESP {bar_read.resp} BRESP {bar_write.bresp}, later read RRESP {op.resp}")
        self.expect(bar_read.t_last > complete.t_last, f"barrier R at {bar_read.t_last}, not after the DVM "
                    f"Complete's R at {complete.t_last}")
        self.log(f"barrier R at {bar_read.t_last}, later read R at {op.t_last}")
        self.check_syncs(since, [(0, addr, targets)])
        await self.finish([x, y])
        TimeoutQuarantineTest.check_other_syndromes(self)


@pyuvm.test()
class DvmLiteQuarantineTest(DvmTest):
    """ACE-Lite DVM gets DECERR, and quarantined ports neither receive nor send DVM messages."""

    async def body(self):
        await self.setup()
        env = self.env
        m0, m1, m2, m3 = self.masters
        self.ref.faulty = {lite.port for lite in env.lite}

        # DVM on ACE-Lite ports
        for index, lite in enumerate(env.lite):
            for txn in (Txn.DVM_MESSAGE, Txn.DVM_COMPLETE):
                addr = message_addr(200 + index) if txn == Txn.DVM_MESSAGE else 0
                arid = 0x90 + index
                since = now()
                beats, _, _ = await lite.raw_read(addr, txn, arid=arid, length=0)
                self.expect(len(beats) == 1 and beats[0][1] == RESP_DECERR and beats[0][2] == 1,
                            f"port {lite.port} {txn.value}: beats {beats}, expected one DECERR beat")
                await ClockCycles(self.clock, 100)
                found = self.syndromes.find(lambda e: e["code"] == SYN_TYPE_NOT_ALLOWED and e["port"] == lite.port
                                            and e["chan"] == CHAN_AR and e["id"] == arid and e["addr"] == addr)
                self.expect(found, f"no TYPE_NOT_ALLOWED for port {lite.port} {txn.value}")
                acs = [ac for port in range(NUM_ACE) for ac in self.monitor.ports[port].ac if ac[0] > since]
                self.expect(not acs, f"port {lite.port} {txn.value} caused snoops {acs}")
        self.log("ACE-Lite DVM Message and DVM Complete answered DECERR with TYPE_NOT_ALLOWED")

        # A quarantined target receives nothing
        await self.regs.write(REG_QUARANTINE, 1 << m2.port)
        self.quarantined = {m2.port}
        await self.send(0, 1, two_part=True)
        await self.send(3, 2)
        since = now()
        addr, targets, _ = await self.sync(1, 3)
        await self.dvm_complete_at(1, 1, 1000)
        self.check_syncs(since, [(1, addr, targets)])
        self.log(f"port {m2.port} quarantined: messages and a Sync skip it")

        # A quarantined originator's message is answered SLVERR and goes nowhere
        since = now()
        ops = await m2.dvm_message(message_addr(4), arid=0x32, check=False)
        self.expect(ops[0].resp == RESP_SLVERR and len(ops[0].beats) == 1,
                    f"quarantined M2 DVM message got {[hex(r) for _, r in ops[0].beats]}, expected one SLVERR beat")
        acs = [ac for port in range(NUM_ACE) for ac in self.monitor.dvm_acs(port, since)]
        self.expect(not acs, f"DVM message of quarantined M2 reached AC: {acs}")

        # A Sync with no target is followed at once by its DVM Complete
        await self.regs.write(REG_QUARANTINE, 1 << m1.port | 1 << m3.port)
        self.quarantined = {m1.port, m2.port, m3.port}
        count = len(m0.dvm_complete_seen)
        addr, targets, last_cr = await self.sync(0, 5)
        cycle = await self.dvm_complete_at(0, count + 1, 200)
        self.log(f"Sync with no target: R at {last_cr}, AC DVM Complete at {cycle}")

        # Release every port; all of them are targets again
        for master in (m1, m2, m3):
            master.master_reset()
            self.ref.release(master.port)
            await self.release(master.port)
        self.quarantined = set()
        await self.send(0, 6, two_part=True)
        await self.finish([])
        TimeoutQuarantineTest.check_other_syndromes(self, *[lite.port for lite in env.lite])
