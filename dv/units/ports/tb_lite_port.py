"""Unit tests of the ACE-Lite port against master and fabric models."""

import cocotb

from port_env import (CHAN_W, CI, CS, CU, DECERR, DVMC, DVMM, EV, EXOKAY, FIXED, INCR, MI, MU, OKAY, RC, RNS, RO, RS,
                      RU, SLVERR, SYN_WDATA_TIMEOUT, WB, WLU, WNS, WRAP, WU, PortEnv, addr_in,
                      check_aw_every_cycle, make_env, reset_mid_traffic)


@cocotb.test()
async def test_reset_and_first_access(dut):
    """Readies stay low in reset and init, and a read in the first ready cycle completes."""
    env = PortEnv(dut, ace=False, seed=21, port=0)
    env.p_ar_gap = 0.0
    await env.start(init_delay=40)
    env.read(RNS, addr=addr_in(1, 3), rid=0xA5)
    await env.run()
    if len(env.rd_done) != 1:
        env.error("first read did not finish")
    dut._log.info("reset and first access: %d read finished", len(env.rd_done))
    env.finish()


@cocotb.test()
async def test_reads(dut):
    """ReadNoSnoop and ReadOnce with 8-bit IDs return the right beats and 2-bit RRESP."""
    env = await make_env(dut, seed=22, ace=False)
    for i in range(16):
        rid = (i * 37) & 0xFF
        txn = RNS if i % 2 else RO
        length = i % 4
        env.read(txn, addr=addr_in(i % 2, 10 + i, 16 * (3 - length)), rid=rid, length=length,
                 cpl_resp=env.rng.choice([0, 0b1100, SLVERR]))
    env.read(RNS, addr=addr_in(0, 30, 0x30), rid=0xFF, length=3, burst=WRAP)
    env.read(RNS, addr=addr_in(1, 31, 0x06), rid=0x80, length=4, size=1)
    env.read(RNS, addr=addr_in(1, 32), rid=0x81, has_data=0, cpl_resp=SLVERR)
    await env.run()
    dut._log.info("reads: %d finished", len(env.rd_done))
    env.finish()


@cocotb.test()
async def test_many_outstanding(dut):
    """Thirty-two reads stay outstanding and same-ID order holds across them."""
    env = await make_env(dut, seed=23, ace=False)
    env.p_ar_gap = 0.0
    env.p_ar_req_ready = 1.0
    env.cpl_delay = (60, 90)
    recs = [env.read(RNS, addr=addr_in(i % 2, 40 + i), rid=0x10 + (i % 3)) for i in range(40)]
    await env.run(50, until_idle=False)
    presented = sum(1 for r in recs if r.presented)
    if presented != 32:
        env.error(f"{presented} reads presented with every completion held, expected 32")
    await env.run()
    for rid in (0x10, 0x11, 0x12):
        cycles = [r.last_cycle for r in recs if r.id == rid]
        if cycles != sorted(cycles):
            env.error(f"ID {rid:#x} returned out of order")
    dut._log.info("many outstanding: %d presented before any completion", presented)
    env.finish()


@cocotb.test()
async def test_checker(dut):
    """Types an ACE-Lite master may not send get DECERR; exclusives over two lines get SLVERR.

    Legal barrier halves are carried on an ACE-Lite port, so only an illegal one is among the cases.
    """
    env = await make_env(dut, seed=24, ace=False)
    base = addr_in(0, 50)
    reads = [dict(txn=RS), dict(txn=RU), dict(txn=RC), dict(txn=CU), dict(txn=MU),
             dict(txn=RO, size=2, length=1), dict(txn=RO, addr=base + 0x30, length=1),
             dict(txn=RNS, addr=0x2FF0, length=1), dict(txn=RNS, burst=FIXED, length=1),
             dict(txn=RNS, lock=1, addr=base + 0x30, length=1), dict(snoop=0b0100, domain=0b10),
             dict(snoop=0, domain=0b11, bar=1, length=0),
             dict(txn=DVMM, length=0), dict(txn=DVMC, length=0)]
    writes = [dict(txn=WB), dict(txn=EV), dict(txn=WU, addr=base + 0x20, length=3),
              dict(txn=WNS, addr=0x2F00, length=255),
              dict(txn=WNS, lock=1, addr=base + 0x30, length=1),
              dict(txn=WNS, burst=FIXED, length=1), dict(snoop=0b111, domain=0b01)]
    recs = []
    for i, kw in enumerate(reads):
        kw.setdefault("addr", base)
        recs.append(env.read(rid=0x40 + i % 5, **kw))
    for i, kw in enumerate(writes):
        kw.setdefault("addr", base)
        recs.append(env.write(wid=0xC0 + i % 3, **kw))
    env.read(RNS, addr=addr_in(1, 51), rid=0x40)
    env.write(WNS, addr=addr_in(1, 52), wid=0xC0)
    await env.run()
    decerr = sum(1 for r in recs if r.resp == DECERR)
    for rec in recs:
        if rec.carried:
            env.error(f"checker case type {rec.txn} was expected local")
    dut._log.info("checker: %d local answers, %d of them DECERR", len(recs), decerr)
    env.finish()


@cocotb.test()
async def test_writes(dut):
    """Writes fill a line of the buffer at their beat positions, one line each."""
    env = await make_env(dut, seed=25, ace=False)
    for i in range(12):
        length = i % 4
        env.write(WNS, addr=addr_in(i % 2, 60 + i, 16 * (3 - length)), wid=(i * 29) & 0xFF,
                  length=length, cpl_resp=env.rng.choice([0, 0, SLVERR]))
    env.write(WNS, addr=addr_in(0, 80, 0x1C), wid=1, length=0, size=2)
    env.write(WNS, addr=addr_in(1, 81, 0x20), wid=1, length=3, burst=WRAP)
    env.write(WNS, addr=addr_in(0, 82), wid=2, strobes=[0xF0F0, 0xFFFF, 0, 0x0001])
    await env.run()
    dut._log.info("writes: %d answered", len(env.wr_done))
    env.finish()


@cocotb.test()
async def test_random_traffic(dut):
    """Random reads and writes with backpressure on every channel."""
    env = await make_env(dut, seed=26, ace=False)
    rng = env.rng
    env.random_backpressure()
    for _ in range(400):
        slice_ = rng.randrange(2)
        line = rng.randrange(6)
        length = rng.randrange(4)
        offset = rng.randrange(0, 64 - 16 * length, 16)
        ident = rng.choice([0x00, 0x7F, 0x80, 0xFF, 0x33])
        choice = rng.random()
        if choice < 0.5:
            burst = rng.choice([INCR, INCR, WRAP]) if length in (1, 3) else INCR
            env.read(rng.choice([RNS, RO]), addr=addr_in(slice_, line, offset), rid=ident,
                     length=length, burst=burst)
        elif choice < 0.92:
            env.write(WNS, addr=addr_in(slice_, line, offset), wid=ident, length=length)
        elif choice < 0.96:
            env.read(RS, addr=addr_in(slice_, line), rid=ident)
        else:
            env.write(WNS, addr=addr_in(slice_, line, 0x30), wid=ident, length=4)
    await env.run(limit=60000)
    dut._log.info("random traffic: %d reads, %d writes, %d fault events",
                  len(env.rd_done), len(env.wr_done), len(env.seen_flt))
    env.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic clears the port, and the first access after it completes."""
    env = PortEnv(dut, ace=False, seed=27, port=0)
    await env.start()
    for i in range(40):
        env.read(RNS, addr=addr_in(i % 2, 130 + i % 5), rid=0xF0 + i % 4)
        env.write(WNS, addr=addr_in((i + 1) % 2, 140 + i % 5), wid=0x0F + i % 4)
    await reset_mid_traffic(env, RNS, WNS, 0x99)


async def stream(env, ids, count):
    """Run a stream of full-line reads and return the R beats per cycle while it ran."""
    env.p_ar_gap = 0.0
    env.p_rready = 1.0
    env.p_ar_req_ready = 1.0
    env.p_lbr_ready = 1.0
    env.cpl_delay = (8, 8)
    recs = [env.read(RNS, addr=addr_in(i % 2, 200 + i), rid=ids[i % len(ids)])
            for i in range(count)]
    await env.run()
    first = min(r.present_cycle for r in recs) + 9
    last = max(r.last_cycle for r in recs)
    return 4 * count / (last - first + 1)


@cocotb.test()
async def test_read_stream(dut):
    """Full-line read streams keep the R channel busy, with one ID and with several."""
    env = await make_env(dut, seed=28, ace=False)
    one_id = await stream(env, [0x5A], 48)
    four_ids = await stream(env, [1, 2, 3, 4], 48)
    dut._log.info("read stream: %.2f beats per cycle with one ID, %.2f with four IDs",
                  one_id, four_ids)
    if one_id < 0.9:
        env.error(f"single-ID stream only {one_id:.2f} beats per cycle")
    if four_ids < 0.9:
        env.error(f"four-ID stream only {four_ids:.2f} beats per cycle")
    env.finish()


@cocotb.test()
async def test_new_types(dut):
    """Cache maintenance, WriteUnique and WriteLineUnique enter the fabric from an ACE-Lite port."""
    env = await make_env(dut, seed=29, ace=False)
    recs = [env.read(txn, addr=addr_in(i % 2, 90 + i), rid=0x20 + i)
            for i, txn in enumerate([CS, CI, MI])]
    recs += [env.read(RNS, addr=addr_in(1, 93, 0x10), rid=0x24, length=1, lock=1),
             env.read(RO, addr=addr_in(0, 93, 0x20), rid=0x25, length=0, size=3, lock=1)]
    recs += [env.write(WU, addr=addr_in(0, 94, 0x08), wid=0x31, length=0, size=3),
             env.write(WU, addr=addr_in(1, 95), wid=0x31, length=3),
             env.write(WLU, addr=addr_in(0, 96, 0x30), wid=0x32, burst=WRAP)]
    await env.run()
    for rec in recs:
        if not rec.presented:
            env.error(f"type {rec.txn} ID {rec.id:#x} did not enter the fabric")
    dut._log.info("new types: %d requests carried", len(recs))
    env.finish()


@cocotb.test()
async def test_split_write(dut):
    """Long and wrapping WriteNoSnoop bursts go out line by line with one worst-case B."""
    env = await make_env(dut, seed=30, ace=False)
    long_resp = [OKAY] * 64
    long_resp[37] = SLVERR
    recs = [
        env.write(WNS, addr=0x4000, wid=0x10, length=255, part_resp=long_resp),
        env.write(WNS, addr=0x5030, wid=0x11, length=15, burst=WRAP,
                  part_resp=[OKAY, OKAY, OKAY, DECERR]),
        env.write(WNS, addr=0x5250, wid=0x11, length=7, burst=WRAP),
        env.write(WNS, addr=0x6F74, wid=0x12, length=14, size=2),
        env.write(WNS, addr=0x7010, wid=0x13, length=20, strobes=[0xFFFF] * 20 + [0x00FF]),
    ]
    await env.run(limit=60000)
    for rec in recs:
        presented = sum(1 for part in rec.parts if part.presented)
        if presented != len(rec.parts):
            env.error(f"write ID {rec.id:#x}: {presented} of {len(rec.parts)} pieces entered")
    dut._log.info("split writes: pieces per write %s", [len(r.parts) for r in recs])
    env.finish()


@cocotb.test()
async def test_aw_every_cycle(dut):
    """AWs are taken in back-to-back cycles while buffer lines are free."""
    env = await make_env(dut, seed=31, ace=False)
    env.p_ar_gap = 0.0
    env.p_w_gap = 0.0
    recs = [env.write(WNS, addr=addr_in(i % 2, 100 + i), wid=i, length=0) for i in range(6)]
    await env.run()
    check_aw_every_cycle(env, recs)
    env.finish()


@cocotb.test()
async def test_wdata_timeout(dut):
    """A burst whose W data stops is cancelled; its finished pieces still complete."""
    env = await make_env(dut, seed=32, ace=False)
    env.wdata_timeout = 60
    env.p_w_gap = 0.0
    cut = env.write(WNS, addr=0x8000, wid=0x44, length=15, part_resp=[OKAY, DECERR, OKAY, OKAY])
    cut.w_limit = 9
    cut.cancel_expected = True
    env.expect_flt.append((SYN_WDATA_TIMEOUT, 0, 0x44, cut.addr, CHAN_W))
    await env.run(100, until_idle=False)
    env.withdraw_w(cut)
    env.wr_unpresented.remove(cut)
    after = env.write(WNS, addr=0x8100, wid=0x44, length=3)
    await env.run()
    entered = [part.presented for part in cut.parts]
    if entered != [True, True, False, False]:
        env.error(f"pieces entered {entered}, expected the two filled lines only")
    if not after.delivered or after.last_cycle < cut.last_cycle:
        env.error("the next write of the ID did not finish after the cancelled one")
    dut._log.info("W data timeout: pieces entered %s, B at cycle %d", entered, cut.last_cycle)
    env.finish()


@cocotb.test()
async def test_quarantine(dut):
    """A quarantined ACE-Lite port cancels its open burst, answers new requests and drains."""
    env = await make_env(dut, seed=33, ace=False)
    env.p_w_gap = 0.0
    slow = env.write(WNS, addr=0x9000, wid=0x50, length=3, cpl_delay=60)
    cut = env.write(WNS, addr=0x9100, wid=0x51, length=11)
    cut.w_limit = 5
    cut.cancel_expected = True
    await env.run(30, until_idle=False)
    busy_drained = int(dut.o_drained.value)
    env.quarantine()
    env.withdraw_w(cut)
    env.wr_by_id[cut.id].remove(cut)
    env.wr_unpresented.remove(cut)
    await env.step()
    new_wr = env.write(WNS, addr=0x9200, wid=0x52, length=7)
    new_rd = env.read(RNS, addr=0x9300, rid=0x53, length=2)
    await env.run(150, until_idle=False)
    quar_drained = int(dut.o_drained.value)
    if slow not in env.dropped:
        env.error("open B was not dropped")
    if [p.presented for p in cut.parts] != [True, False, False]:
        env.error("the cut burst's filled piece did not enter, or an unfilled one did")
    for rec in (new_wr, new_rd):
        if not rec.delivered or rec.presented:
            env.error(f"request ID {rec.id:#x} in quarantine was not answered locally")
    await env.release()
    after = env.write(WNS, addr=0x9400, wid=0x50, length=9)
    await env.run()
    if not after.delivered or busy_drained or not quar_drained:
        env.error(f"release failed or o_drained wrong ({busy_drained}, {quar_drained})")
    dut._log.info("quarantine: drained %d with work open, %d after", busy_drained, quar_drained)
    env.finish()


@cocotb.test()
async def test_quarantine_input_registers(dut):
    """An AR and an AW that a quarantine catches in the input registers are answered locally."""
    env = await make_env(dut, seed=38, ace=False)
    env.p_ar_gap = 0.0
    env.p_w_gap = 0.0
    rd = env.read(RNS, addr=addr_in(0, 320), rid=0x70, length=3)
    wr = env.write(WNS, addr=addr_in(1, 321), wid=0x71, length=3)
    for _ in range(20):
        await env.step()
        taken = (getattr(rd, "accept_cycle", None), getattr(wr, "accept_cycle", None))
        if taken != (None, None):
            break
    if None in taken or taken[0] != taken[1]:
        env.error(f"AR and AW not taken in one cycle {taken}")
        env.finish()

    # Quarantine in the cycle the channels look at the requests. Both are then new to
    # their channels, so they are answered locally with SLVERR and never presented.
    env.quarantine()
    for rec in (rd, wr):
        rec.carried, rec.resp, rec.syn, rec.quar_local = False, SLVERR, 0, True
    env.rd_unpresented.remove(rd)
    env.wr_unpresented.remove(wr)
    await env.step()
    await env.run(100, until_idle=False)
    for rec in (rd, wr):
        if not rec.delivered or rec.presented:
            env.error(f"ID {rec.id:#x} caught in its input register was not answered locally")
    drained = int(dut.o_drained.value)
    await env.release()
    after = env.read(RNS, addr=addr_in(0, 322), rid=0x70, length=1)
    await env.run()
    if not drained or not after.presented:
        env.error(f"port drained {drained} in quarantine, read after the release presented "
                  f"{after.presented}")
    dut._log.info("quarantine input registers: AR and AW taken in cycle %d, answered locally",
                  rd.accept_cycle)
    env.finish()


@cocotb.test()
async def test_quarantine_held_r_and_b(dut):
    """An R beat and a B offered at the quarantine stay until taken, and nothing dropped follows them."""
    env = await make_env(dut, seed=34, ace=False)
    env.p_rready = 0.0
    env.p_bready = 0.0
    rd = env.read(RNS, addr=0x9800, rid=0x60, length=3)
    wr = env.write(WNS, addr=0x9840, wid=0x61, length=0)
    for _ in range(400):
        await env.step()
        if env.r_offer is not None and env.b_offer is not None and rd.cpl_sent and wr.cpl_sent:
            break
    if env.r_offer is None or env.b_offer is None:
        env.error("no R beat and B offered together")
        env.finish()
    r_offered, b_offered = env.r_offer[0], env.b_offer[0]
    await env.run(5, until_idle=False)

    env.quarantine()
    await env.run(60, until_idle=False)
    for rec in (rd, wr):
        if rec not in env.dropped:
            env.error(f"ID {rec.id:#x} not dropped while its response was held")
    if not (int(dut.o_rvalid.value) and int(dut.o_bvalid.value) and int(dut.o_drained.value)):
        env.error("held R or B withdrawn, or the port not drained behind them")

    env.p_rready = 1.0
    env.p_bready = 1.0
    r_mark, b_mark = len(env.r_beat_log), len(env.b_beat_log)
    await env.run(40, until_idle=False)
    r_taken = [beat for _, beat in env.r_beat_log[r_mark:]]
    b_taken = [resp for _, resp in env.b_beat_log[b_mark:]]
    if r_taken != [r_offered] or b_taken != [b_offered]:
        env.error(f"taken after the quarantine R {r_taken} and B {b_taken}, expected only the held ones")

    await env.release()
    after_rd = env.read(RNS, addr=0x9900, rid=0x60, length=1)
    after_wr = env.write(WNS, addr=0x9940, wid=0x61, length=0)
    await env.run()
    for rec in (after_rd, after_wr):
        if not rec.delivered or rec in env.dropped:
            env.error(f"ID {rec.id:#x} after the release not delivered")
    dut._log.info("held R %s and B %s taken after the quarantine", r_taken, b_taken)
    env.finish()


@cocotb.test()
async def test_write_exclusive(dut):
    """Exclusive writes from an ACE-Lite port carry AWLOCK and return the fabric's B response."""
    env = await make_env(dut, seed=33, ace=False)
    env.p_w_gap = 0.0
    recs = [env.write(WNS, addr=addr_in(0, 120, 0x20), wid=0x41, lock=1, length=1,
                      cpl_resp=EXOKAY),
            env.write(WU, addr=addr_in(1, 121), wid=0x41, lock=1, cpl_resp=OKAY),
            env.write(WNS, addr=addr_in(0, 122, 0x08), wid=0x42, lock=1, length=0, size=3,
                      cpl_resp=EXOKAY)]
    await env.run()
    for rec in recs:
        if not rec.presented or not rec.delivered:
            env.error(f"exclusive write ID {rec.id:#x} at {rec.addr:#x} was not carried")
    dut._log.info("exclusive writes: %d carried with excl set, B responses %s", len(recs),
                  [r.cpl_resp for r in recs])
    env.finish()


def read_barrier(env, rid, sync=False):
    """AR half of a barrier; its address, length and burst are ignored."""
    return env.read(snoop=0, domain=0b01, bar=3 if sync else 1, length=0, rid=rid, addr=addr_in(1, 300))


def write_barrier(env, wid, sync=False):
    return env.write(snoop=0, domain=0b10, bar=3 if sync else 1, length=0, wid=wid, addr=addr_in(0, 301))


@cocotb.test()
async def test_barrier(dut):
    """A barrier pair waits for every piece of earlier split bursts, W data still arriving included."""
    await barrier_case(dut, 36, sync=True)


@cocotb.test()
async def test_memory_barrier(dut):
    """A memory barrier (AxBAR 01) is taken as a barrier half and waits like a synchronization barrier."""
    await barrier_case(dut, 37, sync=False)


async def barrier_case(dut, seed, sync):
    """Split, unique and read requests, then a barrier pair of the given kind and later requests."""
    kind = "synchronization" if sync else "memory"
    env = await make_env(dut, seed=seed, ace=False)
    env.p_w_gap = 0.6
    split = env.write(WNS, addr=addr_in(0, 310, 0x10), wid=0x11, length=15, cpl_delay=40)
    unique = env.write(WU, addr=addr_in(1, 312), wid=0x12, cpl_delay=5)
    read = env.read(RNS, addr=addr_in(1, 313, 0x20), rid=0x21, length=11, cpl_delay=50)
    rbar = read_barrier(env, rid=0x30, sync=sync)
    wbar = write_barrier(env, wid=0x30, sync=sync)
    later_write = env.write(WNS, addr=addr_in(0, 315), wid=0x13, length=3, cpl_delay=1)
    later_read = env.read(RNS, addr=addr_in(0, 316), rid=0x22, length=3, cpl_delay=1)
    await env.run()
    release = getattr(wbar, "release_cycle", None)
    if release is None or len(env.bar_log) != 1:
        env.error(f"{kind} barrier pair released {len(env.bar_log)} times, expected once")
    else:
        if not release > max(split.cpl_cycle, unique.cpl_cycle, read.cpl_cycle):
            env.error(f"{kind} barrier released before every piece of the earlier requests completed")
        if not later_write.present_cycle > release or not later_read.present_cycle > release:
            env.error(f"a later request entered the fabric before the {kind} barrier completed")
    if not (rbar.delivered and wbar.delivered):
        env.error(f"{kind} barrier halves not answered")
    if env.seen_flt:
        env.error(f"fault events {env.seen_flt} for a well-formed {kind} barrier")
    dut._log.info("ACE-Lite %s barrier: released at %s after the split write completed at %d", kind,
                  env.bar_log, split.cpl_cycle)
    env.finish()


@cocotb.test()
async def test_barrier_aw_register(dut):
    """A second barrier AW is taken into the AW register and waits there while the first is pending."""
    env = await make_env(dut, seed=39, ace=False)
    env.p_w_gap = 0.0
    env.bar_hold = True
    first = [read_barrier(env, rid=8), write_barrier(env, wid=8)]
    second = [read_barrier(env, rid=9), write_barrier(env, wid=9)]
    behind = env.write(WNS, addr=addr_in(0, 330), wid=10)
    last = env.write(WNS, addr=addr_in(1, 331), wid=11)
    await env.run(80, until_idle=False)
    if not getattr(first[1], "aw_done", False) or not getattr(second[1], "aw_done", False):
        env.error("a barrier AW was not taken at the port")
    if not getattr(behind, "aw_done", False) or getattr(last, "aw_done", False):
        env.error("the AW register did not take exactly one write behind the second barrier AW")
    if int(dut.o_awready.value):
        env.error("AWREADY high with both entries of the AW register in use")
    if behind.wbeats_sent:
        env.error("a write in the AW register had W beats taken")
    env.bar_hold = False
    await env.run()
    released = [getattr(pair[1], "release_cycle", None) for pair in (first, second)]
    if None in released or len(env.bar_log) != 2 or released[1] <= released[0]:
        env.error(f"barrier pairs released in cycles {released}, expected the first and then the second")
    if getattr(behind, "present_cycle", -1) <= max(env.bar_log, default=0) or not last.delivered:
        env.error("a write behind the second barrier entered the fabric before it completed")
    dut._log.info("barrier AW register: pairs released at %s, write behind presented at %s",
                  env.bar_log, getattr(behind, "present_cycle", None))
    env.finish()


@cocotb.test()
async def test_barrier_fields_ignored(dut):
    """Barrier halves whose burst fields would cross a line get one R beat or one B each."""
    env = await make_env(dut, seed=40, ace=False)
    # INCR from 0x30 over two 16-byte beats, and a WRAP of 128 bytes, each touching two lines
    shapes = [(0x30, 1, INCR), (0x00, 7, WRAP), (0x20, 3, INCR)]
    recs = []
    for n, (offset, length, burst) in enumerate(shapes):
        recs.append(env.read(snoop=0, domain=0b01, bar=1 | (n & 1) << 1, rid=1 + n, addr=addr_in(1, 302, offset),
                             length=length, burst=burst))
        recs.append(env.write(snoop=0, domain=0b10, bar=1 | (n & 1) << 1, wid=1 + n, addr=addr_in(0, 303, offset),
                              length=length, burst=burst))
    after = env.read(RNS, addr=addr_in(0, 304), rid=1, length=0, cpl_delay=2)
    await env.run(limit=3000)
    for rec in recs + [after]:
        if not rec.delivered or rec.resp != OKAY:
            env.error(f"{'write' if rec.write else 'read'} ID {rec.id} at {rec.addr:#x} length {rec.len} "
                      f"burst {rec.burst}: delivered {rec.delivered}, response {rec.resp}")
    if len(env.bar_log) != len(shapes):
        env.error(f"{len(env.bar_log)} barrier pairs released, expected {len(shapes)}")
    if env.seen_flt:
        env.error(f"fault events {env.seen_flt} for well-formed barriers")
    dut._log.info("ACE-Lite barrier fields ignored: %d pairs released at %s", len(shapes), env.bar_log)
    env.finish()


async def step_counting(env, rec, counted):
    """Step once and count the cycle if the write side holds rec and WREADY is high in it.

    The write side takes an AW one cycle after its handshake when there is room, and the W data
    count starts in the cycle after that.
    """
    await env.step()
    if env.cycle >= rec.accept_cycle + 2 and int(env.dut.o_wready.value):
        counted += 1
    return counted


@cocotb.test()
async def test_wdata_timeout_buffer_hold(dut):
    """Four 4 KB bursts stalled by a full write buffer for longer than WDATA_TIMEOUT finish OKAY."""
    env = await make_env(dut, seed=40, ace=False)
    env.wdata_timeout = 600
    env.p_w_gap = 0.0
    env.p_aw_req_ready = 0.0
    recs = [env.write(WNS, addr=0x20000 + 0x1000 * n, wid=0x60 + n, length=255) for n in range(4)]

    # The fabric takes no piece, so the buffer fills and the port holds WREADY low
    held = 0
    for _ in range(1800):
        await env.step()
        if int(dut.i_wvalid.value) and not int(dut.o_wready.value):
            held += 1
    taken = sum(rec.wbeats_sent for rec in recs)
    dut._log.info("buffer hold: %d beats taken, WREADY low under a W beat for %d cycles", taken, held)
    if held <= 2 * env.wdata_timeout:
        env.error(f"WREADY held low under a W beat for only {held} cycles, the case is not reached")

    env.p_aw_req_ready = 1.0
    await env.run(limit=20000)
    for rec in recs:
        if not rec.delivered or not all(part.presented for part in rec.parts):
            env.error(f"write ID {rec.id:#x} did not finish with every piece in the fabric")
    dut._log.info("buffer hold: %d writes answered, last B in cycle %d", len(recs),
                  max(rec.last_cycle for rec in recs if rec.delivered))
    env.finish()


@cocotb.test()
async def test_wdata_timeout_count(dut):
    """The W data count skips the cycles with WREADY low and times out at exactly WDATA_TIMEOUT.

    Each burst is alone, so its count starts in the cycle after the write side takes its AW.
    """
    env = await make_env(dut, seed=41, ace=False)
    limit = 150
    env.wdata_timeout = limit
    env.p_w_gap = 0.0
    for late, base, ident in ((False, 0x30000, 0x70), (True, 0x31000, 0x71)):
        # Eighteen lines, of which the buffer holds sixteen until the fabric takes pieces
        env.p_aw_req_ready = 0.0
        rec = env.write(WNS, addr=base, wid=ident, length=71)
        rec.w_limit = 71
        while not getattr(rec, "aw_done", False):
            await env.step()
        counted = 0
        for _ in range(300):
            counted = await step_counting(env, rec, counted)
        held_at = counted
        env.p_aw_req_ready = 1.0

        # Offer the last beat from the last counted cycle that is on time, or from the one after
        release = limit if late else limit - 1
        deadline = env.cycle + 4 * limit
        while counted < release and env.cycle < deadline:
            counted = await step_counting(env, rec, counted)
        if counted < release:
            env.error(f"only {counted} cycles counted by cycle {env.cycle}, WREADY stayed low")
        if late:
            rec.cancel_expected = True
            env.expect_flt.append((SYN_WDATA_TIMEOUT, 0, ident, rec.addr, CHAN_W))
            seen = len(env.seen_flt)
            while len(env.seen_flt) == seen and counted < limit + 50 and env.cycle < deadline:
                counted = await step_counting(env, rec, counted)
            if len(env.seen_flt) == seen:
                env.error(f"no WDATA_TIMEOUT within {counted} counted cycles")
            env.withdraw_w(rec)
            if rec in env.wr_unpresented:
                env.wr_unpresented.remove(rec)
        else:
            rec.w_limit = None
        await env.run(limit=5000)
        entered = sum(part.presented for part in rec.parts)
        dut._log.info("W data count: %s last beat, %d cycles counted when the hold ended, %d pieces "
                      "entered", "late" if late else "on-time", held_at, entered)
        if held_at >= limit - 1:
            env.error(f"{held_at} cycles counted across the hold, WREADY low must not count")
        if not rec.delivered:
            env.error(f"write ID {ident:#x} got no B")
        if late and entered != 17:
            env.error(f"{entered} pieces entered for the late write, expected the 17 filled lines")
        if not late and entered != 18:
            env.error(f"{entered} pieces entered for the on-time write, expected 18")
    env.finish()


@cocotb.test()
async def test_barrier_behind_held_writes(dut):
    """A barrier AW half held behind writes waiting for buffer lines still pairs, past ACK_TIMEOUT."""
    env = await make_env(dut, seed=42, ace=False)
    env.ack_timeout = 100
    env.p_w_gap = 0.0
    env.p_aw_req_ready = 0.0
    writes = [env.write(WNS, addr=0x40000 + 0x100 * n, wid=0x20 + n % 4, length=15) for n in range(20)]
    rbar = read_barrier(env, rid=1, sync=True)
    wbar = write_barrier(env, wid=1, sync=True)
    await env.run(500, until_idle=False)
    if not getattr(rbar, "accept_cycle", None) or getattr(wbar, "aw_done", False):
        env.error("AR half not taken, or AW half taken, while the buffer was full")
    env.p_aw_req_ready = 1.0
    await env.run(limit=20000)
    env.check_held_barrier(wbar, rbar, writes, "AW", "write")
    env.finish()
