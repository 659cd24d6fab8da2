# Voting-mode targets

import logging

import cocotb

from pmltb.core import mix_profile, mix_write_rate
from pmltb.faultclass import CAUSES
from pmltb.modes import CHANNELS
from test_voting import (SMALL, VOTING, StuckOutput, alu_script, channel_of_role, check_degradation, restart, start,
                         wait_degradation)

# Program point of the stuck output, past the TCM rollback that comes first
TARGET_FAULT_PC = 300

if SMALL:
    logging.getLogger("cocotb.tb").info("test_voting_targets: voting mode needs the third channel, which only the "
                                        "Large build has, so every test skips in the Small build")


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
