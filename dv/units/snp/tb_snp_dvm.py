"""DVM snoops through the snoop engine, alone and among coherent snoops."""

import random
from collections import deque

import cocotb

from tb_snp import (CR, DATA_TRANSFER, ERROR, LINE_BEATS, NUM_ACE, SYN_SNOOP_TIMEOUT, CHAN_CD,
                   CHAN_CR, Packed, PortModel, SnpBench, beat_data, bit)
from tb_snp import start as start_bench

SNP_DVM_COMPLETE = 0b1110
SNP_DVM_MESSAGE = 0b1111
DVM_UID_BASE = 1 << 24

DVM_SNP = Packed(("addr", 40), ("addr2", 40), ("two_part", 1), ("snoop", 4), ("targets", 4),
                 ("prot", 3))


class DvmMessage:
    def __init__(self, uid, targets, two_part, snoop):
        self.uid = uid
        self.snoop = snoop
        self.two_part = two_part if snoop == SNP_DVM_MESSAGE else 0
        self.addr = (random.getrandbits(40) & ~1) | self.two_part if snoop == SNP_DVM_MESSAGE else 0
        self.addr2 = random.getrandbits(40) if self.two_part else 0
        self.targets = targets
        self.prot = random.getrandbits(3)
        self.parts = 2 if self.two_part else 1
        self.sent = [0] * NUM_ACE
        self.answered = [0] * NUM_ACE
        self.gone = set()
        self.beats = set()

    def part_addr(self, part):
        return self.addr2 if part else self.addr


class DvmPart:
    """A DVM part at one port, shaped like a coherent request for the port model."""

    def __init__(self, msg, port, part, uid):
        self.msg = msg
        self.part = part
        self.uid = uid
        self.slice = None
        self.trk = None
        self.outcome = {port: {}}
        self.either = {}


class DvmPortModel(PortModel):
    def __init__(self, bench, index):
        super().__init__(bench, index)
        self.second_due = None

    def on_ac(self, cycle, ac):
        bench = self.bench
        if self.second_due is not None and not (ac["snoop"] == SNP_DVM_MESSAGE and
                                                 ac["addr"] == self.second_due.addr2):
            bench.fail(f"port {self.index}: snoop {ac['snoop']:#06b} at {ac['addr']:#x} between "
                       f"the two parts of a DVM message")
        self.second_due = None
        if ac["snoop"] not in (SNP_DVM_COMPLETE, SNP_DVM_MESSAGE):
            super().on_ac(cycle, ac)
            return
        if self.quar or self.dead:
            bench.fail(f"DVM AC to port {self.index} while it is out of snoops")
            return
        msg = bench.dvm_open
        if msg is None or not bit(msg.targets, self.index):
            bench.fail(f"DVM AC to port {self.index} with no DVM snoop open for it")
            return
        part = msg.sent[self.index]
        if part >= msg.parts:
            bench.fail(f"port {self.index}: DVM part {part + 1} of a {msg.parts}-part message")
            return
        msg.sent[self.index] += 1
        if (ac["addr"] != msg.part_addr(part) or ac["snoop"] != msg.snoop
                or ac["prot"] != msg.prot):
            bench.fail(f"port {self.index}: DVM AC {ac} does not match part {part} addr "
                       f"{msg.part_addr(part):#x} snoop {msg.snoop:#06b} prot {msg.prot}")
        bench.dvm_ac += 1
        bench.uid += 1
        req = DvmPart(msg, self.index, part, DVM_UID_BASE + bench.uid)
        mode, cr_delay, resp, cd_delay = bench.dvm_plan(self.index, msg, part)
        self.busy = req
        if mode == "drop_cr":
            bench.faults_expected[(SYN_SNOOP_TIMEOUT, self.index, 0, msg.part_addr(part),
                                   CHAN_CR)] += 1
            self.dead = True
            self.busy = None
            self.fail_queue()
            return
        self.cr_at = cycle + cr_delay
        self.cr = CR.pack(resp=resp, wpend=random.getrandbits(1))
        beats = LINE_BEATS if bit(resp, DATA_TRANSFER) else 0
        if mode == "drop_cd":
            beats = random.randint(0, LINE_BEATS - 1)
            bench.faults_expected[(SYN_SNOOP_TIMEOUT, self.index, 0, msg.part_addr(part),
                                   CHAN_CD)] += 1
            self.dead = True
            self.fail_queue()
        self.cd_beats = deque(range(beats))
        self.cd_from = cycle + cd_delay
        self.cd_done = beats == 0
        for beat in range(beats):
            msg.beats.add(beat_data(req.uid, beat))
        if msg.two_part and part == 0 and mode == "normal":
            self.second_due = msg

    def quarantine(self, cycle):
        self.second_due = None
        super().quarantine(cycle)

    def after(self, cd_handshake):
        req = self.busy
        super().after(cd_handshake)
        if isinstance(req, DvmPart) and self.busy is None and not self.dead:
            req.msg.answered[self.index] += 1


class DvmBench(SnpBench):
    def __init__(self, dut, dvm_rate=0.0, **kwargs):
        super().__init__(dut, **kwargs)
        self.ports = [DvmPortModel(self, p) for p in range(NUM_ACE)]
        self.dvm_rate = dvm_rate
        self.dvm_script = []
        self.dvm_pending = None
        self.dvm_open = None
        self.dvm_done = []
        self.dvm_ac = 0
        self.dvm_lbw = 0

    def dvm_plan(self, port, msg, part):
        """Answer a DVM part with random CRRESP bits, Error and DataTransfer included."""
        limit = self.max_cr_delay if self.timeout == 0 else min(self.max_cr_delay,
                                                                 self.timeout // 2)
        return "normal", random.randint(1, limit), random.getrandbits(5), random.randint(1, limit)

    def new_dvm(self, targets=None, two_part=None, snoop=None):
        if targets is None:
            targets = random.getrandbits(NUM_ACE)
        if two_part is None:
            two_part = random.getrandbits(1)
        if snoop is None:
            snoop = random.choice([SNP_DVM_MESSAGE] * 3 + [SNP_DVM_COMPLETE])
        self.uid += 1
        return DvmMessage(self.uid, targets, two_part, snoop)

    def busy(self):
        return (super().busy() or self.dvm_pending is not None or self.dvm_open is not None
                or bool(self.dvm_script))

    def drive_extra(self):
        dut = self.dut
        if self.dvm_pending is None:
            if self.dvm_script and self.dvm_script[0][0] <= self.cycle:
                _, targets, two_part, snoop = self.dvm_script.pop(0)
                self.dvm_pending = self.new_dvm(targets, two_part, snoop)
            elif self.generate and random.random() < self.dvm_rate:
                self.dvm_pending = self.new_dvm()
        msg = self.dvm_pending
        dut.i_dvm_valid.value = int(msg is not None)
        dut.i_dvm.value = DVM_SNP.pack(addr=msg.addr, addr2=msg.addr2, two_part=msg.two_part,
                                       snoop=msg.snoop, targets=msg.targets,
                                       prot=msg.prot) if msg is not None else 0

    def sample_extra(self):
        dut = self.dut
        msg = self.dvm_pending
        ready = int(dut.o_dvm_ready.value)
        done = int(dut.o_dvm_done.value)
        lost = int(dut.o_dvm_lost.value)

        # A port out of snoops while the message is open may be counted as lost
        if self.dvm_open is not None:
            for p, port in enumerate(self.ports):
                if port.dead or port.quar:
                    self.dvm_open.gone.add(p)
        if done:
            self.on_dvm_done(lost)
        if ready and self.dvm_open is not None:
            self.fail("o_dvm_ready high while a DVM snoop is open")
        if ready and msg is not None:
            self.dvm_open = msg
            self.dvm_pending = None
            for p, port in enumerate(self.ports):
                if bit(msg.targets, p) and (port.dead or port.quar):
                    msg.gone.add(p)

    def on_lbw(self, s, w):
        super().on_lbw(s, w)
        for msg in [self.dvm_open] + self.dvm_done[-2:]:
            if msg is not None and w["data"] in msg.beats:
                self.fail(f"CD beat of a DVM snoop written to slice {s} line {w['trk']}")

    def check(self):
        for msg in (self.dvm_pending, self.dvm_open):
            if msg is not None:
                self.fail(f"DVM snoop to {msg.targets:04b} never finished: parts sent "
                          f"{msg.sent}, answered {msg.answered}")
        super().check()

    def on_dvm_done(self, lost):
        msg = self.dvm_open
        if msg is None:
            self.fail("o_dvm_done with no DVM snoop open")
            return
        self.dvm_open = None
        self.dvm_done.append(msg)
        msg.lost = lost
        for p in range(NUM_ACE):
            if not bit(msg.targets, p):
                if bit(lost, p):
                    self.fail(f"DVM lost bit {p} for a port that was not a target")
                continue
            answered = msg.answered[p] == msg.parts
            if bit(lost, p) and p not in msg.gone:
                self.fail(f"DVM target {p} reported lost while it was still snooped")
            if not bit(lost, p) and not answered:
                self.fail(f"DVM done before target {p} answered all {msg.parts} parts "
                          f"({msg.answered[p]} answered)")
            if bit(lost, p) and answered:
                self.fail(f"DVM target {p} answered every part and was reported lost")


async def start(dut, **kwargs):
    return await start_bench(dut, DvmBench, **kwargs)


@cocotb.test()
async def dvm_alone(dut):
    """One-part and two-part messages and a Complete, answered with random CRRESP."""
    random.seed(31)
    bench = await start(dut, timeout=0, generate=False)
    for n, (targets, two_part, snoop) in enumerate([
            (0b1110, 0, SNP_DVM_MESSAGE), (0b0111, 1, SNP_DVM_MESSAGE),
            (0b0001, 0, SNP_DVM_COMPLETE), (0b1111, 1, SNP_DVM_MESSAGE),
            (0b0000, 0, SNP_DVM_MESSAGE), (0b1010, 1, SNP_DVM_MESSAGE)]):
        bench.dvm_script.append((bench.cycle + 1 + n, targets, two_part, snoop))
    await bench.run(0, drain=500)
    bench.check()
    dut._log.info(f"{len(bench.dvm_done)} DVM snoops done, {bench.dvm_ac} DVM AC handshakes")
    assert len(bench.dvm_done) == 6, f"{len(bench.dvm_done)} DVM snoops done"
    assert bench.dvm_ac == 3 + 6 + 1 + 8 + 0 + 4, f"{bench.dvm_ac} DVM AC handshakes"


@cocotb.test()
async def dvm_with_coherent_traffic(dut):
    """DVM snoops mixed into random coherent snoops; coherent results stay right."""
    random.seed(32)
    bench = await start(dut, timeout=0)
    await bench.run(4000)
    bench.check()
    alone = bench.done
    dut._log.info(f"{alone} coherent snoops done without DVM snoops")

    random.seed(32)
    bench = DvmBench(dut, timeout=0, dvm_rate=0.015)
    await bench.reset()
    await bench.run(4000)
    bench.check()
    dut._log.info(f"{bench.done} coherent snoops and {len(bench.dvm_done)} DVM snoops done, "
                  f"{bench.dvm_ac} DVM AC handshakes")
    assert len(bench.dvm_done) > 30, "too few DVM snoops"
    assert bench.done >= 0.8 * alone, "coherent snoops slowed down by the DVM snoops"


@cocotb.test()
async def dvm_timeout_and_quarantine(dut):
    """A DVM target that drops its CR or CD times out, and quarantine loses targets."""
    random.seed(33)
    bench = await start(dut, timeout=40, dvm_rate=0.05)
    await bench.run(400, drain=0)
    bench.generate = True
    base = bench.dvm_plan

    def plan(port, msg, part):
        if port == 3 and msg.uid > 0:
            return "drop_cr", 1, 0, 1
        if port == 1 and part == 1:
            return "drop_cd", 2, 1 << DATA_TRANSFER | random.getrandbits(1) << ERROR, 2
        return base(port, msg, part)

    bench.dvm_plan = plan
    for n in range(6000):
        if n % 300 == 150:
            p = random.choice([0, 2])
            if not bench.quar[p]:
                bench.quar_plan.append((bench.cycle + 1, p, 1))
        if n % 300 == 250:
            for p in (0, 2):
                if bench.quar[p] and bench.ports[p].busy is None:
                    bench.quar_plan.append((bench.cycle + 1, p, 0))
        await bench.step()
    for p in range(NUM_ACE):
        if bench.quar[p]:
            bench.quar_plan.append((bench.cycle + 1, p, 0))
    await bench.run(0, drain=3000)
    bench.check()
    lost = sum(1 for msg in bench.dvm_done for p in msg.gone if bit(msg.targets, p))
    timeouts = {key: n for key, n in bench.faults_seen.items() if key[0] == SYN_SNOOP_TIMEOUT}
    dut._log.info(f"{len(bench.dvm_done)} DVM snoops done, {lost} targets out of snoops, "
                  f"snoop timeouts {timeouts}")
    assert bench.ports[3].dead and bench.ports[1].dead, "the DVM timeouts were never injected"
    assert len(bench.dvm_done) > 50


@cocotb.test()
async def dvm_quarantine_between_parts(dut):
    """A target quarantined between the two parts is lost; the other target answers both."""
    random.seed(34)
    bench = await start(dut, timeout=0, ac_ready_rate=1.0, generate=False)
    port = bench.ports[2]
    port.ready = lambda: port.busy is None and bench.dvm_open is not None and \
        bench.dvm_open.sent[2] == 0
    bench.dvm_script.append((bench.cycle + 1, 0b0110, 1, SNP_DVM_MESSAGE))
    for _ in range(100):
        await bench.step()
        if bench.dvm_open is not None and bench.dvm_open.answered[2] == 1:
            break
    msg = bench.dvm_open
    assert msg is not None and msg.answered[2] == 1, "the first part was never answered"
    for _ in range(5):
        await bench.step()
    assert bench.dvm_open is msg, "DVM done while the second part waited at port 2"
    bench.quar_plan.append((bench.cycle + 1, 2, 1))
    await bench.run(0, drain=200)
    bench.check()
    dut._log.info(f"parts sent {msg.sent}, answered {msg.answered}, lost {msg.lost:04b}")
    assert msg.lost == 0b0100, f"lost {msg.lost:04b}, expected 0100"
    assert msg.answered[1] == 2 and msg.sent[2] == 1
