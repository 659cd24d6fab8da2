# Voting-mode targets

import logging

import cocotb

from pmltb.core import mix_profile, mix_write_rate
from pmltb.faultclass import CAUSES
from pmltb.modes import CHANNELS
from test_voting import (SMALL, VOTING, Bench, StuckOutput, alu_script, channel_of_role, check_degradation, restart,
                         start, wait_degradation)

# Program point of the stuck output, past the TCM rollback that comes first
TARGET_FAULT_PC = 300

# Program point of the stuck output that fences a channel ahead of a phase sweep
SWEEP_FAULT_PC = 150

# Operations of each fence run at the test plan's mix, played 20 times faster
FENCE_OPS = 2000
MIX_SPEEDUP = 20

# Cycles after the degrading broadcast in which the fence table sets the stalls
STALL_WINDOW = 5

if SMALL:
    logging.getLogger("cocotb.tb").info("test_voting_targets: voting mode needs the third channel, which only the "
                                        "Large build has, so every test skips in the Small build")


class StallRecord:
    """The stall output of every channel in each recent cycle, as the channel models sampled it."""

    def __init__(self, env, keep=400):
        self.env = env
        self.keep = keep
        self.cycles = {}
        env.at_cycle_end(self._sample)

    def _sample(self, cycle, sample):
        seen = {}
        for channel, core in self.env.cores.items():
            view = core.view
            if view is not None and view.cycle == cycle:
                seen[channel] = int(bool(view.stall))
        self.cycles[cycle] = seen
        self.cycles.pop(cycle - self.keep, None)

    def stalled(self, channel, first, last):
        return {w for w in range(first, last + 1) if self.cycles.get(w, {}).get(channel)}


def fence_stalls(before, fenced, k):
    """Stall cycles of each channel left after the degrading broadcast of cycle k, by the fence table."""
    stalls = {before.lead: set(), before.mid: {k + 1}, before.check: {k + 1, k + 2}}
    if fenced == before.check:
        stalls[before.mid] = {k + 1, k + 2}
    elif fenced == before.lead:
        stalls[before.check] = {k + 1, k + 2, k + 3}
    stalls.pop(fenced)
    return stalls


# Targets
async def target_run(bench, where):
    env = bench.env
    n = env.params["WINDOW"]
    await env.finish(check=False)
    boundary = env.ref.boundary
    latencies = set(boundary.queues["w"].latencies)
    bench.log.info("%s: %d cycles, %d W beats, added latency %s, stall cycles %s, core readies low %s", where,
                   env.ref.cycles, len(boundary.egress_transfers["w"]), sorted(latencies), env.ref.stall_cycles,
                   boundary.core_ready_low)
    bench.check(f"{where}: egress W latency", {n}, latencies)
    bench.check(f"{where}: core-side readies low with the egress ready", 0, sum(boundary.core_ready_low.values()))


def throttle_at_mix(bench, where, channel, before=None):
    """Check the throttle of the lead's control-register writes, scaled from the played rate back to the mix."""
    ref = bench.ref
    first = before or {"cycles": 0, "writes": 0, "throttled": 0}
    cycles = ref.cycles - first["cycles"]
    writes = ref.csr_writes[channel] - first["writes"]
    throttled = ref.throttle[channel] - first["throttled"]
    at_mix = throttled * mix_write_rate() / writes if writes else None
    bench.log.info("%s: %d cycles, %d control-register writes of %s, %d throttled, %s at the mix (target under "
                   "1%%)", where, cycles, writes, channel, throttled,
                   "no writes" if at_mix is None else f"{100 * at_mix:.3f}%")
    bench.check(f"{where}: control-register writes to measure the throttle on", True, writes > 0)
    bench.check(f"{where}: throttle under 1% at the mix", True, at_mix is not None and at_mix < 0.01)


def throttle_point(ref, channel):
    return {"cycles": ref.cycles, "writes": ref.csr_writes[channel], "throttled": ref.throttle[channel]}


async def tcm_restore(bench, where):
    """Flip the next TCM read and check the broadcast in the cycle after the report."""
    env = bench.env
    broadcasts = len(env.broadcasts)
    reports = len(env.ref.reports)
    env.soc.inject_flip(bits=(11,))
    await env.run_until(lambda: len(env.broadcasts) > broadcasts or env.ref.safe_from is not None, 600,
                        f"{where}: the TCM rollback")
    found = [r for r, source, _, _ in env.ref.reports[reports:] if source.startswith("tcm_")]
    seen = env.broadcasts[broadcasts][0] if len(env.broadcasts) > broadcasts else None
    bench.log.info("%s: TCM report in %s, broadcast in %s", where, found[:1] or "no cycle", seen)
    bench.check(f"{where}: restore in the cycle after the TCM report", found[0] + 1 if found else None, seen)
    await env.quiet()


def check_fence_stalls(bench, stalls, degradation, before):
    """Every running channel's stalls after the degrading broadcast, by the fence table and the one-stall rule."""
    env = bench.env
    k = degradation.cycle - 1
    last = k + STALL_WINDOW
    others = [cycle for cycle, _ in env.broadcasts if k < cycle <= last] + \
             [cycle for cycle in env.ref.timeline.restrobes if k < cycle <= last]
    if not bench.check(f"fence of {degradation.channel}: no broadcast or re-strobe in cycles {k + 1} to {last}",
                       [], others):
        return
    rollback = {before.lead: 0, before.mid: 1, before.check: 2}
    for channel, expected in fence_stalls(before, degradation.channel, k).items():
        seen = stalls.stalled(channel, k + 1, last)
        role = before.role(channel)
        bench.log.info("fence of %s in %d: %s (%s before) stalled in %s, the fence table gives %s",
                       degradation.channel, k + 1, channel, role, sorted(seen), sorted(expected))
        bench.check(f"fence of {degradation.channel}: o_{channel}_stall ({role} before) in cycles {k + 1} to "
                    f"{last}", sorted(expected), sorted(seen))
        bench.check(f"fence of {degradation.channel}: stalls of {channel} beyond its rollback, at most one", True,
                    len(seen) - rollback[channel] <= 1)


@cocotb.test(skip=SMALL, timeout_time=4000, timeout_unit="us")
async def test_voting_targets(dut):
    """The targets in voting mode with each lead: one beat per cycle with exactly N added, no error-free stalls,
    and the throttle under 1%."""
    ops = 900
    env, bench = await start(dut, seed=218, program_ops=ops, budget=60000, profile="traffic")
    for lead in CHANNELS:
        await restart(bench, VOTING[lead], program_ops=ops, profile="traffic", script={})
        await target_run(bench, f"{env.mode}, error-free")
        stalls = dict(env.ref.stall_cycles)
        bench.check(f"{env.mode}: error-free stalls of the lead, mid and check", (0, 1, 2),
                    (stalls[env.roles.lead], stalls[env.roles.mid], stalls[env.roles.check]))

    # Throttle on the test plan's mix, played faster and scaled back
    await restart(bench, VOTING["pri"], program_ops=3000, profile=mix_profile(MIX_SPEEDUP))
    await env.finish(check=False)
    throttle_at_mix(bench, "voting", env.lead)
    bench.finish()


@cocotb.test(skip=SMALL, timeout_time=4000, timeout_unit="us")
async def test_voting_fence_targets(dut):
    """A fence of the lead, the mid and the check: every running channel's stalls by the fence table, then the
    targets of lockstep in the two channels left."""
    env, bench = await start(dut, seed=220, program_ops=FENCE_OPS, budget=60000, profile=mix_profile(MIX_SPEEDUP),
                             script=alu_script(FENCE_OPS, [TARGET_FAULT_PC]))
    stalls = StallRecord(env)
    for index, role in enumerate(("lead", "mid", "check")):
        if index:
            await restart(bench, VOTING["pri"], script=alu_script(FENCE_OPS, [TARGET_FAULT_PC]))
        await env.run(60)
        await tcm_restore(bench, f"voting, before the {role} fence")
        channel = channel_of_role(env, role)

        # Arm the stuck output ahead of the program point, which the faulty channel reaches last
        bench.check(f"{role}: {channel} before the stuck program point", True,
                    env.cores[channel].pc < TARGET_FAULT_PC)
        before = env.roles
        fault = StuckOutput(env, channel, TARGET_FAULT_PC)
        fault.start()
        degradation = await wait_degradation(bench)
        fault.stop()
        if not await check_degradation(bench, f"{role} fenced for the targets", channel, CAUSES["retry"]):
            continue
        check_fence_stalls(bench, stalls, degradation, before)

        # The targets of lockstep in the channels left
        where = f"after a {role} fence"
        await env.quiet()
        await tcm_restore(bench, where)
        stalls_before = dict(env.ref.stall_cycles)
        throttle_before = throttle_point(env.ref, env.lead)
        await target_run(bench, where)
        throttle_at_mix(bench, where, env.lead, throttle_before)
        counted = {c: env.ref.stall_cycles[c] - stalls_before[c] for c in env.roles.running}
        bench.log.info("%s: stalls from the quiet point %s", where, counted)
        bench.check(f"{where}: error-free stalls", {c: 0 for c in counted}, counted)
    bench.finish()


@cocotb.test(skip=SMALL, timeout_time=6000, timeout_unit="us")
async def test_voting_cross_domain(dut):
    """The cross-domain bound in voting mode over a phase sweep of the port clock, 250 MHz."""
    from test_link_phases import hub_sweep
    await hub_sweep(dut, 4000, mode="voting", step=2)


async def sweep_after_fence(dut, role):
    """Fence one role by a stuck output, then run the phase sweep in the two channels left."""
    from test_link_phases import hub_sweep
    kept = {}

    async def fence(link_bench):
        env = link_bench.env
        bench = Bench(env)
        kept["bench"] = bench
        channel = channel_of_role(env, role)
        bench.check(f"{role}: {channel} before the stuck program point", True,
                    env.cores[channel].pc < SWEEP_FAULT_PC)
        fault = StuckOutput(env, channel, SWEEP_FAULT_PC)
        fault.start()
        await wait_degradation(bench)
        fault.stop()
        await check_degradation(bench, f"{role} fenced ahead of the sweep", channel, CAUSES["retry"])

        # Return at a rising edge, because the sweep times the port clock from the call
        await env.quiet()
        await env.run(20)

    await hub_sweep(dut, 4000, mode="voting", step=2, prepare=fence, script=alu_script(0, [SWEEP_FAULT_PC]))
    kept["bench"].finish()


@cocotb.test(skip=SMALL, timeout_time=6000, timeout_unit="us")
async def test_voting_cross_domain_lead_fenced(dut):
    """The cross-domain bound over the phase sweep after a fence of the lead, 250 MHz."""
    await sweep_after_fence(dut, "lead")


@cocotb.test(skip=SMALL, timeout_time=6000, timeout_unit="us")
async def test_voting_cross_domain_mid_fenced(dut):
    """The cross-domain bound over the phase sweep after a fence of the mid channel, 250 MHz."""
    await sweep_after_fence(dut, "mid")


@cocotb.test(skip=SMALL, timeout_time=6000, timeout_unit="us")
async def test_voting_cross_domain_check_fenced(dut):
    """The cross-domain bound over the phase sweep after a fence of the check channel, 250 MHz."""
    await sweep_after_fence(dut, "check")
