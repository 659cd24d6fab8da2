# Split mode

import os

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from pmltb.core import mix_profile, mix_write_rate, read_int
from pmltb.cover import cover
from pmltb.env import build_of, make_env
from pmltb.faultclass import STATUS_ROLES
from pmltb.modes import CHANNELS, NAMED, Mode
from pmltb.refmodel import SCRUB_WORDS
from pmltb.store import SCRUB_INTERVAL, SCRUB_PROGRESS, Store
from pmltb.stress import COUNT_BASE, SELFTEST_PERIOD, STATUS, Cover, StressBench
import test_store
from test_store import expect_escalation, find_read, read_single, tag_single

SPLIT_MODES = ("primary", "checker")
# Cycles of each split-mode stress run, SPLIT_STRESS_CYCLES for a longer run
STRESS_CYCLES = int(os.environ.get("SPLIT_STRESS_CYCLES", "1200"))
STRESS_COVER = Cover()


def roles_field(status):
    return status & STATUS_ROLES


async def read(env, address, problems, what):
    data, error = await env.apb_read(address)
    if error or data is None:
        problems.append(f"{what} read answered with PSLVERR or X")
        return 0
    return data


async def check_mode(env, problems):
    status = await read(env, STATUS, problems, "STATUS")
    expected = env.status_mode
    env.log.info("%s mode: STATUS 0x%08x, roles 0x%06x (expected 0x%06x)", env.mode, status, roles_field(status),
                 expected)
    if roles_field(status) != expected:
        problems.append(f"{env.mode} mode in cycle {env.cycle}: STATUS [22:11] = 0x{roles_field(status) >> 11:03x}, "
                        f"expected 0x{expected >> 11:03x}")


async def check_quiet_counts(env, problems, selftests=True):
    """No comparator report and no latent-fault count in split mode."""
    counts = [await read(env, COUNT_BASE + 4 * index, problems, f"COUNT[{index}]") for index in (0, 1, 7)]
    tests = await read(env, COUNT_BASE + 4 * 8, problems, "COUNT[8]")
    env.log.info("%s mode: COUNT[0] %d, COUNT[1] %d, COUNT[7] %d, self-tests run %d", env.mode, *counts, tests)
    if any(counts):
        problems.append(f"{env.mode} mode: COUNT[0], COUNT[1], COUNT[7] = {counts}, expected all 0")
    if selftests and not tests:
        problems.append(f"{env.mode} mode: no self-test ran (COUNT[8] = 0)")


def finish_problems(env, problems):
    failures = [str(f) for f in env.ref.all_failures()] + list(env.fence.failures)
    for text in problems + failures[:12]:
        env.log.error("%s", text)
    assert not problems and not failures, f"{len(problems)} problems and {len(failures)} mismatches"


async def tcm_error(env, bits, problems, what):
    """One TCM codeword with flipped bits, recovered as the model predicts."""
    start = env.cycle
    env.soc.inject_flip(bits=bits)
    await env.run_until(lambda: any(k > start for k, _ in env.broadcasts) or env.ref.safe_from is not None,
                        600, what)
    await env.run(2 * env.params["WINDOW"] + 4)
    seen = [b for b in env.broadcasts if b[0] > start]
    env.log.info("%s mode: %s in cycle %d, broadcasts %s", env.mode, what, start, seen)
    if env.ref.safe_from is not None:
        problems.append(f"{env.mode} mode: {what} escalated in cycle {env.ref.safe_from}")
    return seen


@cocotb.test()
async def test_split_traffic(dut):
    """Traffic and TCM errors in each split mode, with self-tests running and the fenced channel driven at random."""
    problems = []
    env = await make_env(dut, seed=81, program_ops=700, budget=60000, profile="traffic", mode="primary")
    rolled = {}
    for index, mode in enumerate(SPLIT_MODES):
        if index:
            env.set_core_option("program_ops", 700)
            await env.reset(mode=mode)
        env.soc.irq_rate = 0.01
        env.soc.set_backpressure(0.1)
        await env.soc.apb_write(SELFTEST_PERIOD, 5)
        await check_mode(env, problems)
        await env.run(60)
        singles = await tcm_error(env, (5,), problems, "TCM single error")
        doubles = await tcm_error(env, (2, 40), problems, "TCM double error")
        rolled[mode] = bool(singles) and bool(doubles)
        await env.finish(check=False)
        await check_quiet_counts(env, problems)
        env.log.info("%s mode: %d cycles, %d broadcasts, fenced channel checked in %d cycles", mode, env.ref.cycles,
                     len(env.broadcasts), env.fence.cycles)
        env.soc.irq_rate = 0.0
    cover(env.log, "Split mode, each lead: traffic to the end of the program against the golden run",
          not problems and not env.ref.all_failures())
    cover(env.log, "Split mode, each lead: TCM single and double errors rolled back", all(rolled.values()))
    finish_problems(env, problems)


def calm(env, cycle):
    """No broadcast near, no escalation and the running channels in their program."""
    n = env.params["WINDOW"]
    last = env.broadcasts[-1][0] if env.broadcasts else -100
    return cycle - last > 2 * n + 4 and env.ref.safe_from is None and cycle > 12 \
        and not any(core.done for core in env.running) and env.pri.mode == 0


# The covered-state helpers look for calm cycles in both channels; split mode has only the lead
test_store.calm = calm


async def start_store(dut, seed, mode, ops=300, budget=8000):
    from test_store import csr_script, stop_scrubbers
    env = await make_env(dut, seed=seed, program_ops=ops, budget=budget, profile="noaxi", script=csr_script(ops),
                         mode=mode)
    env.ref.store_strict = True
    await stop_scrubbers(env)
    return env, Store(env)


@cocotb.test()
async def test_split_covered_state(dut):
    """Covered-state singles in the lead roll back with C = 2, doubles escalate with cause 7."""
    from test_store import stop_scrubbers
    problems = []
    env, store = await start_store(dut, 82, "primary")
    for index, mode in enumerate(SPLIT_MODES):
        if index:
            await env.reset(mode=mode)
            await stop_scrubbers(env)
        await env.soc.apb_write(SELFTEST_PERIOD, 7)
        await read_single(env, store, "pri", "rf", "rf_word", 5, problems)
        await read_single(env, store, "pri", "csr", "sparse", 9, problems)
        await tag_single(env, store, "pri", "rf", "tag", 3, problems)
        await check_quiet_counts(env, problems)

        # Escalate on a double in the lead, which the log names by its own channel
        cycle, location, _ = await find_read(env, store, "pri", "rf", "ring")
        store.deposit("pri", "ring", location, [3, env.params["XLEN"] + 1])
        await expect_escalation(env, f"{mode} leading, ring double", cycle + 2, "rf", env.lead, problems)
        env.log.info("%s leading: %d broadcasts, escalation from cycle %s", mode, len(env.broadcasts),
                     env.ref.safe_from)
    cover(env.log, "Split mode, each lead: covered-state singles rolled back and doubles escalated", not problems)
    finish_problems(env, problems)


@cocotb.test()
async def test_split_targets(dut):
    """Targets with the checker leading: egress latency, no error-free stalls, throttle and restore timing."""
    problems = []
    env = await make_env(dut, seed=83, program_ops=900, budget=20000, profile="traffic", mode="checker")
    n = env.params["WINDOW"]
    await env.finish(check=False)
    boundary = env.ref.boundary
    latencies = set(boundary.queues["w"].latencies)
    beats = len(boundary.egress_transfers["w"])
    env.log.info("checker leading, error-free: %d cycles, %d W beats, added latency %s, stall cycles %s, "
                 "core-side readies low %s", env.ref.cycles, beats, sorted(latencies), env.ref.stall_cycles,
                 boundary.core_ready_low)
    if latencies != {n}:
        problems.append(f"egress W latency {sorted(latencies)}, expected exactly {n}")
    if env.broadcasts or env.ref.stall_cycles["pri"]:
        problems.append(f"error-free run: broadcasts {env.broadcasts}, lead stall cycles {env.ref.stall_cycles['pri']}")
    if any(boundary.core_ready_low.values()):
        problems.append(f"core-side AXI ready low with the egress always ready: {boundary.core_ready_low}")
    cover(env.log, "Checker leading: write beats with exactly N added and no error-free stall",
          not problems and beats > 0)

    # Throttle on the test plan's mix, played faster and scaled back
    env.set_core_option("program_ops", 3000)
    env.set_core_option("profile", mix_profile(20))
    await env.reset()
    await env.finish(check=False)
    ref = env.ref
    played = ref.csr_writes["pri"] / max(ref.cycles, 1)
    at_mix = ref.throttle_figure("pri") * mix_write_rate() / played if played else 0.0
    env.log.info("checker leading: %d cycles, %d control-register writes, %d throttled, %.3f%% at the mix "
                 "(target under 1%%)", ref.cycles, ref.csr_writes["pri"], ref.throttle["pri"], 100 * at_mix)
    if at_mix >= 0.01:
        problems.append(f"throttle {100 * at_mix:.3f}% at the mix with the checker leading")

    # Restore in the cycle after the error is registered; the model predicts the broadcast cycle
    env.set_core_option("program_ops", 500)
    env.set_core_option("profile", "traffic")
    await env.reset()
    await env.run(80)
    seen = await tcm_error(env, (11,), problems, "TCM single error")
    reports = [r for r, source, _, _ in env.ref.reports if source.startswith("tcm_")]
    env.log.info("checker leading: TCM report in %s, broadcasts %s", reports, seen)
    if not seen or not reports or seen[0][0] != reports[0] + 1:
        problems.append(f"restore after the TCM report in {reports}: broadcasts {seen}")
    await env.finish(check=False)
    cover(env.log, "Checker leading: throttle under 1% and restore in the cycle after the report", not problems)
    finish_problems(env, problems)


async def split_stress(dut, mode, index):
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1")) * 1000 + 500 + index
    bench = StressBench(dut, build_of(dut), seed, STRESS_CYCLES, STRESS_COVER, mode=mode)
    await bench.start()
    await bench.run()
    env = bench.env
    bench.log.info("split stress, %s leading: %d injections %s, %d broadcasts, %d escalations, fenced channel "
                   "checked in %d cycles", mode, bench.injections, bench.kinds, bench.broadcasts,
                   len(bench.escalations), env.fence.cycles)
    failures = bench.failures() + list(env.fence.failures)
    for text in failures[:12]:
        bench.log.error("split stress: %s", text)
    cover(bench.log, f"Split mode, random stress run with each lead: {mode} leading", not failures and bench.injections > 0)
    assert not failures, f"{len(failures)} failure(s), first: {failures[0]}"


@cocotb.test()
async def test_split_stress_primary(dut):
    """A short random stress run with the primary leading."""
    await split_stress(dut, "primary", 0)


@cocotb.test()
async def test_split_stress_checker(dut):
    """A short random stress run with the checker leading."""
    await split_stress(dut, "checker", 1)


@cocotb.test()
async def test_split_mode_change(dut):
    """A core reset in mid-traffic changes the mode; the mode inputs outside reset change nothing."""
    problems = []
    script = {0: {"kind": "csr_cfg", "csr_addr": 9}, 1: {"kind": "tcm"}, 2: {"kind": "store"}}
    env = await make_env(dut, seed=84, program_ops=400, budget=20000, profile="traffic", script=script)
    await check_mode(env, problems)
    await env.run(150)
    env.log.info("core reset in cycle %d with traffic running, into split mode with the checker leading",
                 env.cycle)
    await env.reset(mode="checker")
    first = env.ref.tracks["pri"].views.get(0)
    if first is None or first.stall or not first.csr_write[0] or not first.csr_wr_ready:
        problems.append("control-register write in cycle 0 after the reset not taken by the lead")
    await env.run(20)
    await check_mode(env, problems)

    # Toggle the mode inputs in running cycles
    for value in range(4):
        env.drive_mode(raw=((0b001, 0b011, 0b111, 0b000)[value], value))
        await env.run(15)
    env.drive_mode(raw=(0, 0))
    await env.run(30)
    await check_mode(env, problems)
    env.drive_mode(env.mode)
    await env.finish(check=False)
    changed = env.mode_history[-1] == "checker" and not problems
    cover(env.log, "Mode changed by a core reset in mid-traffic, inputs outside reset ignored", changed)
    finish_problems(env, problems)


# Scrubber progress with another channel leading
SCRUB_RESET = 256


def scrub_modes(build):
    modes = [NAMED["checker"], Mode(("pri", "chk"), "chk")]
    if build == "large":
        modes += [NAMED["third"], Mode(CHANNELS, "chk"), Mode(CHANNELS, "third")]
    return modes


async def timed_access(env, address, data=None):
    """One APB access with no wait state, as (setup cycle, read data, PSLVERR); a write when data is given."""
    dut = env.dut
    await FallingEdge(dut.i_clk)
    dut.i_apb_paddr.value = address
    dut.i_apb_pwrite.value = int(data is not None)
    if data is not None:
        dut.i_apb_pwdata.value = data
        dut.i_apb_pstrb.value = 0xF
    dut.i_apb_psel.value = 1
    dut.i_apb_penable.value = 0
    await RisingEdge(dut.i_clk)
    setup = env.cycle
    await FallingEdge(dut.i_clk)
    dut.i_apb_penable.value = 1
    await Timer(1, "ps")
    ready, value, error = read_int(dut.o_apb_pready), read_int(dut.o_apb_prdata), read_int(dut.o_apb_pslverr)
    await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_apb_psel.value = 0
    dut.i_apb_penable.value = 0
    dut.i_apb_pwrite.value = 0
    return setup, (value if ready == 1 else None), (error if ready == 1 else None)


class Progress:
    """SCRUB_PROGRESS reads against the scrub rule: sweeps in [31:16] and the next word in [6:0]."""

    def __init__(self, env, problems):
        self.env = env
        self.problems = problems

    async def read(self, what):
        setup, value, error = await timed_access(self.env, SCRUB_PROGRESS)
        if error != 0 or value is None:
            self.problems.append(f"{self.env.mode}: SCRUB_PROGRESS {what} set up in cycle {setup} answered with "
                                 f"PSLVERR {error}, data {value}")
            return setup, None
        if value & 0xFF80 or value & 0x7F >= SCRUB_WORDS:
            self.problems.append(f"{self.env.mode}: SCRUB_PROGRESS {what} set up in cycle {setup} is 0x{value:08x}, "
                                 f"[15:7] must be 0 and the word below {SCRUB_WORDS}")
            return setup, None
        return setup, (value >> 16) * SCRUB_WORDS + (value & 0x7F)

    def expect(self, what, setup, position, expected):
        if position is None:
            return False
        sweeps, word = divmod(expected, SCRUB_WORDS)
        self.env.log.info("%s: SCRUB_PROGRESS %s set up in cycle %d, sweeps %d, word %d (expected %d, %d)",
                          self.env.mode, what, setup, position // SCRUB_WORDS, position % SCRUB_WORDS, sweeps, word)
        if position != expected:
            self.problems.append(f"{self.env.mode}: SCRUB_PROGRESS {what} set up in cycle {setup} gives sweeps "
                                 f"{position // SCRUB_WORDS}, word {position % SCRUB_WORDS}, expected sweeps "
                                 f"{sweeps}, word {word}")
            return False
        return True

    async def write_interval(self, interval):
        setup, _, error = await timed_access(self.env, SCRUB_INTERVAL, interval)
        if error != 0:
            self.problems.append(f"{self.env.mode}: SCRUB_INTERVAL write of {interval} answered with PSLVERR {error}")
        return setup + 1


async def scrub_progress(env, problems):
    """Walk the lead's scrubber from reset, once a cycle through two sweeps, then hold it."""
    progress = Progress(env, problems)
    passed = True

    # Check the walker before and after the first read of cycle 255
    setup, position = await progress.read("after reset")
    if setup >= SCRUB_RESET - 1:
        raise AssertionError(f"first SCRUB_PROGRESS read set up in cycle {setup}, after the first scrub read")
    passed &= progress.expect("after reset", setup, position, 0)
    await env.wait_cycle(SCRUB_RESET + 4)
    setup, position = await progress.read("after the first scrub read")
    passed &= progress.expect("after the first scrub read", setup, position, 1)

    # Step once a cycle from the cycle after the write, with one fixed read latency
    written = await progress.write_interval(1)
    samples = []
    while env.cycle < written + 2 * SCRUB_WORDS + 24:
        samples.append(await progress.read("at interval 1"))
    fits = [latency for latency in (0, 1)
            if all(position == 1 + max(0, setup - 1 - latency - written) for setup, position in samples)]
    env.log.info("%s: interval 1 from cycle %d, %d reads from cycle %d to %d, positions %s ... %s, latencies %s",
                 env.mode, written + 1, len(samples), samples[0][0], samples[-1][0],
                 [position for _, position in samples[:3]], [position for _, position in samples[-3:]], fits)
    if not fits:
        wrong = [(setup, position) for setup, position in samples
                 if position != 1 + max(0, setup - 1 - written)][:4]
        problems.append(f"{env.mode}: SCRUB_PROGRESS at interval 1 written in cycle {written} steps off the "
                        f"walk, reads (setup cycle, position) {wrong}")
        passed = False

    # Hold the walker after the read of the write's own cycle
    held = await progress.write_interval(0)
    await env.run(4)
    expected = 1 + held - written
    setup, position = await progress.read("held")
    passed &= progress.expect("held", setup, position, expected)
    await env.run(SCRUB_RESET + 40)
    setup, position = await progress.read("held later")
    passed &= progress.expect("held later", setup, position, expected)
    return passed and bool(fits) and expected >= 2 * SCRUB_WORDS


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_split_scrub_progress(dut):
    """SCRUB_PROGRESS gives the lead's scrubber with a lead other than the primary, in split, lockstep and, in
    the Large build, voting mode."""
    problems = []
    modes = scrub_modes(build_of(dut))
    env = await make_env(dut, seed=85, program_ops=300, budget=4000, profile="noaxi", mode=modes[0])
    if env.build != "large":
        env.log.info("voting mode and the third channel exist only in the Large build, so the Small build runs the "
                     "checker-leading modes alone")
    reached = {}
    for index, mode in enumerate(modes):
        if index:
            # Start the reset from a rising edge, because one begun in the falling-edge step that ends an APB
            # access can run before the channel loop, which then still sees i_rst_n high and restarts the count
            await RisingEdge(dut.i_clk)
            await env.reset(mode=mode)
        await check_mode(env, problems)
        reached[mode.name] = await scrub_progress(env, problems)
    env.log.info("SCRUB_PROGRESS followed the lead's scrubber: %s", reached)
    cover(env.log, "SCRUB_PROGRESS gives the lead's scrubber with the checker leading in split mode",
          reached.get("checker", False))
    if env.build == "large":
        cover(env.log, "SCRUB_PROGRESS gives the lead's scrubber in voting mode with the checker or the third "
              "channel leading", all(reached[Mode(CHANNELS, lead).name] for lead in ("chk", "third")))
    finish_problems(env, problems)
