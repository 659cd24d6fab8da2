"""Unit tests of the error management unit against its cycle model."""

import random
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from emu_model import (
    CHANNELS_MAX,
    CHAN_CHK,
    CHAN_NONE,
    CHAN_PRI,
    CHAN_THIRD,
    CLEAR_NAMES,
    CODE_W,
    COUNT_MAX,
    COUNT_NAMES,
    COUNT_W,
    DEGRADE,
    GROUP_COUNT,
    LOCKSTEP,
    LOG_DEPTH,
    LOST,
    ODD_PRI,
    SELFTEST_MIN,
    STORE_NAMES,
    SUSPECT_CODES,
    THIRD_STORE,
    TREE_COUNT,
    VOTING,
    VOTING_COUNTS,
    VOTING_TREE_COUNT,
    EmuModel,
    Inputs,
    bits,
)

SEED = 31409
CYCLE_LIMIT = 400_000


class Harness:
    """Drives one cycle at a time and checks every output against the model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.channels = int(dut.CHANNELS.value)
        self.rng = random.Random(seed + 1000 * self.channels)
        self.model = EmuModel(self.channels)
        self.cycles = 0
        self.read_rate = 0.1
        self.safe = False
        self.running = LOCKSTEP
        self.voting_rate = 0.0
        self.clear_rate = 0.0
        self.record_due = False
        self.report_due = False
        self.started = []
        self.covers = {"two self-tests end": 0, "two latent faults": 0, "log index read": set(),
                       "clear with a step": set(), "clear with a step of two": 0,
                       "clear of a saturated counter": 0, "read and overwrite of one entry": 0,
                       "read of one entry, overwrite of another": 0, "entry lost": 0,
                       "store double logged": set(), "store reports logged": set(),
                       "record beside an entry": 0, "fence entries": 0, "odd channels logged": set(),
                       "parity logged": 0, "fence beside a broadcast": 0}

    async def start(self):
        self.dut.i_rst_n.value = 0
        self.drive(Inputs())
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        await self.reset()

    def drive(self, inputs):
        dut = self.dut
        mask = (1 << self.channels) - 1
        running = LOCKSTEP if inputs.running is None else inputs.running
        dut.i_rollback_valid.value = int(inputs.rollback)
        dut.i_rollback_distance.value = inputs.distance
        dut.i_escalate_valid.value = int(inputs.escalate)
        dut.i_escalate_cause.value = inputs.cause
        dut.i_safe_state.value = int(inputs.safe)
        dut.i_cmp_state_valid.value = int(inputs.cmp_state)
        dut.i_cmp_output_valid.value = int(inputs.cmp_output)
        dut.i_cmp_groups.value = inputs.groups
        dut.i_tcm_valid.value = int(inputs.tcm)
        dut.i_tcm_double.value = int(inputs.double)
        dut.i_tcm_addr.value = inputs.tcm_addr
        dut.i_tcm_syndrome.value = inputs.syndrome
        dut.i_tcm_check_single.value = int(inputs.check_single)
        dut.i_link_valid.value = int(inputs.link)
        dut.i_parity_valid.value = int(inputs.parity)
        dut.i_tree_fault.value = int(inputs.tree_fault)
        dut.i_odd_valid.value = int(inputs.odd_valid)
        dut.i_odd_channel.value = inputs.odd_channel
        dut.i_store_report.value = inputs.store_report & mask
        dut.i_store_double.value = inputs.store_double & mask
        dut.i_store_where.value = sum(where << (3 * index) for index, where in
                                      enumerate(inputs.store_where[:self.channels]))
        dut.i_store_corrected.value = inputs.store_corrected & mask
        dut.i_held_corrected.value = int(inputs.held_corrected)
        dut.i_link_corrected.value = int(inputs.link_corrected)
        dut.i_selftest_period.value = inputs.period
        dut.i_selftest_last.value = max(inputs.period, SELFTEST_MIN) - 1
        dut.i_cmp_selftest_done.value = int(inputs.cmp_done)
        dut.i_cmp_selftest_pass.value = int(inputs.cmp_pass)
        dut.i_tcm_selftest_done.value = int(inputs.tcm_done)
        dut.i_tcm_selftest_pass.value = int(inputs.tcm_pass)
        dut.i_log_index.value = inputs.log_index
        dut.i_log_read.value = int(inputs.log_read)
        dut.i_count_clear.value = inputs.clear
        dut.i_running.value = running & mask
        dut.i_escalate_signature.value = inputs.signature
        dut.i_escalate_suspect.value = inputs.suspect
        dut.i_escalate_permanent.value = int(inputs.permanent)
        dut.i_degrade_valid.value = int(inputs.degrade)
        dut.i_degrade_channel.value = inputs.degrade_channel
        dut.i_degrade_cause.value = inputs.degrade_cause
        dut.i_degrade_signature.value = inputs.degrade_signature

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
        self.record_due = False

    def settle(self, inputs):
        """Fill in the running channels that a test leaves open."""
        if inputs.running is None:
            inputs.running = self.running

    async def cycle(self, inputs=None, log_index=None):
        """Present one cycle of inputs, check the outputs, advance the model."""
        inputs = replace(inputs or Inputs())
        self.settle(inputs)
        random_index = self.rng.randrange(LOG_DEPTH)
        inputs.log_index = random_index if log_index is None else log_index
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.drive(inputs)
        await ReadOnly()
        self.check(inputs, inputs.log_index)
        self.tick()
        self.record(inputs)

        started = self.model.step(inputs)
        self.record_due = inputs.escalate
        self.report_due = inputs.cmp_state or inputs.cmp_output
        if started is not None:
            self.started.append((self.model.cycle - 1, inputs.period, started))
        return started

    def record(self, inputs):
        """Count the cover points of one cycle, before the model steps."""
        model = self.model
        if inputs.cmp_done and inputs.tcm_done:
            self.covers["two self-tests end"] += 1
        if (inputs.tree_fault or (inputs.cmp_done and not inputs.cmp_pass)) \
                and inputs.tcm_done and not inputs.tcm_pass:
            self.covers["two latent faults"] += 1
        for index in range(len(CLEAR_NAMES)):
            if (inputs.clear >> index) & 1:
                if model.pending[index]:
                    self.covers["clear with a step"].add(index)
                if model.pending[index] == 2:
                    self.covers["clear with a step of two"] += 1
                if model.counts[index] == COUNT_MAX:
                    self.covers["clear of a saturated counter"] += 1
        degrade = model.degrade(inputs)
        if degrade:
            self.covers["fence entries"] += 1
            if inputs.rollback:
                self.covers["fence beside a broadcast"] += 1
        if inputs.rollback or inputs.escalate or degrade:
            self.covers["odd channels logged"].add(model.odd_channel(inputs))
            if model.parity(model.evidence):
                self.covers["parity logged"] += 1
            if model.record_row is not None:
                self.covers["record beside an entry"] += 1
            if inputs.log_read and inputs.log_index == model.head:
                self.covers["read and overwrite of one entry"] += 1
            elif inputs.log_read:
                self.covers["read of one entry, overwrite of another"] += 1
            if model.unread[model.head] and not (inputs.log_read and inputs.log_index == model.head):
                self.covers["entry lost"] += 1
            report = model.evidence
            doubles = bits(model.channel_mask(report.store_double))
            if doubles:
                self.covers["store double logged"].add((report.store_where[doubles[0]], doubles[0]))
            if model.channel_mask(report.store_report):
                self.covers["store reports logged"].add(model.channel_mask(report.store_report))

    async def hold(self, inputs, count):
        """Hold one set of inputs for many cycles, checking only at the end."""
        inputs = replace(inputs)
        self.settle(inputs)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.drive(inputs)
        for _ in range(count):
            started = self.model.step(inputs)
            if started is not None:
                self.started.append((self.model.cycle - 1, inputs.period, started))
        self.record_due = inputs.escalate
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
        test = model.selftest(inputs)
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
        compare("o_log_lost", int(dut.o_log_lost.value), model.counts[LOST])
        compare("o_log_unread", int(dut.o_log_unread.value), model.unread_mask())

        # Log
        compare("o_log_fill", int(dut.o_log_fill.value), model.fill)
        compare("o_log_head", int(dut.o_log_head.value), model.head)
        want = model.ring[log_index]
        if want is not None:
            mask = model.entry_mask(want)
            compare(f"log entry {log_index}", int(dut.o_log_entry.value) & mask, want & mask)
            compare(f"log record {log_index}", int(dut.o_log_record.value), model.records[log_index])
            self.covers["log index read"].add(log_index)

        # Interrupt events
        compare("o_event_rollback", int(dut.o_event_rollback.value), int(inputs.rollback))
        compare("o_event_escalate", int(dut.o_event_escalate.value), int(inputs.escalate))
        compare("o_event_latent", int(dut.o_event_latent.value), int(model.latent(inputs)))
        compare("o_event_degrade", int(dut.o_event_degrade.value), int(model.degrade(inputs)))

        assert not bad, f"cycle {now}: " + ", ".join(bad)

    def traffic(self, period, rate):
        """Random detector reports, broadcasts and self-test results."""
        rng = self.rng
        inputs = Inputs(period=period, safe=self.safe)
        if rng.random() < rate:
            inputs.rollback = True
            inputs.distance = rng.randint(1, 8)
        if rng.random() < rate / 3:
            inputs.escalate = True
            inputs.cause = rng.randint(1, 7)
        # Give the record a cycle after each escalation, as the coordinator does
        # Stray records in other cycles check that the log takes it in that cycle only.
        if self.record_due or rng.random() < rate:
            inputs.signature = rng.getrandbits(24)
            inputs.suspect = rng.choice(SUSPECT_CODES)
            inputs.permanent = rng.random() < 0.5
        inputs.running = self.running
        inputs.cmp_state = rng.random() < rate
        inputs.cmp_output = rng.random() < rate
        if inputs.cmp_state or inputs.cmp_output:
            inputs.groups = rng.randint(1, (1 << GROUP_COUNT) - 1)
        if rng.random() < rate:
            inputs.tcm = True
            inputs.double = rng.random() < 0.5
            inputs.tcm_addr = rng.getrandbits(16)
            inputs.syndrome = rng.randint(1, 255)
        inputs.check_single = rng.random() < rate
        inputs.link = rng.random() < rate
        inputs.store_report = sum(1 << channel for channel in range(CHANNELS_MAX) if rng.random() < rate)
        if rng.random() < rate / 2:
            inputs.store_double = rng.randint(1, 7)
        # Drive the structures of channels without a double too, where the log must ignore them
        inputs.store_where = tuple(rng.randrange(len(STORE_NAMES)) if rng.random() < 0.5 else 0
                                   for _ in range(CHANNELS_MAX))
        inputs.store_corrected = sum(1 << channel for channel in range(CHANNELS_MAX) if rng.random() < rate)
        inputs.held_corrected = rng.random() < rate
        inputs.link_corrected = rng.random() < rate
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

        # Voting-mode events: parity reports, the odd channel in the cycle after
        # a comparator report, and fences with their records. A two-channel
        # unit gets them too and must ignore them.
        voting_rate = self.voting_rate * rate
        inputs.parity = rng.random() < voting_rate
        inputs.odd_valid = self.report_due and rng.random() < 0.9 if voting_rate else False
        inputs.odd_channel = rng.randrange(4) if inputs.odd_valid or rng.random() < voting_rate else 0
        # A fence never falls in the cycle of an escalation or of its record
        if rng.random() < voting_rate / 3 and not (inputs.escalate or self.record_due):
            inputs.degrade = True
            inputs.degrade_channel = rng.randint(1, 3)
            inputs.degrade_cause = rng.choice((2, 7))
        if inputs.degrade or rng.random() < voting_rate:
            inputs.degrade_signature = rng.getrandbits(24)

        # Software reads the log and now and then clears some counters
        inputs.log_read = rng.random() < self.read_rate
        if rng.random() < self.clear_rate:
            inputs.clear = rng.getrandbits(len(CLEAR_NAMES))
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
    assert h.model.selftest(Inputs(period=4)) is not None, "lowered period would not start a test"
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

    # Run long enough at periods 1 to 3, which act as 4, to wrap the flip position
    dut._log.info("cycle %d: periods 1 to 3 for the flip walk", h.model.cycle)
    await h.run(1, 300, rate=0.05)
    await h.run(2, 300, rate=0.05)
    await h.run(3, 200)

    # Reset restarts the scheduler
    await h.reset()
    dut._log.info("reset, scheduler restarts")
    await h.run(3, 100, rate=0.1)

    # No self-test starts before the last one has ended, whatever the period
    gaps = [later[0] - earlier[0] for earlier, later in zip(h.started, h.started[1:])
            if later[0] > earlier[0]]
    short = sorted({period for cycle, period, _ in h.started if 0 < period < SELFTEST_MIN})
    dut._log.info("cover: shortest gap between self-tests %d cycles, short periods run %s", min(gaps), short)
    assert min(gaps) >= SELFTEST_MIN, f"self-tests {min(gaps)} cycles apart"
    assert short == [1, 2, 3]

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


async def preload(h, value_of):
    """Set every counter near a chosen value through the counter register, and
    the model with it, because 32-bit counters cannot be run up in simulation."""
    values = [value_of(index) for index in range(len(CLEAR_NAMES))]
    packed = 0
    for index, value in enumerate(values):
        packed |= value << (index * COUNT_W)
    idle = Inputs()
    h.settle(idle)
    await FallingEdge(h.dut.i_clk)
    h.drive(idle)
    h.dut.count_r.value = packed
    h.model.counts = values
    await ReadOnly()
    h.check(idle, idle.log_index)
    h.tick()
    h.model.step(idle)


@cocotb.test()
async def counters_saturate(dut):
    """Every counter stops at its maximum, also when it steps by two."""
    h = await setup(dut, 2)
    await h.run(4, 100, rate=0.3)

    # Every event in every cycle, first with single TCM errors, then double,
    # with the log overwritten unread in every cycle. Escalations and fences
    # take turns, because a fence never meets an escalation or its record.
    every = Inputs(rollback=True, distance=5, cause=2, cmp_state=True,
                   cmp_output=True, groups=0x41, tcm=True, tcm_addr=0xBEEF, syndrome=0x1C,
                   link=True, tree_fault=True, period=6, cmp_done=True, cmp_pass=True,
                   tcm_done=True, tcm_pass=False, store_report=0b111, store_double=0b111,
                   store_where=(5, 3, 1), store_corrected=0b111, held_corrected=True,
                   link_corrected=True, check_single=True, parity=True, odd_valid=True,
                   degrade_channel=3, degrade_cause=7, degrade_signature=0xC00105)
    h.read_rate = 0.0
    for inputs in (every, replace(every, double=True)):
        await preload(h, lambda index: COUNT_MAX - 30 - h.rng.randrange(8))
        dut._log.info("cycle %d: counters preloaded to %s, every event, double %d", h.model.cycle,
                      [hex(count) for count in h.model.counts], inputs.double)
        for turn in range(120):
            await h.cycle(replace(inputs, escalate=turn % 3 == 0, degrade=turn % 3 == 2,
                                  odd_channel=turn % 3 + 1))

    # Saturated counters hold under traffic. Counters that a two-channel unit
    # never steps stay at their preloaded value.
    h.voting_rate = 1.0
    await h.run(3, 200, rate=0.5)
    saturated = [index for index, count in enumerate(h.model.counts) if count == COUNT_MAX]
    expected = [index for index in range(len(CLEAR_NAMES))
                if h.channels == CHANNELS_MAX or index not in VOTING_COUNTS]
    assert saturated == expected, f"counters {sorted(set(expected) - set(saturated))} not saturated"
    dut._log.info("cycle %d: counters %s at 0x%x", h.model.cycle, saturated, COUNT_MAX)

    # A saturated counter clears like any other
    h.clear_rate = 0.2
    await h.run(3, 200, rate=0.5)
    dut._log.info("cover: clear of a saturated counter in %d cycles",
                  h.covers["clear of a saturated counter"])
    assert h.covers["clear of a saturated counter"]


@cocotb.test()
async def counters_clear(dut):
    """A cleared counter restarts from the step of its clearing cycle, so no
    event is lost, and a clear reaches only the counters whose bits are set."""
    h = await setup(dut, 3)
    await h.run(5, 200, rate=0.4)

    # Clear each counter alone with events before, in and after the clearing
    # cycle. The fence counter takes fences in place of escalations.
    every = Inputs(rollback=True, distance=3, cause=1, cmp_state=True,
                   cmp_output=True, groups=0x3, tcm=True, tcm_addr=0x1234, syndrome=0x07,
                   link=True, tree_fault=True, cmp_done=True, cmp_pass=False,
                   tcm_done=True, tcm_pass=False, store_report=0b111, store_double=0b110,
                   store_where=(0, 3, 2), store_corrected=0b111, held_corrected=True,
                   link_corrected=True, parity=True, odd_valid=True, degrade_channel=1,
                   degrade_cause=2, degrade_signature=0x20000)
    h.voting_rate = 0.5
    for index, name in enumerate(CLEAR_NAMES):
        events = replace(every, double=bool(index & 1), escalate=index != DEGRADE, degrade=index == DEGRADE,
                         odd_channel=index % 3 + 1)
        for before, during in ((True, False), (False, True), (True, True), (False, False)):
            await h.run(0, 3, rate=0.3)
            await h.cycle(Inputs())
            await h.cycle(events if before else Inputs())
            clearing = replace(events) if during else Inputs()
            clearing.clear = 1 << index
            await h.cycle(clearing)
            await h.run(0, 3)
        dut._log.info("cycle %d: %s cleared with events before and in the clearing cycle, now %d",
                      h.model.cycle, name, h.model.counts[index])

    # Clear them all at once under traffic, then at random
    await h.run(5, 100, rate=0.5)
    await h.cycle(replace(h.traffic(5, 0.5), clear=(1 << len(CLEAR_NAMES)) - 1))
    await h.run(5, 3, rate=0.5)
    dut._log.info("cycle %d: all cleared at once, counts %s", h.model.cycle, h.model.counts)
    h.clear_rate = 0.1
    await h.run(2, 1500, rate=0.6)

    covers = h.covers
    dut._log.info("cover: clear with a step in the clearing cycle for counters %s, step of two in %d "
                  "clears", sorted(covers["clear with a step"]), covers["clear with a step of two"])
    expected = {index for index in range(len(CLEAR_NAMES))
                if h.channels == CHANNELS_MAX or index not in VOTING_COUNTS}
    assert covers["clear with a step"] == expected
    assert covers["clear with a step of two"]


@cocotb.test()
async def log_unread_and_lost(dut):
    """Unread flags follow writes and reads, an unread entry that is overwritten
    counts as lost, and a read meeting an overwrite of its entry wins."""
    h = await setup(dut, 4)
    h.read_rate = 0.0

    # Fill the log without reading, then wrap it twice: every overwrite is a loss
    for _ in range(3 * LOG_DEPTH):
        await h.cycle(Inputs(rollback=True, distance=h.rng.randint(1, 8)))
        await h.run(0, 1)
    await h.run(0, 3)
    dut._log.info("cycle %d: log wrapped unread, %d lost", h.model.cycle, h.model.counts[LOST])
    assert h.model.counts[LOST] == 2 * LOG_DEPTH

    # Read the entry that is being overwritten, in the same cycle
    for _ in range(LOG_DEPTH):
        head = h.model.head
        await h.cycle(Inputs(rollback=True, distance=2, log_read=True), log_index=head)
    # Read another entry than the one overwritten
    for _ in range(LOG_DEPTH):
        head = h.model.head
        other = (head + h.rng.randrange(1, LOG_DEPTH)) % LOG_DEPTH
        await h.cycle(Inputs(escalate=True, cause=3, log_read=True), log_index=other)
    await h.run(0, 3)

    # Drain the log in order, then let a write land on an entry already read
    for offset in range(LOG_DEPTH):
        await h.cycle(Inputs(log_read=True), log_index=(h.model.head + offset) % LOG_DEPTH)
    await h.run(0, 2)
    assert h.model.unread_mask() == 0
    await h.cycle(Inputs(rollback=True, distance=4))
    await h.run(0, 3)

    # Random reads and writes at several rates
    for read_rate, rate in ((0.3, 0.3), (0.05, 0.6), (0.8, 0.2)):
        h.read_rate = read_rate
        await h.run(3, 500, rate=rate)

    covers = h.covers
    dut._log.info("cover: read and overwrite of one entry in %d cycles, of different entries in %d, "
                  "%d entries lost", covers["read and overwrite of one entry"],
                  covers["read of one entry, overwrite of another"], covers["entry lost"])
    assert covers["read and overwrite of one entry"] and covers["read of one entry, overwrite of another"]
    assert covers["entry lost"]


@cocotb.test()
async def selftest_safe_state(dut):
    """No self-test starts in the safe state, and a comparator self-test that ends there counts no latent fault."""
    h = await setup(dut, 5)
    await h.run(4, 100, rate=0.3)
    before = len(h.started)

    # Enter the safe state with failing self-tests still ending
    h.safe = True
    dut._log.info("cycle %d: safe state", h.model.cycle)
    await h.run(4, 200, rate=0.3)
    started = h.started[before:]
    dut._log.info("%d self-tests started in the safe state", len(started))
    assert not started, f"self-test started in the safe state at cycle {started[0][0]}"


@cocotb.test()
async def covered_state_log(dut):
    """Covered-state reports and doubles of the report cycle reach the log with
    their channel and structure, and the four single-error counters step once
    per cycle with their event."""
    h = await setup(dut, 6)
    await h.run(0, 20, rate=0.2)

    # Every structure of a double, in each channel, escalating in the next
    # cycle. The other channels name other structures, which the log ignores.
    channels = range(h.channels)
    for where, name in enumerate(STORE_NAMES):
        for channel in channels:
            others = tuple((where + 1 + index) % len(STORE_NAMES) for index in range(CHANNELS_MAX))
            report = Inputs(store_report=1 << channel, store_double=1 << channel,
                            store_where=tuple(where if index == channel else others[index]
                                              for index in range(CHANNELS_MAX)))
            await h.cycle(report)
            await h.cycle(Inputs(escalate=True, cause=7))
            await h.run(0, 2)
        dut._log.info("cycle %d: %s double logged for channels %s", h.model.cycle, name, list(channels))

    # Doubles in several channels name the first of them
    for doubles in (0b011, 0b101, 0b110, 0b111):
        await h.cycle(Inputs(store_report=doubles, store_double=doubles, store_where=(1, 2, 4)))
        await h.cycle(Inputs(escalate=True, cause=7))
        await h.run(0, 2)

    # Reports of every set of channels, with a broadcast after them
    for reports in range(1, 1 << h.channels):
        await h.cycle(Inputs(store_report=reports))
        await h.cycle(Inputs(rollback=True, distance=2 if reports & 1 else 4))
        await h.run(0, 2)

    # Singles alone and together, held over many cycles
    singles = [index for index, name in enumerate(COUNT_NAMES) if "single" in name and name != "tcm single"]
    before = [h.model.counts[index] for index in singles]
    for held in [Inputs(store_corrected=1 << channel) for channel in range(CHANNELS_MAX)] + [
            Inputs(held_corrected=True), Inputs(link_corrected=True),
            Inputs(store_corrected=0b111, held_corrected=True, link_corrected=True)]:
        await h.hold(held, 37)
        await h.run(0, 3)
    steps = [h.model.counts[index] - start for index, start in zip(singles, before)]
    expected = [0 if index == THIRD_STORE and h.channels < CHANNELS_MAX else 2 * 37 for index in singles]
    dut._log.info("cycle %d: single-error counters %s stepped by %s", h.model.cycle, singles, steps)
    assert steps == expected, f"single-error counters stepped by {steps}"

    # Check-bit singles of live TCM reads count with the TCM singles and log nothing
    single = COUNT_NAMES.index("tcm single")
    before = h.model.counts[single]
    fill = h.model.fill
    await h.hold(Inputs(check_single=True), 23)
    await h.run(0, 3)
    assert h.model.counts[single] - before == 23, "check-bit singles not counted once each"
    assert h.model.fill == fill, "a check-bit single wrote the log"
    dut._log.info("cycle %d: 23 check-bit singles counted in COUNT[2], nothing logged", h.model.cycle)

    # Random traffic with reads and clears
    h.clear_rate = 0.05
    await h.run(3, 1500, rate=0.3)

    covers = h.covers
    dut._log.info("cover: doubles logged %d of %d, report sets logged %s",
                  len(covers["store double logged"]), h.channels * len(STORE_NAMES),
                  sorted(covers["store reports logged"]))
    assert len(covers["store double logged"]) == h.channels * len(STORE_NAMES)
    assert len(covers["store reports logged"]) == (1 << h.channels) - 1


@cocotb.test()
async def split_mode(dut):
    """Split mode runs a TCM self-test every period and counts no comparator latent fault."""
    h = await setup(dut, 7)

    # Each channel of the build alone
    for channel in range(h.channels):
        await h.reset()
        h.running = 1 << channel
        first = len(h.started)
        for period in (4, 1, 9):
            await h.run(period, 30 * max(period, SELFTEST_MIN), rate=0.3)
        kinds = [test.kind for _, _, test in h.started[first:]]
        dut._log.info("split mode of channel %d: %d self-tests, %d comparator", channel, len(kinds),
                      kinds.count("cmp"))
        assert kinds and "cmp" not in kinds

        # A tree fault and a failed comparator self-test raise nothing
        latent = COUNT_NAMES.index("latent")
        before = h.model.counts[latent]
        await h.cycle(Inputs(tree_fault=True))
        await h.cycle(Inputs(cmp_done=True, cmp_pass=False))
        await h.run(0, 3)
        assert h.model.counts[latent] == before

    # Back in lockstep after reset, the tests alternate again
    await h.reset()
    h.running = LOCKSTEP
    first = len(h.started)
    await h.run(4, 80, rate=0.1)
    kinds = [test.kind for _, _, test in h.started[first:]]
    assert "cmp" in kinds and "tcm" in kinds


@cocotb.test()
async def escalation_record_log(dut):
    """An escalation entry holds the permanent mark, the suspect channel and the
    signature from two cycles after it is written."""
    h = await setup(dut, 8)
    await h.run(0, 10, rate=0.2)
    records = [(0x412345, 1, True), (0x600001, 2, False), (0x200081, 3, True), (0xC00002, 3, True),
               (0x200300, 7, False), (0, 0, False)]
    for signature, suspect, permanent in records:
        record = {"signature": signature, "suspect": suspect, "permanent": permanent}
        await h.cycle(Inputs(rollback=True, distance=3, **record))
        row = h.model.head
        await h.cycle(Inputs(escalate=True, cause=2, safe=True), log_index=row)

        # Hold the record from the next cycle, and read the entry before and after it lands
        for _ in range(2):
            await h.cycle(Inputs(safe=True, **record), log_index=row)
        for index in range(LOG_DEPTH):
            await h.cycle(Inputs(safe=True, **record), log_index=index)
        dut._log.info("cycle %d: record 0x%06x, suspect %d, permanent %d in entry %d",
                      h.model.cycle, signature, suspect, permanent, row)
        await h.reset()

    # Records beside new entries under traffic
    await h.run(0, 600, rate=0.6)
    dut._log.info("cover: %d records written beside a new entry", h.covers["record beside an entry"])
    assert h.covers["record beside an entry"]
    dut._log.info("escalation records logged and rollback entries left clear")


def entry_fields(value):
    """Fields of a log entry that the voting-mode tests name, as the
    specification lays them out."""
    return {"fence": (value >> 2) & 1, "odd": (value >> 3) & 3, "parity": (value >> 5) & 1,
            "third double": (value >> 6) & 1, "third store": (value >> 7) & 1,
            "suspect": (value >> 8) & 7, "where": (value >> 12) & 7, "double": (value >> 16) & 1,
            "chk double": (value >> 15) & 1, "state": (value >> 19) & 1, "distance": (value >> 24) & 0xF,
            "escalate": (value >> 28) & 1, "cause": (value >> 29) & 7, "groups": (value >> 32) & 0xFF}


async def read_entry(h, row):
    """Present one idle cycle reading a log row; return the entry and its record."""
    await h.cycle(Inputs(), log_index=row)
    return h.model.ring[row], h.model.records[row]


@cocotb.test()
async def voting_selftest_walk(dut):
    """In voting mode the comparator self-tests walk the groups in tree 0, then
    tree 1, then tree 2, and after a degradation the next one starts the
    lockstep order again from tree 0 and group 0."""
    h = await setup(dut, 9)
    voting_build = h.channels == CHANNELS_MAX
    trees = VOTING_TREE_COUNT if voting_build else TREE_COUNT

    # Two whole walks in voting mode, under light traffic
    h.running = VOTING
    await h.reset()
    first = len(h.started)
    await h.run(4, 2 * 2 * GROUP_COUNT * trees * SELFTEST_MIN + 20, rate=0.1)
    walk = [(test.tree, test.group) for _, _, test in h.started[first:] if test.kind == "cmp"]
    expected = [divmod(index % (GROUP_COUNT * trees), GROUP_COUNT) for index in range(len(walk))]
    dut._log.info("cycle %d: %d comparator self-tests over %d trees in voting mode", h.model.cycle,
                  len(walk), trees)
    assert len(walk) >= 2 * GROUP_COUNT * trees and walk == expected, "voting-mode walk out of order"

    # Fence each channel at several points of the walk, with and without a
    # comparator self-test in the fence cycle itself
    restarts = 0
    for fenced in range(CHANNELS_MAX):
        for position, test_in_fence in ((5, False), (11, True), (19, False), (GROUP_COUNT * trees - 1, True)):
            h.running = VOTING
            await h.reset()
            first = len(h.started)
            while sum(test.kind == "cmp" for _, _, test in h.started[first:]) < position:
                await h.run(4, 1, rate=0.1)
            # A two-channel unit stays in lockstep and must ignore the fence
            running = VOTING & ~(1 << fenced) if voting_build else LOCKSTEP
            fence = Inputs(period=4, degrade=True, degrade_channel=fenced + 1, degrade_cause=2,
                           degrade_signature=0x200000 | fenced, running=running)
            while True:
                test = h.model.selftest(fence)
                if (test is not None and test.kind == "cmp") == test_in_fence:
                    break
                await h.run(4, 1)
            h.running = fence.running
            fence_cycle = h.model.cycle
            await h.cycle(fence)
            await h.run(4, 2 * 2 * GROUP_COUNT * TREE_COUNT * SELFTEST_MIN + 20, rate=0.1)

            walk = [(test.tree, test.group) for cycle, _, test in h.started[first:]
                    if cycle >= fence_cycle and test.kind == "cmp"]
            before = [(test.tree, test.group) for cycle, _, test in h.started[first:]
                      if cycle < fence_cycle and test.kind == "cmp"][-1]
            if voting_build:
                expected = [divmod(index % (GROUP_COUNT * TREE_COUNT), GROUP_COUNT)
                            for index in range(len(walk))]
                restarts += 1
            else:
                start = before[0] * GROUP_COUNT + before[1] + 1
                expected = [divmod((start + index) % (GROUP_COUNT * TREE_COUNT), GROUP_COUNT)
                            for index in range(len(walk))]
            assert walk == expected, f"walk after the fence of channel {fenced}: {walk[:4]}"
            dut._log.info("cycle %d: channel %d fenced after test %s, test in the fence cycle %s, "
                          "next walk starts at %s", fence_cycle, fenced, before, test_in_fence, walk[0])
    dut._log.info("cover: %d walk restarts after a degradation", restarts)
    assert restarts == (3 * 4 if voting_build else 0)


@cocotb.test()
async def voting_counters_and_log(dut):
    """The third channel's singles, parity reports, degradations and the odd
    channels count and log by physical channel, the odd channels a cycle
    after the comparator counters, and a two-channel unit keeps them all at 0."""
    h = await setup(dut, 10)
    voting_build = h.channels == CHANNELS_MAX
    h.running = VOTING
    await h.reset()
    h.voting_rate = 1.0

    # Busy voting-mode traffic with reads and clears
    for period, rate in ((0, 0.3), (4, 0.5), (7, 0.8), (3, 0.2)):
        h.clear_rate = 0.02 if period else 0.0
        dut._log.info("cycle %d: period %d, report rate %.1f", h.model.cycle, period, rate)
        await h.run(period, 600, rate=rate)

    # A comparator report with its odd channel in the cycle after, and a broadcast in that cycle
    h.clear_rate = 0.0
    h.voting_rate = 0.0
    await h.run(0, 4)
    for odd in (CHAN_PRI, CHAN_CHK, CHAN_THIRD, CHAN_NONE):
        odd_count = ODD_PRI + odd - 1 if odd else None
        base = list(h.model.counts)
        await h.cycle(Inputs(cmp_state=True, groups=0x01))
        row = h.model.head
        await h.cycle(Inputs(rollback=True, distance=4, odd_valid=True, odd_channel=odd))
        cmp_seen = h.model.counts[0] - base[0]
        odd_seen = h.model.counts[odd_count] - base[odd_count] if odd else 0
        await h.cycle(Inputs(), log_index=row)
        odd_later = h.model.counts[odd_count] - base[odd_count] if odd else 0
        entry = entry_fields(h.model.ring[row])
        want = odd if voting_build else 0
        dut._log.info("cycle %d: odd channel %d, comparator count +%d and odd count +%d a cycle "
                      "after the report, odd count +%d a cycle later, entry names %d",
                      h.model.cycle, odd, cmp_seen, odd_seen, odd_later, entry["odd"])
        assert cmp_seen == 1 and odd_seen == 0 and odd_later == int(bool(want))
        assert entry["odd"] == want and entry["state"] == 1 and entry["distance"] == 4
        await h.run(0, 2)

    # Counters that a two-channel unit must leave alone
    counted = {COUNT_NAMES[index]: h.model.counts[index] for index in VOTING_COUNTS}
    dut._log.info("cycle %d: voting-mode counters %s", h.model.cycle, counted)
    if voting_build:
        assert all(counted.values()), "a voting-mode counter never stepped"
    else:
        assert not any(counted.values()), "a two-channel unit stepped a voting-mode counter"

    covers = h.covers
    dut._log.info("cover: %d fence entries (%d beside a broadcast), odd channels logged %s, "
                  "%d parity reports logged", covers["fence entries"], covers["fence beside a broadcast"],
                  sorted(covers["odd channels logged"]), covers["parity logged"])
    if voting_build:
        assert covers["fence entries"] and covers["fence beside a broadcast"] and covers["parity logged"]
        assert covers["odd channels logged"] == {0, 1, 2, 3}


@cocotb.test()
async def fence_and_deferred_entries(dut):
    """A fence writes its entry in k + 1 with the evidence of cycle k and the
    degradation record, an escalation deferred to k + 1 writes its entry
    there with its record a cycle later, and the broadcast of k keeps the
    evidence of the report cycle."""
    h = await setup(dut, 11)
    voting_build = h.channels == CHANNELS_MAX

    cases = [(CHAN_PRI, 2, 0x2000A7, True), (CHAN_CHK, 7, 0x600105, False), (CHAN_THIRD, 7, 0xC00206, True),
             (CHAN_THIRD, 2, 0x200013, False)]
    for channel, cause, signature, broadcast_in_fence in cases:
        h.running = VOTING
        await h.reset()
        await h.run(0, 6, rate=0.2)

        # Report cycle r, with a double in the channel for cause 7 or a comparator report for cause 2
        double = 1 << (channel - 1) if cause == 7 else 0
        await h.cycle(Inputs(cmp_state=cause == 2, groups=0x81 if cause == 2 else 0,
                             store_report=double, store_double=double, store_where=(3, 4, 5)))

        # Broadcast k, with a link report in k for the fence entry's evidence
        broadcast_row = h.model.head
        await h.cycle(Inputs(rollback=True, distance=4, link=True, odd_valid=cause == 2,
                             odd_channel=channel))

        # Fence in k + 1, with a broadcast of the new run or without
        fence_row = h.model.head
        h.running = VOTING & ~(1 << (channel - 1))
        await h.cycle(Inputs(degrade=True, degrade_channel=channel, degrade_cause=cause,
                             degrade_signature=signature, rollback=broadcast_in_fence, distance=2))
        await h.run(0, 2)
        broadcast, _ = await read_entry(h, broadcast_row)
        fence, record = await read_entry(h, fence_row)
        dut._log.info("cycle %d: channel %d fenced for cause %d, entries %d and %d, record %s",
                      h.model.cycle, channel, cause, broadcast_row, fence_row, record)
        if not voting_build and not broadcast_in_fence:
            assert fence is None, "a two-channel unit logged a fence"
            continue
        broadcast, fence_value, fence = entry_fields(broadcast), fence, entry_fields(fence)

        # Broadcast entry: evidence of r. Fence entry: evidence of k, the fence and its record.
        assert broadcast["distance"] == 4 and broadcast["fence"] == 0
        if cause == 7 and channel <= h.channels:
            assert broadcast["double"] == 1 and broadcast["where"] == 2 + channel
            assert broadcast["chk double"] == int(channel == CHAN_CHK)
            assert broadcast["third double"] == int(channel == CHAN_THIRD)
        elif cause == 7:
            assert broadcast["double"] == 0 and broadcast["third double"] == 0
        else:
            assert broadcast["state"] == 1 and broadcast["groups"] == 0x81
            assert broadcast["odd"] == (channel if voting_build else 0)
        assert (fence_value >> 23) & 1, "entry of k + 1 lacks the evidence of cycle k"
        assert fence["distance"] == (2 if broadcast_in_fence else 0) and fence["escalate"] == 0
        if voting_build:
            assert fence["fence"] == 1 and record == signature | channel << 24 | cause << 26
        else:
            assert fence["fence"] == 0 and record == 0

    # An escalation deferred to k + 1 without a verdict
    for cause, suspect in ((2, 7), (7, 3)):
        h.running = VOTING
        await h.reset()
        await h.run(0, 5, rate=0.2)
        await h.cycle(Inputs(cmp_output=True, groups=0x10))
        await h.cycle(Inputs(rollback=True, distance=4, tcm=True, tcm_addr=0x0F0F, syndrome=0x0B))
        row = h.model.head
        await h.cycle(Inputs(escalate=True, cause=cause, safe=True))
        record = {"signature": 0xA00000 | cause, "suspect": suspect, "permanent": cause == 2}
        await h.cycle(Inputs(safe=True, **record), log_index=row)
        entry, signature = await read_entry(h, row)
        fields = entry_fields(entry)
        dut._log.info("cycle %d: deferred escalation, cause %d, entry %d, suspect %d", h.model.cycle,
                      cause, row, fields["suspect"])
        assert fields["escalate"] == 1 and fields["cause"] == cause and fields["distance"] == 0
        assert (entry >> 21) & 1 and (entry >> 48) & 0xFFFF == 0x0F0F, "deferred entry lacks the evidence of k"
        assert fields["suspect"] == suspect and (entry >> 11) & 1 == int(cause == 2)
        assert signature == 0xA00000 | cause
