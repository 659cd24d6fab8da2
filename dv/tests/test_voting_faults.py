# Voting mode, degradation and the design review cases

import logging

import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, ReadWrite, RisingEdge, Timer

from pmltb.core import read_int
from pmltb.faultclass import (CAUSES, STATUS_DEGRADED, STATUS_ROLES, SUSPECT, SUSPECT_NONE, covered_signature,
                              detector_of)
from pmltb.held import flip, handle_at
from pmltb.store import codeword_bit
from test_voting import (DEGRADATION, ESCALATION_SIGNATURE, FAULT_PC, REGISTER, SMALL, STATUS, VOTING, StuckOutput,
                         alu_script, calm, channel_of_role, check_degradation, find_read, register_script, restart,
                         single_read_script, start, stuck_word, wait_degradation)

# Skew-line fields of the Large build that parity covers, for the stage tests
AWREADY_BIT = 409
AWREADY_PORT = "axi_awready"

# Program point of the second permanent fault, after a degradation
SECOND_FAULT_PC = 400

# Log entry bits of the covered-state reports and doubles: [18:12], [7] and [6]
COVERED_LOG_BITS = (0x7F << 12) | (3 << 6)

if SMALL:
    logging.getLogger("cocotb.tb").info("test_voting_faults: degradation needs the third channel, which only the "
                                        "Large build has, so every test skips in the Small build")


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
        # Roll back with C = 3 by a single that the mid channel reads. After a comparator rollback (C = 4) the
        # state report of the wrong restore has C = 9 and escalates in the broadcast that would degrade.
        mid = env.roles.mid
        for _ in range(4):
            found = await find_read(env, mid, ended=True)
            if found is None:
                break
            bench.store.deposit(mid, "rf_word", found[1], [codeword_bit("rf_word", env.params, "data", 3)])
            await env.run(2 * env.params["WINDOW"])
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
async def test_double_read_twice_degrades(dut):
    """A double in a word that each role reads in every cycle, found again in the degrading broadcast cycle, still
    fences that channel with cause 7."""
    ops = 500
    env, bench = await start(dut, seed=219, program_ops=ops, profile="noaxi", script=register_script(ops))
    for index, role in enumerate(("lead", "mid", "check")):
        if index:
            await restart(bench, VOTING["pri"], script=register_script(ops))
        channel = channel_of_role(env, role)
        core = env.cores[channel]

        # Wait until the program reads x6 in every operation
        await env.run_until(lambda: core.pc > 30, 400, f"{channel} in the scripted reads")
        cycle, location, address = await find_read(env, channel)
        while address != REGISTER:
            cycle, location, address = await find_read(env, channel)
        bits = [codeword_bit("rf_word", env.params, "data", 3), codeword_bit("rf_word", env.params, "data", 8)]
        bench.store.deposit(channel, "rf_word", location, bits)
        degradation = await wait_degradation(bench, 200)

        # The word must be found again in the broadcast cycle for the case to count
        k = degradation.cycle - 1 if degradation else None
        again = k is not None and any(f.channel == channel and f.status == "double"
                                      for f in env.ref.classifier.findings.get(k, []))
        bench.log.info("double in the %s channel (%s) x%d deposited in %d, found again in the broadcast cycle %s",
                       role, channel, address, cycle, again)
        ok = await check_degradation(bench, f"double read twice in the {role} channel ({channel})", channel,
                                     CAUSES["stored"])
        if ok:
            await env.finish(check=False)
        bench.cover(f"Covered-state double found in the degrading broadcast too, each role: {role}", ok and again)
    bench.finish()


@cocotb.test(skip=SMALL)
async def test_double_in_discarded_cycle(dut):
    """A second single in a register-file word of each role, read in the broadcast cycle of the first before its
    repair, gives a double whose named cycle that broadcast discards. It escalates at once with cause 7 and its own
    record, and no channel is fenced."""
    ops = 500
    env, bench = await start(dut, seed=222, program_ops=ops, profile="noaxi", script=register_script(ops))
    for index, role in enumerate(("lead", "mid", "check")):
        if index:
            await restart(bench, VOTING["pri"], script=register_script(ops))
        channel = channel_of_role(env, role)
        core = env.cores[channel]
        await env.run_until(lambda: core.pc > 30, 400, f"{channel} in the scripted reads")
        cycle, location, address = await find_read(env, channel)
        while address != REGISTER:
            cycle, location, address = await find_read(env, channel)
        bench.store.deposit(channel, "rf_word", location, [codeword_bit("rf_word", env.params, "data", 3)])

        # Deposit the second single at the start of the first one's broadcast cycle, ahead of its repair
        for _ in range(2):
            await RisingEdge(dut.i_clk)
            await ReadWrite()
        second = env.cycle + 1
        reads, _ = core.model.read_addresses(core.layout.unpack(core.state))
        where = env.ref.store_location(channel, "rf", address, second)
        bench.check(f"{role}: x{address} read from its file word in cycle {second}", (True, ("rf_word", location)),
                    (address in reads, where))
        bench.store.deposit(channel, "rf_word", location, [codeword_bit("rf_word", env.params, "data", 8)])
        await wait_degradation(bench, 200)
        await env.run(4)
        what = f"double in a discarded cycle of the {role} channel ({channel})"
        bench.log.info("%s: singles in x%d in cycles %d and %d, broadcasts %s", what, address, cycle, second,
                       env.broadcasts[-3:])

        # Check that the model escalates at once on the double of the read in the broadcast cycle
        record = env.ref.classifier.record
        bench.log.info("%s: %s", what, record or "no escalation")
        bench.check(f"{what}: no degradation", None, env.ref.degradation)
        bench.check(f"{what}: no deferred escalation", [], sorted(env.ref.deferrals))
        bench.check(f"{what}: model record (report cycle, cause, signature, suspect, permanent)",
                    (second + 1, CAUSES["stored"], hex(covered_signature(channel, "rf", address)), SUSPECT[channel],
                     0),
                    (record.report, record.cause, hex(record.signature), record.suspect, record.permanent)
                    if record else None)

        # Check the record in the registers and the escalation's log entry against the model
        status = await bench.check_status(what)
        cause = record.cause if record else 0
        signature = record.signature if record else 0
        bench.check(f"{what}: STATUS cause", cause, (status >> 8) & 7)
        bench.check(f"{what}: ESCALATION_SIGNATURE", hex(signature), hex(await bench.read(ESCALATION_SIGNATURE)))
        words = await bench.entry()
        bench.log.info("%s: log entry %s", what, [hex(word) for word in words])
        low = words[0]
        bench.check(f"{what}: log entry escalation bit, cause, [11] permanent and [10:8] suspect",
                    (1, cause, record.permanent, record.suspect) if record else None,
                    ((low >> 28) & 1, low >> 29, (low >> 11) & 1, (low >> 8) & 7))
        if record is not None:
            bench.check(f"{what}: log entry [18:12], [7] and [6] covered state",
                        hex(env.ref.covered_log_bits(record.report)), hex(low & COVERED_LOG_BITS))
        bench.check(f"{what}: LOG_DATA3 of the escalation", hex(signature), hex(words[3]))
        bench.check(f"{what}: the channel left running in the environment", False, channel in env.fence.prefixes)
        bench.cover(f"Covered-state double naming a discarded cycle escalates at once, each role: {role}",
                    record is not None and record.cause == CAUSES["stored"] and env.ref.degradation is None)
    bench.finish()


@cocotb.test(skip=SMALL)
async def test_degradation_in_flight(dut):
    """A degradation with a write burst on the egress, a re-delivery pending, a TCM correction entry live and a
    coprocessor cut in flight."""
    from test_links import Bench as LinkBench
    ops = 900
    script = alu_script(ops, [FAULT_PC])
    script[FAULT_PC + 1] = {"kind": "tcm"}
    env, bench = await start(dut, seed=206, program_ops=ops, budget=40000, profile="traffic", script=script)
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
            seen["cut"] = any(read_int(handle_at(dut, f"g_link[{p}].u_xdom.o_cut_wait")) == 1
                              for p in range(env.params["COP_PORTS"]))

    # Flip the next TCM read after the run's second broadcast, which its replay makes just after the fault.
    # The flip is armed at the end of the broadcast cycle, because a read in that cycle is discarded.
    def tcm_in_run(cycle, sample):
        if len(env.broadcasts) == 2 and env.broadcasts[-1][0] == cycle and "tcm" not in seen:
            seen["tcm"] = cycle
            env.soc.inject_flip(bits=(7,))

    # Look for a correction entry that serves the requests of the fence's first cycle
    def tcm_at_fence(cycle, channel):
        entries = env.ref.boundary.tcm_entries
        window = env.params["WINDOW"]
        live = [entry for entry in entries if 0 <= entry.broadcast <= cycle < entry.broadcast + window]
        seen["tcm entry"] = bool(live)
        bench.log.info("fence in %d: TCM reports %s, live correction entries %s", cycle,
                       [report[:2] for report in env.ref.boundary.tcm_reports],
                       [(entry.address, entry.allocated, entry.broadcast) for entry in live])

    env.at_cycle_end(on_deferral)
    env.at_cycle_end(tcm_in_run)
    env.on_fence(tcm_at_fence)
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
    script = alu_script(ops, [FAULT_PC])
    script[FAULT_PC + 1] = {"kind": "tcm"}
    env, bench = await start(dut, seed=217, program_ops=ops, budget=30000, profile="traffic", script=script)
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
    rollbacks = [k for k, c in after if c == 3]
    bench.check("one TCM rollback after the fence, in the cycle after its report",
                [reports[0] + 1] if reports else "a TCM report", rollbacks)
    await env.finish(check=False)
    bench.cover("TCM single within N cycles of a degradation rolled back once",
                bool(reports) and reports[0] < fence.get("cycle", 0) + n and rollbacks == [reports[0] + 1]
                and env.ref.safe_from is None)
    bench.finish()
