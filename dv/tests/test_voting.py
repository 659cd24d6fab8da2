# Voting mode and degradation

import logging
import os

import cocotb
from cocotb.triggers import ReadWrite, RisingEdge

from pmltb.core import MODE_RUN, mix_profile, read_int
from pmltb.cover import cover
from pmltb.env import Injection, make_env
from pmltb.faultclass import STATUS_DEGRADED, STATUS_ROLES
from pmltb.modes import CHANNELS, CODES, Mode, every_mode, sampled
from pmltb.store import SCRUB_INTERVAL, Store, codeword_bit

CONTROL = 0x008
SELFTEST_PERIOD = 0x010
STATUS = 0x014
IRQ_STATUS = 0x018
IRQ_DEGRADE = 1 << 3
LOG_STATUS = 0x020
LOG_INDEX = 0x024
LOG_DATA = (0x028, 0x02C, 0x030, 0x034)
COUNT_BASE = 0x040
VOTING_COUNT_BASE = 0x0B0
ESCALATION_SIGNATURE = 0x0A0
DEGRADATION = 0x0A4
RECORD_PORTS = ("o_escalate_cause", "o_escalate_signature", "o_escalate_suspect", "o_escalate_permanent")
DEGRADE_ENABLE = 1 << 4
SKEWS = {"lead": 0, "mid": 1, "check": 2}
VOTING = {lead: Mode(CHANNELS, lead) for lead in CHANNELS}

# Program points of the scripted faults
FAULT_PC = 60
REGISTER = 6
READ_PC = 48

SMALL = os.environ.get("PML_BUILD") == "small"
if SMALL:
    logging.getLogger("cocotb.tb").info("test_voting: voting mode needs the third channel, which only the Large "
                                        "build has, so every test but test_mode_inputs skips in the Small build")


class Bench:
    """The environment in voting mode, with register access and the problems kept."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.log = env.log
        self.store = Store(env)
        self.problems = []
        self.record_checks = 0
        env.at_cycle_end(self._record_outputs)

    @property
    def ref(self):
        return self.env.ref

    @property
    def classifier(self):
        return self.env.ref.classifier

    def check(self, what, expected, seen):
        if expected == seen:
            return True
        text = f"cycle {self.env.cycle}: {what}: expected {show(expected)}, seen {show(seen)}"
        self.problems.append(text)
        self.log.error("%s", text)
        return False

    def fail(self, what, expected, seen):
        self.check(what, expected, seen)

    def cover(self, point, reached):
        return cover(self.log, point, reached)

    def _record_outputs(self, cycle, sample):
        # The escalation record on its outputs in every cycle
        expected = self.classifier.expected_outputs(cycle)
        seen = tuple(read_int(getattr(self.dut, name)) for name in RECORD_PORTS)
        self.record_checks += 1
        if seen != expected and len(self.problems) < 40:
            self.check(f"escalation record on the outputs in cycle {cycle}", expected, seen)

    # Registers
    async def read(self, address):
        data, error = await self.env.apb_read(address)
        self.check(f"PSLVERR of the read of 0x{address:03x}", 0, error)
        return data or 0

    async def write(self, address, data):
        error = await self.env.soc.apb_write(address, data)
        self.check(f"PSLVERR of the write to 0x{address:03x}", 0, error)

    async def set_selftest(self, period):
        await self.write(SELFTEST_PERIOD, period)
        if hasattr(self.ref, "set_selftest"):
            self.ref.set_selftest(period)

    async def set_degradation(self, enabled):
        limit = self.env.params["RETRY_LIMIT"]
        await self.write(CONTROL, limit | (DEGRADE_ENABLE if enabled else 0))
        self.ref.set_degradation(enabled)

    async def entry(self, index=None):
        """The newest log entry, or the one given, as its four words."""
        if index is None:
            index = ((await self.read(LOG_STATUS)) >> 8) - 1
        await self.write(LOG_INDEX, index % 8)
        return [await self.read(address) for address in LOG_DATA]

    async def entries(self, count):
        head = (await self.read(LOG_STATUS)) >> 8
        return [await self.entry(head - count + i) for i in range(count)]

    async def check_status(self, where):
        """STATUS roles, degradation and record bits and DEGRADATION against the model."""
        status = await self.read(STATUS)
        expected = self.classifier.status_bits()
        self.log.info("%s: STATUS 0x%08x, model 0x%08x (%s)", where, status, expected, self.env.mode)
        self.check(f"{where}: STATUS [26:11] and [2]", hex(expected), hex(status & (STATUS_ROLES | (0xF << 23)
                                                                                     | STATUS_DEGRADED)))
        degradation = getattr(self.ref, "degradation", None)
        self.check(f"{where}: DEGRADATION", hex(degradation.register() if degradation else 0),
                   hex(await self.read(DEGRADATION)))
        return status

    async def check_voting_counts(self, where, first=0):
        names = ("third covered-state singles", "delay-stage parity reports", "degradations", "odd primary",
                 "odd checker", "odd third")
        for index, (low, high) in enumerate(self.ref.counter_voting(first)):
            seen = await self.read(VOTING_COUNT_BASE + 4 * index)
            if not low <= seen <= high:
                self.check(f"{where}: COUNT[{13 + index}] ({names[index]})", f"{low}..{high}", seen)

    def finish(self):
        failures = [str(f) for f in self.ref.all_failures()] + list(self.env.fence.failures)
        for text in failures[:12]:
            self.log.error("model: %s", text)
        problems = self.problems + failures
        assert not problems, f"{len(problems)} problem(s), first: {problems[0]}"


def show(value):
    if isinstance(value, int) and not isinstance(value, bool):
        return f"0x{value:x}" if value > 9 else str(value)
    return str(value)


async def start(dut, seed, lead="pri", **options):
    options.setdefault("program_ops", 500)
    options.setdefault("budget", 20000)
    env = await make_env(dut, seed=seed, mode=VOTING[lead], **options)
    bench = Bench(env)
    await bench.write(SCRUB_INTERVAL, 0)
    return env, bench


async def restart(bench, mode, **options):
    env = bench.env
    for name, value in options.items():
        env.set_core_option(name, value)
    await RisingEdge(env.dut.i_clk)
    await env.reset(mode=mode)
    await bench.write(SCRUB_INTERVAL, 0)


def channel_of_role(env, role):
    return getattr(env.roles, role)


async def calm(env, quiet=None, ended=False):
    """Wait for a cycle start with no broadcast near and every running channel in its program.

    A channel that has left its program never runs it again, so the wait gives up then: with ended set it
    returns None, and otherwise it fails.
    """
    n = env.params["WINDOW"]
    quiet = quiet or 2 * n + 4
    for _ in range(env.budget):
        await RisingEdge(env.dut.i_clk)
        await ReadWrite()
        cycle = env.cycle + 1
        last = env.broadcasts[-1][0] if env.broadcasts else -100
        if any(core.done for core in env.running) or env.ref.safe_from is not None:
            if ended:
                return None
            raise AssertionError(f"cycle {cycle}: the program or the run ended before a calm cycle")
        if cycle - last > quiet and cycle > 12 and all(core.mode == MODE_RUN for core in env.running):
            return cycle
    raise AssertionError("no calm cycle within the budget")


async def rollback_once(bench, what, injection, odd=None):
    """Wait past the expected broadcast and check it, one broadcast and the odd channel in its log entry."""
    env = bench.env
    await env.expect(injection, slack=2)
    bench.log.info("%s: %s", what, injection.row())
    bench.check(f"{what}: broadcasts", [(injection.broadcast, injection.distance)], injection.seen)
    if odd is not None and injection.seen:
        low = (await bench.entry())[0]
        options = bench.ref.odd_options.get(injection.broadcast - 1, {CODES[odd]})
        if (low >> 3) & 3 not in options:
            bench.check(f"{what}: log entry [4:3] odd channel", sorted(options), (low >> 3) & 3)
    await env.quiet()
    return injection.ok


# Covered-state reads of one physical channel
async def find_read(env, channel, structure="rf_word", limit=600, ended=False):
    """A calm cycle in which the channel reads a word of the structure, or None if ended and none is found."""
    core = env.cores[channel]
    for _ in range(limit):
        cycle = await calm(env, env.params["WINDOW"] + 6, ended)
        if cycle is None:
            return None
        addresses, _ = core.model.read_addresses(core.layout.unpack(core.state))
        for address in addresses:
            where = env.ref.store_location(channel, "rf", address, cycle)
            if where is not None and where[0] == structure:
                return cycle, where[1], address
    if ended:
        return None
    raise AssertionError(f"no {channel} read of a {structure} within {limit} cycles")


def register_script(ops, register=REGISTER, first=20):
    """Write one register early, then read it in every operation."""
    script = {first: {"kind": "alu", "dest0": register, "dest1": None}}
    for pc in range(first + 1, ops):
        script[pc] = {"kind": "alu", "dest0": 9, "dest1": None, "srcs": [register] * 4, "csr_src": 0}
    return script


def single_read_script(ops, register=REGISTER, first=20, read=READ_PC):
    """Write one register early and read it in one operation only.

    A double found by the read of the report cycle itself is found again in the broadcast cycle, where it
    escalates at once, so a word that degrades must not be read in two cycles in a row.
    """
    script = {first: {"kind": "alu", "dest0": register, "dest1": None}}
    for pc in range(first + 1, ops):
        sources = [register] * 4 if pc == read else [0] * 4
        script[pc] = {"kind": "alu", "dest0": 9, "dest1": None, "srcs": sources, "csr_src": 0}
    return script


def alu_script(ops, points):
    script = {}
    for pc in points:
        script[pc] = {"kind": "alu"}
    return script


async def wait_degradation(bench, limit=1500):
    env = bench.env
    await env.run_until(lambda: env.ref.degradation is not None or env.ref.safe_from is not None, limit,
                        "a degradation or an escalation")
    await env.run(4)
    return env.ref.degradation


async def check_degradation(bench, what, channel, cause):
    """The model's degradation fences the expected channel, with its record in the registers and the log."""
    env = bench.env
    degradation = env.ref.degradation
    bench.log.info("%s: %s", what, degradation or f"no degradation, safe state from {env.ref.safe_from}")
    if not bench.check(f"{what}: fenced channel and replaced cause", (channel, cause),
                       (degradation.channel, degradation.cause) if degradation else None):
        return False
    escalated = not bench.check(f"{what}: no escalation", None, env.ref.safe_from)
    await env.run(4)
    await bench.check_status(what)
    bench.check(f"{what}: IRQ_STATUS [3]", IRQ_DEGRADE, (await bench.read(IRQ_STATUS)) & IRQ_DEGRADE)

    # The fence writes its own log entry in k + 1, or shares the entry of a broadcast in k + 1
    head = (await bench.read(LOG_STATUS)) >> 8
    for back in range(1, 4):
        words = await bench.entry(head - back)
        if (words[0] >> 2) & 1:
            bench.check(f"{what}: LOG_DATA3 of the fence entry", hex(degradation.register()), hex(words[3]))
            bench.check(f"{what}: cycle stamp of the fence entry", degradation.cycle, words[2])
            break
    else:
        bench.check(f"{what}: a log entry with [2] set among the newest three", True, False)
    bench.check(f"{what}: the degraded channel fenced in the environment", True, channel in env.fence.prefixes)

    # A block that escalated never reaches the end of the program
    return not escalated


# Voting traffic
@cocotb.test(skip=SMALL)
async def test_voting_traffic(dut):
    """Traffic in voting mode with each lead, self-tests running, against the golden run."""
    env, bench = await start(dut, seed=201, program_ops=700, budget=60000, profile="traffic")
    for index, lead in enumerate(CHANNELS):
        if index:
            await restart(bench, VOTING[lead], program_ops=700)
        await bench.set_selftest(5)
        env.soc.irq_rate = 0.01
        env.soc.set_backpressure(0.1)
        await bench.check_status(f"{env.mode} at the start")
        await env.run(80)
        injection = env.inject("pri", "state")
        await rollback_once(bench, f"{env.mode}: lead state flip", injection)
        await env.finish(check=False)
        counts = [await bench.read(COUNT_BASE + 4 * i) for i in (0, 1, 7, 8)]
        bench.log.info("%s: %d cycles, %d broadcasts, COUNT[0], [1], [7], [8] = %s", env.mode, env.ref.cycles,
                       len(env.broadcasts), counts)
        bench.check(f"{env.mode}: latent faults COUNT[7]", 0, counts[2])
        bench.check(f"{env.mode}: self-tests ran", True, counts[3] > 0)
        await bench.check_voting_counts(env.mode)
        env.soc.irq_rate = 0.0
        bench.cover(f"Voting traffic with self-tests to the end of the program, each lead: {env.mode}",
                    not bench.problems and not env.ref.all_failures())
    bench.finish()


# One upset in each channel in each role
async def upset_case(bench, role, kind):
    env = bench.env
    channel = channel_of_role(env, role)
    what = f"{env.mode}: {kind} upset in the {role} channel ({channel})"
    if kind == "covered":
        cycle, location, address = await find_read(env, channel)
        bench.store.deposit(channel, "rf_word", location, [codeword_bit("rf_word", env.params, "data", 3)])
        skew = SKEWS[role]
        injection = Injection(channel, "covered", "rf_word", 3, cycle, cycle + 2, 2 + skew)
        await rollback_once(bench, what + f", x{address} read in {cycle}", injection)
        return
    await calm(env)
    injection = env.inject(role if role != "lead" else "pri", kind, "rf_write" if kind == "output" else None)
    await rollback_once(bench, what, injection, odd=channel)


@cocotb.test(skip=SMALL)
async def test_single_upsets(dut):
    """One upset in the state, the outputs and the covered state of each channel in each role, rolled back once
    with the right odd channel."""
    env, bench = await start(dut, seed=202, program_ops=900, budget=40000, profile="noaxi",
                             script=register_script(900, first=12))
    for index, lead in enumerate(CHANNELS):
        if index:
            await restart(bench, VOTING[lead], program_ops=900)
        before = len(bench.problems)
        for role in ("lead", "mid", "check"):
            for kind in ("state", "output", "covered"):
                await upset_case(bench, role, kind)
        await bench.check_voting_counts(env.mode)
        bench.cover(f"Single upsets in every role rolled back once with the odd channel: {env.mode}",
                    len(bench.problems) == before and not env.ref.all_failures())
    bench.finish()


@cocotb.test(skip=SMALL)
async def test_three_differ(dut):
    """All three channels differ in one group: one rollback that names no channel."""
    env, bench = await start(dut, seed=203, program_ops=400, profile="noaxi")
    cycle = await calm(env)
    bits = [env.rng.randrange(env.params["STATE_W"]) for _ in range(3)]
    while len(set(bits)) < 3:
        bits = [env.rng.randrange(env.params["STATE_W"]) for _ in range(3)]

    # Flip the lead's state of cycle c, the mid's one cycle and the check's two cycles later
    env.pri.inject_state_flip(bits[0])
    await RisingEdge(dut.i_clk)
    await ReadWrite()
    env.mid.inject_state_flip(bits[1])
    await RisingEdge(dut.i_clk)
    await ReadWrite()
    env.chk.inject_state_flip(bits[2])
    injection = Injection("all", "state", "state", bits[0], cycle, cycle + 3, 4)
    await rollback_once(bench, "state of one lead cycle flipped in every channel", injection, odd=None)
    low = (await bench.entry())[0]
    bench.check("log entry [4:3] with three channels differing", 0, (low >> 3) & 3)
    await env.finish(check=False)
    bench.cover("Three channels differing in one group: one rollback naming no channel", not bench.problems)
    bench.finish()


# Permanent faults that degrade
class StuckOutput:
    """A core output bit that every execution of one program point gets wrong."""

    def __init__(self, env, channel, pc):
        self.env = env
        self.channel = channel
        self.pc = pc

    def start(self):
        self.env.cores[self.channel].inject_persistent(self.pc, 7)

    def stop(self):
        self.env.cores[self.channel].pc_faults.pop(self.pc, None)


async def stuck_word(bench, channel):
    from test_permanent import Stuck
    env = bench.env
    for _ in range(600):
        await RisingEdge(env.dut.i_clk)
        where = env.ref.store_location(channel, "rf", REGISTER, env.cycle + 1)
        if env.cores[channel].pc > 30 and where == ("rf_word", REGISTER):
            break
    stuck = Stuck(bench, channel, "rf_word", REGISTER, codeword_bit("rf_word", env.params, "data", 5))
    return stuck, cocotb.start_soon(stuck.run())




# Modes through reset
@cocotb.test(skip=SMALL, timeout_time=4000, timeout_unit="us")
async def test_every_mode(dut):
    """Every running set and lead through reset, with traffic, a rollback and the fenced channels driven."""
    env, bench = await start(dut, seed=209, program_ops=260, budget=60000, profile="traffic")
    for index, mode in enumerate(every_mode("large")):
        if index:
            await restart(bench, mode, program_ops=260)
        await bench.check_status(mode.name)
        if not mode.split:
            await calm(env)
            injection = env.inject("pri", "state")
            await rollback_once(bench, f"{mode.name}: lead state flip", injection)
        fenced = env.fence.cycles
        await env.finish(check=False)
        bench.cover(f"Every running set and lead through reset: {mode.name}",
                    not bench.problems and not env.ref.all_failures() and (mode.voting or env.fence.cycles > fenced))
    bench.finish()


@cocotb.test()
async def test_mode_inputs(dut):
    """The sampled mode inputs: a missing channel dropped, the default, and inputs changed outside reset."""
    env = await make_env(dut, seed=210, program_ops=200, budget=40000, profile="traffic")
    bench = Bench(env)
    cases = [(0, 0), (0b111, 3), (0b100, 2), (0b110, 1), (0b011, 2), (0b101, 0), (0b111, 2)]
    for run, lead in cases:
        await RisingEdge(dut.i_clk)
        await env.reset(raw=(run, lead))
        expected = sampled(run, lead, env.build)
        status = await bench.read(STATUS)
        bench.log.info("i_mode_run %03b, i_mode_lead %d: %s, STATUS 0x%08x", run, lead, expected.name, status)
        bench.check(f"STATUS roles for i_mode_run {run:03b} and i_mode_lead {lead}", hex(expected.status(env.build)),
                    hex(status & STATUS_ROLES))

        # Change the inputs in running cycles, which must change nothing
        for value in range(6):
            env.drive_mode(raw=((value * 3) & 7, value & 3))
            await env.run(7)
        env.drive_mode(raw=(run, lead))
        status = await bench.read(STATUS)
        bench.check("STATUS roles after the inputs changed outside reset", hex(expected.status(env.build)),
                    hex(status & STATUS_ROLES))
        await env.finish(check=False)
    bench.cover(f"Mode inputs sampled in reset and ignored outside it, {env.build} build", not bench.problems)
    bench.finish()


# Random stress
class VotingStress:
    """Seeded random upsets in every channel and role, spaced so that no rollback is a retry."""

    def __init__(self, bench, seed, cycles):
        import random
        self.bench = bench
        self.env = bench.env
        self.rng = random.Random(seed)
        self.cycles = cycles
        self.injections = {}

    async def run(self):
        env = self.env
        n = env.params["WINDOW"]
        end = env.cycle + self.cycles
        while env.cycle < end and env.ref.safe_from is None and not all(c.done for c in env.running):
            if await calm(env, 2 * n + self.rng.randint(2, 20), ended=True) is None:
                break
            kind = self.rng.choice(("state", "output", "tcm", "covered"))
            role = self.rng.choice(("lead", "mid", "check") if env.roles.voting else ("lead", "check"))
            if kind == "tcm":
                env.soc.inject_flip(bits=tuple(self.rng.sample(range(72), self.rng.choice((1, 1, 2)))))
            elif kind == "covered":
                channel = channel_of_role(env, role)
                found = await find_read(env, channel, limit=40, ended=True)
                if found is None:
                    continue
                cycle, location, _ = found
                bit = codeword_bit("rf_word", env.params, "data", self.rng.randrange(env.params["XLEN"]))
                self.bench.store.deposit(channel, "rf_word", location, [bit])
            else:
                role_name = {"lead": "pri", "mid": "mid", "check": "chk"}[role]
                env.inject(role_name, kind, self.rng.choice(("rf_write", "csr_write", "axi", "tcm")))
            key = f"{kind} {role}"
            self.injections[key] = self.injections.get(key, 0) + 1


async def voting_stress(dut, seed, cycles, ops):
    env, bench = await start(dut, seed=seed, program_ops=ops, budget=cycles * 4 + 20000, profile=mix_profile(20))
    await bench.set_selftest(7)
    env.soc.set_backpressure(0.1)
    env.soc.irq_rate = 0.01
    stress = VotingStress(bench, seed, cycles)
    await stress.run()
    bench.log.info("voting stress, seed %d: %d cycles, injections %s, %d broadcasts, escalation %s", seed, env.cycle,
                   stress.injections, len(env.broadcasts), env.ref.safe_from)
    bench.check("no escalation under spaced single upsets", None, env.ref.safe_from)
    if env.ref.safe_from is None:
        await env.finish(check=False)
    bench.cover("Voting stress with upsets in every role", sum(stress.injections.values()) > 5 and not bench.problems)
    bench.finish()


@cocotb.test(skip=SMALL)
async def test_voting_stress_1(dut):
    """A short random stress run in voting mode, fixed seed."""
    await voting_stress(dut, 1219, 2500, 900)


@cocotb.test(skip=SMALL)
async def test_voting_stress_2(dut):
    """A second short random stress run in voting mode, fixed seed."""
    await voting_stress(dut, 1220, 2500, 900)


# The long campaign runs outside CI when PML_VOTING_CAMPAIGN gives its cycle count
CAMPAIGN = int(os.environ.get("PML_VOTING_CAMPAIGN", "0"))


@cocotb.test(skip=SMALL or not CAMPAIGN)
async def test_voting_campaign(dut):
    """The long random campaign in voting mode, seeded from the run's seed."""
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1")) * 7919
    await voting_stress(dut, seed, CAMPAIGN, max(900, CAMPAIGN // 3))
