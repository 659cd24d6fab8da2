"""Clock, reset and run length shared by the property simulations."""

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

PERIOD_NS = 10
CYCLES = int(os.environ.get("PML_SVA_CYCLES", "20000"))
REPORT_EVERY = 5000


async def start(dut):
    """Start the clock and hold reset for two cycles."""
    dut.i_rst_n.value = 0
    cocotb.start_soon(Clock(dut.i_clk, PERIOD_NS, unit="ns").start(start_high=False))
    for _ in range(2):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


class Run:
    """Count cycles and events, and report progress as the run goes."""

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.counts = {}

    def count(self, event):
        self.counts[event] = self.counts.get(event, 0) + 1

    async def cycles(self):
        for cycle in range(CYCLES):
            await FallingEdge(self.dut.i_clk)
            if cycle and cycle % REPORT_EVERY == 0:
                self.dut._log.info("%s: %d of %d cycles", self.name, cycle, CYCLES)
            yield cycle
        summary = ", ".join(f"{count} {event}" for event, count in sorted(self.counts.items()))
        self.dut._log.info("%s: %d cycles, %s", self.name, CYCLES, summary or "no events")
