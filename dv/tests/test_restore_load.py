# Wrong restore loads after a comparator rollback

import cocotb

from pmltb.core import read_int
from pmltb.cover import cover
from pmltb.env import make_env
from pmltb.faultclass import CAUSES, SUSPECT, covered_signature
from pmltb.modes import DEFAULT, NAMES, Mode
from pmltb.store import SLICE_W, Store
from test_lockstep import CAUSE_DISTANCE, expect_escalation

STATUS = 0x014
RECORD_PORTS = ("o_escalate_cause", "o_escalate_signature", "o_escalate_suspect", "o_escalate_permanent")
LEADS = {"pri": DEFAULT, "chk": Mode(("pri", "chk"), "chk")}

# A made-up control-register write in one channel can overflow the sparse buffer on the rollback, so that
# group is left out
MISMATCH_GROUPS = ("rf_write", "axi", "tcm", "read_addr")

# Data bit of the second snapshot slice, in the codeword layout
SNAPSHOT_BIT = SLICE_W + 5


def spread_bits(width, offset):
    """Bits in the bottom, quarter, middle and three-quarter slices of the state list, and near its top."""
    bits = [(width * step) // 4 + (17 * offset + 29 * step) % 64 for step in range(4)]
    return bits + [width - 1 - offset]


def record_text(values):
    cause, signature, suspect, permanent = values
    return f"({cause}, {'X' if signature is None else hex(signature)}, {suspect}, {permanent})"


class Checks:
    """Problems of one test, logged as they are found and asserted at the end."""

    def __init__(self, env):
        self.env = env
        self.problems = []
        self.mismatches = 0
        env.at_cycle_end(self._watch_record)

    def fail(self, what, expected, seen):
        text = f"{what}: expected {expected}, seen {seen}"
        self.problems.append(text)
        if len(self.problems) <= 12:
            self.env.log.error("%s", text)

    def check(self, what, expected, seen):
        if expected != seen:
            self.fail(what, expected, seen)
        return expected == seen

    # Compare the record on the outputs with the model's in every cycle, keeping the first few mismatches
    def _watch_record(self, cycle, sample):
        env = self.env
        seen = tuple(read_int(getattr(env.dut, name)) for name in RECORD_PORTS)
        expected = env.ref.classifier.expected_outputs(cycle)
        if seen != expected:
            self.mismatches += 1
            if self.mismatches <= 4:
                self.fail(f"cycle {cycle}: escalation record (cause, signature, suspect, permanent)",
                          record_text(expected), record_text(seen))

    def finish(self, point, reached):
        for failure in self.env.ref.all_failures()[:12]:
            self.fail("reference model", "no mismatch", failure)
        cover(self.env.log, point, reached and not self.problems)
        assert not self.problems, f"{len(self.problems)} problem(s), first: {self.problems[0]}"


async def restore_check_escalation(env, checks, what, role, k, first):
    """Expect the restore check of a role to escalate by distance from cycle first, after a broadcast in k."""
    await expect_escalation(env, first, CAUSE_DISTANCE, what)
    physical = env.roles.lead if role == "pri" else env.roles.check
    record = env.ref.classifier.record
    seen = None if record is None else (record.cause, hex(record.signature), record.suspect, record.report)
    expected = (CAUSES["distance"], hex(covered_signature(physical, "restore", 0)), SUSPECT[physical], first - 1)
    env.log.info("%s: safe state from %s, %s", what, env.ref.safe_from, record)
    checks.check(f"{what}: model record (cause, signature, suspect, report cycle)", expected, seen)
    checks.check(f"{what}: broadcasts", [(k, 4)], [b for b in env.broadcasts if b[0] >= k])
    status, _ = await env.apb_read(STATUS)
    checks.check(f"{what}: STATUS [25:23] suspect", SUSPECT[physical], ((status or 0) >> 23) & 7)
    return "escalation"


def check_recovery(env, checks, what, role, k, restore, distance, restore_check):
    """Check the rollback that the restore check of a restore in cycle restore gives, with no state report kept.

    The restore check reports in restore_check, the state report of the bad load comes in the broadcast
    cycle restore_check + 1 and the rollback of that cycle drops it.
    """
    second = restore_check + 1
    seen = [b for b in env.broadcasts if b[0] >= k]
    env.log.info("%s: broadcasts %s, expected [(%d, 4), (%d, %d)]", what, seen, k, second, distance)
    ok = checks.check(f"{what}: broadcasts", [(k, 4), (second, distance)], seen)
    ok &= checks.check(f"{what}: first cycle of the safe state", None, env.ref.safe_from)
    found = [(entry[1], entry[6]) for entry in env.ref.stored_findings
             if entry[0] == "finding" and entry[1] >= k and entry[3] == "restore_check"]
    ok &= checks.check(f"{what}: restore-check reports (cycle, named cycle)", [(restore_check, k - 4)], found)
    states = [(r, named) for r, source, named, _ in env.ref.reports if source == "state" and k < r <= second + 1]
    ok &= checks.check(f"{what}: state reports (cycle, named cycle)", [(second, restore)], states)
    rollback = next((rb for rb in env.ref.rollbacks if rb.cycle == second), None)
    ok &= checks.check(f"{what}: reports kept for the rollback of {second}",
                       [(f"stored_{role}", k - 4, ("restore",))], None if rollback is None else rollback.reports)
    return "rollback" if ok else None


async def bad_load(env, checks, role, bit, side, group):
    """Spoil one bit of a role's load of the C = 4 restore and check what follows.

    Returns the outcome: "rollback" in Large, "escalation" in Small, or None when a step missed.
    """
    core = env.role_of(role)
    what = f"{NAMES[env.lead]} leading, {NAMES[core.prefix]} load bit {bit} ({core.layout.field_of(bit)})"

    # Arm the flip, then make the comparator report a mismatch from either side
    await env.quiet()
    await env.run(env.rng.randint(5, 20))
    if any(c.done for c in env.running):
        checks.fail(f"{what}: program at the injection", "running", "ended")
        return None
    core.inject_restore_flip(bit)
    injection = await env.expect(env.inject(side, "output", group))
    k = injection.broadcast
    env.log.info("%s: %s output mismatch in cycle %d, broadcast of C = 4 expected in %d, seen %s", what,
                 NAMES[env.role_of(side).prefix], injection.cycle, k, injection.seen)
    if not checks.check(f"{what}: comparator rollback", [(k, 4)], injection.seen):
        return None
    if not checks.check(f"{what}: flip loaded in {k}", True, ("restore", bit, k) in core.log):
        return None

    # Expect the restore check of k + 1 to report in k + 2, naming k - 4 (C = 7)
    if env.params["WINDOW"] < 7:
        return await restore_check_escalation(env, checks, what, role, k, k + 3)
    await env.quiet()
    return check_recovery(env, checks, what, role, k, k, 7, k + 2)


async def bad_restrobe_load(env, checks, store, role, bit, side):
    """Upset the snapshot that a rollback of C = 4 restores to a role, and spoil one bit of its re-strobe.

    Returns "rollback", "escalation" or None when a step missed.
    """
    core = env.role_of(role)
    what = f"{NAMES[env.lead]} leading, {NAMES[core.prefix]} re-strobe load bit {bit} ({core.layout.field_of(bit)})"

    # Start the comparator rollback and upset the snapshot that it restores to the role
    await env.quiet()
    await env.run(env.rng.randint(5, 20))
    if any(c.done for c in env.running):
        checks.fail(f"{what}: program at the injection", "running", "ended")
        return None
    cycle = await store.next_cycle()
    injection = env.inject(side, "output", "rf_write")
    k = injection.broadcast
    target = k - 4 + (2 if role == "chk" else 0)
    while cycle <= target:
        cycle = await store.next_cycle()
    store.deposit(role, "snapshot", target, [SNAPSHOT_BIT])

    # Arm the flip only now, so that it lands on the re-strobe in k + 1 and not on the restore of k
    while cycle < k + 1:
        cycle = await store.next_cycle()
    core.inject_restore_flip(bit)
    await env.wait_cycle(k + 2)
    view = env.ref.tracks[role].views.get(k + 1)
    restrobed = view is not None and bool(view.restore_valid) and not view.rollback_valid
    env.log.info("%s: broadcast of C = 4 expected in %d, seen %s, re-strobe in %d %s", what, k,
                 [b for b in env.broadcasts if b[0] >= k], k + 1, "seen" if restrobed else "missing")
    if not checks.check(f"{what}: re-strobe in {k + 1}", True, restrobed):
        return None
    if not checks.check(f"{what}: flip loaded in {k + 1}", True, ("restore", bit, k + 1) in core.log):
        return None

    # Expect the restore check of the re-strobe to report in k + 3, naming k - 4 (C = 8). The lead's state
    # report comes in k + 4 and names the re-strobe cycle. The check channel runs in k + 3, so its state
    # report comes there, names the broadcast cycle and is retargeted to k - 5 (C = 9).
    if role == "chk":
        outcome = await restore_check_escalation(env, checks, what, role, k, k + 4)
        states = [(r, named) for r, source, named, _ in env.ref.reports if source == "state" and k < r <= k + 3]
        checks.check(f"{what}: state reports (cycle, named cycle)", [(k + 3, k)], states)
        return outcome
    if env.params["WINDOW"] < 8:
        return await restore_check_escalation(env, checks, what, role, k, k + 4)
    await env.quiet()
    return check_recovery(env, checks, what, role, k, k + 1, 8, k + 3)


async def restore_load_case(dut, seed, lead, channel):
    """Run the bad loads of one channel with one lead and check each, then the program to its end."""
    mode = LEADS[lead]
    env = await make_env(dut, seed=seed, program_ops=1000, budget=12000, profile="traffic", mode=mode)
    env.soc.set_backpressure(0.1)
    env.soc.irq_rate = 0.02
    checks = Checks(env)
    role = "pri" if channel == lead else "chk"
    offset = 2 * list(LEADS).index(lead) + (channel != lead)
    bits = spread_bits(env.params["STATE_W"], offset)
    env.log.info("%s mode, %s loads wrong in bits %s", env.mode, NAMES[channel], bits)
    expected = "rollback" if env.params["WINDOW"] >= 7 else "escalation"
    outcomes = []
    for index, bit in enumerate(bits):
        side = ("chk", "pri")[index % 2]
        group = MISMATCH_GROUPS[(index + offset) % len(MISMATCH_GROUPS)]
        outcomes.append(await bad_load(env, checks, role, bit, side, group))
        if outcomes[-1] == "escalation":
            env.check()
            await env.reset(mode=mode)

        # Stop at an escalation that should have been a rollback, because the program cannot end
        elif env.ref.safe_from is not None:
            break

    # Run the program to its end against the golden run and the egress and replay model
    if env.ref.safe_from is None:
        await env.finish(check=False)
    env.log.info("%s mode, %s loads: outcomes %s, %d broadcasts in the last run", env.mode, NAMES[channel],
                 outcomes, len(env.broadcasts))
    checks.finish("Wrong restore load after a comparator rollback, rolled back with C = 7 in Large and escalated "
                  "in Small", outcomes == [expected] * len(bits))


async def restrobe_load_case(dut, seed, role):
    """Run the bad re-strobe loads of one role with each lead, then the program to its end."""
    env = await make_env(dut, seed=seed, program_ops=1000, budget=12000, profile="traffic", mode=LEADS["pri"])
    checks = Checks(env)
    store = Store(env)
    expected = "rollback" if role == "pri" and env.params["WINDOW"] >= 8 else "escalation"
    reached = True
    for index, (lead, mode) in enumerate(LEADS.items()):
        if index:
            await env.reset(mode=mode)
        env.soc.set_backpressure(0.1)
        bits = spread_bits(env.params["STATE_W"], 4 + 2 * index + (role == "chk"))[::2]
        env.log.info("%s mode, %s re-strobe loads wrong in bits %s", env.mode, NAMES[env.role_of(role).prefix],
                     bits)
        outcomes = []
        for number, bit in enumerate(bits):
            outcomes.append(await bad_restrobe_load(env, checks, store, role, bit, ("chk", "pri")[number % 2]))
            if outcomes[-1] == "escalation":
                env.check()
                await env.reset(mode=mode)
            elif env.ref.safe_from is not None:
                break
        if env.ref.safe_from is not None:
            reached = False
            break
        await env.finish(check=False)
        env.log.info("%s mode: outcomes %s, expected %s", env.mode, outcomes, expected)
        reached &= outcomes == [expected] * len(bits)
    checks.finish("Wrong re-strobe load after a comparator rollback, the lead's rolled back with C = 8 in Large "
                  "and the check channel's escalated", reached)


@cocotb.test()
async def test_primary_load_primary_leading(dut):
    """The primary loads its restore with one bit wrong after a comparator rollback, the primary leading."""
    await restore_load_case(dut, 131, "pri", "pri")


@cocotb.test()
async def test_checker_load_primary_leading(dut):
    """The checker loads its restore with one bit wrong after a comparator rollback, the primary leading."""
    await restore_load_case(dut, 132, "pri", "chk")


@cocotb.test()
async def test_checker_load_checker_leading(dut):
    """The checker loads its restore with one bit wrong after a comparator rollback, the checker leading."""
    await restore_load_case(dut, 133, "chk", "chk")


@cocotb.test()
async def test_primary_load_checker_leading(dut):
    """The primary loads its restore with one bit wrong after a comparator rollback, the checker leading."""
    await restore_load_case(dut, 134, "chk", "pri")


@cocotb.test()
async def test_lead_restrobe_load(dut):
    """The lead loads the re-strobe of an upset snapshot with one bit wrong, with each channel leading."""
    await restrobe_load_case(dut, 135, "pri")


@cocotb.test()
async def test_check_restrobe_load(dut):
    """The check channel loads the re-strobe of an upset snapshot with one bit wrong, with each channel
    leading."""
    await restrobe_load_case(dut, 136, "chk")
