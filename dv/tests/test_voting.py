# Voting mode and degradation

import logging
import os

import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, ReadWrite, RisingEdge, Timer

from pmltb.core import MODE_RUN, mix_profile, mix_write_rate, read_int
from pmltb.cover import cover
from pmltb.env import Injection, make_env
from pmltb.faultclass import CAUSES, STATUS_DEGRADED, STATUS_ROLES, SUSPECT_NONE, detector_of
from pmltb.held import flip, handle_at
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

# Skew-line fields of the Large build that parity covers, for the stage tests
AWREADY_BIT = 409
AWREADY_PORT = "axi_awready"

# Program points of the scripted faults
FAULT_PC = 60
SECOND_FAULT_PC = 400
TARGET_FAULT_PC = 300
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
    bench.check(f"{what}: no escalation", None, env.ref.safe_from)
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
    return True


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


async def degrade_case(bench, kind, role, second=False):
    """A permanent fault of one kind in one role, ending in a degradation that fences that channel."""
    from test_permanent import RestoreForce
    env = bench.env
    channel = channel_of_role(env, role)
    what = f"{kind} stuck in the {role} channel ({channel})"
    stopper = None
    if kind == "output":
        fault = StuckOutput(env, channel, FAULT_PC)
        fault.start()
        stopper = fault.stop
    elif kind == "word":
        stuck, task = await stuck_word(bench, channel)
        stopper = stuck.stop
    else:
        await env.run(60)
        force = RestoreForce(bench, channel, 333)
        task = cocotb.start_soon(force.run())
        stopper = force.stop
        for _ in range(4):
            await calm(env, env.params["WINDOW"] + 4)
            await env.expect(env.inject("pri", "output", "rf_write"), slack=env.params["WINDOW"])
            if env.ref.degradation is not None or env.ref.safe_from is not None:
                break
    degradation = await wait_degradation(bench)
    stopper()

    # The restore check of one channel alone counts as a double in its state
    cause = CAUSES["stored"] if kind == "restore" else CAUSES["retry"]
    ok = await check_degradation(bench, what, channel, cause)
    bench.cover(f"Degradation fencing the faulty channel, for a stuck core output, covered-state word and restore "
                f"path in each role: {kind}, {role}", ok and degradation is not None)
    if not ok:
        return False

    # Traffic carries on in lockstep of the two channels left
    if second:
        survivor = env.pri
        survivor.inject_persistent(SECOND_FAULT_PC, 11)
        await env.run_until(lambda: env.ref.safe_from is not None, 3000, "the escalation of the second fault")
        await env.run(8)
        record = env.ref.classifier.record
        bench.log.info("%s, then a second stuck output in %s: %s", what, survivor.prefix, record)
        bench.check("second permanent fault: cause and permanent mark", (CAUSES["retry"], 1),
                    (record.cause, record.permanent) if record else None)
        await bench.check_status("after the second permanent fault")
        words = await bench.entry()
        bench.check("LOG_DATA3 of the escalation after the degradation", hex(record.signature if record else 0),
                    hex(words[3]))
        bench.cover("Second permanent fault after a degradation escalates with its record",
                    record is not None and record.permanent == 1)
        survivor.pc_faults.pop(SECOND_FAULT_PC, None)
        return True
    await env.finish(check=False)
    await bench.check_status(f"{what}: end of the program")
    return True


@cocotb.test(skip=SMALL, timeout_time=4000, timeout_unit="us")
async def test_permanent_faults_degrade(dut):
    """A stuck core output, covered-state word and restore path in the lead, the mid and the check each fence that
    channel, traffic goes on, and a second permanent fault escalates with its record."""
    ops = 700
    env, bench = await start(dut, seed=204, program_ops=ops, budget=120000, profile="noaxi",
                             script=register_script(ops))
    first = True
    for kind in ("output", "word", "restore"):
        for role in ("lead", "mid", "check"):
            if not first:
                await restart(bench, VOTING["pri"], script=register_script(ops))
            first = False
            await degrade_case(bench, kind, role, second=(role == "check"))
    bench.finish()


@cocotb.test(skip=SMALL)
async def test_double_degrades(dut):
    """An uncorrectable covered-state double in each role fences that channel with cause 7."""
    ops = 500
    env, bench = await start(dut, seed=205, program_ops=ops, profile="noaxi", script=single_read_script(ops))
    for index, role in enumerate(("lead", "mid", "check")):
        if index:
            await restart(bench, VOTING["pri"], script=single_read_script(ops))
        channel = channel_of_role(env, role)
        cycle, location, address = await find_read(env, channel)
        bits = [codeword_bit("rf_word", env.params, "data", 2), codeword_bit("rf_word", env.params, "data", 9)]
        bench.store.deposit(channel, "rf_word", location, bits)
        await wait_degradation(bench, 200)
        ok = await check_degradation(bench, f"double in the {role} channel ({channel}) x{address}", channel,
                                     CAUSES["stored"])
        if ok:
            await env.finish(check=False)
        bench.cover(f"Covered-state double degrading each role: {role}", ok)
    bench.finish()


@cocotb.test(skip=SMALL)
async def test_degradation_in_flight(dut):
    """A degradation with a write burst on the egress, a re-delivery pending, a TCM correction entry live and a
    coprocessor cut in flight."""
    from test_links import Bench as LinkBench
    ops = 900
    env, bench = await start(dut, seed=206, program_ops=ops, budget=40000, profile="traffic",
                             script=alu_script(ops, [FAULT_PC]))
    links = LinkBench(env, 206, cop={"latency": 3, "depth": 8}, hub={"total": None, "rate": 0.3, "ready": 0.8})
    links.port.start()
    links.hub.start()
    env.soc.set_backpressure(w=0.3, r=0.2)
    env.soc.irq_rate = 0.02
    seen = {}

    def on_deferral(cycle, sample):
        # Arm the in-flight conditions once the degrading broadcast is decided
        if cycle + 1 in env.ref.deferrals and "armed" not in seen:
            seen["armed"] = cycle + 1
            boundary = env.ref.boundary
            seen["burst"] = sample.get("o_m_axi_wvalid") == 1 or boundary.w_beats_in_burst > 0
            seen["redelivery"] = any(log.pointer < len(log.entries) for log in boundary.logs.values())
            seen["tcm entry"] = any(entry.broadcast >= 0 for entry in boundary.tcm_entries)
            seen["cut"] = any(read_int(handle_at(dut, f"g_link[{p}].u_xdom.o_cut_wait")) == 1
                              for p in range(env.params["COP_PORTS"]))

    # Flip a TCM word after the run's second broadcast, so that its correction entry is live at the fence
    def tcm_in_run(cycle, distance):
        if len(env.broadcasts) == 2 and "tcm" not in seen:
            seen["tcm"] = cycle
            env.soc.inject_flip(bits=(7,))

    env.at_cycle_end(on_deferral)
    env.on_rollback(tcm_in_run)
    fault = StuckOutput(env, "chk", FAULT_PC)
    fault.start()
    await wait_degradation(bench)
    fault.stop()
    ok = await check_degradation(bench, "mid fenced with traffic in flight", "chk", CAUSES["retry"])
    links.hub.total = [links.hub.state[p]["sent"] for p in range(links.ports)]
    await env.finish(check=False)
    bench.log.info("degradation with in-flight traffic: %s", seen)
    for name in ("burst", "redelivery", "tcm entry", "cut"):
        bench.cover(f"Degradation with {name} in flight", ok and seen.get(name))
    bench.finish()


@cocotb.test(skip=SMALL)
async def test_degradation_disabled(dut):
    """With CONTROL [4] clear, a permanent fault in voting mode escalates as in lockstep."""
    ops = 500
    env, bench = await start(dut, seed=207, program_ops=ops, profile="noaxi", script=alu_script(ops, [FAULT_PC]))
    await bench.set_degradation(False)
    fault = StuckOutput(env, "third", FAULT_PC)
    fault.start()
    await env.run_until(lambda: env.ref.safe_from is not None or env.ref.degradation is not None, 1500,
                        "the escalation")
    await env.run(8)
    record = env.ref.classifier.record
    bench.log.info("degradation disabled: %s", record)
    bench.check("no degradation", None, env.ref.degradation)
    bench.check("escalation cause and permanent mark", (CAUSES["retry"], 1),
                (record.cause, record.permanent) if record else None)
    await bench.check_status("degradation disabled")
    bench.cover("Degradation disabled: a permanent fault escalates", record is not None and env.ref.degradation is None)
    bench.finish()


@cocotb.test(skip=SMALL)
async def test_reset_in_degradation(dut):
    """A core reset in the middle of a degradation, and an access in the first cycle after it."""
    ops = 500
    env, bench = await start(dut, seed=208, program_ops=ops, profile="noaxi", script=alu_script(ops, [FAULT_PC]))
    from test_regs import Registers, reset_with_access
    regs = Registers(env)
    fault = StuckOutput(env, "pri", FAULT_PC)
    fault.start()
    await env.run_until(lambda: any(k >= env.cycle for k in env.ref.deferrals), 1500, "the degrading broadcast")
    bench.log.info("core reset in cycle %d, the degrading broadcast in %s", env.cycle, sorted(env.ref.deferrals))
    fault.stop()
    first = await reset_with_access(env, regs, cycles=3)
    data = await bench.read(STATUS)
    bench.log.info("accesses from cycle %s after the reset, then STATUS 0x%08x", first, data)
    bench.check("STATUS roles after the reset", hex(VOTING["pri"].status("large")),
                hex(data & (STATUS_ROLES | STATUS_DEGRADED)))
    bench.check("DEGRADATION after the reset", 0, await bench.read(DEGRADATION))
    bench.problems += regs.problems
    await env.finish(check=False)
    bench.cover("Core reset in mid-degradation, voting mode again from cycle 0", not bench.problems)
    bench.finish()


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


@cocotb.test(skip=SMALL)
async def test_fenced_at_random(dut):
    """The channel that a degradation fences is driven at random and ignored, and its outputs checked."""
    ops = 900
    env, bench = await start(dut, seed=211, program_ops=ops, budget=40000, profile="traffic",
                             script=alu_script(ops, [FAULT_PC]))
    fault = StuckOutput(env, "third", FAULT_PC)
    fault.start()
    await wait_degradation(bench)
    await check_degradation(bench, "check channel fenced", "third", CAUSES["retry"])
    await env.finish(check=False)
    bench.log.info("fenced channel checked in %d cycles", env.fence.cycles)
    bench.cover("Degraded channel driven at random to the end of the program", not env.fence.failures
                and env.fence.cycles > 200)
    bench.finish()


# Design review rows V1 to V4
async def lead_fence_by_double(bench, channel):
    """Fence the lead with a double found by its read check, which gives C = 2."""
    env = bench.env
    cycle, location, address = await find_read(env, channel)
    bits = [codeword_bit("rf_word", env.params, "data", 4), codeword_bit("rf_word", env.params, "data", 6)]
    bench.store.deposit(channel, "rf_word", location, bits)
    return await wait_degradation(bench, 200)


async def old_target_state_report(bench, degradation):
    """Flip the check channel's state in its first replayed cycle, so that a state report names the cycle
    before the fence's target."""
    env = bench.env
    check = env.cores[env.roles.check]
    first = next(w for w in range(degradation.cycle, degradation.cycle + 8)
                 if not env.ref.timeline.stalled(env.roles.check, w))
    await env.wait_cycle(first - 1)
    check.inject_state_flip(env.rng.randrange(env.params["STATE_W"]))
    await env.run(env.params["WINDOW"] + 8)
    return first


async def old_target_link_report(bench, links, degradation):
    """Roll the coprocessor back over the newest responses right after the fence."""
    env = bench.env
    for port in range(links.ports):
        cop = links.port.cops[port]
        cop.roll_back_at(cop.cycle + 1, links.reach)
    await env.run(env.params["WINDOW"] + 12)


async def fence_then_old_target(dut, seed, role):
    from test_links import REACH
    from test_links import Bench as LinkBench
    from pmltb.cop import LinkReports
    ops = 600
    script = single_read_script if role == "lead" else register_script
    env, bench = await start(dut, seed=seed, program_ops=ops, budget=30000, profile="noaxi", script=script(ops))
    links = LinkBench(env, seed, cop={"latency": 2, "depth": 8}, hub={"total": None, "rate": 0.5, "ready": 1.0})
    links.reach = REACH[env.build]
    links.port.start()
    links.hub.start()
    reports = LinkReports(env, links.hub, links.port)
    results = {}
    for variant in ("link", "state"):
        if variant == "state":
            await restart(bench, VOTING["pri"], script=script(ops))
            env.ref.link_check = reports.check
        channel = channel_of_role(env, role)
        if role == "lead":
            degradation = await lead_fence_by_double(bench, channel)
        else:
            stuck, task = await stuck_word(bench, channel)
            degradation = await wait_degradation(bench)
            stuck.stop()
        if degradation is None or degradation.channel != channel:
            bench.check(f"{variant}: degradation fencing the {role} channel", channel,
                        degradation.channel if degradation else None)
            continue
        before = len(env.broadcasts)
        if variant == "state":
            await old_target_state_report(bench, degradation)
        else:
            await old_target_link_report(bench, links, degradation)
        fence_target = degradation.cycle - 1 - env.ref.broadcasts.get(degradation.cycle - 1, 0)
        after = [(k, c) for k, c in env.broadcasts[before:] if k >= degradation.cycle]
        old = [(k, c) for k, c in after if k - c < fence_target]
        bench.log.info("%s fence in %d, then a %s report: broadcasts %s, older than the fence's target %s, "
                       "escalation %s", role, degradation.cycle, variant, after, old, env.ref.safe_from)
        results[variant] = bool(old) and env.ref.safe_from is None
        if env.ref.safe_from is None:
            links.hub.total = [links.hub.state[p]["sent"] for p in range(links.ports)]
            await env.finish(check=False)
            links.hub.total = [None] * links.ports
    for variant, reached in results.items():
        bench.cover(f"A restore to a target before a {role} fence in every running channel, by a {variant} report",
                    reached)
    bench.finish()


@cocotb.test(skip=SMALL)
async def test_fence_lead_then_old_target(dut):
    """A lead fence followed within N cycles by a link report and by a state report naming a cycle before the
    fence: every running channel restores its own cycle T + s(T)."""
    await fence_then_old_target(dut, 212, "lead")


@cocotb.test(skip=SMALL)
async def test_fence_check_then_old_target(dut):
    """A check fence followed within N cycles by a link report and by a state report naming a cycle before the
    fence."""
    await fence_then_old_target(dut, 213, "check")


class StageFault:
    """A bit of a delay stage outside the channels flipped once or held, with the model told what it causes."""

    PATHS = {"tap1": "u_lockstep.skew_d1_r", "tap2": "u_lockstep.skew_d2_r", "lead": "u_lockstep.lead_state_d2_r",
             "mid": "u_lockstep.mid_state_d1_r", "check": "u_lockstep.check_select"}

    def __init__(self, bench, point, held):
        self.bench = bench
        self.env = bench.env
        self.point = point
        self.held = held
        self.value = None
        self.running = False
        self.changes = 0
        self.handle = handle_at(self.env.dut, self.PATHS[point])

    def bit(self):
        if self.point in ("tap1", "tap2"):
            return AWREADY_BIT

        # The check operand's select carries the state list in its top bits
        return len(self.handle) - 1 if self.point == "check" else 17

    def _tell_model(self, cycle):
        ref = self.env.ref
        timeline = ref.timeline
        roles = timeline.mode_at(cycle)
        boundary = ref.boundary

        # Stage 1 reaches tap 2 a cycle later, and the model decides whether each tap is checked
        if self.point == "tap1":
            ref.parity_fault("tap1", cycle)
            ref.presented_flip(roles.mid, cycle, AWREADY_PORT, 1)
            ref.parity_fault("tap2", cycle + 1)
            boundary.force("chk", cycle + 1, "o_chk_" + AWREADY_PORT, 1)
        elif self.point == "tap2":
            ref.parity_fault("tap2", cycle)
            boundary.force("chk", cycle, "o_chk_" + AWREADY_PORT, 1)
        else:
            ref.operand_flip(self.point, cycle, {"state"})
            ref.parity_fault(self.point, cycle, {"state"})

    def _apply(self, cycle):
        bit = self.bit()
        current = read_int(self.handle)
        if current is None:
            return False
        now = (current >> bit) & 1
        if self.value is None:
            self.value = now ^ 1
        if now == self.value:
            return False
        if self.point == "check":
            self.handle.value = Force(current ^ (1 << bit))
        else:
            flip(self.env.dut, self.PATHS[self.point], [bit])
        self.changes += 1
        self._tell_model(cycle)
        return True

    async def run(self):
        env = self.env
        clock = env.dut.i_clk
        self.running = True
        forced = False
        while self.running and env.ref.safe_from is None:
            if self.point == "check":
                # Force the select once the cycle's state lists are driven, and hold it over the clock edge
                await FallingEdge(clock)
                if forced:
                    self.handle.value = Release()
                    forced = False
                await Timer(2, "ps")
                cycle = env.cycle
            else:
                await RisingEdge(clock)
                await ReadWrite()
                cycle = env.cycle + 1
            if cycle is None or not env.ref.timeline.mode_at(cycle).voting:
                continue
            changed = self._apply(cycle)
            forced = changed and self.point == "check"
            if changed and not self.held:
                break
        if forced:
            await FallingEdge(clock)
            self.handle.value = Release()
        self.running = False

    def stop(self):
        self.running = False


STAGE_C = {"tap1": 3, "tap2": 4, "lead": 4, "mid": 4, "check": 4}


@cocotb.test(skip=SMALL, timeout_time=3000, timeout_unit="us")
async def test_stuck_shared_stage(dut):
    """A bit held stuck at each parity check point ends with no channel fenced and an escalation whose record
    names no channel."""
    env, bench = await start(dut, seed=214, program_ops=400, budget=40000, profile="traffic")
    for index, point in enumerate(STAGE_C):
        if index:
            await restart(bench, VOTING["pri"], program_ops=400)
        await calm(env)
        fault = StageFault(bench, point, held=True)
        task = cocotb.start_soon(fault.run())
        await env.run_until(lambda: env.ref.safe_from is not None or env.ref.degradation is not None, 2000,
                            f"the escalation of a stuck bit at {point}")
        fault.stop()
        await env.run(8)
        record = env.ref.classifier.record
        bench.log.info("stuck bit at %s: %d changes, %s", point, fault.changes, record)
        bench.check(f"{point}: no channel fenced", None, env.ref.degradation)
        # The escalation's entry holds the evidence of the cycle before it
        words = await bench.entry()
        evidence = (env.ref.safe_from or 1) - 1
        parity = int(bool(env.ref.parity_reports.get(evidence)))
        bench.check(f"{point}: escalation log entry [5] delay-stage parity and [4:3] no odd channel", (parity, 0),
                    ((words[0] >> 5) & 1, (words[0] >> 3) & 3))
        bench.check(f"{point}: the record names no channel", SUSPECT_NONE, record.suspect if record else None)
        if record is not None:
            bench.check(f"{point}: delay-stage parity signature", 7, detector_of(record.signature))
        await bench.check_status(f"stuck bit at {point}")
        await bench.check_voting_counts(f"stuck bit at {point}")
        bench.cover(f"Stuck delay-stage bit escalating with no channel named: {point}",
                    record is not None and env.ref.degradation is None)
    bench.finish()


@cocotb.test(skip=SMALL, timeout_time=3000, timeout_unit="us")
async def test_shared_stage_flip(dut):
    """A single flip at each parity check point rolls back once with the C of its check point."""
    env, bench = await start(dut, seed=215, program_ops=900, budget=40000, profile="traffic")
    for point, distance in STAGE_C.items():
        cycle = await calm(env)
        fault = StageFault(bench, point, held=False)
        before = len(env.broadcasts)
        await fault.run()
        await env.run(3 * env.params["WINDOW"])
        seen = env.broadcasts[before:]
        bench.log.info("flip at %s: %d changes, broadcasts %s", point, fault.changes, seen)
        bench.check(f"flip at {point}: one broadcast with C = {distance}", [distance], [c for _, c in seen])
        await env.quiet()
    await bench.check_voting_counts("single stage flips")
    await env.finish(check=False)
    bench.finish()


@cocotb.test(skip=SMALL)
async def test_fence_lead_with_restrobe(dut):
    """A single in the lead's restored snapshot in the broadcast that fences it ends with the model's egress and
    no escalation."""
    ops = 600
    env, bench = await start(dut, seed=216, program_ops=ops, budget=30000, profile="traffic",
                             script=alu_script(ops, [FAULT_PC]))
    state = {}

    def arm(cycle, sample):
        k = cycle + 1
        if k in env.ref.deferrals and "k" not in state and k in env.ref.predicted:
            state["k"] = k
            state["target"] = k - env.ref.predicted[k]
            cocotb.start_soon(deposit())

    async def deposit():
        await ReadWrite()
        bench.store.deposit("pri", "snapshot", state["target"], [72 * 3 + 21])

    env.at_cycle_end(arm)
    fault = StuckOutput(env, "pri", FAULT_PC)
    fault.start()
    degradation = await wait_degradation(bench)
    fault.stop()
    await check_degradation(bench, "lead fenced with a re-strobe due", "pri", CAUSES["retry"])
    await env.finish(check=False)
    bench.cover("Lead fenced in the broadcast whose snapshot re-strobes, no escalation",
                degradation is not None and "k" in state and env.ref.safe_from is None)
    bench.finish()


@cocotb.test(skip=SMALL)
async def test_tcm_after_degradation(dut):
    """A TCM single in the first N cycles after a degradation rolls back once with no escalation."""
    ops = 700
    env, bench = await start(dut, seed=217, program_ops=ops, budget=30000, profile="traffic",
                             script=alu_script(ops, [FAULT_PC]))
    fence = {}
    env.on_fence(lambda cycle, channel: (fence.setdefault("cycle", cycle), env.soc.inject_flip(bits=(13,))))
    fault = StuckOutput(env, "chk", FAULT_PC)
    fault.start()
    await wait_degradation(bench)
    fault.stop()
    n = env.params["WINDOW"]
    await env.run(4 * n)
    after = [(k, c) for k, c in env.broadcasts if k >= fence.get("cycle", 1 << 30)]
    reports = [r for r, source, _, _ in env.ref.reports if source.startswith("tcm_") and r >= fence.get("cycle", 0)]
    bench.log.info("TCM flip armed at the fence in %s, reports %s, broadcasts after %s", fence.get("cycle"), reports,
                   after)
    bench.check("no escalation after the TCM single", None, env.ref.safe_from)
    bench.check("one TCM rollback after the fence", 1, len([c for _, c in after if c == 3]))
    await env.finish(check=False)
    bench.cover("TCM single within N cycles of a degradation rolled back once",
                bool(reports) and reports[0] < fence.get("cycle", 0) + n and env.ref.safe_from is None)
    bench.finish()


# Targets
async def target_run(bench, where, ops=900):
    env = bench.env
    n = env.params["WINDOW"]
    start_cycle = env.cycle
    await env.finish(check=False)
    boundary = env.ref.boundary
    latencies = set(boundary.queues["w"].latencies)
    lead = env.lead
    bench.log.info("%s: %d cycles, %d W beats, added latency %s, stall cycles %s, core readies low %s", where,
                   env.ref.cycles, len(boundary.egress_transfers["w"]), sorted(latencies), env.ref.stall_cycles,
                   boundary.core_ready_low)
    bench.check(f"{where}: egress W latency", {n}, latencies)
    bench.check(f"{where}: core-side readies low with the egress ready", 0, sum(boundary.core_ready_low.values()))
    return start_cycle


@cocotb.test(skip=SMALL, timeout_time=4000, timeout_unit="us")
async def test_voting_targets(dut):
    """The targets in voting mode and after a fence of each role: one beat per cycle with exactly N added, no
    error-free stalls, the throttle under 1%, restore in the cycle after the report, the degradation's cost."""
    ops = 900
    env, bench = await start(dut, seed=218, program_ops=ops, budget=60000, profile="traffic")
    n = env.params["WINDOW"]
    for lead in CHANNELS:
        await restart(bench, VOTING[lead], program_ops=ops, profile="traffic", script={})
        await target_run(bench, f"{env.mode}, error-free")
        stalls = dict(env.ref.stall_cycles)
        bench.check(f"{env.mode}: error-free stalls of the lead, mid and check", (0, 1, 2),
                    (stalls[env.roles.lead], stalls[env.roles.mid], stalls[env.roles.check]))

    # Throttle on the test plan's mix, played faster and scaled back
    await restart(bench, VOTING["pri"], program_ops=3000, profile=mix_profile(20))
    await env.finish(check=False)
    ref = env.ref
    played = ref.csr_writes["pri"] / max(ref.cycles, 1)
    at_mix = ref.throttle_figure("pri") * mix_write_rate() / played if played else 0.0
    bench.log.info("voting: %d cycles, %d control-register writes, %d throttled, %.3f%% at the mix (target under "
                   "1%%)", ref.cycles, ref.csr_writes["pri"], ref.throttle["pri"], 100 * at_mix)
    bench.check("throttle under 1% at the mix in voting mode", True, at_mix < 0.01)

    # Restore in the cycle after the TCM report, then a fence of each role and the same figures after it
    for role in ("lead", "mid", "check"):
        await restart(bench, VOTING["pri"], program_ops=ops, profile="traffic",
                      script=alu_script(ops, [TARGET_FAULT_PC]))
        await env.run(60)
        env.soc.inject_flip(bits=(11,))
        await env.run_until(lambda: env.broadcasts or env.ref.safe_from is not None, 600, "the TCM rollback")
        reports = [r for r, source, _, _ in env.ref.reports if source.startswith("tcm_")]
        bench.check("restore in the cycle after the TCM report", reports[0] + 1 if reports else None,
                    env.broadcasts[0][0] if env.broadcasts else None)
        channel = channel_of_role(env, role)

        # Arm the stuck output ahead of the program point, which the faulty channel reaches last
        bench.check(f"{role}: {channel} before the stuck program point", True,
                    env.cores[channel].pc < TARGET_FAULT_PC)
        fault = StuckOutput(env, channel, TARGET_FAULT_PC)
        fault.start()
        degradation = await wait_degradation(bench)
        fault.stop()
        if not await check_degradation(bench, f"{role} fenced for the targets", channel, CAUSES["retry"]):
            continue

        # The degradation costs at most one lead stall beyond its rollback
        k = degradation.cycle - 1
        lead_stalls = [w for w in range(k + 1, k + 6) if env.ref.timeline.lead_stalled(w)]
        bench.check(f"{role} fence: lead stalls beyond the rollback", True, len(lead_stalls) <= 1)
        stalls_before = dict(env.ref.stall_cycles)
        await env.quiet()
        await target_run(bench, f"after a {role} fence")
        stalls = {c: env.ref.stall_cycles[c] - stalls_before[c] for c in env.roles.running}
        bench.log.info("after a %s fence: stalls from the quiet point %s", role, stalls)
        bench.check(f"after a {role} fence: error-free stalls", {c: 0 for c in stalls}, stalls)
    bench.finish()


@cocotb.test(skip=SMALL, timeout_time=6000, timeout_unit="us")
async def test_voting_cross_domain(dut):
    """The cross-domain bound in voting mode over a phase sweep of the port clock, 250 MHz."""
    from test_link_phases import hub_sweep
    await hub_sweep(dut, 4000, mode="voting", step=2)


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
