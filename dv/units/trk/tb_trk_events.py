"""Tracker tests of the fault events raised from snoop results."""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
from tb_trk import LINE_A, LINE_B, expect, start  # noqa: E402
from trk_model import (  # noqa: E402
    CHAN_CR, CLEAN_INVALID, OKAY, READ_NO_SNOOP, READ_UNIQUE, SYN_MEM_READ_ERROR,
    SYN_SNOOP_PROTOCOL, line_of, snoop_protocol_ports,
)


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
