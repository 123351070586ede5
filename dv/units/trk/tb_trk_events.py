"""Tracker tests of the fault events raised from snoop results."""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
from tb_trk import LINE_A, LINE_B, LINE_C, expect, start  # noqa: E402
from trk_model import (  # noqa: E402
    CHAN_CR, CLEAN_INVALID, OKAY, READ_NO_SNOOP, READ_ONCE, READ_UNIQUE, SLVERR,
    SYN_MEM_READ_ERROR, SYN_POISON_READ, SYN_SNOOP_PROTOCOL, WRITE_UNIQUE, gone_owner_event,
    line_of, snoop_protocol_ports,
)

FULL_STRB = (1 << 16) - 1


def protocol_events(h, tx):
    return sorted(f["port"] for f in h.faults
                  if f["code"] == SYN_SNOOP_PROTOCOL and f["id"] == tx.trk
                  and f["addr"] >> 6 == tx.line and f["chan"] == CHAN_CR)


@cocotb.test()
async def snoop_protocol_per_port(dut):
    """Every port that keeps a copy under an invalidating snoop logs its own SNOOP_PROTOCOL."""
    h = await start(dut)

    dut._log.info("Ports 1 and 2 answer IsShared to the CleanInvalid of an ACE-Lite port")
    h.preload({1: "SC", 2: "SC"}, LINE_A)
    h.rogue_ports.update({1, 2})
    ci = await h.run_one(4, CLEAN_INVALID, LINE_A)
    h.rogue_ports.clear()
    expected = snoop_protocol_ports(0b1001, {"kept": 0b0110})
    seen = protocol_events(h, ci)
    dut._log.info(f"  SNOOP_PROTOCOL for ports {seen}, expected {expected}")
    expect(h, seen == expected, f"SNOOP_PROTOCOL ports {seen}, expected {expected}: {h.faults}")
    expect(h, ci.cpl is not None and ci.cpl["resp"] & 3 == OKAY, f"response {ci.cpl}")

    dut._log.info("Ports 1, 2 and 3 answer IsShared to the ReadUnique of port 0")
    h.preload({1: "SC", 2: "SC", 3: "SC"}, LINE_B)
    h.rogue_ports.update({1, 2, 3})
    ru = await h.run_one(0, READ_UNIQUE, LINE_B)
    h.rogue_ports.clear()
    seen = protocol_events(h, ru)
    dut._log.info(f"  SNOOP_PROTOCOL for ports {seen}")
    expect(h, seen == [1, 2, 3], f"SNOOP_PROTOCOL ports {seen}, expected [1, 2, 3]: {h.faults}")
    _, entry = h.filter.find(LINE_B)
    expect(h, entry is not None and entry["presence"] == 1, f"filter entry {entry}")
    h.finish()


@cocotb.test()
async def snoop_protocol_burst(dut):
    """Snoop events of several trackers, four ports each, mixed with memory read errors."""
    h = await start(dut, mem_latency=(10, 10), snoop_delay=(4, 4))
    lines = [line_of(70 + index, 0x700) for index in range(4)]
    dut._log.info("Four CleanInvalids, each answered IsShared by all four ACE ports, "
                  "beside four failing reads")
    txs = []
    for index, line in enumerate(lines):
        h.preload({port: "SC" for port in range(4)}, line)
    h.rogue_ports.update(range(4))
    for index, line in enumerate(lines):
        txs.append(h.issue(4 + index, CLEAN_INVALID, line))
        failing = line_of(80 + index, 0x700)
        h.read_error_lines.add(failing)
        txs.append(h.issue(4 + index, READ_NO_SNOOP, failing))
    await h.wait_for(txs)
    h.rogue_ports.clear()
    for tx in txs[::2]:
        seen = protocol_events(h, tx)
        dut._log.info(f"  tracker {tx.trk}: SNOOP_PROTOCOL for ports {seen}")
        expect(h, seen == [0, 1, 2, 3], f"tracker {tx.trk}: SNOOP_PROTOCOL ports {seen}")
    reads = sum(1 for f in h.faults if f["code"] == SYN_MEM_READ_ERROR)
    dut._log.info(f"  {reads} MEM_READ_ERROR events for {h.errors_sent[SYN_MEM_READ_ERROR]} beats")
    h.finish()


async def gone_owner_case(h, port, txn, line, state, ident, strobes=None):
    """Issue one request for a line that a port out of snoops holds owner-unique."""
    h.preload({1: state}, line)

    # The filter still names port 1, whose master is no longer tracked
    h.cache[1].pop(line, None)
    h.gone_ports.add(1)
    since = len(h.faults)
    tx = await h.run_one(port, txn, line, ident=ident, strobes=strobes)
    h.gone_ports.clear()
    expected = gone_owner_event(txn, port, ident, line)
    seen = h.faults[since:]
    h.dut._log.info(f"  response {tx.cpl['resp'] & 3 if tx.cpl else None}, events {seen}")
    expect(h, tx.cpl is not None and tx.cpl["resp"] & 3 == SLVERR, f"response {tx.cpl}")
    expect(h, seen == [expected], f"events {seen}, expected [{expected}]")
    _, entry = h.filter.find(line)
    expect(h, entry is not None and entry["poison"] == 1, f"line not poisoned: {entry}")


@cocotb.test()
async def gone_owner_poison_read(dut):
    """A request for an owner-unique line of a port out of snoops logs POISON_READ."""
    h = await start(dut)

    dut._log.info("ReadOnce from ACE-Lite port 4 of a line that port 1 holds UniqueClean")
    await gone_owner_case(h, 4, READ_ONCE, LINE_A, "UC", 0x2A)

    dut._log.info("A second ReadOnce finds the line poisoned in the filter")
    since = len(h.faults)
    rd = await h.run_one(4, READ_ONCE, LINE_A, ident=0x2B)
    seen = h.faults[since:]
    expect(h, rd.cpl["resp"] & 3 == SLVERR, f"response {rd.cpl}")
    expect(h, [(f["code"], f["port"], f["id"]) for f in seen] == [(SYN_POISON_READ, 4, 0x2B)],
           f"events {seen}")

    dut._log.info("CleanInvalid from port 5 of a line that port 1 holds UniqueDirty")
    await gone_owner_case(h, 5, CLEAN_INVALID, LINE_B, "UD", 0x13)

    dut._log.info("Partial WriteUnique from port 6 of a line that port 1 holds UniqueClean")
    await gone_owner_case(h, 6, WRITE_UNIQUE, LINE_C, "UC", 0x07,
                          strobes=[FULL_STRB, 0x00FF, 0, 0])
    h.finish()


@cocotb.test()
async def gone_port_not_owner(dut):
    """A shared copy at a port out of snoops, or a fresh timeout, logs nothing in the tracker."""
    h = await start(dut)

    dut._log.info("ReadUnique from port 3 of a line shared by port 2 and port 1 out of snoops")
    h.preload({1: "SC", 2: "SC"}, LINE_A)
    h.cache[1].pop(LINE_A, None)
    h.gone_ports.add(1)
    ru = await h.run_one(3, READ_UNIQUE, LINE_A)
    h.gone_ports.clear()
    expect(h, ru.cpl["resp"] & 3 == OKAY, f"response {ru.cpl}")
    expect(h, not h.faults, f"events {h.faults}")

    dut._log.info("ReadOnce of an owner-unique line whose snoop times out now")
    h.preload({1: "UC"}, LINE_B)
    h.cache[1].pop(LINE_B, None)
    h.timeout_ports.add(1)
    rd = await h.run_one(4, READ_ONCE, LINE_B)
    h.timeout_ports.clear()
    expect(h, rd.cpl["resp"] & 3 == SLVERR, f"response {rd.cpl}")
    expect(h, not h.faults, f"the tracker logged {h.faults}; the snoop engine logs the timeout")
    h.finish()
