"""Tracker test of a hand-over chain through dirty victims."""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
from tb_trk import expect, start  # noqa: E402
from trk_model import READ_SHARED, SNP_CLEAN_INVALID, line_of  # noqa: E402


@cocotb.test()
async def handover_dirty_victim_data(dut):
    """After a failed eviction write, the next dirty victim's data reaches memory."""
    h = await start(dut)
    set_index = 5
    lines = []
    for way in range(16):
        line = line_of(set_index, 0x300 + way)
        h.preload({1: "UD"}, line, way=way)
        lines.append(line)
    victim = lines[0]
    h.write_error_lines.add(victim)
    dut._log.info("Miss in a full set of dirty lines; only the first victim's write-back fails")
    rd = h.issue(0, READ_SHARED, line_of(set_index, 0x777))
    await h.wait_for([rd], limit=20000)
    evicted = [line for _, _, line, kind, _ in h.snoops
               if kind == SNP_CLEAN_INVALID and line != victim]
    dut._log.info(f"  lines evicted by the hand-over: {[hex(line) for line in evicted]}")
    expect(h, evicted, "the failed eviction handed over no line")
    _, entry = h.filter.find(victim)
    expect(h, entry is not None and entry["poison"] == 1, f"failed victim entry {entry}")
    for line in evicted:
        written = h.mem_value(line) == h.history.latest(line)
        dut._log.info(f"  memory of {line:#x} holds its latest data: {written}")
        expect(h, written, f"the hand-over wrote other data to {line:#x}")
    h.finish()
