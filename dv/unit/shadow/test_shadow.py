"""Unit tests of the shadow-state bank."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from shadow_model import ShadowModel

PERIOD_NS = 10


class ShadowBench:
    def __init__(self, dut):
        self.dut = dut
        self.state_w = int(dut.STATE_W.value)
        self.window = int(dut.WINDOW.value)
        self.model = ShadowModel(self.window)
        self.restores = 0
        dut._log.info("build: STATE_W %d, WINDOW %d", self.state_w, self.window)

    async def start(self):
        # Hold reset from time 0, so that no edge samples an undriven input
        self.dut.i_rst_n.value = 0
        self.dut.i_clk.value = 0
        self.dut.i_rollback_valid.value = 0
        self.dut.i_rollback_distance.value = 0
        self.dut.i_state.value = 0
        cocotb.start_soon(Clock(self.dut.i_clk, PERIOD_NS, unit="ns").start(start_high=False))
        await self.reset()

    async def reset(self, cycles=2):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_rollback_valid.value = 0
        dut.i_rollback_distance.value = 0
        dut.i_state.value = 0
        dut.i_rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.model.reset()

    async def cycle(self, state, rollback=None):
        dut = self.dut
        dut.i_state.value = state
        dut.i_rollback_valid.value = int(rollback is not None)
        dut.i_rollback_distance.value = 0 if rollback is None else rollback
        await Timer(PERIOD_NS // 4, unit="ns")
        valid = int(dut.o_restore_valid.value)
        assert valid == int(rollback is not None), (
            f"cycle {self.model.cycle}: restore valid {valid}"
        )
        if rollback is not None:
            got = int(dut.o_restore_state.value)
            expected = self.model.restore(state, rollback)
            wrong = got ^ expected
            lowest = (wrong & -wrong).bit_length() - 1
            assert wrong == 0, (
                f"cycle {self.model.cycle}: restore of distance {rollback} has "
                f"{bin(wrong).count('1')} wrong bits, lowest at bit {lowest}"
            )
            self.restores += 1
        await RisingEdge(dut.i_clk)
        self.model.step(state)
        await FallingEdge(dut.i_clk)


@cocotb.test()
async def restore_every_distance(dut):
    """Restore of every distance at every pointer position."""
    bench = ShadowBench(dut)
    await bench.start()
    rng = random.Random(31)
    for _ in range(bench.window):
        await bench.cycle(rng.getrandbits(bench.state_w))
    for phase in range(bench.window):
        for distance in range(bench.window + 1):
            await bench.cycle(rng.getrandbits(bench.state_w), rollback=distance)
            await bench.cycle(rng.getrandbits(bench.state_w))
        await bench.cycle(rng.getrandbits(bench.state_w))
        dut._log.info("distances 0 to %d checked at phase %d", bench.window, phase)


@cocotb.test()
async def back_to_back_restores(dut):
    """Rollbacks in consecutive cycles with all-ones and all-zero states."""
    bench = ShadowBench(dut)
    await bench.start()
    ones = (1 << bench.state_w) - 1
    for index in range(bench.window):
        await bench.cycle(ones if index % 2 else 0)
    for distance in range(bench.window, -1, -1):
        await bench.cycle(ones if distance % 2 else 0, rollback=distance)
    dut._log.info("back-to-back restores checked, %d restores", bench.restores)


@cocotb.test()
async def restore_after_reset(dut):
    """Reset in mid-traffic, then restores reaching back to the first cycle
    after reset, with distance 0 in that first cycle."""
    bench = ShadowBench(dut)
    await bench.start()
    rng = random.Random(32)
    for _ in range(bench.window + 3):
        await bench.cycle(rng.getrandbits(bench.state_w))
    await bench.reset(cycles=1)
    await bench.cycle(rng.getrandbits(bench.state_w), rollback=0)
    for _ in range(bench.window):
        await bench.cycle(rng.getrandbits(bench.state_w), rollback=bench.model.reach())
    dut._log.info("restores after reset checked, %d restores", bench.restores)


@cocotb.test()
async def random_restores(dut):
    """Random states and rollbacks on fixed seeds."""
    bench = ShadowBench(dut)
    await bench.start()
    for seed in (401, 402):
        rng = random.Random(seed)
        for _ in range(1000):
            rollback = None
            if rng.random() < 0.3:
                rollback = rng.randrange(bench.model.reach() + 1)
            await bench.cycle(rng.getrandbits(bench.state_w), rollback=rollback)
        dut._log.info("seed %d done, %d restores checked", seed, bench.restores)
