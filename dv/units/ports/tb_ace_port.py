"""Unit tests of the ACE port against master and fabric models."""

import cocotb

from port_env import (CHAN_AW, CHAN_B, CHAN_CR, CHAN_R, CHAN_W, CI, CS, CU, DECERR, DVMC, DVMM, EV,
                      EXOKAY, FIXED, INCR, MI, MU, OKAY, RC, RNS, RNSD, RO, RS, RU, SLVERR,
                      SYN_B_ACCEPT_TIMEOUT, SYN_LATE_ACK, SYN_LATE_SNOOP, SYN_NOT_SUPPORTED,
                      SYN_R_ACCEPT_TIMEOUT, SYN_RACK_TIMEOUT, SYN_WACK_TIMEOUT,
                      SYN_WDATA_TIMEOUT, WB, WC, WE, WLU, WNS, WRAP, WU, PortEnv, addr_in,
                      check_aw_every_cycle, make_env, reset_mid_traffic)


@cocotb.test()
async def test_reset_and_first_access(dut):
    """Readies stay low in reset and init, and a read in the first ready cycle completes."""
    env = PortEnv(dut, ace=True, seed=2)
    env.p_ar_gap = 0.0
    await env.start(init_delay=40)
    env.read(RS, addr=addr_in(0, 5), rid=1)
    for _ in range(2):
        await env.step()
    if not env.dut.o_arready.value:
        env.error("ARREADY not high two cycles after init done")
    await env.run()
    if len(env.rd_done) != 1:
        env.error("first read did not finish")
    dut._log.info("reset and first access: %d read finished", len(env.rd_done))
    env.finish()


@cocotb.test()
async def test_read_types(dut):
    """Every carried read type returns the right beats, RRESP, rdone and RACK."""
    env = await make_env(dut, seed=3)
    for i, txn in enumerate([RS, RU, RC, RNSD, RS, RU]):
        env.read(txn, addr=addr_in(i % 2, 10 + i), rid=i)
    env.read(RS, addr=addr_in(1, 20, 0x20), rid=7, burst=WRAP)
    env.read(RU, addr=addr_in(0, 21, 0x30), rid=8, burst=WRAP)
    env.read(RNS, addr=addr_in(0, 22, 0x24), rid=9, length=0, size=2)
    env.read(RNS, addr=addr_in(1, 23, 0x08), rid=9, length=5, size=3)
    env.read(RNS, addr=addr_in(1, 24, 0x10), rid=10, length=1, size=4, burst=WRAP)
    env.read(RO, addr=addr_in(0, 25, 0x10), rid=11, length=2)
    env.read(RO, addr=addr_in(0, 26, 0x05), rid=12, length=0, size=0)
    env.read(RS, addr=addr_in(1, 27), rid=13, has_data=0, cpl_resp=SLVERR)
    await env.run()
    dut._log.info("read types: %d reads finished, %d RACK pulses checked",
                  len(env.rd_done), sum(1 for r in env.rd_done if r.txn in (RS, RU, RC, RNSD)))
    env.finish()


@cocotb.test()
async def test_same_id_order(dut):
    """Same-ID reads and writes return in request order; other IDs may pass."""
    env = await make_env(dut, seed=4)
    first = env.read(RS, addr=addr_in(0, 30), rid=3, cpl_delay=60)
    second = env.read(RS, addr=addr_in(0, 31), rid=3, cpl_delay=1)
    other = env.read(RS, addr=addr_in(0, 32), rid=4, cpl_delay=1)
    w_first = env.write(WB, addr=addr_in(1, 33), wid=2, cpl_delay=60)
    w_second = env.write(WNS, addr=addr_in(1, 34), wid=2, cpl_delay=1)
    await env.run()
    if not first.last_cycle < second.last_cycle:
        env.error("second same-ID read returned before the first")
    if not other.last_cycle < first.last_cycle:
        env.error("read of another ID did not pass the slow read")
    if not w_first.last_cycle < w_second.last_cycle:
        env.error("second same-ID write answered before the first")
    dut._log.info("same-ID order: slow read done at %d, fast same-ID read at %d, other ID at %d",
                  first.last_cycle, second.last_cycle, other.last_cycle)
    env.finish()


@cocotb.test()
async def test_dr1_stall(dut):
    """A line-holding read waits while an older same-ID read is open in the other slice."""
    env = await make_env(dut, seed=5)
    env.p_rready = 1.0
    a = env.read(RS, addr=addr_in(0, 40), rid=5, cpl_delay=50)
    b = env.read(RS, addr=addr_in(1, 41), rid=5, cpl_delay=1)
    c = env.read(RNS, addr=addr_in(0, 42), rid=6, cpl_delay=50)
    d = env.read(RNS, addr=addr_in(1, 43), rid=6, cpl_delay=1)
    e = env.read(RS, addr=addr_in(0, 44), rid=7, cpl_delay=1)
    await env.run()
    if not b.present_cycle > a.last_cycle:
        env.error(f"line-holding read presented at {b.present_cycle}, before the older "
                  f"read delivered at {a.last_cycle}")
    if not d.present_cycle < c.last_cycle:
        env.error("ReadNoSnoop was held although it does not hold its line")
    if not e.present_cycle > b.present_cycle:
        env.error("requests left the port out of order")
    dut._log.info("DR-1: older read delivered at %d, held read presented at %d",
                  a.last_cycle, b.present_cycle)
    env.finish()


@cocotb.test()
async def test_read_checker(dut):
    """Illegal, disallowed and unsupported reads are answered locally with the right beats."""
    env = await make_env(dut, seed=6)
    base = addr_in(0, 50)
    cases = [
        dict(snoop=0b0100, domain=0b01),            # illegal snoop code
        dict(snoop=0b0001, domain=0b00),            # ReadShared in non-shareable domain
        dict(snoop=0b0001, domain=0b11),            # ReadShared in system domain
        dict(snoop=0b0001, domain=0b01, bar=1),     # barrier with a snoop code
        dict(txn=RS, lock=0, length=1),             # wrong length
        dict(txn=RU, size=3, length=7),             # wrong size
        dict(txn=RC, burst=FIXED),                  # FIXED line-sized
        dict(txn=RS, addr=base + 0x10),             # INCR line crossing
        dict(txn=RNSD, lock=1),                     # lock on a type without exclusives
        dict(txn=RNS, burst=FIXED, length=1),       # FIXED burst
        dict(txn=RO, size=2, length=3),             # narrow multi-beat coherent
        dict(txn=RO, addr=base + 0x20, length=3),   # ReadOnce crossing
        dict(txn=RNS, addr=0x1FE0, length=3),       # crossing 4 KB
        dict(txn=RNS, size=5, length=0),            # size above the bus
        dict(txn=RNS, burst=WRAP, length=2),        # WRAP length 3
        dict(txn=RNS, burst=3),                     # reserved burst
        dict(txn=RNS, lock=1, addr=base + 0x20, length=3),  # exclusive over two lines
        dict(txn=RO, lock=1, addr=base + 0x30, length=1),  # ReadOnce crossing, before check 12
        dict(txn=MU, lock=1),                       # lock on MakeUnique
        dict(snoop=0b1111, domain=0b00, length=0),  # DVM message, non-shareable
        dict(snoop=0b1110, domain=0b11, length=0),  # DVM Complete, system domain
        dict(snoop=0, domain=0b11, bar=1, length=0),  # barrier in the system domain
        dict(txn=DVMC, lock=1, length=0),           # lock on DVM Complete
    ]
    recs = []
    for i, kw in enumerate(cases):
        kw.setdefault("addr", base)
        kw.setdefault("rid", i % 8)
        recs.append(env.read(**kw))
    env.read(RS, addr=addr_in(1, 51), rid=1)
    await env.run()
    for rec in recs:
        if rec.carried:
            env.error(f"checker case {rec.snoop:04b}/{rec.domain:02b} was expected local")
    codes = sorted({r.syn for r in recs})
    dut._log.info("read checker: %d local answers, syndromes %s", len(recs), codes)
    env.finish()


@cocotb.test()
async def test_write_checker(dut):
    """Illegal and unsupported writes drain their W beats and get one B."""
    env = await make_env(dut, seed=7)
    base = addr_in(1, 60)
    cases = [
        dict(snoop=0b110, domain=0b01),             # illegal snoop code
        dict(snoop=0b011, domain=0b11),             # WriteBack in system domain
        dict(snoop=0b001, domain=0b00),             # WriteLineUnique non-shareable
        dict(txn=WB, length=1),                     # wrong length
        dict(txn=WC, burst=FIXED),                  # FIXED line-sized
        dict(txn=WE, addr=base + 0x30),             # line crossing
        dict(txn=EV, length=0),                     # Evict of the wrong size, no W data
        dict(txn=WB, lock=1),                       # lock on WriteBack
        dict(txn=WNS, burst=FIXED, length=2),       # FIXED burst
        dict(txn=WU, size=2, length=1),             # narrow coherent
        dict(txn=WU, addr=base + 0x30, length=1),   # WriteUnique crossing
        dict(txn=WLU, length=0),                    # WriteLineUnique of one beat
        dict(txn=WNS, length=63),                   # sixteen lines
        dict(txn=WNS, addr=base + 0x10, length=15), # five lines
        dict(txn=WNS, lock=1, addr=base + 0x20, length=3),  # exclusive over two lines
        dict(snoop=0, domain=0b11, bar=1, length=0),  # barrier in the system domain
        dict(snoop=1, domain=0b10, bar=1, length=0),  # barrier with a snoop code
    ]
    recs = []
    for i, kw in enumerate(cases):
        kw.setdefault("addr", base)
        kw.setdefault("wid", i % 4)
        recs.append(env.write(**kw))
    env.write(WB, addr=addr_in(0, 61), wid=1)
    await env.run()
    for rec in recs:
        if rec.carried:
            env.error(f"write checker case {rec.snoop:03b}/{rec.domain:02b} was expected local")
    codes = sorted({r.syn for r in recs})
    dut._log.info("write checker: %d local answers, syndromes %s", len(recs), codes)
    env.finish()


@cocotb.test()
async def test_write_buffer(dut):
    """Write data lands at its beat positions with the right strobes and full-line flag."""
    env = await make_env(dut, seed=8)
    env.write(WB, addr=addr_in(0, 70), wid=1)
    env.write(WC, addr=addr_in(1, 71, 0x20), wid=1, burst=WRAP)
    env.write(WE, addr=addr_in(0, 72), wid=2)
    env.write(WB, addr=addr_in(1, 73), wid=2, strobes=[0xFFFF, 0x00FF, 0xFFFF, 0])
    env.write(WNS, addr=addr_in(0, 74, 0x24), wid=3, length=0, size=2)
    env.write(WNS, addr=addr_in(1, 75, 0x10), wid=3, length=1, size=4)
    env.write(WNS, addr=addr_in(0, 76, 0x08), wid=4, length=4, size=3)
    env.write(WNS, addr=addr_in(1, 77, 0x30), wid=4, length=1, size=4, burst=WRAP)
    env.write(WNS, addr=addr_in(0, 78), wid=5, length=3, size=4)
    env.write(EV, addr=addr_in(1, 79), wid=5)
    await env.run()
    dut._log.info("write buffer: %d writes moved and answered", len(env.wr_done))
    env.finish()


@cocotb.test()
async def test_memory_update_bypass(dut):
    """Memory-update writes pass older writes waiting for the fabric, never to their own line."""
    env = await make_env(dut, seed=9)
    env.p_w_gap = 0.0
    env.aw_req_filter = lambda req: req["txn"] in (WB, WC, WE)
    normal = env.write(WNS, addr=addr_in(0, 80), wid=1)
    wb_other = env.write(WB, addr=addr_in(0, 81), wid=2)
    wb_same_id = env.write(WB, addr=addr_in(1, 82), wid=1)
    await env.run(200, until_idle=False)
    if not (wb_other.presented and wb_same_id.presented) or normal.presented:
        env.error("memory-update writes did not pass the held normal write")
    env.aw_req_filter = None
    await env.run()
    if not normal.last_cycle < wb_same_id.last_cycle:
        env.error("same-ID B order broken by the bypass")
    # A write to the line of an older held write must wait for it
    env.aw_req_filter = lambda req: req["txn"] in (WB, WC, WE)
    held = env.write(WNS, addr=addr_in(1, 83), wid=3)
    same_line = env.write(WB, addr=addr_in(1, 83), wid=4)
    await env.run(150, until_idle=False)
    if same_line.presented:
        env.error("memory-update write passed an older write to its own line")
    env.aw_req_filter = None
    await env.run()
    if not held.present_cycle < same_line.present_cycle:
        env.error("writes to one line left out of order")
    dut._log.info("bypass: WriteBack presented at %d, held WriteNoSnoop at %d",
                  wb_other.present_cycle, normal.present_cycle)
    env.finish()


@cocotb.test()
async def test_snoop_wpend(dut):
    """CR is marked write-pending only against this port's pending memory-update writes."""
    env = await make_env(dut, seed=10)
    env.aw_req_filter = lambda req: False
    env.write(WB, addr=addr_in(0, 90), wid=1)
    env.write(WNS, addr=addr_in(0, 91), wid=1)
    env.write(WB, addr=addr_in(0, 92), wid=2, length=1)
    await env.run(40, until_idle=False)
    env.snoop(addr_in(0, 90), snoop=0b0001, crresp=0b01000)
    env.snoop(addr_in(0, 91), snoop=0b0111, crresp=0b00000)
    env.snoop(addr_in(0, 92), snoop=0b0111, crresp=0b00000)
    env.snoop(addr_in(0, 93), snoop=0b0001, crresp=0b11101)
    await env.run(120, until_idle=False)
    env.aw_req_filter = None
    await env.run()
    env.snoop(addr_in(0, 90), snoop=0b0001, crresp=0b00000)
    await env.run()
    marks = [wpend for _, wpend in env.cr_log]
    if marks != [1, 0, 0, 0, 0]:
        env.error(f"write-pending marks {marks}, expected [1, 0, 0, 0, 0]")
    dut._log.info("wpend: CR marks %s", marks)
    env.finish()


@cocotb.test()
async def test_snoop_data(dut):
    """One snoop at a time, CD passed on after its CR even when sent first, under backpressure."""
    env = await make_env(dut, seed=11)
    env.p_acready = 0.5
    env.p_cd_ready = 0.4
    for i in range(12):
        crresp = env.rng.choice([0b00000, 0b00001, 0b01001, 0b11101, 0b01000, 0b00011])
        env.snoop(addr_in(i % 2, 100 + i), snoop=env.rng.choice([0b0001, 0b0111, 0b1001]),
                  prot=i % 8, crresp=crresp, cd_first=bool(i % 3 == 0))
    await env.run()
    if len(env.cr_log) != 12:
        env.error(f"{len(env.cr_log)} CR pulses for 12 snoops")
    dut._log.info("snoop data: %d CR, %d CD beats", len(env.cr_log), len(env.cd_log))
    env.finish()


def held_snoops(env, rec, until):
    """Snoops of the read's line taken from its last R beat up to the given cycle."""
    line = rec.addr >> 6
    return [c for c, a in env.snp_take_log if a >> 6 == line and rec.last_cycle <= c <= until]


@cocotb.test()
async def test_local_read_snoop_hold(dut):
    """A snoop of a line read with a local answer waits for the RACK, other lines pass."""
    env = await make_env(dut, seed=41)
    env.p_rready = 1.0
    env.p_acready = 1.0
    env.hold_rack = True

    # Answer an illegal AR locally and hold its RACK back
    rec = env.read(snoop=0b0100, domain=0b01, addr=addr_in(0, 130), rid=5)
    await env.run(30, until_idle=False)
    if not rec.delivered or rec.carried:
        env.error("illegal read was not answered locally")
    env.snoop(addr_in(1, 131), snoop=0b0001)
    env.snoop(addr_in(0, 130, 0x10), snoop=0b0111)
    await env.run(60, until_idle=False)
    other = [c for c, a in env.snp_take_log if a >> 6 == addr_in(1, 131) >> 6]
    if not other:
        env.error("snoop of another line was held by the local answer")
    early = held_snoops(env, rec, env.cycle)
    if early:
        env.error(f"snoop of line {rec.addr >> 6:#x} taken at {early[0]}, before the RACK")

    # Release the RACK and expect the snoop right after it
    env.hold_rack = False
    await env.run()
    rack = env.rack_cycles[-1] if env.rack_cycles else None
    taken = [c for c, a in env.snp_take_log if a >> 6 == rec.addr >> 6]
    if rack is None or not taken:
        env.error(f"RACK at {rack}, snoop taken at {taken}")
    elif taken[0] <= rack or taken[0] > rack + 3:
        env.error(f"snoop taken at {taken[0]}, expected within 3 cycles after the RACK at {rack}")

    # Offer a snoop in the cycles around a local read's last beat
    for delay in range(10):
        env.hold_rack = True
        rec = env.read(snoop=0b0100, domain=0b01, addr=addr_in(0, 140 + delay), rid=6,
                       length=delay % 2 * 3)
        await env.run(delay + 2, until_idle=False)
        env.snoop(addr_in(0, 140 + delay), snoop=0b0001)
        await env.run(40, until_idle=False)
        env.hold_rack = False
        await env.run()
        rack = env.rack_cycles[-1]
        bad = held_snoops(env, rec, rack)
        dut._log.info("snoop %d: last R beat at %d, RACK at %d, snoop taken at %d", delay,
                      rec.last_cycle, rack, env.snp_take_log[-1][0])
        if bad:
            env.error(f"snoop {delay}: taken at {bad[0]} between the last R beat at "
                      f"{rec.last_cycle} and the RACK at {rack}")
    env.finish()


@cocotb.test()
async def test_local_read_snoop_hold_timeout(dut):
    """A snoop held by a local answer is taken ACK_TIMEOUT cycles after its last R beat at most."""
    env = await make_env(dut, seed=42)
    env.p_rready = 1.0
    env.p_acready = 1.0
    env.hold_rack = True
    timeout = 40
    env.ack_timeout = timeout

    # Two local answers, the second timed behind the first in the RACK queue
    first = env.read(snoop=0b0100, domain=0b01, addr=addr_in(0, 150), rid=1)
    second = env.read(snoop=0b0100, domain=0b01, addr=addr_in(1, 151), rid=2)
    for rec in (first, second):
        env.expect_flt.append((SYN_RACK_TIMEOUT, 0, rec.id, rec.addr, CHAN_R))
        env.expect_flt.append((SYN_LATE_ACK, 0, 0, 0, CHAN_R))
    await env.run(20, until_idle=False)
    env.snoop(addr_in(1, 151), snoop=0b0111)
    await env.run(3 * timeout, until_idle=False)
    taken = [c for c, a in env.snp_take_log if a >> 6 == second.addr >> 6]
    if not second.delivered or not taken:
        env.error(f"last beat at {second.last_cycle}, snoop taken at {taken}")
    else:
        wait = taken[0] - second.last_cycle
        dut._log.info("snoop hold timeout: taken %d cycles after the last beat", wait)
        if wait > timeout or wait < timeout - 2:
            env.error(f"snoop taken {wait} cycles after the last beat, limit {timeout}")
    env.hold_rack = False
    await env.run()
    env.finish()


@cocotb.test()
async def test_port_disabled(dut):
    """A disabled port answers new requests with SLVERR, but carries barrier halves and DVM Complete."""
    env = await make_env(dut, seed=12)
    env.enable = 0
    await env.step()
    env.read(RS, addr=addr_in(0, 110), rid=1)
    env.write(WB, addr=addr_in(1, 111), wid=1)
    env.read(RNS, addr=addr_in(1, 112), rid=2, length=0)
    await env.run()

    # Keep a barrier pair and a DVM Complete whole while disabled
    read_barrier(env, rid=3)
    write_barrier(env, wid=3)
    env.read(DVMC, addr=0, rid=4, length=0)
    await env.run()
    env.enable = 1
    await env.step()
    env.read(RS, addr=addr_in(0, 113), rid=1)
    await env.run()
    dut._log.info("disabled port: %d reads, %d writes answered", len(env.rd_done),
                  len(env.wr_done))
    env.finish()


@cocotb.test()
async def test_timeouts(dut):
    """A missing RACK or WACK retires its tracker; an R or B held off is dropped from then on."""
    env = await make_env(dut, seed=13)
    env.ack_timeout = 16
    env.resp_timeout = 12
    env.ack_lost = True
    env.p_rready = 1.0
    env.p_bready = 1.0
    rd = env.read(RS, addr=addr_in(0, 120), rid=9)
    wr = env.write(WB, addr=addr_in(1, 121), wid=9)
    env.expect_flt.append((SYN_RACK_TIMEOUT, 0, 9, rd.addr, CHAN_R))
    env.expect_flt.append((SYN_WACK_TIMEOUT, 0, 9, wr.addr, CHAN_B))
    await env.run()
    env.ack_lost = False
    env.p_rready = 0.0
    env.p_bready = 0.0
    env.resp_drop = True
    rd2 = env.read(RNS, addr=addr_in(1, 122), rid=3, length=0)
    wr2 = env.write(WNS, addr=addr_in(0, 123), wid=3, length=0)
    env.expect_flt.append((SYN_R_ACCEPT_TIMEOUT, 0, 3, rd2.addr, CHAN_R))
    env.expect_flt.append((SYN_B_ACCEPT_TIMEOUT, 0, 3, wr2.addr, CHAN_B))
    await env.run(150, until_idle=False)
    # A ready master gets no B any more until the port is released
    env.p_rready = 1.0
    env.p_bready = 1.0
    wr3 = env.write(WB, addr=addr_in(1, 124), wid=4)
    await env.run()
    for rec in (rd2, wr2, wr3):
        if rec not in env.dropped:
            env.error(f"response of ID {rec.id} was not dropped after the accept timeout")

    # A release ends the drop mode
    env.quar = 1
    await env.run(5, until_idle=False)
    await env.release()
    wr4 = env.write(WNS, addr=addr_in(0, 125), wid=4, length=0)
    await env.run()
    if not wr4.delivered or wr4 in env.dropped:
        env.error("B responses still dropped after the release")
    dut._log.info("timeouts: fault events seen %s, %d responses dropped",
                  [f[0] for f in env.seen_flt], len(env.dropped))
    env.finish()


def expect_ack_timeouts(env, rd, wr):
    """Expect the RACK timeout of a read and the WACK timeout of a write."""
    env.expect_flt.append((SYN_RACK_TIMEOUT, 0, rd.id, rd.addr, CHAN_R))
    env.expect_flt.append((SYN_WACK_TIMEOUT, 0, wr.id, wr.addr, CHAN_B))


@cocotb.test()
async def test_late_ack_burst(dut):
    """Owed RACKs and WACKs sent back to back, with checker events competing, are all logged."""
    env = await make_env(dut, seed=61)
    count = 12
    env.ack_timeout = 10
    env.ack_lost = True
    env.p_rready = 1.0
    env.p_bready = 1.0

    # Let every acknowledge time out, so that the port owes one for each
    for n in range(count):
        rd = env.read(RS, addr=addr_in(0, 200 + n), rid=n)
        wr = env.write(WB, addr=addr_in(1, 220 + n), wid=n)
        expect_ack_timeouts(env, rd, wr)
    await env.run()
    timeouts = (SYN_RACK_TIMEOUT, SYN_WACK_TIMEOUT)
    for _ in range(40 * count):
        if sum(1 for f in env.seen_flt if f[0] in timeouts) == 2 * count:
            break
        await env.step()
    env.ack_lost = False
    dut._log.info("late ack burst: %d acknowledge timeouts logged by cycle %d",
                  sum(1 for f in env.seen_flt if f[0] in timeouts), env.cycle)

    # Send all owed acknowledges in consecutive cycles while illegal requests
    # keep the checker sources of both channels busy
    start = env.cycle
    mark = len(env.seen_flt)
    first_rack = len(env.rack_cycles)
    for _ in range(count):
        env.rack_queue.append((start, None))
        env.wack_queue.append((start, None))
        env.expect_flt.append((SYN_LATE_ACK, 0, 0, 0, CHAN_R))
        env.expect_flt.append((SYN_LATE_ACK, 0, 0, 0, CHAN_B))
    for n in range(count):
        env.read(snoop=0b0100, domain=0b01, addr=addr_in(0, 240 + n), rid=n % 8)
        env.write(snoop=0b110, domain=0b01, addr=addr_in(1, 260 + n), wid=n % 4)
    await env.run()

    burst = env.rack_cycles[first_rack:first_rack + count]
    if burst != list(range(start + 1, start + 1 + count)):
        env.error(f"late RACKs sent in cycles {burst}, expected {count} consecutive cycles")
    late = [f for f in env.seen_flt[mark:] if f[0] == SYN_LATE_ACK]
    for chan, name in ((CHAN_R, "RACK"), (CHAN_B, "WACK")):
        got = sum(1 for f in late if f[4] == chan)
        dut._log.info("late ack burst: %d of %d late %s events logged", got, count, name)
        if got != count:
            env.error(f"{got} LATE_ACK events for {name}, expected {count}")
    env.finish()


@cocotb.test()
async def test_ack_timeout_burst(dut):
    """Acknowledge timeouts one every other cycle, with checker events competing, are all logged."""
    env = await make_env(dut, seed=62)
    env.ack_timeout = 1
    env.ack_lost = True
    env.p_rready = 1.0
    env.p_bready = 1.0

    # Every read and write, fabric or local, waits for an acknowledge that never comes
    for n in range(12):
        rd = env.read(RS, addr=addr_in(0, 300 + n), rid=n)
        wr = env.write(WB, addr=addr_in(1, 330 + n), wid=n)
        expect_ack_timeouts(env, rd, wr)
    for n in range(36):
        rd = env.read(snoop=0b0100, domain=0b01, addr=addr_in(0, 360 + n), rid=16 + n % 4)
        wr = env.write(snoop=0b110, domain=0b01, addr=addr_in(1, 420 + n), wid=16 + n % 4)
        expect_ack_timeouts(env, rd, wr)
    await env.run()
    await env.run(100, until_idle=False)
    for code, name in ((SYN_RACK_TIMEOUT, "RACK"), (SYN_WACK_TIMEOUT, "WACK")):
        got = sum(1 for f in env.seen_flt if f[0] == code)
        dut._log.info("ack timeout burst: %d of 48 %s timeouts logged", got, name)
    env.finish()


@cocotb.test()
async def test_random_traffic(dut):
    """Random reads, writes and snoops with backpressure on every channel."""
    env = await make_env(dut, seed=14)
    rng = env.rng
    env.random_backpressure()
    for n in range(400):
        slice_ = rng.randrange(2)
        line = rng.randrange(8)
        choice = rng.random()
        if choice < 0.45:
            txn = rng.choice([RS, RU, RC, RNSD, RS, RNS, RO])
            if txn in (RNS, RO):
                size = rng.choice([4, 4, 2])
                length = rng.randrange(4) if size == 4 else 0
                if size == 4:
                    offset = rng.randrange(0, 64 - 16 * length, 16)
                else:
                    offset = rng.randrange(0, 64, 4)
                env.read(txn, addr=addr_in(slice_, line, offset), rid=rng.randrange(4),
                         length=length, size=size)
            else:
                burst = rng.choice([INCR, WRAP])
                offset = rng.randrange(0, 64, 16) if burst == WRAP else 0
                env.read(txn, addr=addr_in(slice_, line, offset), rid=rng.randrange(4),
                         burst=burst)
        elif choice < 0.85:
            txn = rng.choice([WB, WC, WE, WNS, EV])
            if txn == WNS:
                length = rng.randrange(4)
                offset = rng.randrange(0, 64 - 16 * length, 16)
                env.write(WNS, addr=addr_in(slice_, line, offset), wid=rng.randrange(4),
                          length=length)
            else:
                env.write(txn, addr=addr_in(slice_, line), wid=rng.randrange(4))
        elif choice < 0.93:
            env.snoop(addr_in(slice_, line), snoop=rng.choice([0b0001, 0b0111]),
                      crresp=rng.choice([0, 0b01000, 0b11101]))
        elif choice < 0.97:
            env.read(snoop=rng.choice([0b0100, 0b0001]), domain=rng.choice([0, 3]),
                     addr=addr_in(slice_, line), rid=rng.randrange(4))
        else:
            env.write(WU, addr=addr_in(slice_, line), wid=rng.randrange(4))
    await env.run(limit=60000)
    dut._log.info("random traffic: %d reads, %d writes, %d snoops, %d fault events",
                  len(env.rd_done), len(env.wr_done), len(env.cr_log), len(env.seen_flt))
    env.finish()



@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic clears the port, and the first access after it completes."""
    env = PortEnv(dut, ace=True, seed=15)
    await env.start()
    for i in range(40):
        env.read(env.rng.choice([RS, RU, RNS]), addr=addr_in(i % 2, 130 + i % 5), rid=i % 4)
        env.write(env.rng.choice([WB, WNS]), addr=addr_in((i + 1) % 2, 140 + i % 5), wid=i % 4)
        if i % 8 == 0:
            env.snoop(addr_in(0, 140 + i % 5), crresp=0b00001)
    await reset_mid_traffic(env, RS, WB, 2)


@cocotb.test()
async def test_write_buffer_reserve(dut):
    """Normal writes use fifteen lines, the sixteenth is kept for memory-update writes."""
    env = await make_env(dut, seed=16)
    env.p_w_gap = 0.0
    env.p_ar_gap = 0.0
    env.aw_req_filter = lambda req: False
    # Three four-line writes and one three-line write fill the normal lines
    normal = [env.write(WNS, addr=addr_in(0, 160 + 4 * i), wid=i, length=15) for i in range(3)]
    normal.append(env.write(WNS, addr=addr_in(0, 172), wid=3, length=11))
    wb = env.write(WB, addr=addr_in(0, 180), wid=5)
    waiting = env.write(WB, addr=addr_in(1, 181), wid=6)
    blocked = env.write(WNS, addr=addr_in(0, 182), wid=7)
    await env.run(120, until_idle=False)
    if not all(getattr(r, "w_done", False) for r in normal + [wb]):
        env.error("fifteen normal lines and one WriteBack were not all taken with their data")
    if waiting.wbeats_sent or blocked.wbeats_sent:
        env.error("a write behind a full buffer had W beats taken")
    # The WriteBack waiting in the AW register already counts as pending for snoops
    env.snoop(waiting.addr, snoop=0b0111, crresp=0b01000)
    env.snoop(addr_in(1, 183), snoop=0b0111, crresp=0b00000)
    await env.run(60, until_idle=False)
    env.aw_req_filter = lambda req: req["txn"] in (WB, WC, WE)
    await env.run(120, until_idle=False)
    if not waiting.presented or blocked.wbeats_sent:
        env.error("memory-update writes did not drain through the kept line alone")
    env.aw_req_filter = None
    await env.run()
    marks = [wpend for _, wpend in env.cr_log]
    if marks != [1, 0]:
        env.error(f"write-pending marks {marks}, expected [1, 0]")
    dut._log.info("write buffer reserve: second WriteBack accepted at %d and presented at %d, "
                  "next normal write accepted at %d", waiting.accept_cycle, waiting.present_cycle,
                  blocked.accept_cycle)
    env.finish()


@cocotb.test()
async def test_write_buffer_own_length(dut):
    """An AW reserves only its own lines, so short writes fill the buffer a long one cannot."""
    env = await make_env(dut, seed=31)
    env.p_w_gap = 0.0
    env.p_ar_gap = 0.0
    env.aw_req_filter = lambda req: False
    # Twelve normal lines are taken, so a four-line write waits and a three-line one would fit
    first = [env.write(WNS, addr=addr_in(1, 400 + 4 * i), wid=i, length=15) for i in range(3)]
    long = env.write(WNS, addr=addr_in(1, 420), wid=4, length=15)
    await env.run(100, until_idle=False)
    if not all(getattr(r, "w_done", False) for r in first):
        env.error("three four-line writes were not taken with their data")
    if long.wbeats_sent:
        env.error("a four-line write was given lines with only three normal lines free")
    env.aw_req_filter = None
    await env.run()
    env.aw_req_filter = lambda req: False
    short = [env.write(WNS, addr=addr_in(i % 2, 430 + i), wid=8 + i, length=3) for i in range(15)]
    await env.run(150, until_idle=False)
    taken = sum(1 for r in short if getattr(r, "w_done", False))
    if taken != 15:
        env.error(f"{taken} one-line writes took their lines, expected all fifteen")
    env.aw_req_filter = None
    await env.run()
    dut._log.info("own length: four-line write held with three lines free, %d one-line writes "
                  "held in the buffer at once", taken)
    env.finish()


@cocotb.test()
async def test_write_stream(dut):
    """WriteBacks of distinct lines stream through the buffer with W busy almost every cycle."""
    env = await make_env(dut, seed=32)
    env.p_w_gap = 0.0
    env.p_ar_gap = 0.0
    env.p_aw_req_ready = 1.0
    env.p_bready = 1.0
    env.cpl_delay = (10, 30)
    env.p_mover = 1.0
    env.mover_overlap = True
    count = 200
    recs = [env.write(WB, addr=addr_in(i % 2, 500 + i), wid=i % 4) for i in range(count)]
    busy = 0
    first = None
    last = None
    while not all(r.w_done for r in recs):
        await env.step()
        beats = sum(r.wbeats_sent for r in recs)
        if beats != busy:
            first = env.cycle if first is None else first
            last = env.cycle
            busy = beats
    await env.run()
    share = busy / (last - first + 1)
    accepts = [r.accept_cycle for r in recs]
    gaps = [b - a for a, b in zip(accepts, accepts[1:])]
    dut._log.info("write stream: %d W beats in %d cycles (%.1f%%), AW gaps up to %d cycles",
                  busy, last - first + 1, 100 * share, max(gaps))
    if share < 0.9:
        env.error(f"W channel busy {100 * share:.1f}% of cycles, expected at least 90%")
    env.finish()


@cocotb.test()
async def test_latency(dut):
    """On an idle port the request leaves two cycles after AR, R starts three after completion."""
    env = await make_env(dut, seed=17)
    env.p_ar_gap = 0.0
    env.p_rready = 1.0
    env.p_ar_req_ready = 1.0
    env.p_lbr_ready = 1.0
    env.note_delay = (1, 2)
    for i in range(4):
        rec = env.read(RS, addr=addr_in(i % 2, 180 + i), rid=i, cpl_delay=6)
        await env.run()
        to_fabric = rec.present_cycle - rec.accept_cycle
        to_data = rec.first_cycle - rec.cpl_cycle
        dut._log.info("latency: AR to request %d cycle, completion to first R beat %d cycles",
                      to_fabric, to_data)
        if to_fabric != 2 or to_data != 3:
            env.error(f"latency {to_fabric} and {to_data}, expected 2 and 3")
    env.finish()


@cocotb.test()
async def test_new_types(dut):
    """New coherent types and single-line exclusives enter the fabric."""
    env = await make_env(dut, seed=18)
    reads = [env.read(txn, addr=addr_in(i % 2, 190 + i), rid=i)
             for i, txn in enumerate([CU, MU, CS, CI, MI])]
    writes = [env.write(WU, addr=addr_in(0, 196, 0x10), wid=1, length=1),
              env.write(WU, addr=addr_in(1, 197, 0x04), wid=1, length=0, size=2),
              env.write(WLU, addr=addr_in(0, 198), wid=2),
              env.write(WLU, addr=addr_in(1, 199, 0x20), wid=2, burst=WRAP)]
    reads.append(env.read(CU, addr=addr_in(0, 200), rid=6, lock=1))
    writes.append(env.write(WU, addr=addr_in(1, 201), wid=3, lock=1, length=0))
    await env.run()
    for rec in reads + writes:
        if not rec.presented:
            env.error(f"type {rec.txn} ID {rec.id} did not enter the fabric")
    dut._log.info("new types: %d reads and %d writes carried, one of each exclusive",
                  len(reads), len(writes))
    env.finish()


@cocotb.test()
async def test_split_write(dut):
    """WriteNoSnoop bursts over several lines go out as line pieces with one worst-case B."""
    env = await make_env(dut, seed=19)
    recs = [
        env.write(WNS, addr=addr_in(0, 210, 0x20), wid=1, length=5, part_resp=[OKAY, SLVERR]),
        env.write(WNS, addr=addr_in(1, 212), wid=1, length=15,
                  part_resp=[OKAY, OKAY, DECERR, SLVERR]),
        env.write(WNS, addr=addr_in(0, 214, 0x30), wid=2, length=7, burst=WRAP),
        env.write(WNS, 0x3090, wid=3, length=15, burst=WRAP, part_resp=[OKAY, SLVERR, OKAY, OKAY]),
        env.write(WNS, addr=addr_in(1, 216, 0x38), wid=4, length=9, size=3),
        env.write(WNS, addr=addr_in(0, 218, 0x10), wid=5, length=11,
                  strobes=[0xFFFF] * 3 + [0x0F0F] + [0xFFFF] * 8),
    ]
    env.write(WB, addr=addr_in(1, 220), wid=1)
    await env.run()
    for rec in recs:
        presented = sum(1 for part in rec.parts if part.presented)
        if presented != len(rec.parts):
            env.error(f"write ID {rec.id}: {presented} of {len(rec.parts)} pieces entered")
    dut._log.info("split writes: pieces per write %s, B responses %s",
                  [len(r.parts) for r in recs], [max(p.resp for p in r.parts) for r in recs])
    env.finish()


@cocotb.test()
async def test_aw_every_cycle(dut):
    """AWs are taken in back-to-back cycles while the buffer has room for any write."""
    env = await make_env(dut, seed=20)
    env.p_ar_gap = 0.0
    env.p_w_gap = 0.0
    evicts = [env.write(EV, addr=addr_in(i % 2, 230 + i), wid=i) for i in range(4)]
    wb = env.write(WB, addr=addr_in(0, 236), wid=5)
    wns = env.write(WNS, addr=addr_in(1, 237), wid=6)
    await env.run()
    check_aw_every_cycle(env, evicts + [wb, wns])
    env.finish()


@cocotb.test()
async def test_wdata_timeout(dut):
    """A WriteBack whose W data never comes is cancelled with o_wcancel, a syndrome and SLVERR."""
    env = await make_env(dut, seed=21)
    env.wdata_timeout = 40
    env.p_w_gap = 0.0
    wb = env.write(WB, addr=addr_in(0, 240), wid=5)
    wb.w_hold = True
    wb.cancel_expected = True
    env.expect_flt.append((SYN_WDATA_TIMEOUT, 0, 5, wb.addr, CHAN_W))
    await env.run(10, until_idle=False)
    env.snoop(wb.addr, snoop=0b0001, crresp=0b01000)
    await env.run(70, until_idle=False)
    # The master gives up the held W beats
    env.withdraw_w(wb)
    if wb in env.wr_unpresented:
        env.wr_unpresented.remove(wb)
    env.snoop(wb.addr, snoop=0b0001, crresp=0b00000)
    after = env.write(WNS, addr=addr_in(1, 241), wid=5, length=1)
    await env.run()
    if wb.presented:
        env.error("a write with missing W data entered the fabric")
    # The timeout counts from the cycle after the handshake, when the AW leaves its register
    expect = [(0, wb.addr >> 6, wb.accept_cycle + 1 + 40 + 1)]
    if env.wcancel_log != expect:
        env.error(f"o_wcancel pulses {env.wcancel_log}, expected {expect}")
    marks = [wpend for _, wpend in env.cr_log]
    if marks != [1, 0]:
        env.error(f"write-pending marks {marks}, expected [1, 0] around the cancel")
    if not after.delivered:
        env.error("the next write of the ID did not finish")

    # A last beat taken exactly WDATA_TIMEOUT cycles after the AW is on time
    edge = env.write(WNS, addr=addr_in(1, 242), wid=6, length=0)
    edge.w_hold = True
    while not getattr(edge, "aw_done", False):
        await env.step()
    while env.cycle < edge.accept_cycle + 1 + env.wdata_timeout - 1:
        await env.step()
    edge.w_hold = False
    await env.run()
    if not edge.presented or len(env.wcancel_log) != 1:
        env.error("a write whose last beat came exactly at the timeout was cancelled")
    dut._log.info("W data timeout: cancel pulse %s, CR marks %s, on-time write at the limit "
                  "done", env.wcancel_log, marks)
    env.finish()


@cocotb.test()
async def test_quarantine(dut):
    """A quarantined port answers new requests, cancels and drops open work, drains and is released."""
    env = await make_env(dut, seed=23)
    env.p_w_gap = 0.0
    env.cr_delay = (40, 40)
    wns_slow = env.write(WNS, addr=addr_in(0, 250), wid=1, cpl_delay=80)
    wb_slow = env.write(WB, addr=addr_in(1, 251), wid=2, cpl_delay=80)
    rd_slow = env.read(RS, addr=addr_in(0, 252), rid=3, cpl_delay=80)
    held = env.write(WB, addr=addr_in(1, 253), wid=4)
    held.w_hold = True
    held.cancel_expected = True
    env.snoop(addr_in(1, 254), snoop=0b0111, crresp=0b00000)
    await env.run(20, until_idle=False)
    open_drained = int(dut.o_drained.value)

    # Quarantine: the master gives up the held W data and stops taking responses in time.
    # The snoop's CR comes after the quarantine and is logged as late.
    env.quarantine()
    env.expect_flt.append((SYN_LATE_SNOOP, 0, 0, 0, CHAN_CR))
    env.withdraw_w(held)
    env.wr_by_id[held.id].remove(held)
    env.wr_unpresented.remove(held)
    await env.step()
    new_wr = env.write(WB, addr=addr_in(0, 255), wid=5)
    new_rd = env.read(RS, addr=addr_in(1, 256), rid=6)
    await env.run(200, until_idle=False)
    quar_drained = int(dut.o_drained.value)
    if len(env.expect_cr) != 1:
        env.error(f"{len(env.expect_cr)} CR taken in quarantine and not passed on, expected 1")
    env.expect_cr.clear()
    env.snp_open = None
    if held.presented or [(p, line) for p, line, _ in env.wcancel_log] != [(0, held.addr >> 6)]:
        env.error(f"held WriteBack not cancelled with o_wcancel: {env.wcancel_log}")
    for rec in (wns_slow, wb_slow, rd_slow):
        if rec not in env.dropped:
            env.error(f"open response of ID {rec.id} was not dropped")
    for rec in (new_wr, new_rd):
        if not rec.delivered or rec.presented:
            env.error(f"request ID {rec.id} in quarantine was not answered locally")

    # Release, after the master has been reset
    await env.release()
    after_wr = env.write(WB, addr=addr_in(1, 257), wid=5)
    after_rd = env.read(RS, addr=addr_in(0, 258), rid=6)
    await env.run()
    if not (after_wr.presented and after_rd.presented):
        env.error("requests after the release did not enter the fabric")
    if open_drained or not quar_drained:
        env.error(f"o_drained {open_drained} with work open and {quar_drained} after it drained")
    dut._log.info("quarantine: %d responses dropped, cancel pulses %s, drained %d then %d",
                  len(env.dropped), env.wcancel_log, open_drained, quar_drained)
    env.finish()


async def wait_offer(env, name, recs, limit=400):
    """Step until the port offers an R beat or a B and every given request has completed."""
    for _ in range(limit):
        await env.step()
        offer = env.r_offer if name == "r" else env.b_offer
        if offer is not None and all(rec.cpl_sent for rec in recs):
            return offer[0]
    env.error(f"no {name} offered within {limit} cycles")
    return None


HELD = {
    "r": dict(ready="p_rready", valid="o_rvalid", log="r_beat_log", held_log="held_r_log",
              kind="read", what="a beat", taken="beats", title="R"),
    "b": dict(ready="p_bready", valid="o_bvalid", log="b_beat_log", held_log="held_b_log",
              kind="write", what="a B", taken="B", title="B"),
}


async def check_held_response(env, name, recs, send_after):
    """Quarantine with an R beat or a B offered, and check that exactly it is taken afterwards."""
    dut = env.dut
    chan = HELD[name]
    offered = await wait_offer(env, name, recs)
    await env.run(8, until_idle=False)

    # Quarantine with the ready low: the offered response stays while the trackers retire
    env.quarantine()
    await env.run(60, until_idle=False)
    for rec in recs:
        if rec not in env.dropped:
            env.error(f"{chan['kind']} ID {rec.id} not dropped while {chan['what']} was held")
    valid = int(getattr(dut, chan["valid"]).value)
    if not valid or not int(dut.o_drained.value):
        env.error(f"{chan['title']}VALID {valid} and drained {int(dut.o_drained.value)} "
                  f"with {chan['what']} held, expected both high")

    # The master takes exactly the offered response and nothing more
    setattr(env, chan["ready"], 1.0)
    log = getattr(env, chan["log"])
    mark = len(log)
    await env.run(40, until_idle=False)
    taken = [item for _, item in log[mark:]]
    if taken != [offered] or len(getattr(env, chan["held_log"])) != 1:
        env.error(f"{chan['taken']} taken after the quarantine {taken}, expected only {offered}")

    # Release, then an ordinary request
    await env.release()
    after = send_after()
    await env.run()
    if not after.delivered or after in env.dropped:
        env.error(f"{chan['kind']} after the release not delivered")
    dut._log.info("held %s: offered %s, taken %s, %d %ss dropped", chan["title"], offered, taken,
                  len(env.dropped), chan["kind"])
    env.finish()


@cocotb.test()
async def test_quarantine_held_r(dut):
    """An R beat offered at the quarantine stays until taken, and no dropped beat follows it."""
    env = await make_env(dut, seed=41)
    env.p_rready = 0.0
    first = env.read(RS, addr=addr_in(0, 400), rid=2)
    second = env.read(RO, addr=addr_in(1, 401), rid=5, length=3)
    await check_held_response(env, "r", (first, second),
                              lambda: env.read(RS, addr=addr_in(1, 402), rid=2))


@cocotb.test()
async def test_quarantine_held_b(dut):
    """A B offered at the quarantine stays until taken while its write's tracker retires."""
    env = await make_env(dut, seed=42)
    env.p_bready = 0.0
    first = env.write(WNS, addr=addr_in(0, 410), wid=4, length=0)
    second = env.write(WNS, addr=addr_in(1, 411), wid=6, length=0)
    await check_held_response(env, "b", (first, second),
                              lambda: env.write(WNS, addr=addr_in(1, 412), wid=4, length=0))


@cocotb.test()
async def test_r_accept_timeout_release(dut):
    """A beat held at its acceptance timeout is taken after the release, and new reads then complete."""
    env = await make_env(dut, seed=43)
    env.resp_timeout = 12
    env.p_rready = 0.0
    rd = env.read(RNS, addr=addr_in(1, 420), rid=3, length=0)
    offered = await wait_offer(env, "r", (rd,))
    env.resp_drop = True
    env.expect_flt.append((SYN_R_ACCEPT_TIMEOUT, 0, 3, rd.addr, CHAN_R))
    behind = env.read(RO, addr=addr_in(0, 421), rid=7, length=3)
    await env.run(100, until_idle=False)
    for rec in (rd, behind):
        if rec not in env.dropped:
            env.error(f"read ID {rec.id} not dropped after the acceptance timeout")

    # Release with the beat still held, then let the master take it
    env.quar = 1
    await env.run(5, until_idle=False)
    env.quar = 0
    env.resp_drop = False
    await env.run(4, until_idle=False)
    if not int(dut.o_rvalid.value):
        env.error("held beat withdrawn at the release")
    mark = len(env.r_beat_log)
    new = [env.read(RS, addr=addr_in(0, 422), rid=3), env.read(RO, addr=addr_in(1, 423), rid=8, length=3)]
    env.p_rready = 1.0
    await env.run()
    taken = [beat for _, beat in env.r_beat_log[mark:]]
    if not taken or taken[0] != offered or len(env.held_r_log) != 1:
        env.error(f"first beat after the release {taken[:1]}, expected the held {offered}")
    for rec in new:
        if not rec.delivered or rec in env.dropped:
            env.error(f"read ID {rec.id} after the release not delivered")
    if (SYN_LATE_ACK, 0, 0, 0, CHAN_R) not in env.seen_flt:
        env.error("RACK of the held last beat not absorbed as LATE_ACK")
    dut._log.info("R timeout and release: held %s, %d beats after it, faults %s", offered,
                  len(taken) - 1, [f[0] for f in env.seen_flt])
    env.finish()


@cocotb.test()
async def test_quarantine_aw_register(dut):
    """A WriteBack that a quarantine catches in the AW register is cancelled with o_wcancel."""
    env = await make_env(dut, seed=33)
    env.p_w_gap = 0.0
    pre = env.write(WB, addr=addr_in(0, 260), wid=1)
    pre.w_hold = True
    pre.cancel_expected = True
    while not getattr(pre, "aw_done", False):
        await env.step()

    # Quarantine in the cycle the write side looks at the AW. The write is then new to the
    # write side, so it is answered locally with SLVERR instead of having its B dropped.
    env.quarantine()
    env.withdraw_w(pre)
    env.wr_unpresented.remove(pre)
    await env.step()
    late = env.write(WB, addr=addr_in(1, 261), wid=2)
    await env.run(100, until_idle=False)
    lines = [(p, line) for p, line, _ in env.wcancel_log]
    if pre.presented or lines != [(0, pre.addr >> 6)]:
        env.error(f"o_wcancel pulses {env.wcancel_log}, expected one for the WriteBack in the "
                  f"AW register and none for the one offered in quarantine")
    for rec in (pre, late):
        if not rec.delivered or rec.presented:
            env.error(f"WriteBack ID {rec.id} was not answered locally")
    drained = int(dut.o_drained.value)
    await env.release()
    after = env.write(WB, addr=addr_in(0, 262), wid=1)
    await env.run()
    if not drained or not after.presented:
        env.error(f"port drained {drained} in quarantine, write after the release presented "
                  f"{after.presented}")
    dut._log.info("quarantine AW register: cancel pulses %s", env.wcancel_log)
    env.finish()


def read_barrier(env, rid, sync=False):
    """AR half of a barrier; its address, length and burst are ignored."""
    return env.read(snoop=0, domain=0b01, bar=3 if sync else 1, length=0, rid=rid,
                    addr=addr_in(1, 300))


def write_barrier(env, wid, sync=False):
    return env.write(snoop=0, domain=0b10, bar=3 if sync else 1, length=0, wid=wid,
                     addr=addr_in(0, 301))


@cocotb.test()
async def test_write_exclusive(dut):
    """Exclusive writes carry AWLOCK to the fabric and return its EXOKAY or OKAY in their B."""
    env = await make_env(dut, seed=24)
    env.p_w_gap = 0.0
    passed = env.write(WNS, addr=addr_in(0, 310, 0x10), wid=1, lock=1, length=1, cpl_resp=EXOKAY)
    failed = env.write(WU, addr=addr_in(1, 311), wid=1, lock=1, cpl_resp=OKAY)
    wrapped = env.write(WU, addr=addr_in(0, 312, 0x20), wid=2, lock=1, burst=WRAP,
                        cpl_resp=EXOKAY)
    plain = env.write(WNS, addr=addr_in(1, 313), wid=2)
    too_long = env.write(WNS, addr=addr_in(0, 314, 0x30), wid=3, lock=1, length=1)
    await env.run()
    for rec in (passed, failed, wrapped, plain):
        if not rec.presented:
            env.error(f"write ID {rec.id} at {rec.addr:#x} did not enter the fabric")
    if too_long.presented or not too_long.delivered:
        env.error("an exclusive write over two lines was not answered by the port")
    if (SYN_NOT_SUPPORTED, 0, 3, too_long.addr, CHAN_AW) not in env.seen_flt:
        env.error("no NOT_SUPPORTED event for the exclusive write over two lines")
    dut._log.info("exclusive writes: %d carried with excl set, one over two lines answered "
                  "locally", sum(1 for r in (passed, failed, wrapped) if r.presented))
    env.finish()


@cocotb.test()
async def test_retire_at_b(dut):
    """Memory-update writes and Evict send no done or WACK pulse and keep same-ID B order."""
    env = await make_env(dut, seed=25)
    env.p_w_gap = 0.0
    # Two trackers per slice, so a retired index is reused while its B is still held
    env.trk_free = [[3, 4], [3, 4]]
    env.aw_req_filter = lambda req: bool(env.trk_free[(req["addr"] >> 6) & 1])
    slow = env.write(WNS, addr=addr_in(0, 320), wid=1, cpl_delay=120)
    updates = [env.write(txn, addr=addr_in(i % 2, 321 + i), wid=1, cpl_delay=2)
               for i, txn in enumerate([WB, WC, WE, EV])]
    others = [env.write(WNS, addr=addr_in(i % 2, 330 + i), wid=2, cpl_delay=2) for i in range(4)]
    await env.run()
    for rec in updates:
        if not rec.cpl_cycle < slow.cpl_cycle:
            env.error(f"write {rec.txn} did not complete while the slow write was open")
        if not rec.last_cycle > slow.last_cycle:
            env.error(f"B of write {rec.txn} passed the older same-ID write")
    reused = [r for r in others
              if any((r.slice, r.trk) == (u.slice, u.trk) and r.present_cycle < u.last_cycle
                     for u in updates)]
    if not reused:
        env.error("no tracker of a retired memory-update write was reused before its B")
    dut._log.info("retire at B: slow B at %d, memory-update B at %s, %d trackers reused early",
                  slow.last_cycle, [r.last_cycle for r in updates], len(reused))
    env.finish()


@cocotb.test()
async def test_write_barrier(dut):
    """A barrier AW half waits for every earlier write and holds later ones, except updates."""
    env = await make_env(dut, seed=26)
    env.p_w_gap = 0.0
    slow = env.write(WNS, addr=addr_in(0, 340), wid=1, cpl_delay=60)
    slow_wb = env.write(WB, addr=addr_in(1, 341), wid=2, cpl_delay=70)
    local = env.write(snoop=0b110, domain=0b01, addr=addr_in(0, 342), wid=3)
    rbar = read_barrier(env, rid=1, sync=True)
    wbar = write_barrier(env, wid=1, sync=True)
    evict = env.write(EV, addr=addr_in(0, 343), wid=5)
    wb = env.write(WB, addr=addr_in(1, 344), wid=6)
    held = env.write(WNS, addr=addr_in(0, 345), wid=7)
    same_id = env.write(WNS, addr=addr_in(1, 346), wid=1, cpl_delay=1)
    await env.run()
    release = getattr(wbar, "release_cycle", None)
    if release is None or len(env.bar_log) != 1:
        env.error(f"barrier pair released {len(env.bar_log)} times, expected once")
    else:
        if not release > max(slow.cpl_cycle, slow_wb.cpl_cycle):
            env.error("barrier released before the earlier writes completed")
        for rec in (evict, wb):
            if not rec.present_cycle < release:
                env.error(f"write {rec.txn} did not pass the pending barrier")
        if not held.present_cycle > release:
            env.error("a later WriteNoSnoop entered the fabric before the barrier completed")
        if not slow.last_cycle < wbar.last_cycle < same_id.last_cycle:
            env.error("barrier B out of same-ID order")
    if local.carried or not rbar.delivered:
        env.error("local write or read barrier half did not finish")

    # A second barrier AW waits in the AW register while the first is pending
    env.bar_hold = True
    first = [read_barrier(env, rid=8), write_barrier(env, wid=8)]
    second = [read_barrier(env, rid=9), write_barrier(env, wid=9)]
    behind = env.write(WNS, addr=addr_in(0, 347), wid=10)
    await env.run(80, until_idle=False)
    if not getattr(first[1], "aw_done", False):
        env.error("first barrier AW was not taken")
    if behind.wbeats_sent:
        env.error("a write behind the second barrier AW had W beats taken while the first was "
                  "pending")
    if not int(dut.o_bar_ready.value):
        env.error("o_bar_ready low for a barrier pair with nothing before it")
    env.bar_hold = False
    await env.run()
    if not second[1].release_cycle > first[1].release_cycle:
        env.error("second barrier released before the first")
    if len(env.bar_log) != 3:
        env.error(f"{len(env.bar_log)} barrier pairs released, expected 3")
    dut._log.info("write barrier: released at %s, held write presented at %d, WriteBack at %d",
                  env.bar_log, held.present_cycle, wb.present_cycle)
    env.finish()


@cocotb.test()
async def test_barrier_quarantine(dut):
    """A quarantine completes a pending barrier AW half, so held writes drain and the port idles."""
    env = await make_env(dut, seed=27)
    env.p_w_gap = 0.0
    env.bar_hold = True
    wbar = write_barrier(env, wid=1)
    held = env.write(WNS, addr=addr_in(0, 350), wid=2)
    await env.run(60, until_idle=False)
    if not getattr(wbar, "aw_done", False) or held.presented:
        env.error("barrier not pending or later write not held")
    # The AW half has no partner, so only the write side is ready
    if not int(dut.u_core.u_wr.o_bar_ready.value) or int(dut.o_bar_ready.value):
        env.error("write side not ready, or a pair ready, for a lone barrier AW half")
    env.quarantine()
    await env.run(150, until_idle=False)
    if int(dut.u_core.u_wr.o_bar_ready.value):
        env.error("write side barrier ready still high in quarantine")
    if not held.presented:
        env.error("held write with complete data did not enter the fabric after the quarantine")
    if wbar not in env.dropped:
        env.error("B of the barrier taken before the quarantine was not dropped")
    drained = int(dut.o_drained.value)
    if not drained:
        env.error("port not drained after the quarantine")
    await env.release()
    after = env.write(WNS, addr=addr_in(1, 351), wid=1, length=0)
    await env.run()
    if not after.presented or not after.delivered:
        env.error("write after the release did not finish")
    dut._log.info("barrier quarantine: held write presented at %d, drained %d", held.present_cycle,
                  drained)
    env.finish()


@cocotb.test()
async def test_random_write_barrier(dut):
    """Random writes of every ACE type, barrier pairs and snoops, with backpressure everywhere."""
    env = await make_env(dut, seed=28)
    rng = env.rng
    env.p_bready = 0.6
    env.p_aw_req_ready = 0.5
    env.p_w_gap = 0.3
    env.cpl_delay = (1, 40)
    pairs = 0
    for n in range(300):
        choice = rng.random()
        slice_ = rng.randrange(2)
        line = rng.randrange(8)
        wid = rng.randrange(4)
        if choice < 0.5:
            txn = rng.choice([WB, WC, WE, EV, WU, WLU])
            if txn == WU:
                lock = int(rng.random() < 0.3)
                resp = rng.choice([OKAY, EXOKAY]) if lock else OKAY
                env.write(WU, addr=addr_in(slice_, line, rng.randrange(0, 64, 16)), wid=wid,
                          length=0, lock=lock, cpl_resp=resp)
            else:
                env.write(txn, addr=addr_in(slice_, line), wid=wid)
        elif choice < 0.78:
            lock = int(rng.random() < 0.2)
            env.write(WNS, addr=addr_in(slice_, line, rng.randrange(0, 64, 16)), wid=wid,
                      length=rng.randrange(12), lock=lock,
                      cpl_resp=rng.choice([OKAY, EXOKAY]) if lock else OKAY)
        elif choice < 0.9:
            sync = bool(rng.randrange(2))
            read_barrier(env, rid=wid, sync=sync)
            write_barrier(env, wid=wid, sync=sync)
            pairs += 1
        else:
            env.snoop(addr_in(slice_, line), snoop=rng.choice([0b0001, 0b0111]),
                      crresp=rng.choice([0, 0b01000]))
    await env.run(limit=80000)
    if len(env.bar_log) != pairs:
        env.error(f"{len(env.bar_log)} barrier pairs released, {pairs} sent")
    dut._log.info("random writes and barriers: %d writes, %d barrier pairs, %d snoops",
                  len(env.wr_done), pairs, len(env.cr_log))
    env.finish()


@cocotb.test()
async def test_barrier_behind_held_writes(dut):
    """A barrier AW half held in the AW register behind writes waiting for buffer lines still pairs."""
    env = await make_env(dut, seed=29)
    env.ack_timeout = 100
    env.p_w_gap = 0.0
    env.p_aw_req_ready = 0.0
    writes = [env.write(WNS, addr=addr_in(n % 2, 360 + n), wid=n % 4, cpl_delay=2) for n in range(18)]
    rbar = read_barrier(env, rid=7, sync=True)
    wbar = write_barrier(env, wid=7, sync=True)

    # The fabric takes no write, so the buffer lines stay in use and AWREADY falls
    await env.run(500, until_idle=False)
    if getattr(rbar, "accept_cycle", None) is None or getattr(wbar, "aw_done", False):
        env.error("AR half not taken, or AW half taken, while the write buffer was full")
    env.p_aw_req_ready = 1.0
    await env.run()
    env.check_held_barrier(wbar, rbar, writes, "AW", "write")
    env.finish()
