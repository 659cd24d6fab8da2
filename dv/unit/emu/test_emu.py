"""Unit tests of the error management unit against its cycle model."""

import random
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from emu_model import (
    CLEAR_NAMES,
    CODE_W,
    COUNT_MAX,
    COUNT_NAMES,
    COUNT_W,
    GROUP_COUNT,
    LOG_DEPTH,
    LOST,
    PRI_STORE,
    SELFTEST_MIN,
    STORE_NAMES,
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
        self.read_rate = 0.1
        self.safe = False
        self.split = False
        self.clear_rate = 0.0
        self.record_due = False
        self.started = []
        self.covers = {"two self-tests end": 0, "two latent faults": 0, "log index read": set(),
                       "clear with a step": set(), "clear with a step of two": 0,
                       "clear of a saturated counter": 0, "read and overwrite of one entry": 0,
                       "read of one entry, overwrite of another": 0, "entry lost": 0,
                       "store double logged": set(), "store reports logged": set(),
                       "record beside an entry": 0}

    async def start(self):
        self.dut.i_rst_n.value = 0
        self.drive(Inputs())
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        await self.reset()

    def drive(self, inputs):
        dut = self.dut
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
        dut.i_tree_fault.value = int(inputs.tree_fault)
        dut.i_pri_store_valid.value = int(inputs.pri_store)
        dut.i_chk_store_valid.value = int(inputs.chk_store)
        dut.i_store_double.value = int(inputs.store_double)
        dut.i_store_double_chk.value = int(inputs.store_double_chk)
        dut.i_store_where.value = inputs.store_where
        dut.i_pri_store_corrected.value = int(inputs.pri_corrected)
        dut.i_chk_store_corrected.value = int(inputs.chk_corrected)
        dut.i_held_corrected.value = int(inputs.held_corrected)
        dut.i_link_corrected.value = int(inputs.link_corrected)
        dut.i_selftest_period.value = inputs.period
        dut.i_cmp_selftest_done.value = int(inputs.cmp_done)
        dut.i_cmp_selftest_pass.value = int(inputs.cmp_pass)
        dut.i_tcm_selftest_done.value = int(inputs.tcm_done)
        dut.i_tcm_selftest_pass.value = int(inputs.tcm_pass)
        dut.i_log_index.value = inputs.log_index
        dut.i_log_read.value = int(inputs.log_read)
        dut.i_count_clear.value = inputs.clear
        dut.i_split.value = int(inputs.split)
        dut.i_escalate_signature.value = inputs.signature
        dut.i_escalate_suspect.value = inputs.suspect
        dut.i_escalate_permanent.value = int(inputs.permanent)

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

    async def cycle(self, inputs=None, log_index=None):
        """Present one cycle of inputs, check the outputs, advance the model."""
        inputs = replace(inputs or Inputs())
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
        if inputs.rollback or inputs.escalate:
            if model.record_row is not None:
                self.covers["record beside an entry"] += 1
            if inputs.log_read and inputs.log_index == model.head:
                self.covers["read and overwrite of one entry"] += 1
            elif inputs.log_read:
                self.covers["read of one entry, overwrite of another"] += 1
            if model.unread[model.head] and not (inputs.log_read and inputs.log_index == model.head):
                self.covers["entry lost"] += 1
            report = model.evidence
            if report.store_double:
                self.covers["store double logged"].add((report.store_where, report.store_double_chk))
            if report.pri_store or report.chk_store:
                self.covers["store reports logged"].add((report.pri_store, report.chk_store))

    async def hold(self, inputs, count):
        """Hold one set of inputs for many cycles, checking only at the end."""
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
        test = model.selftest(inputs.period, inputs.safe, inputs.split)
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
            compare(f"log signature {log_index}", int(dut.o_log_signature.value),
                    model.signatures[log_index])
            self.covers["log index read"].add(log_index)

        # Interrupt events
        compare("o_event_rollback", int(dut.o_event_rollback.value), int(inputs.rollback))
        compare("o_event_escalate", int(dut.o_event_escalate.value), int(inputs.escalate))
        compare("o_event_latent", int(dut.o_event_latent.value), int(model.latent(inputs)))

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
            inputs.suspect = rng.randrange(4)
            inputs.permanent = rng.random() < 0.5
        inputs.split = self.split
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
        inputs.pri_store = rng.random() < rate
        inputs.chk_store = rng.random() < rate
        if rng.random() < rate / 2:
            inputs.store_double = True
            inputs.store_double_chk = rng.random() < 0.5
            inputs.store_where = rng.randrange(len(STORE_NAMES))
        else:
            # Drive the double's fields without a double too, where the log must ignore them
            inputs.store_double_chk = rng.random() < 0.2
            inputs.store_where = rng.randrange(len(STORE_NAMES)) if rng.random() < 0.2 else 0
        inputs.pri_corrected = rng.random() < rate
        inputs.chk_corrected = rng.random() < rate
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
    # with the log overwritten unread in every cycle
    every = Inputs(rollback=True, distance=5, escalate=True, cause=2, cmp_state=True,
                   cmp_output=True, groups=0x41, tcm=True, tcm_addr=0xBEEF, syndrome=0x1C,
                   link=True, tree_fault=True, period=6, cmp_done=True, cmp_pass=True,
                   tcm_done=True, tcm_pass=False, pri_store=True, chk_store=True, store_double=True,
                   store_where=5, pri_corrected=True, chk_corrected=True, held_corrected=True,
                   link_corrected=True, check_single=True)
    h.read_rate = 0.0
    for inputs in (every, replace(every, double=True)):
        await preload(h, lambda index: COUNT_MAX - 30 - h.rng.randrange(8))
        dut._log.info("cycle %d: counters preloaded to %s, every event, double %d", h.model.cycle,
                      [hex(count) for count in h.model.counts], inputs.double)
        for _ in range(60):
            await h.cycle(inputs)

    # Saturated counters hold under traffic
    await h.run(3, 200, rate=0.5)
    assert h.model.counts == [COUNT_MAX] * len(CLEAR_NAMES), "not every counter saturated"
    dut._log.info("cycle %d: every counter at 0x%x", h.model.cycle, COUNT_MAX)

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

    # Clear each counter alone with events before, in and after the clearing cycle
    every = Inputs(rollback=True, distance=3, escalate=True, cause=1, cmp_state=True,
                   cmp_output=True, groups=0x3, tcm=True, tcm_addr=0x1234, syndrome=0x07,
                   link=True, tree_fault=True, cmp_done=True, cmp_pass=False,
                   tcm_done=True, tcm_pass=False, pri_store=True, chk_store=True, store_double=True,
                   store_double_chk=True, store_where=3, pri_corrected=True, chk_corrected=True,
                   held_corrected=True, link_corrected=True)
    for index, name in enumerate(CLEAR_NAMES):
        for before, during in ((True, False), (False, True), (True, True), (False, False)):
            await h.run(0, 3, rate=0.3)
            await h.cycle(replace(every, double=bool(index & 1)) if before else Inputs())
            clearing = replace(every, double=bool(index & 1)) if during else Inputs()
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
    assert covers["clear with a step"] == set(range(len(CLEAR_NAMES)))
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

    # Every structure of a double, in each channel, escalating in the next cycle
    for where, name in enumerate(STORE_NAMES):
        for checker in (False, True):
            report = Inputs(pri_store=not checker, chk_store=checker, store_double=True,
                            store_double_chk=checker, store_where=where)
            await h.cycle(report)
            await h.cycle(Inputs(escalate=True, cause=7))
            await h.run(0, 2)
        dut._log.info("cycle %d: %s double logged for both channels", h.model.cycle, name)

    # Reports of both channels at once, with a broadcast after them
    for pri_store, chk_store in ((True, False), (False, True), (True, True)):
        await h.cycle(Inputs(pri_store=pri_store, chk_store=chk_store))
        await h.cycle(Inputs(rollback=True, distance=2 if pri_store else 4))
        await h.run(0, 2)

    # Singles alone and together, held over many cycles
    before = h.model.counts[PRI_STORE:LOST]
    for held in (Inputs(pri_corrected=True), Inputs(chk_corrected=True), Inputs(held_corrected=True),
                 Inputs(link_corrected=True),
                 Inputs(pri_corrected=True, chk_corrected=True, held_corrected=True, link_corrected=True)):
        await h.hold(held, 37)
        await h.run(0, 3)
    steps = [after - start for after, start in zip(h.model.counts[PRI_STORE:LOST], before)]
    dut._log.info("cycle %d: single-error counters stepped by %s", h.model.cycle, steps)
    assert steps == [2 * 37] * 4, f"single-error counters stepped by {steps}"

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
    dut._log.info("cover: doubles logged %d of %d, report pairs logged %s",
                  len(covers["store double logged"]), 2 * len(STORE_NAMES),
                  sorted(covers["store reports logged"]))
    assert len(covers["store double logged"]) == 2 * len(STORE_NAMES)
    assert len(covers["store reports logged"]) == 3


@cocotb.test()
async def split_mode(dut):
    """Split mode runs a TCM self-test every period and counts no comparator latent fault."""
    h = await setup(dut, 7)
    h.split = True
    for period in (4, 1, 9):
        await h.run(period, 30 * max(period, SELFTEST_MIN), rate=0.3)
    kinds = [test.kind for _, _, test in h.started]
    dut._log.info("split mode: %d self-tests, %d comparator", len(kinds), kinds.count("cmp"))
    assert kinds and "cmp" not in kinds

    # A tree fault and a failed comparator self-test raise nothing
    latent = COUNT_NAMES.index("latent")
    before = h.model.counts[latent]
    await h.cycle(Inputs(split=True, tree_fault=True))
    await h.cycle(Inputs(split=True, cmp_done=True, cmp_pass=False))
    await h.run(0, 3)
    assert h.model.counts[latent] == before

    # Back in lockstep after reset, the tests alternate again
    await h.reset()
    h.split = False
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
    records = [(0x412345, 1, True), (0x600001, 2, False), (0x200081, 3, True), (0, 0, False)]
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
