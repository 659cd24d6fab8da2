# Comparator self-test sweep

import os

import cocotb

from pmltb.cover import cover
from pmltb.idle import IdleBench
from test_regs import (COUNT_BASE, COUNTERS, IRQ_ENABLE, IRQ_LATENT, IRQ_ROLLBACK, IRQ_STATUS, LATENT, LOG_STATUS,
                       ROLLBACK, SELFTEST, SELFTEST_PERIOD, STATUS, counts_of, reports_between, running, start)

LATENT_COUNT = COUNT_BASE + 4 * LATENT
SELFTEST_COUNT = COUNT_BASE + 4 * SELFTEST
ROLLBACK_COUNT = COUNT_BASE + 4 * ROLLBACK
SWEEP_PERIOD = 4
SWEEP_POINT = "Every compare bit flipped in both trees by one comparator self-test sweep"
FAULT_POINT = "Rollbacks of every fault kind while self-tests run at a short period"


FAULTS = [("pri", "state", None), ("chk", "output", "rf_write"), ("tcm", (12,), None),
          ("pri", "output", "axi"), ("chk", "state", None), ("pri", "output", "csr_write"),
          ("tcm", (45,), None), ("chk", "output", "tcm"), ("pri", "output", "irq"),
          ("chk", "output", "read_addr"), ("pri", "output", "cop")]


def effective(period):
    """Cycles between self-tests: a period of 1 to 3 acts as 4."""
    return max(period, 4) if period else 0


def sweep_cycles(params, period):
    """Cycles of one sweep: 16 x STATE_W comparator self-tests, one in every two periods."""
    return 32 * params["STATE_W"] * effective(period)


def self_test_band(span, period):
    return span // effective(period) - 1, span // effective(period) + 1


class Faults:
    """Causes faults one at a time, checks each rollback and accounts for every latent fault.

    A comparator self-test that flips the bit in which an injected mismatch lies,
    in the cycle that mismatch is compared, cannot see its flip, and the
    specification counts that as a latent fault. The self-test schedule is not
    visible at the ports, so a latent fault is expected exactly when its event
    is the report cycle of an injected output mismatch, which is compared in
    the cycle before, and nowhere else. The interrupt is enabled for latent
    faults only, and its rise gives the event.
    """

    def __init__(self, env, regs):
        self.env = env
        self.regs = regs
        self.broadcasts = []
        self.latent = 0
        self.cancelled = []

    async def cause(self, fault, where):
        env = self.env
        regs = self.regs
        channel, kind, group = fault
        since = env.cycle
        report = None
        if channel == "tcm":
            env.soc.inject_flip(bits=kind)
            await env.run_until(lambda: any(b[0] > since for b in env.broadcasts), 400, f"{where} rollback")
            k, distance = [b for b in env.broadcasts if b[0] > since][0]
            regs.check(f"{where}: distance", 3, distance, k)
            env.log.info("%s: TCM bits %s, broadcast in %d", where, kind, k)
        else:
            injection = env.inject(channel, kind, group)
            env.log.info("%s: %s bit %d in cycle %d", where, injection.group, injection.bit, injection.cycle)
            injection = await env.expect(injection)
            regs.check(f"{where}: broadcasts", [(injection.broadcast, injection.distance)], injection.seen,
                       injection.broadcast)
            k = injection.broadcast
            if kind == "output":
                report = k - 1
        self.broadcasts.append(k)
        await env.quiet()

        # Account for a latent fault, then clear its interrupt status so that the next one shows
        count = await regs.read(LATENT_COUNT)
        if count == self.latent:
            return k
        events = [cycle - 1 for resets, cycle, value in regs.changes["o_irq"]
                  if resets == env.resets and value == 1 and cycle > since]
        expected = [report] if report is not None else []
        regs.log.info("%s: latent fault with its event in %s, report cycle %s", where, events, report)
        if regs.check(f"{where}: latent-fault events", expected, events, k) and count == self.latent + 1:
            self.cancelled.append((where, report))
        else:
            regs.check(f"{where}: COUNT[{LATENT}] (latent fault)", self.latent + len(expected), count, k)
        self.latent = count
        await regs.write(IRQ_STATUS, IRQ_LATENT)
        return k


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_sweep_idle(dut):
    """A whole sweep over every compare bit of every group in both trees finds no latent fault."""
    bench = IdleBench(dut, seed=81)
    await bench.start()
    length = sweep_cycles(bench.params, SWEEP_PERIOD)
    problems = []

    def check(what, expected, seen):
        if expected != seen:
            problems.append(f"{what}: expected {expected}, seen {seen}")
            bench.log.error("%s: expected %s, seen %s", what, expected, seen)

    # Start the self-tests with the latent-fault interrupt enabled
    await bench.write(IRQ_ENABLE, IRQ_LATENT)
    written = await bench.write(SELFTEST_PERIOD, SWEEP_PERIOD)
    check("PSLVERR of the SELFTEST_PERIOD write", 0, written.error)
    await bench.run(32)
    first = await bench.read(SELFTEST_COUNT)
    bench.log.info("SELFTEST_PERIOD %d from cycle %d, running %d cycles", SWEEP_PERIOD, written.cycle, length)

    # Read the counters eight times over the sweep
    steps = 8
    last = first
    for step in range(steps):
        await bench.run(length // steps)
        last = await bench.read(SELFTEST_COUNT)
        latent = await bench.read(LATENT_COUNT)
        bench.log.info("cycle %d: %d self-tests, %d latent faults, %d rollbacks", last.cycle, last.rdata,
                       latent.rdata, len(bench.events["o_pri_rollback_valid"]))
        check(f"COUNT[{LATENT}] (latent fault) in cycle {latent.cycle}", 0, latent.rdata)
    await bench.run(8)
    last = await bench.read(SELFTEST_COUNT)

    # Expect one self-test a period, half of them comparator tests
    span = last.cycle - first.cycle
    runs = last.rdata - first.rdata
    low, high = self_test_band(span, SWEEP_PERIOD)
    bench.log.info("%d self-tests in %d cycles at period %d, %d of them comparator tests for a sweep of %d",
                   runs, span, SWEEP_PERIOD, runs // 2, 16 * bench.params["STATE_W"])
    if not low <= runs <= high:
        problems.append(f"self-tests in {span} cycles at period {SWEEP_PERIOD}: expected {low}..{high}, seen {runs}")
    roles = bench.mode.status(bench.build)
    for address, name, expected in ((LATENT_COUNT, "COUNT[7] (latent fault)", 0),
                                    (ROLLBACK_COUNT, "COUNT[5] (rollback)", 0), (IRQ_STATUS, "IRQ_STATUS", 0),
                                    (LOG_STATUS, "LOG_STATUS", 0), (STATUS, "STATUS", roles)):
        check(f"{name} after the sweep", expected, (await bench.read(address)).rdata)
    check("broadcasts in the sweep", [], bench.events["o_pri_rollback_valid"])
    check("cycles in which o_pri_stall rose", [], bench.events["o_pri_stall"])
    check("cycles in which o_irq rose", [], bench.events["o_irq"])
    cover(bench.log, SWEEP_POINT, runs // 2 >= 16 * bench.params["STATE_W"] and not problems)
    assert not problems, f"{len(problems)} problem(s), first: {problems[0]}"


@cocotb.test(timeout_time=800, timeout_unit="us")
async def test_selftest_under_faults(dut):
    """Short self-test periods under traffic and faults: every fault rolls back as usual, nothing else does."""
    env, regs = await start(dut, seed=82, program_ops=2200, budget=9000)
    env.soc.set_backpressure(0.1)
    env.soc.irq_rate = 0.02
    await env.reset()
    await regs.write(IRQ_ENABLE, IRQ_LATENT)
    faults = Faults(env, regs)

    for period in (2, 5):
        await regs.write(SELFTEST_PERIOD, period)

        # Measure from a few periods on, once the first self-test has run
        await env.run(8 * period)
        first = await regs.transfer(SELFTEST_COUNT)
        before = await regs.counters()
        start_cycle = env.cycle
        regs.log.info("SELFTEST_PERIOD %d from cycle %d", period, start_cycle)

        # Inject each fault and expect its own broadcast
        for fault in FAULTS:
            await env.quiet()
            await env.run(env.rng.randint(3, 17))
            where = f"period {period}: {fault[0]} {fault[1]} {fault[2] or ''}".strip()
            k = await faults.cause(fault, where)
            regs.log.info("%s: rolled back in cycle %d", where, k)

        # Count the self-tests and the detector events of the span
        last = await regs.transfer(SELFTEST_COUNT)
        span = last.cycle - first.cycle
        runs = last.rdata - first.rdata
        regs.log.info("period %d: %d self-tests in %d cycles", period, runs, span)
        regs.within(f"self-tests in {span} cycles at period {period}", *self_test_band(span, period), runs,
                    last.cycle)
        after = await regs.counters()
        step = counts_of(reports_between(env, start_cycle, env.cycle))
        step[ROLLBACK] = len([b for b in env.broadcasts if b[0] > start_cycle])
        step[LATENT] = faults.latent - before[LATENT]
        for index in range(SELFTEST):
            regs.check(f"period {period}: COUNT[{index}] ({COUNTERS[index]})", before[index] + step[index],
                       after[index])
        regs.check(f"period {period}: IRQ_STATUS latent-fault bit", 0, (await regs.read(IRQ_STATUS)) & IRQ_LATENT)
        regs.check(f"period {period}: o_irq with only the latent-fault interrupt enabled", 0,
                   await regs.pin("o_irq"))
        await regs.write(IRQ_STATUS, IRQ_ROLLBACK)

    # Expect no broadcast that no fault explains
    stray = [b for b in env.broadcasts if b[0] not in faults.broadcasts]
    regs.check("broadcasts without a fault", [], stray)
    cover(env.log, FAULT_POINT, len(faults.broadcasts) == 2 * len(FAULTS) and not stray)

    # Stop the self-tests: one started before the write still counts, then nothing
    written = await regs.write(SELFTEST_PERIOD, 0)
    settled = await regs.read_at(written.cycle + 7, SELFTEST_COUNT)
    await env.run(100)
    final = await regs.read(SELFTEST_COUNT)
    regs.log.info("SELFTEST_PERIOD 0 written in cycle %d: %d self-tests then, %d after 100 cycles", written.cycle,
                  settled, final)
    regs.check("self-tests counted more than four cycles after SELFTEST_PERIOD is cleared", settled, final)
    await regs.expect(LATENT_COUNT, faults.latent, "COUNT[7] (latent fault) at the end")

    # Stop the interrupts so that none arrives after the program has ended
    env.soc.irq_rate = 0.0
    running(env)
    await env.finish()
    regs.finish()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_sweep_under_traffic(dut):
    """A 32nd of a sweep under traffic and faults, or a whole one with PML_LONG=1, with nothing spurious."""
    long = bool(os.environ.get("PML_LONG"))
    build = dut._name.rsplit("_", 1)[-1]
    state_w = 1024 if build == "large" else 512
    cycles = sweep_cycles({"STATE_W": state_w}, SWEEP_PERIOD) // (1 if long else 32)

    # An operation takes 1.3 cycles on average, so this program outlasts the sweep and its faults
    env, regs = await start(dut, seed=83, program_ops=cycles * 17 // 20 + 400, budget=2 * cycles + 10000)
    env.soc.set_backpressure(0.1)
    env.soc.irq_rate = 0.02
    await env.reset()
    await regs.write(IRQ_ENABLE, IRQ_LATENT)
    await regs.write(SELFTEST_PERIOD, SWEEP_PERIOD)
    await env.run(8 * SWEEP_PERIOD)
    first = await regs.transfer(SELFTEST_COUNT)
    end = first.cycle + cycles
    regs.log.info("%s sweep at period %d under traffic: %d cycles, %d comparator self-tests",
                  "whole" if long else "a 32nd of a", SWEEP_PERIOD, cycles, cycles // (2 * SWEEP_PERIOD))

    # Cause a fault every few hundred cycles and report the progress
    faults = Faults(env, regs)
    report = first.cycle + cycles // 8
    while env.cycle < end:
        await env.run(env.rng.randint(150, 300))
        number = len(faults.broadcasts)
        fault = FAULTS[number % len(FAULTS)]
        await faults.cause(fault, f"fault {number} {fault[0]} {fault[1]} {fault[2] or ''}".strip())
        if env.cycle >= report:
            report += cycles // 8
            count = await regs.read(SELFTEST_COUNT)
            regs.log.info("cycle %d: %d self-tests, %d latent faults from cancelled self-tests, %d faults rolled "
                          "back", env.cycle, count, faults.latent, number + 1)

    # Check the rate, the latent faults and that every broadcast came from a fault
    last = await regs.transfer(SELFTEST_COUNT)
    span = last.cycle - first.cycle
    runs = last.rdata - first.rdata
    regs.log.info("%d self-tests in %d cycles, %d of them comparator tests", runs, span, runs // 2)
    regs.within(f"self-tests in {span} cycles at period {SWEEP_PERIOD}", *self_test_band(span, SWEEP_PERIOD), runs,
                last.cycle)
    stray = [b for b in env.broadcasts if b[0] not in faults.broadcasts]
    regs.check("broadcasts without a fault", [], stray)
    regs.check("IRQ_STATUS latent-fault bit", 0, (await regs.read(IRQ_STATUS)) & IRQ_LATENT)
    await regs.expect(LATENT_COUNT, faults.latent, "COUNT[7] (latent fault) at the end")
    regs.log.info("self-tests cancelled by an injected mismatch: %s", faults.cancelled or "none")
    await regs.write(SELFTEST_PERIOD, 0)
    if long:
        cover(env.log, SWEEP_POINT + " under traffic", runs // 2 >= 16 * state_w and not stray)
    env.soc.irq_rate = 0.0
    running(env)
    await env.finish()
    regs.finish()
