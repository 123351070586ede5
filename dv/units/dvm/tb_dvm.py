"""Unit testbench of the barrier and DVM unit against a Python model"""

import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
from zci_packing import Packed, bit  # noqa: E402

NUM_ACE = 4
ALL_PORTS = (1 << NUM_ACE) - 1
ADDR_W = 40

SNP_DVM_COMPLETE = 0b1110
SNP_DVM_MESSAGE = 0b1111
SYN_DVM_TIMEOUT = 22
CHAN_AC = 5
DVM_TWO_PART = 1 << 0
DVM_TYPE_SHIFT = 12
DVM_TYPE_SYNC = 0b100

# Cycles by which the unit's timer expiry may differ from the model's, because the contract fixes
# neither the start cycle nor the registering of i_port_wait
TIMER_SLACK = 4

# Bounds on the unit's answers on an idle unit
DONE_LIMIT = 6
COMPLETE_LIMIT = 12
DRAIN_LIMIT = 20000


DVM_REQ = Packed(("addr", ADDR_W), ("addr2", ADDR_W), ("two_part", 1), ("prot", 3))
DVM_SNP = Packed(("addr", ADDR_W), ("addr2", ADDR_W), ("two_part", 1), ("snoop", 4), ("targets", 4), ("prot", 3))
FLT = Packed(("code", 5), ("port", 3), ("id", 8), ("addr", ADDR_W), ("chan", 3))


def ports_of(mask):
    return [p for p in range(NUM_ACE) if bit(mask, p)]


def is_sync(addr):
    return (addr >> DVM_TYPE_SHIFT) & 0b111 == DVM_TYPE_SYNC


class Request:
    def __init__(self, uid, port, addr, addr2, two_part, prot):
        self.uid = uid
        self.port = port
        self.addr = addr
        self.addr2 = addr2
        self.two_part = two_part
        self.prot = prot
        self.sync = is_sync(addr)
        self.t_valid = None
        self.t_accept = None
        self.t_forward = None
        self.t_snp_done = None
        self.t_done = None

    def __repr__(self):
        kind = "Sync" if self.sync else ("two-part" if self.two_part else "one-part")
        return f"{kind} #{self.uid} of port {self.port} addr 0x{self.addr:x}"


class Sync:
    def __init__(self, req, targets, cycle):
        self.req = req
        self.orig = req.port
        self.targets = targets
        self.t_forward = cycle
        self.t_cr = None
        self.settled = {}
        self.timers = {}
        self.t_complete_due = None
        self.t_complete_sent = None
        self.t_closed = None
        self.dropped = False
        self.dropped_at = None

    def owing(self):
        return [t for t in ports_of(self.targets) if t not in self.settled]

    def __repr__(self):
        return f"Sync #{self.req.uid} of port {self.orig}"


class PortModel:
    """One ACE port: barrier levels and a queue of DVM requests, one open at a time."""

    def __init__(self, index):
        self.index = index
        self.queue = deque()
        self.present = None
        self.open = None
        self.rd = 0
        self.wr = 0
        self.bar_script = None
        self.bar_state = "idle"
        self.bar_at = 0
        self.bar_hold = 0
        self.bars_done = 0
        self.armed = True
        self.pulse_due = False


class Bench:
    def __init__(self, dut, seed=1, dvm_timeout=1000, snoop_timeout=500, ready_rate=1.0, snoop_delay=(2, 6),
                 complete_delay=None, quarantine_on_fault=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.errors = []
        self.ports = [PortModel(p) for p in range(NUM_ACE)]
        self.uid = 0
        self.dvm_timeout = dvm_timeout
        self.snoop_timeout = snoop_timeout
        self.ready_rate = ready_rate
        self.snoop_delay = snoop_delay
        self.quarantine_on_fault = quarantine_on_fault

        # Target behaviour: complete_delay(port, sync) gives cycles from the Sync's last CR, or None to hang
        self.complete_delay = complete_delay or (lambda port, sync: 5)
        self.early = {}
        self.lost = lambda snoop: 0
        self.cpl_pulses = {}
        self.quar = 0
        self.quar_history = deque([0, 0, 0], maxlen=3)
        self.port_wait = 0
        self.wait_fn = None
        self.ar_wait = 0
        self.ar_wait_fn = None

        # Snoop engine model
        self.engine_open = None
        self.engine_done_at = None
        self.snp_ready = 0
        self.last_snp = None

        # Sync bookkeeping
        self.owed = [deque() for _ in range(NUM_ACE)]
        self.syncs = []
        self.open_sync = [None] * NUM_ACE
        self.forwards = []
        self.faults_expected = []
        self.faults_seen = []
        self.quar_due = {}
        self.strict_latency = True
        self.completions = []
        self.sync_closed = [0] * NUM_ACE
        self.abandoned = []
        self.quar_since = [None] * NUM_ACE
        self.snp_valid_start = 0
        self.quar_log = []

    # Reporting
    def fail(self, text):
        text = f"cycle {self.cycle}: {text}"
        self.errors.append(text)
        self.dut._log.error(text)

    def log(self, text):
        self.dut._log.info(text)

    # Stimulus
    def message(self, port, two_part=None, sync=False, addr=None):
        """Queue one DVM request at a port and return it."""
        self.uid += 1
        rng = self.rng
        if addr is None:
            addr = rng.getrandbits(ADDR_W) & ~DVM_TWO_PART & ~(0b111 << DVM_TYPE_SHIFT)
            addr |= (DVM_TYPE_SYNC if sync else rng.choice([0, 1, 2, 3, 6])) << DVM_TYPE_SHIFT
            addr = (addr & ~(0xFFF << 16)) | (self.uid & 0xFFF) << 16
        if sync:
            two_part = False
        elif two_part is None:
            two_part = rng.random() < 0.5
        addr2 = rng.getrandbits(ADDR_W) if two_part else 0
        if two_part:
            addr |= DVM_TWO_PART
        req = Request(self.uid, port, addr, addr2, two_part, rng.getrandbits(3))
        self.ports[port].queue.append(req)
        return req

    def sync(self, port):
        return self.message(port, sync=True)

    def pulse_complete(self, port, cycle):
        while bit(self.cpl_pulses.get(cycle, 0), port):
            cycle += 1
        self.cpl_pulses[cycle] = self.cpl_pulses.get(cycle, 0) | 1 << port

    def set_quar(self, mask, cycle=None):
        if mask != self.quar:
            self.quar_log.append((self.cycle + 1 if cycle is None else cycle, mask))
        self.quar = mask
        for port in ports_of(mask):
            for cycle in list(self.cpl_pulses):
                self.cpl_pulses[cycle] &= ~(1 << port)

    # Clocking
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        dut.i_rst_n.value = 0
        self.drive()
        for _ in range(5):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def drive(self):
        dut = self.dut
        # A port offers its pair once both halves are ready; the ACE-Lite ports stay idle here
        dut.i_bar_ready.value = sum((port.rd & port.wr) << p for p, port in enumerate(self.ports))
        valid = 0
        word = 0
        for p, port in enumerate(self.ports):
            req = port.present
            if req is not None:
                valid |= 1 << p
                word |= DVM_REQ.pack(addr=req.addr, addr2=req.addr2, two_part=int(req.two_part),
                                     prot=req.prot) << (p * DVM_REQ.width)
        dut.i_dvm_valid.value = valid
        dut.i_dvm.value = word
        self.drive_cpl = self.cpl_pulses.pop(self.cycle, 0) & ~self.quar
        dut.i_dvm_cpl.value = self.drive_cpl
        dut.i_snp_ready.value = self.snp_ready
        self.drive_done = self.engine_open is not None and self.engine_done_at == self.cycle
        dut.i_snp_done.value = int(self.drive_done)
        self.drive_lost = self.lost(self.engine_open) & self.engine_open["targets"] if self.drive_done else 0
        dut.i_snp_lost.value = self.drive_lost
        dut.i_quar.value = self.quar
        dut.i_port_wait.value = self.port_wait
        dut.i_ar_wait.value = self.ar_wait
        dut.i_dvm_timeout.value = self.dvm_timeout
        dut.i_snoop_timeout.value = self.snoop_timeout
        self.drive_valid = valid

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        self.prepare()
        self.drive()
        await ReadOnly()
        self.sample()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return True
            await self.step()
        self.fail(f"{what} not reached in {limit} cycles")
        return False

    # Inputs of the next cycle
    def prepare(self):
        cycle = self.cycle
        rng = self.rng
        if self.wait_fn is not None:
            self.port_wait = self.wait_fn(cycle)
        if self.ar_wait_fn is not None:
            self.ar_wait = self.ar_wait_fn(cycle)
        for port, when in list(self.quar_due.items()):
            if cycle >= when:
                self.set_quar(self.quar | 1 << port, cycle)
                del self.quar_due[port]
        for port in self.ports:
            if port.bar_script is not None:
                self.step_barrier(port)
            if bit(self.quar, port.index):
                port.queue.clear()
                port.present = None
                if port.open is not None:
                    self.abandoned.append(port.open)
                    port.open = None
                continue
            if port.present is None and port.open is None and port.queue:
                port.present = port.queue.popleft()
                port.present.t_valid = cycle
        self.snp_ready = int(self.engine_open is None and rng.random() < self.ready_rate)

    def step_barrier(self, port):
        """Raise the two levels at scripted times and drop both in the cycle after the pulse."""
        script = port.bar_script
        if port.bar_state == "idle":
            if not script:
                return
            rd_at, wr_at, hold = script.popleft()
            port.bar_state = "pending"
            port.bar_rd_at = self.cycle + rd_at
            port.bar_wr_at = self.cycle + wr_at
            port.bar_hold = hold
        if port.bar_state == "pending":
            port.rd = int(self.cycle >= port.bar_rd_at)
            port.wr = int(self.cycle >= port.bar_wr_at)
        elif port.bar_state == "done":
            if self.cycle > port.bar_at + port.bar_hold:
                port.rd = port.wr = 0
                port.bar_state = "gap"
                port.bar_at = self.cycle
        elif port.bar_state == "gap":
            port.rd = port.wr = 0
            if self.cycle > port.bar_at + 1:
                port.bar_state = "idle"

    # Outputs of this cycle
    def sample(self):
        dut = self.dut
        cycle = self.cycle
        self.quar_history.append(self.quar)
        self.check_barriers(int(dut.o_bar_done.value))

        # Requests taken
        ready = int(dut.o_dvm_ready.value)
        for p, port in enumerate(self.ports):
            if bit(self.drive_valid, p) and bit(ready, p):
                req = port.present
                req.t_accept = cycle
                port.open = req
                port.present = None

        # Snoop engine handshake and completion
        snp_valid = int(dut.o_snp_valid.value)
        snp = DVM_SNP.unpack(int(dut.o_snp.value)) if snp_valid else None
        if self.last_snp is not None and (not snp_valid or snp != self.last_snp):
            self.fail(f"o_snp_valid dropped or o_snp changed before its handshake: {self.last_snp} then {snp}")
        if snp_valid and self.last_snp is None:
            self.snp_valid_start = cycle
        self.last_snp = None
        if snp_valid and self.snp_ready:
            self.on_snoop(snp)
        elif snp_valid:
            self.last_snp = snp
        if self.drive_done:
            self.on_snoop_done(self.engine_open, self.drive_lost)

        # Completes, quarantine and timers
        for p in ports_of(self.drive_cpl):
            self.on_complete(p)
        for p in range(NUM_ACE):
            if not bit(self.quar, p):
                self.quar_since[p] = None
            elif self.quar_since[p] is None:
                self.quar_since[p] = cycle
        for p in ports_of(self.quar):
            self.on_quarantine(p)
        self.tick_timers()
        self.update_syncs()

        # Answers to the ports and fault events
        done = int(dut.o_dvm_done.value)
        for p in ports_of(done):
            self.on_done(p)
        if int(dut.o_flt_valid.value):
            self.on_fault(FLT.unpack(int(dut.o_flt.value)))
        self.match_faults(final=False)

    def check_barriers(self, pulses):
        if pulses >> len(self.ports):
            self.fail(f"o_bar_done {pulses:#x} pulses a port that offered no pair")
        for p, port in enumerate(self.ports):
            pulse = bit(pulses, p)

            # A quarantined port answers its barriers itself, so a pulse to it is optional
            if any(bit(quar, p) for quar in self.quar_history) and port.pulse_due and not pulse:
                pulse = 1
            elif pulse != int(port.pulse_due):
                want = "a pulse" if port.pulse_due else "no pulse"
                self.fail(f"port {p}: o_bar_done {pulse}, expected {want} (levels rd {port.rd} wr {port.wr}, "
                          f"armed {port.armed})")
            if pulse and port.bar_state == "pending":
                port.bars_done += 1
                port.bar_state = "done"
                port.bar_at = self.cycle
            port.pulse_due = False
            if port.armed and port.rd and port.wr:
                port.pulse_due = True
                port.armed = False
            elif not port.armed and not port.rd and not port.wr and not pulse:
                port.armed = True

    def expected_targets(self, orig, since=None):
        """Target masks allowed for a snoop forwarded now.

        The targets are fixed once o_snp is valid, so any quarantine state from two cycles before that
        to now is allowed.
        """
        since = self.cycle - 2 if since is None else since
        masks = {quar for cycle, quar in self.quar_log if since <= cycle <= self.cycle}
        masks.add(self.quar_at(since))
        masks.update(self.quar_history)
        return {ALL_PORTS & ~(1 << orig) & ~quar for quar in masks}

    def quar_at(self, cycle):
        mask = 0
        for change, quar in self.quar_log:
            if change <= cycle:
                mask = quar
        return mask

    def on_snoop(self, snp):
        cycle = self.cycle
        if self.engine_open is not None:
            self.fail(f"DVM snoop {snp} taken while another is open")
        lo, hi = self.snoop_delay
        self.engine_open = snp
        self.engine_done_at = cycle + self.rng.randint(lo, hi)
        if snp["snoop"] == SNP_DVM_COMPLETE:
            self.on_complete_snoop(snp)
            return
        if snp["snoop"] != SNP_DVM_MESSAGE:
            self.fail(f"DVM snoop with ACSNOOP {snp['snoop']:04b}")
            return

        # Match the oldest taken request that has not been forwarded yet
        candidates = [port.open for port in self.ports if port.open is not None and port.open.t_forward is None]
        candidates += [req for req in self.abandoned if req.t_forward is None]
        match = [req for req in candidates if req.addr == snp["addr"]]
        if not match:
            self.fail(f"DVM snoop addr 0x{snp['addr']:x} matches no taken request ({candidates})")
            return
        req = match[0]
        req.t_forward = cycle
        snp["req"] = req
        if snp["two_part"] != int(req.two_part) or snp["prot"] != req.prot or \
                (req.two_part and snp["addr2"] != req.addr2):
            self.fail(f"{req} forwarded as {snp}, expected addr2 0x{req.addr2:x} two_part {int(req.two_part)} "
                      f"prot {req.prot}")
        allowed = self.expected_targets(req.port, self.snp_valid_start - 2)
        if snp["targets"] not in allowed:
            masks = [f"{mask:04b}" for mask in sorted(allowed)]
            self.fail(f"{req} forwarded to targets {snp['targets']:04b}, expected {masks} (o_snp valid from "
                      f"{self.snp_valid_start}, presented at {req.t_valid}, taken at {req.t_accept}, QUARANTINE "
                      f"changes {self.quar_log[-3:]})")
        self.check_turn(req)
        self.forwards.append((cycle, req.port))
        if req.sync:
            if self.open_sync[req.port] is not None:
                self.fail(f"{req} forwarded while {self.open_sync[req.port]} is still open")
            sync = Sync(req, snp["targets"], cycle)
            snp["sync"] = sync
            self.syncs.append(sync)
            self.open_sync[req.port] = sync
            for target in ports_of(sync.targets):
                self.owed[target].append(sync)
                if target in self.early:
                    self.pulse_complete(target, cycle + self.early.pop(target))

    def check_turn(self, req):
        """No port is forwarded twice while a request of another port waits to be forwarded."""
        for port in self.ports:
            other = port.open if port.open is not None and port.open.t_forward is None else port.present
            if other is None or other.port == req.port or other.t_valid is None or bit(self.quar, other.port):
                continue
            if other.sync and self.open_sync[other.port] is not None:
                continue
            since = max(other.t_valid, self.sync_closed[other.port] if other.sync else 0) + 2
            passed = [cycle for cycle, p in self.forwards if p == req.port and cycle > since]
            if passed:
                self.fail(f"{req} forwarded, the second of port {req.port} since cycle {passed[0]}, while {other} "
                          f"waits from cycle {since - 2}")

    def on_complete_snoop(self, snp):
        cycle = self.cycle
        if snp["addr"] != 0 or snp["two_part"] or len(ports_of(snp["targets"])) != 1:
            self.fail(f"DVM Complete snoop {snp}, expected addr 0, one part and one target")
            return
        orig = ports_of(snp["targets"])[0]
        sync = self.open_sync[orig]
        if sync is None:
            # Taken after a quarantine, but decided before it
            late = [s for s in self.syncs if s.orig == orig and s.dropped and s.t_complete_sent is None
                    and s.dropped_at >= self.snp_valid_start - 2]
            sync = late[-1] if late else None
        snp["complete_of"] = sync
        if sync is None:
            self.fail(f"DVM Complete snoop to port {orig}, which has no open Sync")
            return
        if sync.t_complete_sent is not None:
            self.fail(f"second DVM Complete snoop for {sync}")
        if snp["prot"] != sync.req.prot:
            self.fail(f"DVM Complete snoop for {sync} with ACPROT {snp['prot']}, expected the Sync's {sync.req.prot}")
        if sync.t_complete_due is None or cycle <= sync.t_complete_due:
            owing = sync.owing()
            self.fail(f"DVM Complete snoop for {sync} at cycle {cycle}, before its targets completed "
                      f"(due {sync.t_complete_due}, still owing {owing})")
        if self.quar_since[orig] is not None and self.quar_since[orig] < self.snp_valid_start - 2:
            self.fail(f"DVM Complete snoop to port {orig}, quarantined since cycle {self.quar_since[orig]}")
        sync.t_complete_sent = cycle
        if self.strict_latency and sync.t_complete_due is not None and cycle > sync.t_complete_due + COMPLETE_LIMIT:
            self.fail(f"DVM Complete snoop for {sync} {cycle - sync.t_complete_due} cycles after its last "
                      f"completion, limit {COMPLETE_LIMIT}")

    def on_snoop_done(self, snp, lost):
        cycle = self.cycle
        self.engine_open = None
        self.engine_done_at = None
        if "complete_of" in snp:
            sync = snp["complete_of"]
            if sync is not None:
                sync.t_closed = cycle
                self.sync_closed[sync.orig] = cycle
                if self.open_sync[sync.orig] is sync:
                    self.open_sync[sync.orig] = None
            return
        req = snp.get("req")
        if req is None:
            return
        req.t_snp_done = cycle
        sync = snp.get("sync")
        if sync is None:
            return
        sync.t_cr = cycle
        for target in ports_of(lost):
            self.settle(sync, target, "lost")
        for target in sync.owing():
            sync.timers[target] = [0, 0]
            delay = self.complete_delay(target, sync)
            if delay is not None:
                self.pulse_complete(target, cycle + delay)

    def settle(self, sync, target, how):
        if target in sync.settled:
            return
        sync.settled[target] = (self.cycle, how)
        if sync in self.owed[target]:
            self.owed[target].remove(sync)

    def on_complete(self, port):
        if self.owed[port]:
            sync = self.owed[port][0]
            self.settle(sync, port, "complete")
            self.completions.append((self.cycle, port, sync))

    def on_quarantine(self, port):
        for sync in list(self.owed[port]):
            self.settle(sync, port, "quarantine")
        sync = self.open_sync[port]
        if sync is not None and sync.t_complete_sent is None and not sync.dropped:
            sync.dropped = True
            sync.dropped_at = self.cycle
            self.sync_closed[port] = self.cycle
            self.open_sync[port] = None

    def tick_timers(self):
        if not self.dvm_timeout:
            return
        for target in range(NUM_ACE):
            for sync in list(self.owed[target]):
                if sync.t_cr is None or sync.t_cr >= self.cycle:
                    continue
                timer = sync.timers[target]
                # A target whose port holds an AR neither counts nor uses up its pause
                if bit(self.ar_wait, target):
                    continue
                if bit(self.port_wait, target) and timer[1] < self.snoop_timeout:
                    timer[1] += 1
                else:
                    timer[0] += 1
                if timer[0] >= self.dvm_timeout:
                    self.settle(sync, target, "timeout")
                    self.faults_expected.append({"cycle": self.cycle, "port": target, "addr": sync.req.addr,
                                                 "sync": sync, "seen": None})
                    if self.quarantine_on_fault:
                        self.quar_due.setdefault(target, self.cycle + 3)

    def update_syncs(self):
        for sync in self.syncs:
            if sync.t_complete_due is None and sync.t_cr is not None and not sync.owing():
                last = max([sync.t_cr] + [cycle for cycle, _ in sync.settled.values()])
                timed_out = any(how == "timeout" for _, how in sync.settled.values())
                sync.t_complete_due = last - (TIMER_SLACK if timed_out else 0)

    def on_done(self, port):
        cycle = self.cycle
        req = self.ports[port].open
        if req is None:
            late = [r for r in self.abandoned if r.port == port and r.t_done is None]
            if late:
                late[0].t_done = cycle
                self.abandoned.remove(late[0])
                return
            self.fail(f"o_dvm_done to port {port}, which has no open request")
            return
        if req.t_snp_done is None:
            # A Sync with no target may be answered without a snoop
            if req.sync and req.t_forward is None and any(targets == 0 for targets in
                                                          self.expected_targets(port)):
                sync = Sync(req, 0, cycle)
                sync.t_cr = cycle
                self.syncs.append(sync)
                self.open_sync[port] = sync
                req.t_forward = req.t_snp_done = cycle
            else:
                self.fail(f"o_dvm_done for {req} before its snoop completed")
                return
        if self.strict_latency and cycle > req.t_snp_done + DONE_LIMIT:
            self.fail(f"o_dvm_done for {req} {cycle - req.t_snp_done} cycles after i_snp_done")
        req.t_done = cycle
        self.ports[port].open = None

    def on_fault(self, flt):
        self.faults_seen.append({"cycle": self.cycle, "flt": flt, "matched": False})

    def match_faults(self, final):
        for seen in self.faults_seen:
            if seen["matched"]:
                continue
            flt = seen["flt"]
            for want in self.faults_expected:
                if want["seen"] is None and flt["code"] == SYN_DVM_TIMEOUT and flt["port"] == want["port"] \
                        and flt["chan"] == CHAN_AC and flt["id"] == 0 and flt["addr"] == want["addr"] \
                        and abs(seen["cycle"] - want["cycle"]) <= TIMER_SLACK + NUM_ACE:
                    want["seen"] = seen["cycle"]
                    seen["matched"] = True
                    self.log(f"DVM_TIMEOUT of port {flt['port']} for {want['sync']} at cycle {seen['cycle']}, "
                             f"model {want['cycle']}")
                    break
            else:
                if final or self.cycle > seen["cycle"] + TIMER_SLACK + NUM_ACE:
                    self.fail(f"fault event {flt} at cycle {seen['cycle']} matches no expected DVM timeout "
                              f"(expected {[(w['cycle'], w['port']) for w in self.faults_expected if not w['seen']]})")
                    seen["matched"] = True
        for want in self.faults_expected:
            if want["seen"] is None and (final or self.cycle > want["cycle"] + TIMER_SLACK + NUM_ACE):
                self.fail(f"no DVM_TIMEOUT event for port {want['port']}, {want['sync']} (model cycle "
                          f"{want['cycle']})")
                want["seen"] = -1

    # End of a test
    def idle(self):
        if any(port.queue or port.present or port.open for port in self.ports):
            return False
        if self.engine_open is not None or self.cpl_pulses or self.quar_due:
            return False
        return all(sync.dropped or sync.t_closed is not None for sync in self.syncs)

    async def drain(self, limit=DRAIN_LIMIT):
        if not await self.run_until(self.idle, limit, "idle unit"):
            for port in self.ports:
                self.fail(f"port {port.index}: queue {list(port.queue)}, presented {port.present}, open {port.open}")
            for sync in self.syncs:
                if not sync.dropped and sync.t_closed is None:
                    self.fail(f"{sync} still open: owing {sync.owing()}, due {sync.t_complete_due}, "
                              f"sent {sync.t_complete_sent}")
        await self.run(TIMER_SLACK + NUM_ACE + 2)
        self.match_faults(final=True)

    def finish(self):
        for port in self.ports:
            if port.bar_script is not None and (port.bar_script or port.bar_state != "idle"):
                self.fail(f"port {port.index}: barriers left ({len(port.bar_script)} queued, {port.bar_state})")
        self.log(f"{self.cycle} cycles, {len(self.syncs)} Syncs, {len(self.forwards)} messages forwarded, "
                 f"{len(self.faults_seen)} fault events, "
                 f"{sum(port.bars_done for port in self.ports)} barriers")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


def barrier_script(rng, count, hold=(0, 0)):
    return deque((rng.randint(0, 8), rng.randint(0, 8), rng.randint(*hold)) for _ in range(count))


# Barriers
@cocotb.test()
async def test_barrier_pairing(dut):
    """Both levels high give one pulse a cycle later, and the port drops its levels after it."""
    bench = Bench(dut)
    await bench.start()
    for port in bench.ports:
        port.bar_script = barrier_script(bench.rng, 40)
    await bench.run_until(lambda: all(not p.bar_script and p.bar_state == "idle" for p in bench.ports), 4000,
                          "all barriers done")
    for port in bench.ports:
        bench.log(f"port {port.index}: {port.bars_done} barrier pulses")
        if port.bars_done != 40:
            bench.fail(f"port {port.index}: {port.bars_done} barrier pulses, expected 40")
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_barrier_late_drop(dut):
    """Levels held high for a few cycles after the pulse give no second pulse."""
    bench = Bench(dut, seed=2)
    await bench.start()
    for port in bench.ports:
        port.bar_script = barrier_script(bench.rng, 30, hold=(1, 5))
    await bench.run_until(lambda: all(not p.bar_script and p.bar_state == "idle" for p in bench.ports), 4000,
                          "all barriers done")
    for port in bench.ports:
        if port.bars_done != 30:
            bench.fail(f"port {port.index}: {port.bars_done} barrier pulses, expected 30")
    await bench.drain()
    bench.finish()


# DVM messages
@cocotb.test()
async def test_dvm_messages(dut):
    """One-part and two-part messages from every port, forwarded unchanged to every other port."""
    bench = Bench(dut, seed=3, ready_rate=0.6, snoop_delay=(2, 20))
    await bench.start()
    for _ in range(20):
        for port in range(NUM_ACE):
            bench.message(port)
    await bench.drain()
    bench.log(f"forward order: {[p for _, p in bench.forwards][:24]}")
    bench.finish()


@cocotb.test()
async def test_dvm_turns(dut):
    """Every port keeps a message waiting, so the originators must be taken in turn."""
    bench = Bench(dut, seed=4, ready_rate=1.0, snoop_delay=(1, 3))
    await bench.start()
    for _ in range(30):
        for port in range(NUM_ACE):
            bench.message(port)
    await bench.drain()
    counts = [sum(1 for _, p in bench.forwards if p == port) for port in range(NUM_ACE)]
    bench.log(f"forwards per port {counts}, order {[p for _, p in bench.forwards][:16]}")
    bench.finish()


# DVM Sync
@cocotb.test()
async def test_sync_complete(dut):
    """The originator's DVM Complete follows the last target's, whichever port is last."""
    delays = {}
    bench = Bench(dut, seed=5, complete_delay=lambda port, sync: delays[port])
    await bench.start()
    for orig in range(NUM_ACE):
        targets = [p for p in range(NUM_ACE) if p != orig]
        for index, port in enumerate(targets):
            delays[port] = (10, 40, 90)[(index + orig) % 3]
        bench.sync(orig)
        await bench.drain()
        sync = bench.syncs[-1]
        last = max(cycle for cycle, _ in sync.settled.values())
        bench.log(f"{sync}: last target Complete at {last}, DVM Complete snoop at {sync.t_complete_sent}")

    # Syncs of all four ports at once, owed by every target in the order received
    bench.complete_delay = lambda port, sync: bench.rng.randint(1, 60)
    for _ in range(5):
        for orig in range(NUM_ACE):
            bench.sync(orig)
        bench.strict_latency = False
        await bench.drain()
    bench.finish()


@cocotb.test()
async def test_sync_early_complete(dut):
    """A target's DVM Complete taken before the Sync's last CR counts for that Sync."""
    bench = Bench(dut, seed=6, snoop_delay=(30, 30), complete_delay=lambda port, sync: 5 if port != 1 else None)
    await bench.start()
    bench.early[1] = 8
    bench.sync(0)
    await bench.drain(2000)
    sync = bench.syncs[0]
    bench.log(f"{sync}: settled {sync.settled}, Complete snoop at {sync.t_complete_sent}")
    bench.finish()


@cocotb.test()
async def test_sync_back_to_back(dut):
    """A port's next Sync waits for the DVM Complete snoop of its previous one; messages still flow."""
    bench = Bench(dut, seed=7, complete_delay=lambda port, sync: 50)
    await bench.start()
    bench.sync(0)
    bench.sync(0)
    bench.message(0)
    bench.sync(0)
    bench.message(1)
    bench.sync(2)
    await bench.drain()
    first, second = bench.syncs[0], bench.syncs[1]
    bench.log(f"{first} closed at {first.t_closed}, {second} forwarded at {second.t_forward}")
    bench.finish()


@cocotb.test()
async def test_sync_timeout(dut):
    """A target that never sends DVM Complete is logged once per Sync and the Sync completes without it."""
    bench = Bench(dut, seed=8, dvm_timeout=100, snoop_timeout=50,
                  complete_delay=lambda port, sync: None if port == 3 else 10 * (port + 1))
    await bench.start()
    bench.sync(0)
    await bench.drain(2000)
    if not bench.faults_expected or bench.faults_expected[0]["seen"] in (None, -1):
        bench.fail("no DVM_TIMEOUT for the hanging target 3")
    if not bit(bench.quar, 3):
        bench.fail("model did not quarantine port 3")

    # The quarantined port is no longer a target
    bench.message(1, two_part=True)
    bench.sync(2)
    await bench.drain(2000)

    # Two Syncs owed by one hanging target, logged only
    bench.set_quar(0)
    bench.quarantine_on_fault = False
    bench.complete_delay = lambda port, sync: None if port == 2 else 7
    bench.sync(0)
    bench.sync(1)
    await bench.drain(2000)
    timeouts = [want for want in bench.faults_expected if want["port"] == 2]
    if len(timeouts) != 2:
        bench.fail(f"model expected {len(timeouts)} DVM timeouts for port 2, the test needs 2")
    bench.finish()


@cocotb.test()
async def test_timer_pause(dut):
    """A target whose requests wait on another port gets its DVM Complete in late without a timeout."""
    wait_until = {}
    bench = Bench(dut, seed=9, dvm_timeout=100, snoop_timeout=300)
    bench.complete_delay = lambda port, sync: 310 if port == 2 else 5
    bench.wait_fn = lambda cycle: 1 << 2 if cycle < wait_until.get(2, 0) else 0
    await bench.start()
    wait_until[2] = bench.cycle + 260
    bench.sync(0)
    await bench.drain(2000)
    if bench.faults_expected:
        bench.fail("model expected a timeout, so the stimulus is wrong")
    sync = bench.syncs[0]
    bench.log(f"{sync}: last CR at {sync.t_cr}, port 2 Complete at {sync.settled.get(2)}, no timeout")
    bench.finish()


def expect_model_timeout(bench, port, delay):
    """Check that the model expects one timeout of the port, delay cycles after the last CR of the first Sync."""
    sync = bench.syncs[0]
    want = [w for w in bench.faults_expected if w["port"] == port]
    if len(want) != 1 or want[0]["cycle"] != sync.t_cr + delay:
        bench.fail(f"model timeout {want} does not fall at the last CR {sync.t_cr} + {delay}")
        return None
    return want[0]


@cocotb.test()
async def test_timer_pause_cap(dut):
    """A target that always waits on another port is still caught after DVM_TIMEOUT + SNOOP_TIMEOUT."""
    bench = Bench(dut, seed=10, dvm_timeout=100, snoop_timeout=150,
                  complete_delay=lambda port, sync: None if port == 2 else 5)
    bench.port_wait = 1 << 2
    await bench.start()
    bench.sync(1)
    await bench.drain(3000)
    sync = bench.syncs[0]
    timeout = expect_model_timeout(bench, 2, 250)
    if timeout is not None:
        bench.log(f"DVM_TIMEOUT of port 2 seen at {timeout['seen']}, last CR at {sync.t_cr}, "
                  f"bound {sync.t_cr + 250}")
    bench.finish()


@cocotb.test()
async def test_timer_pause_random(dut):
    """Random waits of the hanging target pause its timer cycle by cycle, up to the cap."""
    bench = Bench(dut, seed=11, dvm_timeout=120, snoop_timeout=60,
                  complete_delay=lambda port, sync: None if port == 1 else 3, quarantine_on_fault=False)
    waits = random.Random(11)
    state = {"mask": 0}

    def wait_fn(cycle):
        if waits.random() < 0.1:
            state["mask"] ^= 1 << waits.randrange(NUM_ACE)
        return state["mask"]
    bench.wait_fn = wait_fn
    await bench.start()
    for orig in (0, 2, 3, 0, 2):
        bench.sync(orig)
        bench.strict_latency = False
        await bench.drain(3000)
    bench.finish()


@cocotb.test()
async def test_timer_pause_zero(dut):
    """SNOOP_TIMEOUT = 0 allows no paused cycle, so a waiting target times out at DVM_TIMEOUT."""
    bench = Bench(dut, seed=18, dvm_timeout=80, snoop_timeout=0,
                  complete_delay=lambda port, sync: None if port == 3 else 5)
    bench.port_wait = 1 << 3
    await bench.start()
    bench.sync(0)
    await bench.drain(2000)
    expect_model_timeout(bench, 3, 80)
    bench.finish()


@cocotb.test()
async def test_timer_ar_wait(dut):
    """A target whose port holds its AR gets its DVM Complete in long after DVM_TIMEOUT + SNOOP_TIMEOUT."""
    bench = Bench(dut, seed=19, dvm_timeout=100, snoop_timeout=50)
    bench.complete_delay = lambda port, sync: 600 if port == 1 else 5
    bench.ar_wait_fn = lambda cycle: 1 << 1 if cycle < hold_until[0] else 0
    bench.port_wait = 1 << 1
    hold_until = [0]
    await bench.start()
    hold_until[0] = bench.cycle + 590
    bench.sync(0)
    await bench.drain(3000)
    if bench.faults_expected:
        bench.fail("model expected a timeout, so the stimulus is wrong")
    sync = bench.syncs[0]
    bench.log(f"{sync}: last CR at {sync.t_cr}, port 1 Complete at {sync.settled.get(1)}, no timeout")
    bench.finish()


@cocotb.test()
async def test_timer_ar_wait_then_hang(dut):
    """A hanging target is caught DVM_TIMEOUT counted cycles after its port stops holding its AR."""
    bench = Bench(dut, seed=20, dvm_timeout=100, snoop_timeout=50,
                  complete_delay=lambda port, sync: None if port == 3 else 5)
    waits = random.Random(20)
    hold = {"until": 0}

    # Hold the AR of port 3 for 400 cycles, then now and then
    def ar_wait_fn(cycle):
        return 1 << 3 if cycle < hold["until"] or waits.random() < 0.3 else 0
    bench.ar_wait_fn = ar_wait_fn
    await bench.start()
    hold["until"] = bench.cycle + 400
    bench.sync(2)
    await bench.drain(3000)
    want = [w for w in bench.faults_expected if w["port"] == 3]
    sync = bench.syncs[0]
    if len(want) != 1 or want[0]["cycle"] < sync.t_cr + 400 + 100:
        bench.fail(f"model timeout {want} not after the held AR and DVM_TIMEOUT counted cycles from {sync.t_cr}")
    elif want[0]["seen"] in (None, -1):
        bench.fail("no DVM_TIMEOUT for the hanging target 3")
    else:
        bench.log(f"DVM_TIMEOUT of port 3 expected at {want[0]['cycle']}, seen at {want[0]['seen']}, "
                  f"last CR at {sync.t_cr}")
    bench.finish()


@cocotb.test()
async def test_sync_lost_target(dut):
    """A target reported lost by the snoop engine owes no DVM Complete and is not timed out."""
    bench = Bench(dut, seed=19, dvm_timeout=100, snoop_timeout=50, quarantine_on_fault=False,
                  complete_delay=lambda port, sync: None if port == 2 else 12)
    bench.lost = lambda snoop: 1 << 2 if snoop is not None and snoop["snoop"] == SNP_DVM_MESSAGE else 0
    await bench.start()
    for orig in (0, 1, 3, 0):
        bench.sync(orig)
        bench.message(orig, two_part=True)
    await bench.drain(3000)
    if bench.faults_expected:
        bench.fail(f"model expected timeouts {bench.faults_expected}, so the stimulus is wrong")
    bench.finish()


@cocotb.test()
async def test_timeout_disabled(dut):
    """DVM_TIMEOUT = 0 lets a Sync wait for ever, until the target is quarantined."""
    bench = Bench(dut, seed=12, dvm_timeout=0, snoop_timeout=50,
                  complete_delay=lambda port, sync: None if port == 1 else 4)
    await bench.start()
    bench.sync(3)
    await bench.run(3000)
    sync = bench.syncs[0]
    if sync.t_complete_sent is not None:
        bench.fail(f"{sync} completed at {sync.t_complete_sent} while port 1 owes its DVM Complete")
    if bench.faults_seen:
        bench.fail(f"fault events with DVM_TIMEOUT = 0: {bench.faults_seen}")
    quarantined = bench.cycle
    bench.set_quar(1 << 1)
    await bench.drain(2000)
    bench.log(f"{sync}: port 1 quarantined at {quarantined}, DVM Complete snoop at {sync.t_complete_sent}")
    bench.finish()


@cocotb.test()
async def test_quarantine(dut):
    """Quarantine settles the Syncs a port owes, drops its own open Sync and removes it from the targets."""
    bench = Bench(dut, seed=13, dvm_timeout=2000, snoop_timeout=100,
                  complete_delay=lambda port, sync: None if port == 3 else 6)
    await bench.start()

    # Quarantine a target that owes
    bench.sync(0)
    await bench.run_until(lambda: bench.syncs and bench.syncs[0].t_cr is not None, 200, "Sync CR")
    await bench.run(100)
    bench.set_quar(1 << 3)
    await bench.drain(500)

    # Messages and Syncs skip the quarantined port
    bench.message(1, two_part=True)
    bench.message(2)
    bench.sync(1)
    await bench.drain(500)

    # The originator is quarantined while its Sync waits: no DVM Complete snoop to it
    bench.complete_delay = lambda port, sync: 200
    bench.sync(2)
    await bench.run_until(lambda: bench.syncs[-1].t_cr is not None and bench.syncs[-1].req.port == 2, 200,
                          "Sync CR")
    bench.set_quar(1 << 3 | 1 << 2)
    await bench.drain(1000)
    if not bench.syncs[-1].dropped:
        bench.fail(f"{bench.syncs[-1]} not dropped in the model")

    # Release both, so that they are targets again
    bench.set_quar(0)
    bench.complete_delay = lambda port, sync: 6
    bench.sync(0)
    bench.message(3)
    await bench.drain(500)

    # A Sync with no target is followed by its DVM Complete at once
    bench.set_quar(0b1110)
    await bench.run(4)
    bench.sync(0)
    await bench.drain(500)
    bench.finish()


@cocotb.test()
async def test_spurious_complete(dut):
    """A DVM Complete from a port that owes none is ignored and does not count for a later Sync."""
    bench = Bench(dut, seed=14, complete_delay=lambda port, sync: 60 if port == 2 else 5)
    await bench.start()
    bench.pulse_complete(2, bench.cycle + 3)
    bench.pulse_complete(1, bench.cycle + 5)
    await bench.run(20)
    bench.sync(0)
    await bench.drain(1000)
    sync = bench.syncs[0]
    bench.log(f"{sync}: port 2 settled {sync.settled.get(2)}, Complete snoop at {sync.t_complete_sent}")
    bench.finish()


async def random_mix(dut, seed, dvm_timeout, snoop_timeout, ready_rate, snoop_delay, hang_share):
    bench = Bench(dut, seed=seed, dvm_timeout=dvm_timeout, snoop_timeout=snoop_timeout, ready_rate=ready_rate,
                  snoop_delay=snoop_delay)
    rng = bench.rng
    bench.strict_latency = False
    bench.complete_delay = lambda port, sync: None if rng.random() < hang_share else rng.randint(1, 150)
    waits = {"mask": 0}

    def wait_fn(cycle):
        if rng.random() < 0.05:
            waits["mask"] ^= 1 << rng.randrange(NUM_ACE)
        return waits["mask"]
    bench.wait_fn = wait_fn
    await bench.start()
    for port in bench.ports:
        port.bar_script = barrier_script(rng, 60)
    for _ in range(8):
        for _ in range(12):
            port = rng.randrange(NUM_ACE)
            if not bit(bench.quar, port):
                bench.message(port, sync=rng.random() < 0.4)
        await bench.run(rng.randint(100, 600))

        # Release the quarantined ports once they have no work left
        if bench.quar and all(not bench.ports[p].queue and bench.ports[p].present is None
                              and bench.ports[p].open is None for p in ports_of(bench.quar)):
            bench.set_quar(0)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_random_mix(dut):
    """Barriers, messages, Syncs, hanging targets, waits and quarantine together."""
    await random_mix(dut, 15, dvm_timeout=200, snoop_timeout=80, ready_rate=0.7, snoop_delay=(2, 25), hang_share=0.1)


@cocotb.test()
async def test_random_mix_fast(dut):
    """The same mix with a fast snoop engine, short timers and more hanging targets."""
    await random_mix(dut, 16, dvm_timeout=60, snoop_timeout=30, ready_rate=1.0, snoop_delay=(1, 4), hang_share=0.3)


@cocotb.test()
async def test_random_mix_slow(dut):
    """The same mix with a slow snoop engine and long pauses."""
    await random_mix(dut, 17, dvm_timeout=150, snoop_timeout=300, ready_rate=0.3, snoop_delay=(10, 60),
                     hang_share=0.15)
