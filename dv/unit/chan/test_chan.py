"""Unit tests of the channel's scrub walker."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from scrub_model import CSR_COUNT, REG_COUNT, WORDS, ScrubModel

PERIOD_NS = 10
QUIET_INPUTS = (
    "i_rollback_valid", "i_rollback_distance", "i_hold", "i_rf_wr_valid", "i_rf_wr_addr",
    "i_rf_wr_data", "i_rf_rd_addr", "i_csr_wr_valid", "i_csr_wr_grant", "i_csr_wr_addr",
    "i_csr_wr_data", "i_csr_rd_addr", "i_state", "i_scrub_interval",
)


class ChanBench:
    def __init__(self, dut):
        self.dut = dut
        self.model = ScrubModel()
        self.cycle_count = 0
        self.steps = 0
        self.rf_reads = set()
        self.csr_reads = set()

    async def start(self):
        # Hold reset from time 0, so that no edge samples an undriven input
        dut = self.dut
        dut.i_clk.value = 0
        dut.i_rst_n.value = 0
        for name in QUIET_INPUTS:
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.i_clk, PERIOD_NS, unit="ns").start(start_high=False))
        await self.reset()

    async def reset(self, cycles=2):
        self.dut.i_rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.model.reset()
        self.cycle_count = 0

    async def cycle(self, interval):
        dut = self.dut
        model = self.model
        dut.i_scrub_interval.value = interval
        await Timer(PERIOD_NS // 4, unit="ns")
        rf_addr, csr_addr = model.target(interval)
        got = {
            "index": int(dut.o_scrub_index.value),
            "sweeps": int(dut.o_scrub_sweeps.value),
            "register-file read": int(dut.rf_scrub_valid.value),
            "control-file read": int(dut.csr_scrub_valid.value),
        }
        wanted = {
            "index": model.index,
            "sweeps": model.sweeps,
            "register-file read": int(rf_addr is not None),
            "control-file read": int(csr_addr is not None),
        }
        assert got == wanted, f"cycle {self.cycle_count}, interval {interval}: got {got}, expected {wanted}"
        if rf_addr is not None:
            assert int(dut.rf_scrub_addr.value) == rf_addr, f"cycle {self.cycle_count}: register-file address"
            self.rf_reads.add(rf_addr)
        if csr_addr is not None:
            assert int(dut.csr_scrub_addr.value) == csr_addr, f"cycle {self.cycle_count}: control-file address"
            self.csr_reads.add(csr_addr)
        await RisingEdge(dut.i_clk)
        self.steps += model.step(interval)
        self.cycle_count += 1
        await FallingEdge(dut.i_clk)
        return rf_addr is not None or csr_addr is not None


@cocotb.test()
async def sweep_order(dut):
    """Two full sweeps at interval 1: register file 0 to 31, then control file 0 to 63."""
    bench = ChanBench(dut)
    await bench.start()
    order = []
    for _ in range(2 * WORDS + 1):
        index = bench.model.index
        if await bench.cycle(1):
            order.append(index)
    assert order[:WORDS] == list(range(WORDS)), order[:WORDS]
    assert int(dut.o_scrub_sweeps.value) == 2
    assert bench.rf_reads == set(range(REG_COUNT)) and bench.csr_reads == set(range(CSR_COUNT))
    dut._log.info("two sweeps in order, %d steps in %d cycles", bench.steps, bench.cycle_count)


@cocotb.test()
async def step_pattern(dut):
    """Steps every interval cycles, the first one interval cycles after reset."""
    bench = ChanBench(dut)
    await bench.start()
    for interval in (1, 2, 3, 7, 256):
        await bench.reset()
        stepped = []
        for cycle in range(4 * interval + 1):
            if await bench.cycle(interval):
                stepped.append(cycle)
        assert stepped == [interval * n for n in range(1, 5)], f"interval {interval}: steps in {stepped}"
        dut._log.info("interval %d steps in cycles %s", interval, stepped)


@cocotb.test()
async def interval_changes(dut):
    """Interval 0 parks the walker, leaving 0 restarts the count, and a lower
    interval than the running count steps at once."""
    bench = ChanBench(dut)
    await bench.start()
    for _ in range(25):
        await bench.cycle(4)
    parked = bench.model.index
    for _ in range(20):
        assert not await bench.cycle(0)
    assert int(dut.o_scrub_index.value) == parked
    stepped = [cycle for cycle in range(10) if await bench.cycle(5)]
    assert stepped == [5], f"steps after leaving zero in {stepped}"
    for _ in range(7):
        assert not await bench.cycle(20)
    assert await bench.cycle(3), "an interval below the running count steps at once"
    dut._log.info("parking, restart and lowered interval checked, index %d", bench.model.index)


@cocotb.test()
async def sweep_count_wraps(dut):
    """The sweep count wraps from 0xFFFF to 0."""
    bench = ChanBench(dut)
    await bench.start()
    dut.scrub_sweeps_r.value = 0xFFFF
    bench.model.sweeps = 0xFFFF
    await FallingEdge(dut.i_clk)
    bench.cycle_count += 1
    bench.model.step(0)
    for _ in range(WORDS + 1):
        await bench.cycle(1)
    assert int(dut.o_scrub_sweeps.value) == 0
    dut._log.info("sweep count wrapped to 0")


@cocotb.test()
async def random_intervals(dut):
    """Random interval writes against the model."""
    bench = ChanBench(dut)
    await bench.start()
    rng = random.Random(501)
    interval = 3
    for _ in range(3000):
        if rng.random() < 0.02:
            interval = rng.choice((0, 1, 2, 3, 5, 9, rng.randrange(1, 40)))
        await bench.cycle(interval)
    assert int(dut.o_store_double.value) == 0 and int(dut.o_store_corrected.value) == 0
    dut._log.info("%d cycles, %d steps, index %d, sweeps %d", bench.cycle_count, bench.steps,
                  bench.model.index, bench.model.sweeps)
