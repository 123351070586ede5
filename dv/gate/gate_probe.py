"""Check that RTL samples the flop models one clock after they update."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

CYCLES = 16


@cocotb.test()
async def gate_flop_sampling(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    dut.rst_n.value = 1

    # Compare the RTL sample with the gate output of the cycle before
    await FallingEdge(dut.clk)
    before = int(dut.gate_q.value)
    errors = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)
        gate, sampled = int(dut.gate_q.value), int(dut.sampled_r.value)
        dut._log.info(f"cycle {cycle}: gate 0b{gate:04b}, RTL sample 0b{sampled:04b}, expected 0b{before:04b}")
        if sampled != before:
            errors += 1
        before = gate
    assert errors == 0, f"RTL sampled the gate flops early in {errors} of {CYCLES} cycles"
