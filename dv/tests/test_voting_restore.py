# Voting mode, a wrong restore after a comparator rollback

import logging

import cocotb

from pmltb.faultclass import CAUSES, STATUS_DEGRADED, STATUS_ROLES, covered_signature
from pmltb.modes import CHANNELS, Mode
from test_voting import (ESCALATION_SIGNATURE, SMALL, STATUS, VOTING, calm, channel_of_role, check_degradation,
                         restart, start)
from test_voting_faults import check_fence, check_restores

# Role whose state flip gives the comparator rollback, other than the role whose restore goes wrong
TRIGGER = {"lead": "mid", "mid": "check", "check": "lead"}
ROLES = ("lead", "mid", "check")
OPS = 400

if SMALL:
    logging.getLogger("cocotb.tb").info("test_voting_restore: voting mode needs the third channel, which only the "
                                        "Large build has, so every test skips in the Small build")


def fenced_mode(before, channel):
    """The lockstep mode that the fence table leaves after fencing one channel of a voting mode."""
    left = tuple(name for name in before.running if name != channel)
    return Mode(left, before.mid if channel == before.lead else before.lead)


async def wrong_restore_case(bench, role, degrade=True):
    """A comparator rollback (C = 4) whose restore the role's core loads with one bit flipped.

    The restore check reports in k + 2 and its broadcast of C = 7 in k + 3 falls in the cycle of the
    comparator's state report about the wrong state, which that broadcast drops.
    """
    env = bench.env
    before = env.roles
    channel = channel_of_role(env, role)
    core = env.cores[channel]
    what = f"{env.mode}: restore of the {role} channel ({channel}) loaded with one bit wrong"

    # Flip a state bit of another role for the comparator, and arm a restore flip below the trace, which
    # would only reach the state group
    await env.run(env.rng.randint(40, 160))
    await calm(env)
    injection = env.inject(TRIGGER[role], "state")
    bit = env.rng.randrange(core.layout.trace_offset)
    core.inject_restore_flip(bit)
    k = injection.broadcast
    bench.log.info("%s: %s state flipped for cycle %d, comparator rollback due in %d, restore bit %d (%s)", what,
                   channel_of_role(env, TRIGGER[role]), injection.cycle, k, bit, core.layout.field_of(bit))
    await env.run_until(lambda: env.cycle >= k + 8 or env.ref.safe_from is not None, 60, f"{what}: cycle {k + 8}")

    # Check the two rollbacks and that the flip went into the comparator rollback's restore
    seen = [(cycle, distance) for cycle, distance in env.broadcasts if injection.cycle <= cycle <= k + 8]
    bench.log.info("%s: broadcasts %s, model escalation from %s, %s", what, seen, env.ref.safe_from,
                   env.ref.degradation)
    ok = bench.check(f"{what}: restore flip loaded in cycle {k}", True, ("restore", bit, k) in core.log)
    ok &= bench.check(f"{what}: broadcasts", [(k, 4), (k + 3, 7)], seen)
    ok &= bench.check(f"{what}: model escalation", None, env.ref.safe_from)
    ok &= bench.check(f"{what}: model state report of {k + 3} on the state restored in {k}", True,
                      any(report[:3] == (k + 3, "state", k) for report in env.ref.reports))
    if not ok:
        return False

    if not degrade:
        ok &= bench.check(f"{what}: no degradation", None, env.ref.degradation)
        ok &= check_restores(bench, what, k + 3, 7)
        status = await bench.check_status(what)
        ok &= bench.check(f"{what}: STATUS roles", hex(before.status("large")), hex(status & STATUS_ROLES))
        return ok

    # Check the fence, its record and every running channel's restore in the degrading broadcast
    ok &= check_fence(bench, what, channel, k + 3, 7)
    degradation = env.ref.degradation
    ok &= bench.check(f"{what}: degradation signature", hex(covered_signature(channel, "restore", 0)),
                      hex(degradation.signature) if degradation else None)
    ok &= check_restores(bench, what, k + 3, 7)
    after = fenced_mode(before, channel)
    ok &= bench.check(f"{what}: roles after the fence (lead, mid, check)", (after.lead, None, after.check),
                      (env.roles.lead, env.roles.mid, env.roles.check))
    ok &= await check_degradation(bench, what, channel, CAUSES["stored"])
    status = await bench.read(STATUS)
    ok &= bench.check(f"{what}: STATUS roles and degradation", hex(after.status("large") | STATUS_DEGRADED),
                      hex(status & (STATUS_ROLES | STATUS_DEGRADED)))
    ok &= bench.check(f"{what}: ESCALATION_SIGNATURE", 0, await bench.read(ESCALATION_SIGNATURE))
    return ok


async def run_cases(dut, seed, leads, degrade):
    env, bench = await start(dut, seed=seed, lead=leads[0], program_ops=OPS, budget=30000, profile="traffic")
    first = True
    for lead in leads:
        for role in ROLES:
            if not first:
                await restart(bench, VOTING[lead], program_ops=OPS)
            first = False
            if not degrade:
                await bench.set_degradation(False)
            ok = await wrong_restore_case(bench, role, degrade)

            # Run the program out against the golden run, unless the block has stopped
            if ok:
                await env.finish(check=False)
                await bench.check_status(f"{env.mode}: end of the program")
                await bench.check_voting_counts(f"{env.mode}: end of the program")
            kind = "degrading" if degrade else "rolled back with degradation disabled"
            bench.cover(f"Restore loaded wrong after a comparator rollback, {kind}, each lead and role: {lead}, {role}",
                        ok and not env.ref.all_failures())
    bench.finish()


@cocotb.test(skip=SMALL)
async def test_wrong_restore_degrades(dut):
    """With the primary leading, a restore loaded with one bit wrong after a comparator rollback in the lead, the
    mid and the check channel: a rollback of C = 7, and a cause-7 degradation that fences that channel."""
    await run_cases(dut, 231, ("pri",), degrade=True)


@cocotb.test(skip=SMALL)
async def test_wrong_restore_degrades_other_leads(dut):
    """The same with the checker and with the third channel leading."""
    await run_cases(dut, 232, ("chk", "third"), degrade=True)


@cocotb.test(skip=SMALL)
async def test_wrong_restore_degradation_disabled(dut):
    """With CONTROL [4] clear, the same faults roll back with C = 7 and the program ends with no fence."""
    await run_cases(dut, 233, CHANNELS, degrade=False)
