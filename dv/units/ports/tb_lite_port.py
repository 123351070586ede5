"""Unit tests of the ACE-Lite port against master and fabric models."""

import cocotb

from port_env import (CI, CS, DECERR, EV, FIXED, INCR, MI, RC, RNS, RO, RS, RU, SLVERR, WB, WLU,
                      WNS, WRAP, WU, PortEnv)


def addr_in(slice_, line, offset=0):
    """Address of a line in the given slice."""
    return (line << 7) | (slice_ << 6) | offset


async def make_env(dut, seed=1, init_delay=20):
    env = PortEnv(dut, ace=False, seed=seed, port=0)
    await env.start(init_delay)
    return env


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
    env = await make_env(dut, seed=22)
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
    env = await make_env(dut, seed=23)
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
    """Types an ACE-Lite master may not send get DECERR; unsupported ones get SLVERR."""
    env = await make_env(dut, seed=24)
    base = addr_in(0, 50)
    reads = [dict(txn=RS), dict(txn=RU), dict(txn=RC), dict(txn=CS), dict(txn=CI), dict(txn=MI),
             dict(txn=RO, size=2, length=1), dict(txn=RO, addr=base + 0x30, length=1),
             dict(txn=RNS, addr=base + 0x30, length=1), dict(txn=RNS, burst=FIXED, length=1),
             dict(txn=RNS, lock=1, length=0), dict(snoop=0b0100, domain=0b10),
             dict(snoop=0, domain=0b11, bar=1, length=0)]
    writes = [dict(txn=WB), dict(txn=EV), dict(txn=WU), dict(txn=WLU),
              dict(txn=WNS, length=63), dict(txn=WNS, addr=base + 0x20, length=3),
              dict(txn=WNS, burst=FIXED, length=1), dict(snoop=0b111, domain=0b01),
              dict(snoop=0, domain=0b00, bar=1, length=0)]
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
    env = await make_env(dut, seed=25)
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
    env = await make_env(dut, seed=26)
    rng = env.rng
    env.p_rready = 0.6
    env.p_bready = 0.6
    env.p_ar_req_ready = 0.5
    env.p_aw_req_ready = 0.5
    env.p_lbr_ready = 0.6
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
    await env.run(120, until_idle=False)
    busy = sum(len(q) for q in list(env.rd_by_id.values()) + list(env.wr_by_id.values()))
    assert not env.errors, "\n".join(env.errors[:20])
    env = await env.restart(init_delay=30)
    env.p_ar_gap = 0.0
    env.read(RNS, addr=addr_in(1, 150), rid=0x99)
    env.write(WNS, addr=addr_in(0, 151), wid=0x99)
    await env.run()
    if len(env.rd_done) != 1 or len(env.wr_done) != 1:
        env.error("accesses after the reset did not finish")
    dut._log.info("reset in mid-traffic: %d transactions open at reset, "
                  "first accesses after it done", busy)
    env.finish()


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
    env = await make_env(dut, seed=28)
    one_id = await stream(env, [0x5A], 48)
    four_ids = await stream(env, [1, 2, 3, 4], 48)
    dut._log.info("read stream: %.2f beats per cycle with one ID, %.2f with four IDs",
                  one_id, four_ids)
    if one_id < 0.9:
        env.error(f"single-ID stream only {one_id:.2f} beats per cycle")
    if four_ids < 0.9:
        env.error(f"four-ID stream only {four_ids:.2f} beats per cycle")
    env.finish()
