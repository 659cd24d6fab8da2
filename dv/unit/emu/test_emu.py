"""Unit tests of the error management unit against its cycle model."""

import random
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from emu_model import (
    CODE_W,
    COUNT_MAX,
    COUNT_NAMES,
    COUNT_W,
    GROUP_COUNT,
    LOG_DEPTH,
    TREE_COUNT,
    EmuModel,
    Inputs,
)

SEED = 31409
CYCLE_LIMIT = 400_000


class Harness:
    """Drives one cycle at a time and checks every output against the model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = EmuModel()
        self.cycles = 0
        self.started = []
        self.covers = {"two self-tests end": 0, "two latent faults": 0, "log index read": set()}

    async def start(self):
        self.dut.i_rst_n.value = 0
        self.drive(Inputs())
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        await self.reset()

    def drive(self, inputs, log_index=0):
        dut = self.dut
        dut.i_rollback_valid.value = int(inputs.rollback)
        dut.i_rollback_distance.value = inputs.distance
        dut.i_escalate_valid.value = int(inputs.escalate)
        dut.i_escalate_cause.value = inputs.cause
        dut.i_cmp_state_valid.value = int(inputs.cmp_state)
        dut.i_cmp_output_valid.value = int(inputs.cmp_output)
        dut.i_cmp_groups.value = inputs.groups
        dut.i_tcm_valid.value = int(inputs.tcm)
        dut.i_tcm_double.value = int(inputs.double)
        dut.i_tcm_addr.value = inputs.tcm_addr
        dut.i_tcm_syndrome.value = inputs.syndrome
        dut.i_link_valid.value = int(inputs.link)
        dut.i_tree_fault.value = int(inputs.tree_fault)
        dut.i_selftest_period.value = inputs.period
        dut.i_cmp_selftest_done.value = int(inputs.cmp_done)
        dut.i_cmp_selftest_pass.value = int(inputs.cmp_pass)
        dut.i_tcm_selftest_done.value = int(inputs.tcm_done)
        dut.i_tcm_selftest_pass.value = int(inputs.tcm_pass)
        dut.i_log_index.value = log_index

    def tick(self, count=1):
        self.cycles += count
        assert self.cycles < CYCLE_LIMIT, f"watchdog: {self.cycles} cycles"

    async def reset(self, cycles=3):
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
            self.dut.i_rst_n.value = 0
            self.drive(Inputs())
            self.tick()
        self.model.reset()

    async def cycle(self, inputs=None):
        """Present one cycle of inputs, check the outputs, advance the model."""
        inputs = inputs or Inputs()
        log_index = self.rng.randrange(LOG_DEPTH)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.drive(inputs, log_index)
        await ReadOnly()
        self.check(inputs, log_index)
        self.tick()

        # Record the cover points
        if inputs.cmp_done and inputs.tcm_done:
            self.covers["two self-tests end"] += 1
        if (inputs.tree_fault or (inputs.cmp_done and not inputs.cmp_pass)) \
                and inputs.tcm_done and not inputs.tcm_pass:
            self.covers["two latent faults"] += 1

        started = self.model.step(inputs)
        if started is not None:
            self.started.append((self.model.cycle - 1, inputs.period, started))
        return started

    async def hold(self, inputs, count):
        """Hold one set of inputs for many cycles, checking only at the end."""
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.drive(inputs)
        for _ in range(count):
            started = self.model.step(inputs)
            if started is not None:
                self.started.append((self.model.cycle - 1, inputs.period, started))
        if count > 1:
            await ClockCycles(self.dut.i_clk, count - 1, rising=False)
        self.tick(count)

    def check(self, inputs, log_index):
        dut = self.dut
        model = self.model
        now = model.cycle
        bad = []

        def compare(name, seen, want):
            if seen != want:
                bad.append(f"{name} 0x{seen:x}, expected 0x{want:x}")

        # Self-test starts
        test = model.selftest(inputs.period)
        compare("o_cmp_selftest_valid", int(dut.o_cmp_selftest_valid.value),
                int(test is not None and test.kind == "cmp"))
        compare("o_tcm_selftest_valid", int(dut.o_tcm_selftest_valid.value),
                int(test is not None and test.kind == "tcm"))
        if test is not None and test.kind == "cmp":
            compare("o_cmp_selftest_tree", int(dut.o_cmp_selftest_tree.value), test.tree)
            compare("o_cmp_selftest_group", int(dut.o_cmp_selftest_group.value), test.group)
        if test is not None and test.kind == "tcm":
            compare("o_tcm_selftest_flip", int(dut.o_tcm_selftest_flip.value), test.flip)

        # Counters
        counts = int(dut.o_count.value)
        for index, name in enumerate(COUNT_NAMES):
            seen = (counts >> (index * COUNT_W)) & COUNT_MAX
            compare(f"count {name}", seen, model.counts[index])

        # Log
        compare("o_log_fill", int(dut.o_log_fill.value), model.fill)
        compare("o_log_head", int(dut.o_log_head.value), model.head)
        want = model.ring[log_index]
        if want is not None:
            mask = model.entry_mask(want)
            compare(f"log entry {log_index}", int(dut.o_log_entry.value) & mask, want & mask)
            self.covers["log index read"].add(log_index)

        # Interrupt events
        compare("o_event_rollback", int(dut.o_event_rollback.value), int(inputs.rollback))
        compare("o_event_escalate", int(dut.o_event_escalate.value), int(inputs.escalate))
        compare("o_event_latent", int(dut.o_event_latent.value), int(model.latent(inputs)))

        assert not bad, f"cycle {now}: " + ", ".join(bad)

    def traffic(self, period, rate):
        """Random detector reports, broadcasts and self-test results."""
        rng = self.rng
        inputs = Inputs(period=period)
        if rng.random() < rate:
            inputs.rollback = True
            inputs.distance = rng.randint(1, 8)
        if rng.random() < rate / 3:
            inputs.escalate = True
            inputs.cause = rng.randint(1, 6)
        inputs.cmp_state = rng.random() < rate
        inputs.cmp_output = rng.random() < rate
        if inputs.cmp_state or inputs.cmp_output:
            inputs.groups = rng.randint(1, (1 << GROUP_COUNT) - 1)
        if rng.random() < rate:
            inputs.tcm = True
            inputs.double = rng.random() < 0.5
            inputs.tcm_addr = rng.getrandbits(16)
            inputs.syndrome = rng.randint(1, 255)
        inputs.link = rng.random() < rate
        if rng.random() < rate:
            inputs.cmp_done = True
            inputs.cmp_pass = rng.random() < 0.6
        if rng.random() < rate:
            inputs.tcm_done = True
            inputs.tcm_pass = rng.random() < 0.6

        # A tree fault is never given with a failed comparator self-test, because
        # both come from the same trees and the specification leaves open
        # whether they then count once or twice.
        if not (inputs.cmp_done and not inputs.cmp_pass):
            inputs.tree_fault = rng.random() < rate / 2
        return inputs

    async def run(self, period, count, rate=0.0):
        for _ in range(count):
            await self.cycle(self.traffic(period, rate))

    async def run_until_test(self, period, limit, rate=0.0):
        for _ in range(limit):
            if await self.cycle(self.traffic(period, rate)) is not None:
                return
        raise AssertionError(f"no self-test within {limit} cycles at period {period}")


async def setup(dut, offset):
    h = Harness(dut, SEED + offset)
    await h.start()
    return h


@cocotb.test()
async def selftest_schedule(dut):
    """Self-tests alternate, walk the groups, trees and flip positions, and
    follow every change of the period."""
    h = await setup(dut, 0)

    # Run with every period from 1 to 6 and then 16, under light traffic
    for period in (3, 1, 2, 5, 4, 6, 16):
        dut._log.info("cycle %d: period %d", h.model.cycle, period)
        await h.run(period, 12 * period + 40, rate=0.1)

    # Lower the period below the running count about ten cycles after a test
    await h.run_until_test(16, 40)
    await h.run(16, 10)
    waited = h.model.waited
    assert h.model.selftest(4) is not None, "lowered period would not start a test"
    started = await h.cycle(Inputs(period=4))
    assert started is not None
    dut._log.info("cycle %d: period lowered from 16 to 4 after %d cycles, test at once",
                  h.model.cycle - 1, waited)
    await h.run(4, 30)

    # Raise the period part way through a count
    await h.run_until_test(4, 10)
    await h.run(4, 2)
    await h.run(9, 40)

    # Stop, then start again from a full count
    await h.run(0, 50, rate=0.1)
    assert h.started[-1][0] < h.model.cycle - 40, "a self-test ran at period 0"
    await h.run(7, 60)

    # Run long enough at periods 1 and 2 to wrap the flip position
    dut._log.info("cycle %d: periods 1 and 2 for the flip walk", h.model.cycle)
    await h.run(1, 200, rate=0.05)
    await h.run(2, 200, rate=0.05)
    await h.run(1, 150)

    # Reset restarts the scheduler
    await h.reset()
    dut._log.info("reset, scheduler restarts")
    await h.run(3, 100, rate=0.1)

    # Summarize the walk
    tests = [test for _, _, test in h.started]
    cmp_pairs = {(test.tree, test.group) for test in tests if test.kind == "cmp"}
    weights = [bin(test.flip).count("1") for test in tests if test.kind == "tcm"]
    positions = {(test.flip & -test.flip).bit_length() - 1 for test in tests if test.kind == "tcm"}
    kinds = [test.kind for test in tests]
    dut._log.info("%d self-tests: %d comparator, %d TCM (%d double), %d tree and group pairs, "
                  "%d flip positions", len(tests), kinds.count("cmp"), kinds.count("tcm"),
                  weights.count(2), len(cmp_pairs), len(positions))
    assert len(cmp_pairs) == GROUP_COUNT * TREE_COUNT, "comparator walk incomplete"
    assert len(positions) == CODE_W - 1, "flip walk incomplete"
    assert weights.count(1) and weights.count(2), "flip weights not both seen"


@cocotb.test()
async def counters_and_log(dut):
    """Every report counts, two events in one cycle count twice, the log wraps."""
    h = await setup(dut, 1)

    # Busy traffic, with self-tests running
    for period, rate in ((0, 0.3), (5, 0.5), (2, 0.2), (11, 0.8)):
        dut._log.info("cycle %d: period %d, report rate %.1f", h.model.cycle, period, rate)
        await h.run(period, 400, rate=rate)
    dut._log.info("cycle %d: counts %s, log fill %d, head %d", h.model.cycle,
                  h.model.counts, h.model.fill, h.model.head)

    # Reset clears the counters and the log
    await h.reset()
    dut._log.info("reset, counters and log cleared")
    await h.run(0, 5)
    for _ in range(LOG_DEPTH + 3):
        await h.run(0, 3)
        await h.cycle(Inputs(rollback=True, distance=h.rng.randint(1, 8)))
    await h.run(3, 300, rate=0.4)

    covers = h.covers
    dut._log.info("cover: two self-tests ended in %d cycles, two latent faults in %d, "
                  "log indices read %s", covers["two self-tests end"], covers["two latent faults"],
                  sorted(covers["log index read"]))
    assert covers["two self-tests end"] and covers["two latent faults"]
    assert len(covers["log index read"]) == LOG_DEPTH


@cocotb.test()
async def counters_saturate(dut):
    """Every counter stops at its maximum, also when it steps by two."""
    h = await setup(dut, 2)
    await h.run(4, 100, rate=0.3)

    # Every event in every cycle, first with single TCM errors, then double
    every = Inputs(rollback=True, distance=5, escalate=True, cause=2, cmp_state=True,
                   cmp_output=True, groups=0x41, tcm=True, tcm_addr=0xBEEF, syndrome=0x1C,
                   link=True, tree_fault=True, period=6, cmp_done=True, cmp_pass=True,
                   tcm_done=True, tcm_pass=False)
    for inputs in (every, replace(every, double=True)):
        lowest = min(h.model.counts[index] for index, name in enumerate(COUNT_NAMES)
                     if inputs.double or name != "tcm double")
        span = COUNT_MAX - lowest - 20
        dut._log.info("cycle %d: every event for %d cycles, double %d", h.model.cycle, span,
                      inputs.double)
        await h.hold(inputs, span)
        for _ in range(40):
            await h.cycle(inputs)

    # Saturated counters hold under traffic
    await h.run(3, 200, rate=0.5)
    assert h.model.counts == [COUNT_MAX] * len(COUNT_NAMES), "not every counter saturated"
    dut._log.info("cycle %d: every counter at 0x%x", h.model.cycle, COUNT_MAX)
