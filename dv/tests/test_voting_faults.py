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

VERILATOR = cocotb.SIM_NAME.lower().startswith("verilator")

if SMALL:
    logging.getLogger("cocotb.tb").info("test_voting_faults: degradation needs the third channel, which only the "
                                        "Large build has, so every test skips in the Small build")


async def degrade_case(bench, kind, role, second=False, comparator=False):
    """A permanent fault of one kind in one role, ending in a degradation that fences that channel.

    With comparator set, a stuck restore path is first reached by a comparator rollback (C = 4).
    """
    from test_permanent import RestoreForce
    env = bench.env
    channel = channel_of_role(env, role)
    what = f"{kind} stuck in the {role} channel ({channel})"
    if comparator:
        what += " after a comparator rollback"
    stopper = None
    injection = None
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
        mid = env.roles.mid
        if comparator:
            # Flip the state of another role for the comparator
            await calm(env)
            injection = env.inject("mid" if role == "lead" else "lead", "state")
            bench.log.info("%s: state flip for cycle %d, comparator rollback due in %d", what, injection.cycle,
                           injection.broadcast)

        # Roll back with C = 3 by a single that the mid channel reads
        for _ in range(0 if comparator else 4):
            found = await find_read(env, mid, ended=True)
            if found is None:
                break
            bench.store.deposit(mid, "rf_word", found[1], [codeword_bit("rf_word", env.params, "data", 3)])
            await env.run(2 * env.params["WINDOW"])
            if env.ref.degradation is not None or env.ref.safe_from is not None:
                break
    degradation = await wait_degradation(bench)
    stopper()

    # Check the comparator rollback and the restore check's rollback of C = 7 that degrades
    ok = True
    if injection is not None:
        k = injection.broadcast
        seen = [(cycle, distance) for cycle, distance in env.broadcasts if injection.cycle <= cycle <= k + 3]
        ok &= bench.check(f"{what}: broadcasts", [(k, 4), (k + 3, 7)], seen)
        ok &= check_fence(bench, what, channel, k + 3, 7)

    # The restore check of one channel alone counts as a double in its state
    cause = CAUSES["stored"] if kind == "restore" else CAUSES["retry"]
    ok &= await check_degradation(bench, what, channel, cause)
    if comparator:
        bench.cover(f"Degradation fencing a channel whose stuck restore path a comparator rollback reaches, in each "
                    f"role: {role}", ok and degradation is not None)
    else:
        bench.cover(f"Degradation fencing the faulty channel, for a stuck core output, covered-state word and "
                    f"restore path in each role: {kind}, {role}", ok and degradation is not None)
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


# Verilator does not apply a force from the testbench, so the coverage run skips this test
@cocotb.test(skip=SMALL or VERILATOR, timeout_time=4000, timeout_unit="us")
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


# Verilator does not apply a force from the testbench, so the coverage run skips this test
@cocotb.test(skip=SMALL or VERILATOR, timeout_time=2000, timeout_unit="us")
async def test_stuck_restore_after_comparator(dut):
    """A restore data bit stuck in the lead, the mid and the check channel, first reached by a comparator rollback
    (C = 4): the restore check's rollback of C = 7 fences that channel with cause 7, and traffic goes on."""
    ops = 500
    env, bench = await start(dut, seed=224, program_ops=ops, budget=40000, profile="noaxi",
                             script=register_script(ops))
    for index, role in enumerate(("lead", "mid", "check")):
        if index:
            await restart(bench, VOTING["pri"], script=register_script(ops))
        await degrade_case(bench, "restore", role, comparator=True)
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
async def edge_ending(env, cycle):
    """Wait for the rising edge that ends a cycle, then for its writes to settle. False when it has passed."""
    while env.cycle is None or env.cycle < cycle:
        await RisingEdge(env.dut.i_clk)
    await ReadWrite()
    return env.cycle == cycle


async def double_before_read(bench, channel, read):
    """Deposit a double in x6 of a channel ahead of its read in its own cycle read.

    The read check reports in read + 1, so the degrading broadcast falls in read + 2.
    """
    env = bench.env
    if not await edge_ending(env, read - 1):
        bench.log.info("cycle %d passed before the double of %s could be placed", read - 1, channel)
        return False
    core = env.cores[channel]
    reads, _ = core.model.read_addresses(core.layout.unpack(core.state))
    where = env.ref.store_location(channel, "rf", REGISTER, read)
    stalled = env.ref.timeline.stalled(channel, read)
    if REGISTER not in reads or where != ("rf_word", REGISTER) or stalled:
        bench.log.info("%s does not read x%d from its file word in cycle %d (reads %s, %s, stalled %s)", channel,
                       REGISTER, read, sorted(reads), where, stalled)
        return False
    bits = [codeword_bit("rf_word", env.params, "data", 4), codeword_bit("rf_word", env.params, "data", 6)]
    bench.store.deposit(channel, "rf_word", REGISTER, bits)
    return True


async def steady(env, channel):
    """A calm cycle with the channel in the scripted reads of x6."""
    core = env.cores[channel]
    await env.run_until(lambda: core.pc > 30, 400, f"{channel} in the scripted reads")
    return await calm(env)


def check_fence(bench, what, channel, k, distance):
    """The model's fence of a channel by the double's broadcast in k, with the distance of the case."""
    env = bench.env
    degradation = env.ref.degradation
    predicted = next((rb.distance for rb in env.ref.rollbacks if rb.cycle == k), None)
    bench.log.info("%s: model broadcast in %d with C = %s, %s", what, k, predicted, degradation)
    ok = bench.check(f"{what}: model fence (cycle, channel, cause)", (k + 1, channel, CAUSES["stored"]),
                     (degradation.cycle, degradation.channel, degradation.cause) if degradation else None)
    ok &= bench.check(f"{what}: fence broadcast against the model", [(k, predicted)],
                      [(c, d) for c, d in env.broadcasts if c == k])
    return ok and predicted == distance


def check_restores(bench, what, k, distance):
    """Every running channel's rollback in the broadcast of k, by the model's own distance C - s(k - C)."""
    env = bench.env
    ref = env.ref
    timeline = ref.timeline
    ok = True
    for channel in timeline.mode_at(k).running:
        own = timeline.own_distance(channel, k, distance)
        view = ref.tracks[channel].views.get(k)
        expected = ref.tracks[channel].states.get(k - own) if own is not None else None
        bench.log.info("%s: %s (skew %s in %d) restores its own cycle %s with distance %s", what, channel,
                       timeline.skew(channel, k - distance), k - distance, k - own if own is not None else None,
                       own)
        ok &= bench.check(f"{what}: {channel} rollback valid and distance in {k}", (1, own),
                          (view.rollback_valid, view.rollback_distance) if view else None)
        ok &= bench.check(f"{what}: {channel} restore state against its own cycle {k - own if own else None}", True,
                          view is not None and expected is not None and view.restore_valid == 1
                          and view.restore_state == expected)
    rollback = next((rb for rb in ref.rollbacks if rb.cycle == k), None)
    ok &= bench.check(f"{what}: every running channel's state after the restore", True,
                      rollback.state_ok if rollback else None)
    return ok


class VoidedDelivery:
    """One coprocessor response on port 0, voided by the coprocessor's own rollback once the lead has it."""

    def __init__(self, links, depth):
        self.links = links
        self.env = links.env
        self.depth = depth
        self.cop = links.port.cops[0]
        self.sent = None
        self.data = None
        self.delivered = None

    def _port(self, port, p, now, sample, drive):
        if port or self.sent is not None or not (drive["rsp_valid"] and sample["rsp_ready"] == 1):
            return
        self.sent = p
        self.data = drive["rsp_data"]
        self.cop.roll_back_at(p + self.depth, self.depth)

    def _hub(self, t, stall, rb_valid, rb_distance, samples, drive):
        if t is None or self.data is None or self.delivered is not None or stall == 1 or rb_valid == 1:
            return
        if drive[0]["rsp_ready"] and samples[0]["rsp_valid"] == 1 and samples[0]["rsp_data"] == self.data:
            self.delivered = t

    async def run(self):
        """Send one request once the links are idle and return the lead's delivery cycle of its response."""
        env = self.env
        hub = self.links.hub
        ports = range(self.links.ports)
        hub.enabled = [False] * self.links.ports
        await env.run_until(lambda: all(hub.outstanding(p) == 0 for p in ports)
                            and all(cop.pending() == 0 for cop in self.links.port.cops), 400, "idle links")
        await env.run(4)
        self.links.port.watchers.append(self._port)
        hub.watchers.append(self._hub)
        hub.total = [hub.state[p]["sent"] + (p == 0) for p in ports]
        hub.enabled[0] = True
        await env.run_until(lambda: self.delivered is not None, 200, "the delivery of the response")
        return self.delivered

    def stop(self):
        hub = self.links.hub
        self.links.port.watchers.remove(self._port)
        hub.watchers.remove(self._hub)
        hub.enabled = [True] * self.links.ports
        hub.total = [None] * self.links.ports


async def old_target_link_case(bench, links, role, depth):
    """A response delivered in x and voided by the coprocessor, and a double fencing the role in k = x + 5.

    The hub reports after it applies the port's cut, in k + 1 when the cut lands in k, and the report names x.
    """
    env = bench.env
    n = env.params["WINDOW"]
    channel = channel_of_role(env, role)
    fence_distance = FENCE_DISTANCE[role]
    await steady(env, channel)
    voided = VoidedDelivery(links, depth)
    x = await voided.run()
    k = x + 5
    placed = await double_before_read(bench, channel, k - 2)
    await env.run_until(lambda: env.cycle >= k + n + 6 or env.ref.safe_from is not None, 3 * n + 40,
                        "the broadcasts after the fence")
    await env.run(4)
    voided.stop()
    what = f"{role} fence, link report (own rollback of {depth} port cycles)"
    after = [(c, d) for c, d in env.broadcasts if c > k]
    bench.log.info("%s: response sent in port cycle %s, delivered in %d, fence in %d, broadcasts after it %s, "
                   "link broadcasts %s, escalation %s", what, voided.sent, x, k, after, env.ref.link_broadcasts[-2:],
                   env.ref.safe_from)

    # The link report can land before the double's broadcast, and the model then gives no fence in k
    degradation = env.ref.degradation
    if not placed or degradation is None or degradation.cycle != k + 1:
        bench.log.info("%s: no fence from %d in the model, not the case", what, k + 1)
        return False
    if not check_fence(bench, what, channel, k, fence_distance) or not after or env.ref.safe_from is not None:
        return False

    # The case needs the first broadcast after the fence to be the link report's, naming x
    link, distance = after[0]
    target = link - distance
    exact = (link, distance) == (k + 2, 7)
    old = (link, distance) in env.ref.link_broadcasts and target == x and target < k - fence_distance
    bench.log.info("%s: broadcast in %d with C = %d names %d, the fence's target is %d, %s", what, link, distance,
                   target, k - fence_distance, "the case" if exact else "not the case")
    if not old or not exact:
        return False
    return check_restores(bench, what, link, distance)


async def old_target_state_case(bench, role):
    """A double fencing the role in k, then a state flip of the check channel in its first replayed cycle."""
    env = bench.env
    n = env.params["WINDOW"]
    channel = channel_of_role(env, role)
    fence_distance = FENCE_DISTANCE[role]
    read = await steady(env, channel) + 2
    k = read + 2
    what = f"{role} fence, state report"
    if not await double_before_read(bench, channel, read):
        return False
    await env.run_until(lambda: env.cycle >= k + 1, 20, "the fence")
    if not check_fence(bench, what, channel, k, fence_distance):
        return False

    # Flip the state that the check channel presents in its first cycle after its stalls
    check = env.roles.check
    first = next(w for w in range(k + 1, k + 8) if not env.ref.timeline.stalled(check, w))
    if not await edge_ending(env, first - 1):
        return False
    bit = env.rng.randrange(env.params["STATE_W"])
    env.cores[check].inject_state_flip(bit)
    bench.log.info("%s: %s state bit %d flipped for its cycle %d", what, check, bit, first)
    await env.run_until(lambda: env.cycle >= first + n + 6, 3 * n + 20, "the state report")
    after = [(c, d) for c, d in env.broadcasts if c > k]
    record = env.ref.classifier.record
    bench.log.info("%s: broadcasts after the fence %s, escalation from %s, %s", what, after, env.ref.safe_from,
                   record)
    if role == "lead":
        # The report of k + 4 names the lead void, whose restore is the fence's, so the target is k - 3
        predicted = next(((rb.cycle, rb.distance) for rb in env.ref.rollbacks if rb.cycle > k), None)
        ok = bench.check(f"{what}: broadcasts after the fence against the model", [predicted] if predicted else [],
                         after[:1])
        ok &= bench.check(f"{what}: no escalation", None, env.ref.safe_from)
        if not ok or predicted != (k + 5, 8):
            return False
        return check_restores(bench, what, *predicted)

    # After a check fence the report of k + 3 names the fence's own broadcast, and its retarget k - 5 is beyond N
    escalation = env.ref.escalations[-1] if env.ref.escalations else None
    named = min((cycle for _, cycle, _ in escalation[2]), default=None) if escalation else None
    bench.log.info("%s: model escalation in report cycle %s naming %s", what, escalation[0] if escalation else None,
                   named)
    ok = bench.check(f"{what}: no broadcast after the fence", [], after)
    ok &= bench.check(f"{what}: model escalation (first cycle, cause, report cycle)",
                      (env.ref.safe_from, CAUSES["distance"], env.ref.safe_from - 1) if env.ref.safe_from else None,
                      (record.cycle, record.cause, record.report) if record else None)
    if not ok or (env.ref.safe_from, named) != (k + 4, k - 5):
        return False
    status = await bench.check_status(what)
    bench.check(f"{what}: STATUS cause", record.cause, (status >> 8) & 7)
    return True


async def drain(links):
    """Run the program to its end with the coprocessor traffic answered, against the golden run."""
    hub = links.hub
    hub.total = [hub.state[p]["sent"] for p in range(links.ports)]
    await links.env.finish(check=False)
    hub.total = [None] * links.ports


FENCE_DISTANCE = {"lead": 2, "check": 4}
LINK_POINTS = {"lead": "A restore to a target before a lead fence in every running channel, by a link report",
               "check": "A restore to a target before a check fence in every running channel, by a link report"}
STATE_POINTS = {"lead": "A restore to a target before a lead fence in every running channel, by a state report",
                "check": "A state report naming a cycle before a check fence escalates by distance"}


async def fence_then_old_target(dut, seed, role):
    from pmltb.cop import LinkReports
    from test_links import Bench as LinkBench
    ops = 600
    env, bench = await start(dut, seed=seed, program_ops=ops, budget=30000, profile="noaxi",
                             script=register_script(ops))
    links = LinkBench(env, seed, cop={"latency": 2, "depth": 8}, hub={"total": None, "rate": 0.5, "ready": 1.0})

    # The bench's checker watch assumes lockstep, and the voting model checks every channel's presentations
    links.hub.watchers.remove(links._watch_checker)
    links.port.start()
    links.hub.start()
    reports = LinkReports(env, links.hub, links.port)

    async def again():
        await restart(bench, VOTING["pri"], script=register_script(ops))
        reports.clear()
        env.ref.link_check = reports.check

    # The phase of the port clock sets the cycle of the hub's report, so each attempt starts a cycle later
    linked = False
    for attempt in range(8):
        if attempt:
            await again()
        await env.run(attempt)
        linked = await old_target_link_case(bench, links, role, links.reach)
        if linked:
            break
    bench.cover(LINK_POINTS[role], linked)
    if linked:
        await drain(links)

    await again()
    stated = await old_target_state_case(bench, role)
    bench.cover(STATE_POINTS[role], stated)
    if env.ref.safe_from is None:
        await drain(links)
    bench.finish()


@cocotb.test(skip=SMALL)
async def test_fence_lead_then_old_target(dut):
    """A lead fence with C = 2, then a link report and, after another fence, a state report of k + 4, each naming
    a cycle before the fence's target: every running channel restores its own cycle T + s(T)."""
    await fence_then_old_target(dut, 212, "lead")


@cocotb.test(skip=SMALL)
async def test_fence_check_then_old_target(dut):
    """A check fence with C = 4, then a link report in k + 1 naming k - 5, and, after another fence, a state report
    of k + 3 that escalates by distance."""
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


# Verilator does not apply a force from the testbench, so the coverage run skips this test
@cocotb.test(skip=SMALL or VERILATOR, timeout_time=3000, timeout_unit="us")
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


# Verilator does not apply a force from the testbench, so the coverage run skips this test
@cocotb.test(skip=SMALL or VERILATOR, timeout_time=3000, timeout_unit="us")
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
