"""Tracker checks added by mutation testing."""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
from tb_trk import LINE_A, expect, start  # noqa: E402
from trk_model import READ_SHARED, SLVERR, WRITE_BACK  # noqa: E402


async def failed_bypass(dut, early, clock=True):
    h = await start(dut, clock=clock)
    h.preload({1: "UD"}, LINE_A)
    h.write_error_lines.add(LINE_A)

    # Race a ReadShared from port 0 with a WriteBack from port 1
    rd = h.issue(0, READ_SHARED, LINE_A)
    if early:
        await h.cycles(1)
        wb = h.issue(1, WRITE_BACK, LINE_A)
    else:
        wb = h.issue(1, WRITE_BACK, LINE_A, hold=True)
        while h.snoop_results_sent == 0:
            await h.cycles(1)
        await h.cycles(4)
        wb.hold = False
    await h.wait_for([rd, wb])

    # Check the reader's answer and the filter entry
    dut._log.info(f"reader completion {rd.cpl}, writer completion {wb.cpl}")
    expect(h, h.wpend_results > 0, "the snoop never found the write pending")
    expect(h, rd.cpl is not None and rd.cpl["resp"] & 3 == SLVERR,
           f"reader response {rd.cpl}")
    expect(h, rd.cpl is not None and rd.cpl["has_data"] == 0,
           f"reader completion claims data after a failed bypass: {rd.cpl}")
    reads = [cycle for cycle, _, line in h.mem_reads if line == LINE_A]
    expect(h, not reads, f"memory read after a failed bypass at cycles {reads}")
    _, entry = h.filter.find(LINE_A)
    expect(h, entry is not None and entry["poison"] == 1, f"line not poisoned: {entry}")
    expect(h, entry is None or not entry["presence"] & 1, f"requester left in entry {entry}")
    h.finish()
    return h


@cocotb.test()
async def failed_bypass_before_result(dut):
    """A bypassing WriteBack that gets a memory error makes the reader answer SLVERR."""
    dut._log.info("Failed WriteBack allocated before the snoop result")
    await failed_bypass(dut, early=True)


@cocotb.test()
async def failed_bypass_after_result(dut):
    """The same error when the WriteBack arrives after the snoop result."""
    dut._log.info("Failed WriteBack allocated after the snoop result")
    await failed_bypass(dut, early=False)
