# Voting mode and degradation

import logging
import os

import cocotb
from cocotb.triggers import ReadWrite, RisingEdge

from pmltb.core import MODE_RUN, mix_profile, read_int
from pmltb.cover import cover
from pmltb.env import Injection, make_env
from pmltb.faultclass import CAUSES, GROUP_INDEX, STATUS_DEGRADED, STATUS_ROLES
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
ODD_PC = 40
ODD_OPS = 200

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


# The odd channel in the comparator signature
class RepeatedUpset:
    """One channel's output or state wrong at every arrival at a program point, with the cycles it went wrong."""

    def __init__(self, env, channel, kind, pc):
        self.env = env
        self.channel = channel
        self.kind = kind
        self.pc = pc
        self.bit = env.cores[channel].layout.trace_offset + 3
        self.cycles = []
        self.active = False
        self.skew = None
        env.at_cycle_end(self._step)

    def start(self):
        self.active = True
        self.skew = self.env.roles.skew(self.channel)
        if self.kind == "output":
            self.env.cores[self.channel].inject_persistent(self.pc, 7)

    def stop(self):
        self.active = False
        self.env.cores[self.channel].pc_faults.pop(self.pc, None)

    def _step(self, cycle, sample):
        core = self.env.cores[self.channel]
        view = core.view
        if not self.active or view is None or view.cycle != cycle:
            return

        # The output goes wrong in the cycle that executes the point, the state in the cycle that arrives at it
        if self.kind == "output":
            if view.pc == self.pc and not view.stall and core.mode == MODE_RUN:
                self.cycles.append(cycle)
        elif view.pc != self.pc and core.pc == self.pc and core.mode == MODE_RUN:
            core.inject_state_flip(self.bit)
            self.cycles.append(cycle + 1)

    def first_broadcast(self):
        """The broadcast that the first wrong cycle gives, by the comparator's timing."""
        if not self.cycles:
            return None
        return self.cycles[0] - self.skew + (3 if self.kind == "state" else 4)


def signature_fields(signature):
    """Detector, odd channel, groups and the bits that a comparator signature leaves zero."""
    return {"detector": (signature >> 21) & 7, "odd": (signature >> 8) & 3, "groups": signature & 0xFF,
            "zero": (signature >> 10) & 0x7FF}


def check_odd_signature(bench, what, signature, channel, kind):
    fields = signature_fields(signature)
    group = 1 << (0 if kind == "state" else GROUP_INDEX["rf_write"])
    bench.log.info("%s: signature 0x%06x, detector %d, odd channel %d, groups 0x%02x", what, signature,
                   fields["detector"], fields["odd"], fields["groups"])
    bench.check(f"{what}: signature [23:21] comparator, [20:10] zero and [9:8] the odd channel",
                (1, 0, CODES[channel]), (fields["detector"], fields["zero"], fields["odd"]))
    bench.check(f"{what}: signature [7:0] with the group of the upset", group, fields["groups"] & group)


async def first_rollback_entry(bench, what, upset):
    """The first broadcast of the run in its cycle with C = 4, and its log entry naming the odd channel."""
    env = bench.env
    expected = upset.first_broadcast()
    first = next(((k, c) for k, c in env.broadcasts if expected is not None and k >= upset.cycles[0]), None)
    bench.check(f"{what}: first broadcast", (expected, 4), first)
    if first is None:
        return

    # Every broadcast since reset wrote one entry, so the first broadcast's entry is found by its index
    words = await bench.entry(env.broadcasts.index(first))
    low = words[0]
    bench.check(f"{what}: log entry of the first broadcast, [95:64] stamp, [4:3] odd channel and a comparator "
                f"report in [20:19]", (first[0], CODES[upset.channel], True),
                (words[2], (low >> 3) & 3, (low >> 19) & 3 != 0))


async def odd_channel_case(bench, role, kind, degrade):
    env = bench.env
    channel = channel_of_role(env, role)
    what = f"{env.mode}: {kind} wrong at every replay in the {role} channel ({channel})"
    upset = RepeatedUpset(env, channel, kind, ODD_PC)
    bench.check(f"{what}: armed ahead of the program point", True, env.cores[channel].pc < ODD_PC)
    upset.start()
    if degrade:
        degradation = await wait_degradation(bench, 600)
        upset.stop()
        await first_rollback_entry(bench, what, upset)
        if not await check_degradation(bench, what, channel, CAUSES["retry"]):
            return False
        outputs = read_int(env.dut.o_degrade_signature)
        bench.check(f"{what}: o_degrade_signature against DEGRADATION", await bench.read(DEGRADATION) & 0xFFFFFF,
                    outputs)
        check_odd_signature(bench, f"{what}, degradation record", outputs, channel, kind)
        return degradation is not None

    # With degradation disabled the retry limit escalates with the odd channel as the suspect
    await env.run_until(lambda: env.ref.safe_from is not None or env.ref.degradation is not None, 600,
                        "the escalation")
    await env.run(8)
    upset.stop()
    await first_rollback_entry(bench, what, upset)
    record = bench.classifier.record
    bench.log.info("%s: %s", what, record)
    bench.check(f"{what}: no degradation", None, env.ref.degradation)
    code = CODES[channel]
    signature = read_int(env.dut.o_escalate_signature)
    bench.check(f"{what}: o_escalate_cause, o_escalate_suspect and o_escalate_permanent", (CAUSES["retry"], code, 1),
                tuple(read_int(getattr(env.dut, name)) for name in ("o_escalate_cause", "o_escalate_suspect",
                                                                    "o_escalate_permanent")))
    bench.check(f"{what}: ESCALATION_SIGNATURE against o_escalate_signature", signature,
                await bench.read(ESCALATION_SIGNATURE))
    bench.check(f"{what}: signature against the model", hex(record.signature) if record else None, hex(signature))
    check_odd_signature(bench, f"{what}, escalation record", signature, channel, kind)
    await bench.check_status(what)

    # The escalation's entry holds the evidence of its report cycle
    words = await bench.entry()
    low = words[0]
    bench.check(f"{what}: escalation log entry [31:29] cause, [28], [11] permanent, [10:8] suspect, [4:3] odd",
                (CAUSES["retry"], 1, 1, code, code),
                ((low >> 29) & 7, (low >> 28) & 1, (low >> 11) & 1, (low >> 8) & 7, (low >> 3) & 3))
    bench.check(f"{what}: LOG_DATA3 of the escalation entry", hex(signature), hex(words[3] & 0xFFFFFF))
    return record is not None and record.suspect == code


@cocotb.test(skip=SMALL, timeout_time=3000, timeout_unit="us")
async def test_odd_channel_signature(dut):
    """A state or output upset repeated at every replay in each channel in each role: the first rollback's log
    entry, the degradation record's signature and, with degradation disabled, the escalation record name the odd
    channel."""
    script = alu_script(ODD_OPS, [ODD_PC])
    env, bench = await start(dut, seed=221, program_ops=ODD_OPS, budget=40000, profile="noaxi", script=script)
    first = True
    for lead in CHANNELS:
        for role in ("lead", "mid", "check"):
            for kind in ("state", "output"):
                if not first:
                    await restart(bench, VOTING[lead], script=script)
                first = False
                reached = await odd_channel_case(bench, role, kind, degrade=True)
                bench.cover(f"Degradation signature naming the odd channel, each kind in each channel and role: "
                            f"{VOTING[lead].name}, {kind}, {role}", reached)

    # Each channel in each role once with degradation disabled, the kinds taken in turn
    for index, (lead, role) in enumerate((lead, role) for lead in CHANNELS for role in ("lead", "mid", "check")):
        kind = ("state", "output")[index % 2]
        await restart(bench, VOTING[lead], script=script)
        await bench.set_degradation(False)
        reached = await odd_channel_case(bench, role, kind, degrade=False)
        bench.cover(f"Escalation signature and suspect naming the odd channel, each channel in each role: "
                    f"{env.mode}, {kind}, {role}", reached)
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
    for mode in every_mode("large"):
        # Reset into every mode, the first included, because the bench starts in voting mode
        await restart(bench, mode, program_ops=260)
        status = await bench.check_status(mode.name)
        bench.check(f"{mode.name}: STATUS roles against the mode", hex(mode.status("large")),
                    hex(status & STATUS_ROLES))
        if not mode.split:
            await calm(env)
            injection = env.inject("pri", "state")
            await rollback_once(bench, f"{mode.name}: lead state flip", injection)
        fenced = env.fence.cycles
        await env.finish(check=False)
        bench.cover(f"Every running set and lead through reset: {mode.name}",
                    not bench.problems and not env.ref.all_failures() and env.roles == mode
                    and (mode.voting or env.fence.cycles > fenced))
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
        self.history = []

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
            self.history.append((env.cycle + 1, kind, role, channel_of_role(env, role)))
            key = f"{kind} {role}"
            self.injections[key] = self.injections.get(key, 0) + 1
            await self.settle(kind)

    async def settle(self, kind):
        """Wait until the upset has had its broadcast, so that the next calm cycle is counted from it.

        A TCM flip waits for the next TCM read, and a covered-state single is reported a cycle after its read,
        so without the wait a second upset can land in the first one's broadcast cycle or window.
        """
        env = self.env
        for _ in range(400 if kind == "tcm" else 0):
            if not env.soc.tcm.flips or env.ref.safe_from is not None or all(c.done for c in env.running):
                break
            await env.run(1)
        await env.run(env.params["WINDOW"] + 4)


def stress_trace(bench, stress, depth=8):
    """Log the last injections, broadcasts and model reports before a failure."""
    env = bench.env
    last = env.cycle
    bench.log.info("last injections (cycle, kind, role, channel): %s", stress.history[-depth:])
    bench.log.info("last broadcasts (k, C): %s", env.broadcasts[-depth:])
    reports = [(r, source, named) for r, source, named, _ in env.ref.reports if r > last - 40]
    bench.log.info("model reports of the last 40 cycles (cycle, source, named cycle): %s", reports)


async def voting_stress(dut, seed, cycles, ops):
    env, bench = await start(dut, seed=seed, program_ops=ops, budget=cycles * 4 + 20000, profile=mix_profile(20))
    await bench.set_selftest(7)
    env.soc.set_backpressure(0.1)
    env.soc.irq_rate = 0.01
    stress = VotingStress(bench, seed, cycles)
    bench.log.info("voting stress, seed %d: up to %d cycles of a %d-operation program", seed, cycles, ops)
    await stress.run()
    ended = "an escalation" if env.ref.safe_from is not None else \
        "the end of the program" if any(c.done for c in env.running) else "the cycle count"
    bench.log.info("voting stress, seed %d: %d cycles, stopped by %s, injections %s, %d broadcasts, escalation %s", seed,
                   env.cycle, ended, stress.injections, len(env.broadcasts), env.ref.safe_from)
    bench.check("no escalation under spaced single upsets", None, env.ref.safe_from)
    if bench.problems or env.ref.all_failures():
        stress_trace(bench, stress)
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


# Cycles of the long campaign, which runs outside CI only when VOTING_STRESS_CYCLES gives them
CAMPAIGN_CYCLES = int(os.environ.get("VOTING_STRESS_CYCLES", "0"))


def campaign_seed():
    """VOTING_STRESS_SEED, or a seed drawn from the job's seed."""
    if os.environ.get("VOTING_STRESS_SEED"):
        return int(os.environ["VOTING_STRESS_SEED"])
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1")) * 1000 + 700


@cocotb.test(skip=SMALL or not CAMPAIGN_CYCLES)
async def test_voting_campaign(dut):
    """The long random campaign in voting mode, its cycle count and seed from the environment."""
    await voting_stress(dut, campaign_seed(), CAMPAIGN_CYCLES, CAMPAIGN_CYCLES)
