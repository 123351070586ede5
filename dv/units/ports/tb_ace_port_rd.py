"""ACE port read side: barriers, DVM messages, DVM Complete and exclusives."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from port_env import (CU, DECERR, DVMC, DVMM, INCR, OKAY, RC, RNS, RO, RS, SLVERR, SYN_NOT_SUPPORTED,
                      WB, WNS, WRAP, addr_in, make_env)

DVM_SYNC = 0b100 << 12


def read_barrier(env, rid, sync=0, domain=0b01):
    return env.read(snoop=0, domain=domain, bar=1 | (sync << 1), rid=rid, length=0,
                    addr=addr_in(0, 1))


def write_barrier(env, wid, sync=0):
    return env.write(snoop=0, domain=0b10, bar=1 | (sync << 1), wid=wid, length=0,
                     addr=addr_in(1, 1))


def dvm(env, rid, addr, prot=0):
    return env.read(DVMM, addr=addr, rid=rid, length=0, prot=prot)


@cocotb.test()
async def test_barrier_holds_reads(dut):
    """A barrier waits for every earlier read, holds later reads and lets DVM Complete pass."""
    env = await make_env(dut, seed=101)
    earlier = [env.read(RS, addr=addr_in(0, 10), rid=1, cpl_delay=80),
               env.read(RNS, addr=addr_in(1, 11), rid=2, length=0, cpl_delay=60),
               env.read(RNS, addr=addr_in(0, 12), rid=7, length=0, cpl_delay=2)]
    bar = read_barrier(env, rid=3, sync=1)
    wbar = write_barrier(env, wid=3, sync=1)
    later = [env.read(RS, addr=addr_in(1, 13), rid=4, cpl_delay=1),
             env.read(RS, addr=addr_in(0, 14), rid=1, cpl_delay=1),
             env.read(RNS, addr=addr_in(1, 15), rid=3, length=1, cpl_delay=1)]
    cpl = env.read(DVMC, rid=5, length=0)
    await env.run()
    if len(env.bar_log) != 1:
        env.error(f"{len(env.bar_log)} barrier done pulses, expected 1")
    release = getattr(bar, "release_cycle", None)
    if release is None:
        env.error("the barrier was never released")
        env.finish()
    for rec in earlier:
        if not rec.cpl_cycle < release:
            env.error(f"barrier released at {release} before read ID {rec.id} completed at "
                      f"{rec.cpl_cycle}")
        if not rec.last_cycle < release:
            env.error(f"barrier released at {release} before read ID {rec.id} returned its "
                      f"last beat at {rec.last_cycle}")
    for rec in later:
        if not rec.present_cycle > release:
            env.error(f"read ID {rec.id} presented at {rec.present_cycle}, before the barrier "
                      f"release at {release}")
    if not (bar.first_cycle > release and wbar.last_cycle > release):
        env.error("a barrier response was given before its pair completed")
    if not cpl.last_cycle < release:
        env.error("DVM Complete did not pass the pending barrier")
    if not later[2].first_cycle > bar.last_cycle:
        env.error("same-ID read answered before the barrier")
    dut._log.info("barrier: earlier reads completed by %d, released at %d, later reads "
                  "presented from %d, DVM Complete answered at %d",
                  max(r.cpl_cycle for r in earlier), release,
                  min(r.present_cycle for r in later), cpl.last_cycle)
    env.finish()


@cocotb.test()
async def test_barrier_queue(dut):
    """Barrier halves on AR queue in order and pair with the AW halves one by one."""
    env = await make_env(dut, seed=102)
    env.p_ar_gap = 0.0
    bars = []
    groups = []
    for n in range(3):
        groups.append([env.read(RNS, addr=addr_in(n % 2, 20 + 4 * n + i), rid=i, length=0,
                                cpl_delay=10 + 15 * i) for i in range(3)])
        bars.append(read_barrier(env, rid=8 + n, sync=n % 2))
        write_barrier(env, wid=8 + n, sync=n % 2)
        env.write(WNS, addr=addr_in(n % 2, 40 + n), wid=n, length=0)
    tail = env.read(RS, addr=addr_in(1, 50), rid=0, cpl_delay=1)
    await env.run()
    releases = [getattr(b, "release_cycle", None) for b in bars]
    if None in releases or releases != sorted(releases) or len(env.bar_log) != 3:
        env.error(f"barrier releases {releases}, done pulses {env.bar_log}")
    for n, group in enumerate(groups):
        if releases[n] is not None and any(r.cpl_cycle >= releases[n] for r in group):
            env.error(f"barrier {n} released before a read taken before it completed")
    if releases[-1] is not None and not tail.present_cycle > releases[-1]:
        env.error("read after the last barrier presented before its release")
    dut._log.info("barrier queue: releases in cycles %s", releases)
    env.finish()


@cocotb.test()
async def test_dvm_messages(dut):
    """DVM messages go out one at a time, two parts in one request, and reads do not wait for them."""
    env = await make_env(dut, seed=103)
    env.p_ar_gap = 0.0
    env.dvm_delay = (20, 40)
    single = dvm(env, rid=1, addr=0x12_3456_7000, prot=2)
    first = dvm(env, rid=1, addr=0x00_0000_4001 | DVM_SYNC, prot=5)
    reads = [env.read(RS, addr=addr_in(0, 30), rid=2, cpl_delay=3),
             env.read(RNS, addr=addr_in(1, 31), rid=3, length=0, cpl_delay=3)]
    await env.run(150, until_idle=False)
    for rec in reads:
        if not rec.delivered:
            env.error(f"read ID {rec.id} waited behind a DVM first part")
    if len(env.dvm_log) != 1:
        env.error(f"{len(env.dvm_log)} DVM requests before the second part came, expected 1")
    second = dvm(env, rid=4, addr=0x00_0000_8000, prot=1)
    sync = dvm(env, rid=1, addr=DVM_SYNC)
    two = [dvm(env, rid=5, addr=0x00_0001_0001), dvm(env, rid=5, addr=0x00_0002_0001)]
    await env.run()
    sent = [[r.id for r in recs] for _, recs in env.dvm_log]
    if sent != [[1], [1, 4], [1], [5, 5]]:
        env.error(f"DVM requests carried IDs {sent}, expected [[1], [1, 4], [1], [5, 5]]")
    for rec in (single, first, second, sync) + tuple(two):
        if not rec.delivered or rec.resp != 0:
            env.error(f"DVM message ID {rec.id} at {rec.addr:#x} not answered OKAY")
    if not first.last_cycle > single.last_cycle or not sync.last_cycle > first.last_cycle:
        env.error("DVM messages of one ID answered out of order")
    dut._log.info("DVM: requests %s, single answered at %d, two-part answered at %d and %d",
                  sent, single.last_cycle, first.last_cycle, second.last_cycle)
    env.finish()


@cocotb.test()
async def test_barrier_between_dvm_parts(dut):
    """A barrier between the two parts of a DVM message does not hold the second part."""
    env = await make_env(dut, seed=110)
    env.p_ar_gap = 0.0
    first = dvm(env, rid=5, addr=0x00_0003_0001)
    env.read(RS, addr=addr_in(0, 35), rid=5, cpl_delay=2)
    env.read(RS, addr=addr_in(1, 36), rid=5, cpl_delay=2)
    bar = read_barrier(env, rid=6)
    write_barrier(env, wid=6)
    second = dvm(env, rid=5, addr=0x00_0004_0000)
    after = dvm(env, rid=7, addr=0x00_0005_0000)
    await env.run(limit=3000)
    sent = [[r.addr for r in recs] for _, recs in env.dvm_log]
    if sent != [[first.addr, second.addr], [after.addr]]:
        env.error(f"DVM requests {sent}")
    release = getattr(bar, "release_cycle", None)
    if release is None or not first.dvm_cycle < release < after.dvm_cycle:
        env.error(f"barrier released at {release}, DVM requests at "
                  f"{[c for c, _ in env.dvm_log]}")
    dut._log.info("barrier between DVM parts: message sent at %d, barrier released at %s, "
                  "next message at %d", first.dvm_cycle, release, after.dvm_cycle)
    env.finish()


@cocotb.test()
async def test_barriers_pass_waiting_dvm(dut):
    """A DVM message waiting for the open one is not held by the many barriers taken after it."""
    env = await make_env(dut, seed=111)
    env.p_ar_gap = 0.0
    env.p_dvm_ready = 1.0
    env.dvm_delay = (600, 600)
    first = dvm(env, rid=1, addr=0x1000)
    waiting = dvm(env, rid=2, addr=0x2000)
    bars = []
    for n in range(50):
        bars.append(read_barrier(env, rid=3 + n % 4))
        write_barrier(env, wid=3 + n % 4)
    await env.run(100, until_idle=False)
    env.dvm_delay = (1, 5)
    await env.run(limit=5000)
    released = [getattr(b, "release_cycle", None) for b in bars]
    if None in released or not released[-1] < first.dvm_cycle + 600:
        env.error(f"barriers not all released while the first message was open: {released[-3:]}")
    if not waiting.dvm_cycle <= first.dvm_cycle + 600 + 3:
        env.error(f"waiting message sent at {waiting.dvm_cycle}, first one done at "
                  f"{first.dvm_cycle + 600}")
    dut._log.info("50 barriers released by %s while a message was open, waiting message sent "
                  "%d cycles after the open one finished", released[-1],
                  waiting.dvm_cycle - first.dvm_cycle - 600)
    env.finish()


@cocotb.test()
async def test_dvm_complete_slots(dut):
    """DVM Complete takes the three kept slots when the sixteen normal slots are open."""
    env = await make_env(dut, seed=104)
    env.p_ar_gap = 0.0
    env.ar_req_filter = lambda req: False
    normal = [env.read(RNS, addr=addr_in(i % 2, 60 + i), rid=i % 8, length=0)
              for i in range(16)]
    cpls = [env.read(DVMC, rid=20, length=0), env.read(DVMC, rid=0, length=0),
            env.read(DVMC, rid=21, length=0)]
    late = env.read(RNS, addr=addr_in(0, 80), rid=22, length=0)
    await env.run(150, until_idle=False)
    if not all(hasattr(r, "accept_cycle") for r in normal + cpls):
        env.error("sixteen normal reads and three DVM Complete were not all taken")
    if late.presented:
        env.error("a seventeenth normal read entered the fabric")
    if not (cpls[0].delivered and cpls[2].delivered) or cpls[1].delivered:
        env.error("DVM Complete not answered in its own same-ID order")
    release = env.cycle
    env.ar_req_filter = None
    await env.run()
    # The AR register holds the read until the read channel has a normal slot for it
    if not late.present_cycle > min(r.last_cycle for r in normal):
        env.error("the held normal read entered the fabric before a normal slot freed")
    if not cpls[1].last_cycle > normal[0].last_cycle:
        env.error("DVM Complete passed an older read of its ID")
    dut._log.info("DVM Complete: answered at %s while reads were held, o_dvm_cpl in cycles %s",
                  [cpls[0].last_cycle, cpls[2].last_cycle], env.dvm_cpl_seen)
    env.finish()


@cocotb.test()
async def test_dvm_complete_during_split(dut):
    """A DVM Complete of another ID is taken while a ReadNoSnoop split waits for normal slots."""
    env = await make_env(dut, seed=109)
    env.p_ar_gap = 0.0
    env.ar_req_filter = lambda req: False
    for i in range(14):
        env.read(RNS, addr=addr_in(i % 2, 120 + i), rid=i % 4, length=0)
    split = env.read(RNS, addr=addr_in(0, 140, 0x20), rid=30, length=13)
    other = env.read(DVMC, rid=31, length=0)
    same = env.read(DVMC, rid=30, length=0)
    await env.run(150, until_idle=False)
    if not hasattr(split, "accept_cycle") or not other.delivered:
        env.error("DVM Complete of another ID was not answered while the split waited")
    if same.delivered or hasattr(same, "first_cycle"):
        env.error("DVM Complete of the split's ID was answered in the middle of the split")
    env.ar_req_filter = None
    await env.run()
    if not same.first_cycle > split.last_cycle:
        env.error("DVM Complete answered before the split read of its ID")
    dut._log.info("split: DVM Complete of another ID answered at %d, split done at %d, "
                  "same-ID DVM Complete answered at %d", other.last_cycle, split.last_cycle,
                  same.first_cycle)
    env.finish()


@cocotb.test()
async def test_exclusive_reads(dut):
    """Exclusive reads within one line enter the fabric with excl set; wider ones get SLVERR."""
    env = await make_env(dut, seed=105)
    carried = [env.read(RNS, addr=addr_in(0, 90, 0x10), rid=1, length=1, lock=1, cpl_resp=1),
               env.read(RO, addr=addr_in(1, 91, 0x20), rid=2, length=1, lock=1, cpl_resp=1),
               env.read(RNS, addr=addr_in(0, 92, 0x30), rid=3, length=3, lock=1, burst=WRAP),
               env.read(RS, addr=addr_in(1, 93), rid=4, lock=1, cpl_resp=1),
               env.read(RC, addr=addr_in(0, 94), rid=5, lock=1, cpl_resp=0b1001),
               env.read(CU, addr=addr_in(1, 95), rid=6, lock=1, cpl_resp=0),
               env.read(RNS, addr=addr_in(0, 96), rid=1, length=3, lock=0)]
    wide = [env.read(RNS, addr=addr_in(1, 97, 0x30), rid=7, length=1, lock=1),
            env.read(RNS, addr=addr_in(0, 98, 0x20), rid=7, length=7, size=3, lock=1,
                     burst=INCR)]
    await env.run()
    for rec in carried:
        if not rec.presented:
            env.error(f"exclusive type {rec.txn} ID {rec.id} did not enter the fabric")
    for rec in wide:
        if rec.presented or (rec.resp, rec.syn) != (SLVERR, SYN_NOT_SUPPORTED):
            env.error(f"exclusive read over two lines at {rec.addr:#x} not answered SLVERR")
    dut._log.info("exclusive reads: %d carried, %d answered NOT_SUPPORTED", len(carried),
                  len(wide))
    env.finish()


@cocotb.test()
async def test_quarantine_barrier_dvm(dut):
    """A quarantine completes pending barriers and DVM messages, and the port drains."""
    env = await make_env(dut, seed=106)
    env.p_ar_gap = 0.0
    env.dvm_delay = (2000, 2000)
    opened = dvm(env, rid=3, addr=0x5000)
    parked = dvm(env, rid=4, addr=0x6001)
    slow = env.read(RS, addr=addr_in(0, 100), rid=1, cpl_delay=30)
    bar = read_barrier(env, rid=2)
    behind_dvm = dvm(env, rid=5, addr=0x7000)
    behind = env.read(RNS, addr=addr_in(1, 101), rid=6, length=0, cpl_delay=5)
    await env.run(100, until_idle=False)
    if env.dvm_open != [opened] or parked.delivered or behind.presented or bar.delivered:
        env.error("barrier and DVM messages not pending before the quarantine")
    if int(dut.u_core.u_rd.o_bar_ready.value) != 1:
        env.error("read side barrier ready low with the barrier at the head and earlier reads complete")

    env.quarantine()
    await env.step()
    new = [read_barrier(env, rid=8), env.read(DVMC, rid=9, length=0), dvm(env, rid=10, addr=0)]
    await env.run(300)
    for rec in (opened, parked, bar, behind_dvm):
        if rec not in env.dropped:
            env.error(f"{rec.txn} ID {rec.id} did not complete with its response dropped")
    for rec in new:
        if not rec.delivered or rec.resp != SLVERR or rec in env.dropped:
            env.error(f"{rec.txn} ID {rec.id} taken in quarantine not answered SLVERR")
    if not int(dut.o_drained.value):
        env.error("the port did not drain")
    if int(dut.o_dvm_valid.value) or int(dut.u_core.u_rd.o_bar_ready.value):
        env.error("DVM request or barrier level left high in quarantine")

    env.quar = 0
    env.resp_drop = False
    env.dvm_delay = (1, 10)
    await env.step()
    bar2 = read_barrier(env, rid=2)
    write_barrier(env, wid=2)
    msg = dvm(env, rid=3, addr=0x9000)
    await env.run()
    if not (bar2.delivered and msg.delivered) or bar2 in env.dropped or msg in env.dropped:
        env.error("barrier and DVM message after the release did not complete")
    dut._log.info("quarantine: %d responses dropped, drained, barrier and DVM work after release",
                  len(env.dropped))
    env.finish()


@cocotb.test()
async def test_random_barrier_dvm(dut):
    """Random reads, writes, barrier pairs, DVM messages and DVM Complete with backpressure."""
    env = await make_env(dut, seed=107)
    rng = env.rng
    env.p_rready = 0.7
    env.p_ar_req_ready = 0.6
    env.p_lbr_ready = 0.7
    env.dvm_delay = (1, 25)
    open_first = False
    first_id = None
    counts = dict(bar=0, dvm=0, cpl=0)
    for n in range(300):
        choice = rng.random()
        # A master sends no read with the ID of a waiting first part before its second part
        rid = rng.choice([i for i in range(6) if not (open_first and i == first_id)])
        if choice < 0.45:
            txn = rng.choice([RS, RNS, RO, RC, RNS])
            length = 3 if txn in (RS, RC) else rng.randrange(4)
            offset = 0
            if txn == RNS and rng.random() < 0.5:
                length = rng.randrange(4, 12)
                offset = rng.randrange(0, 64, 16)
            env.read(txn, addr=addr_in(rng.randrange(2), rng.randrange(16), offset), rid=rid,
                     length=length)
        elif choice < 0.6:
            env.write(rng.choice([WB, WNS]), addr=addr_in(rng.randrange(2), 20 + rng.randrange(8)),
                      wid=rng.randrange(4))
        elif choice < 0.7:
            sync = rng.randrange(2)
            read_barrier(env, rid=rid, sync=sync)
            write_barrier(env, wid=rid, sync=sync)
            counts["bar"] += 1
        elif choice < 0.88:
            two = rng.random() < 0.4 and not open_first
            addr = (rng.randrange(1 << 20) << 12) | rng.choice([0, DVM_SYNC]) | int(two)
            dvm(env, rid=rid, addr=addr, prot=rng.randrange(8))
            open_first = two
            first_id = rid
            counts["dvm"] += 1
        else:
            env.read(DVMC, rid=rid, length=0)
            counts["cpl"] += 1
    if open_first:
        dvm(env, rid=0, addr=0x1000)
    await env.run(limit=80000)
    dut._log.info("random: %d reads, %d writes, %d barrier pairs (%d pulses), %d DVM requests, "
                  "%d DVM Complete", len(env.rd_done), len(env.wr_done), counts["bar"],
                  len(env.bar_log), len(env.dvm_log), counts["cpl"])
    if len(env.bar_log) != counts["bar"]:
        env.error(f"{len(env.bar_log)} barrier pulses for {counts['bar']} pairs")
    env.finish()


@cocotb.test()
async def test_barrier_dvm_checks(dut):
    """Illegal barrier and DVM encodings are answered DECERR and never held."""
    env = await make_env(dut, seed=108)
    recs = [read_barrier(env, rid=1, domain=0b11),
            env.read(snoop=0b1111, domain=0b00, rid=2, length=0),
            env.read(snoop=0b1110, domain=0b11, rid=3, length=0),
            env.read(snoop=0b0001, domain=0b01, bar=1, rid=4, length=0)]
    after = env.read(RS, addr=addr_in(0, 110), rid=1)
    await env.run()
    for rec in recs:
        if rec.resp != DECERR or rec.carried or rec.port_answered:
            env.error(f"encoding {rec.snoop:04b}/{rec.domain:02b}/{rec.bar} not DECERR")
    if not after.presented or env.dvm_log or env.bar_log:
        env.error("an illegal barrier or DVM encoding was held or forwarded")
    dut._log.info("barrier and DVM checks: %d DECERR answers", len(recs))
    env.finish()


@cocotb.test()
async def test_barrier_dvm_fields_ignored(dut):
    """Barrier halves and DVM requests whose burst fields would cross a line get one response each."""
    env = await make_env(dut, seed=112)
    env.p_ar_gap = 0.0
    # Each ignored burst would touch two lines: INCR from 0x30 over two 16-byte beats, or WRAP of 128 bytes
    shapes = [(0x30, 1, INCR), (0x00, 7, WRAP)]
    recs = []
    for n, (offset, length, burst) in enumerate(shapes):
        rid = 1 + n
        recs.append(env.read(snoop=0, domain=0b01, bar=1, rid=rid, addr=addr_in(0, 2, offset),
                             length=length, burst=burst))
        recs.append(env.write(snoop=0, domain=0b10, bar=1, wid=rid, addr=addr_in(1, 3, offset),
                              length=length, burst=burst))
        recs.append(env.read(DVMM, addr=0x12_3400_0000 | offset, rid=10 + n, length=length,
                             burst=burst))
        recs.append(env.read(DVMM, addr=0x00_0006_0001 | offset, rid=12 + n, length=length,
                             burst=burst))
        recs.append(env.read(DVMM, addr=0x00_0007_0000 | offset, rid=12 + n, length=length,
                             burst=burst))
        recs.append(env.read(DVMC, addr=offset, rid=14 + n, length=length, burst=burst))
    after = env.read(RNS, addr=addr_in(0, 4), rid=1, length=0, cpl_delay=2)
    await env.run(limit=3000)
    for rec in recs + [after]:
        if not rec.delivered or rec.resp != OKAY:
            env.error(f"{'write' if rec.write else 'read'} type {rec.txn} ID {rec.id} at {rec.addr:#x} "
                      f"length {rec.len} burst {rec.burst}: delivered {rec.delivered}, response {rec.resp}")
    if env.seen_flt:
        env.error(f"fault events {env.seen_flt} for barriers and DVM requests with ignored fields")
    dut._log.info("ignored fields: %d barrier halves and DVM requests each answered once, %d DVM "
                  "requests sent", len(recs), len(env.dvm_log))
    env.finish()


# Cycles a DVM Complete may spend between its first ARVALID and o_dvm_cpl while the
# port does not flag a waiting AR: the register's own latency on an idle read side
DVMC_FREE_CYCLES = 4


async def dvm_complete_behind_reads(dut, seed, count, same_id):
    """Run count ReadNoSnoops held for 600 cycles, then a DVM Complete, and trace the AR wait flag."""
    env = await make_env(dut, seed=seed)
    env.p_ar_gap = 0.0
    reads = [env.read(RNS, addr=addr_in(i % 2, 160 + i), rid=i % 8, length=0, cpl_delay=600)
             for i in range(count)]
    cpl = env.read(DVMC, rid=reads[-1].id if same_id else 30, length=0)
    flag = getattr(dut, "o_ar_wait", None)
    trace = []

    async def sample():
        while True:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            offered = (int(dut.i_arvalid.value) and int(dut.i_arsnoop.value) == 0b1110
                       and not int(dut.i_arbar.value) & 1)
            trace.append(dict(offered=bool(offered), head_wait=int(dut.ar_valid.value) and not int(dut.ar_take.value),
                              wait=int(flag.value) if flag is not None else 0, cpl=int(dut.o_dvm_cpl.value)))

    task = cocotb.start_soon(sample())
    await env.run(limit=4000)
    task.cancel()
    if flag is None:
        env.error("the port has no o_ar_wait flag, so every cycle of the wait counts for the DVM timer")
    start = next((n for n, s in enumerate(trace) if s["offered"]), None)
    end = next((n for n, s in enumerate(trace) if s["cpl"] and start is not None and n > start), None)
    if start is None or end is None:
        env.error(f"DVM Complete offered in trace cycle {start}, o_dvm_cpl in {end}")
        env.finish()
    counted = sum(1 for s in trace[start:end] if not s["wait"])
    if end - start < 500:
        env.error(f"DVM Complete reported {end - start} cycles after it was offered, so it did not wait behind "
                  f"the held reads")
    if counted > DVMC_FREE_CYCLES:
        env.error(f"{counted} of the {end - start} cycles from the DVM Complete's ARVALID to o_dvm_cpl had "
                  f"o_ar_wait low, more than {DVMC_FREE_CYCLES}")
    # The flag follows an AR that waited at the head in the cycle before, and nothing else
    for n in range(1, len(trace)):
        if trace[n]["wait"] != int(bool(trace[n - 1]["head_wait"])):
            env.error(f"o_ar_wait is {trace[n]['wait']} in trace cycle {n}, the AR at the head "
                      f"{'waited' if trace[n - 1]['head_wait'] else 'did not wait'} in the cycle before")
            break
    if not cpl.delivered or cpl.resp != OKAY or (same_id and not cpl.last_cycle > reads[-1].last_cycle):
        env.error("DVM Complete not answered OKAY after the reads of its ID")
    dut._log.info("%d held reads: DVM Complete offered in trace cycle %d, o_dvm_cpl %d cycles later, "
                  "%d of them with o_ar_wait low", count, start, end - start, counted)
    env.finish()


@cocotb.test()
async def test_dvm_complete_behind_17_reads(dut):
    """A DVM Complete in the AR register behind a read with no normal slot is flagged as waiting."""
    await dvm_complete_behind_reads(dut, seed=113, count=17, same_id=False)


@cocotb.test()
async def test_dvm_complete_behind_18_reads(dut):
    """A DVM Complete held on the AR wires by a full AR register is flagged as waiting."""
    await dvm_complete_behind_reads(dut, seed=114, count=18, same_id=True)


@cocotb.test()
async def test_barrier_behind_held_reads(dut):
    """A barrier AR half held behind reads waiting for read slots still pairs, past ACK_TIMEOUT."""
    env = await make_env(dut, seed=109)
    env.ack_timeout = 100
    env.p_ar_gap = 0.0
    env.p_ar_req_ready = 0.0
    reads = [env.read(RNS, addr=addr_in(n % 2, 120 + n), rid=n % 4, length=0, cpl_delay=2)
             for n in range(20)]
    rbar = read_barrier(env, rid=6, sync=1)
    wbar = write_barrier(env, wid=6, sync=1)

    # The fabric takes no read, so every read slot stays open and ARREADY falls
    await env.run(500, until_idle=False)
    if not getattr(wbar, "aw_done", False) or getattr(rbar, "accept_cycle", None) is not None:
        env.error("AW half not taken, or AR half taken, while every read slot was open")
    env.p_ar_req_ready = 1.0
    await env.run()
    env.check_held_barrier(rbar, wbar, reads, "AR", "read")
    env.finish()
