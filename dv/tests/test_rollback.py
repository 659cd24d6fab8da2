# Rollback under injected upsets

import cocotb

from pmltb.cover import cover
from pmltb.env import make_env
from test_lockstep import CAUSE_DISTANCE, expect_escalation, silent_restore_flip

OUTPUT_GROUPS = ("rf_write", "csr_write", "axi", "tcm", "irq", "cop", "read_addr")


def report(env, title, injections):
    env.log.info("%s", title)
    for injection in injections:
        env.log.info("  %s%s", injection.row(), "" if injection.ok else "   <-- differs")


def failed(injections):
    return [i.row() for i in injections if not i.ok]


@cocotb.test()
async def test_flips_under_traffic(dut):
    """State-list and output flips in both channels roll back by C = 4 and leave no trace."""
    env = await make_env(dut, seed=11, program_ops=1400, budget=8000)
    env.soc.set_backpressure(0.15)
    env.soc.irq_rate = 0.02

    plan = []
    for channel in ("pri", "chk"):
        plan += [(channel, "state", None)] * 2
        plan += [(channel, "output", group) for group in OUTPUT_GROUPS]
    env.rng.shuffle(plan)

    injections = []
    for channel, kind, group in plan:
        await env.quiet()
        await env.run(env.rng.randint(5, 40))
        injection = env.inject(channel, kind, group)
        env.log.info("inject %s %s %s in cycle %d", channel, kind, group or "", injection.cycle)
        injections.append(await env.expect(injection))

    await env.finish(check=False)
    report(env, "measured rollback per group (the specification gives C = 4 for every group)", injections)
    wanted = {(channel, group) for channel in ("pri", "chk") for group in ("state",) + OUTPUT_GROUPS}
    rolled = {(i.channel, i.group if i.kind == "output" else "state") for i in injections if i.seen}
    cover(env.log, "Rollback from each comparator group, in each channel", wanted <= rolled)
    for line in env.ref.invariant_summary():
        env.log.info("  %s", line)
    env.check()
    assert not failed(injections), failed(injections)


@cocotb.test()
async def test_rollback_of_exactly_n(dut):
    """A rollback of exactly N: a comparator report in Small, a TCM report and a bad restore in Large."""
    env = await make_env(dut, seed=12, program_ops=900, budget=6000)
    n = env.params["WINDOW"]
    injections = []

    # Small: every comparator report is a rollback of exactly N
    if n == 4:
        for group in ("rf_write", "axi", "csr_write"):
            await env.quiet()
            await env.run(env.rng.randint(5, 20))
            injections.append(await env.expect(env.inject("pri", "output", group)))
        report(env, "comparator rollbacks of C = N = 4", injections)

    # Arm a TCM single error (C = 3) with a bad restore of its target
    async def tcm_with_bad_restore(arm, what):
        await env.quiet()
        start = env.cycle
        bits = arm()
        env.soc.inject_flip(bits=(9,))
        env.log.info("single-bit TCM flip armed in cycle %d, %s restore flip in bits %s", start, what, bits)
        await env.run_until(lambda: any(b[0] > start for b in env.broadcasts), 200, "TCM rollback")
        tcm = [b for b in env.broadcasts if b[0] > start][0]
        await env.run(2 * n)
        later = [b for b in env.broadcasts if b[0] > start]
        env.log.info("broadcasts after the TCM flip: %s", later)
        return tcm[0], later

    def one_bit():
        bit = env.rng.randrange(env.params["STATE_W"])
        env.pri.inject_restore_flip(bit)
        return [bit]

    # Expect the restore check of k + 1 to report in k + 2 and name the target k - 3 (C = 6). In Large the
    # checker is not stalled in k + 3, so the state group also sees the bad restore of k there, but the
    # rollback of C = 6 presented in k + 3 reloads the snapshot of k - 3 and drops that report.
    k, later = await tcm_with_bad_restore(one_bit, "one-bit")
    if n >= 8:
        expected = [(k, 3), (k + 3, 6)]
        assert later == expected, f"restore check: expected {expected}, seen {later}"
    else:
        assert later == [(k, 3)], f"restore check: expected one rollback of C = 3, seen {later}"
        await expect_escalation(env, k + 3, CAUSE_DISTANCE, "restore check after the TCM rollback")
        env.check()

    # Keep the check bits, so that the state group names the cycle before the snapshot (C = 3 + 5 = N in Large)
    if n == 8:
        k, later = await tcm_with_bad_restore(lambda: silent_restore_flip(env.pri, env.rng), "check-bit-neutral")
        expected = [(k, 3), (k + 4, 8)]
        assert later == expected, f"state group after the restore: expected {expected}, seen {later}"
        await env.finish()

    distances = {c for _, c in env.broadcasts}
    cover(env.log, "Rollback of C = 3 (TCM) and of C = N", 3 in distances and n in distances)
    assert not failed(injections), failed(injections)


@cocotb.test()
async def test_register_written_twice(dut):
    """A register written twice within the window reads back correctly after a rollback."""
    large = dut._name.endswith("large")
    script = {}
    points = (150, 300, 450)
    for p in points:
        script[p - 1] = {"kind": "nop"}
        script[p] = {"kind": "alu", "srcs": [7, 7, 7, 7], "dest0": 7, "dest1": 7 if large else None}
        script[p + 1] = {"kind": "alu", "srcs": [7, 9, 7, 9], "dest0": 7, "dest1": None}
        script[p + 2] = {"kind": "alu", "srcs": [7, 7, 8, 8], "dest0": 8, "dest1": None}
        script[p + 3] = {"kind": "nop"}
    env = await make_env(dut, seed=13, program_ops=700, budget=4000, script=script, profile="traffic")

    # Count the writes to x7 in every cycle of the primary
    x7_writes = {}

    def count_writes(cycle, sample):
        for seen, view in list(env.ref.tracks["pri"].views.items()):
            if seen not in x7_writes and view is not None:
                x7_writes[seen] = sum(1 for valid, addr, _ in view.rf_writes if valid and addr == 7)
    env.at_cycle_end(count_writes)

    # Roll back to the first write, between the two writes, and after both
    injections = []
    for p, target in zip(points, (0, 1, 2)):
        await env.quiet()
        await env.wait_pc(env.pri, p + target)
        injection = env.inject("pri", "output", "rf_write")
        env.log.info("x7 written at pc %d and %d, rollback target pc %d in cycle %d", p, p + 1, p + target,
                     injection.cycle)
        injections.append(await env.expect(injection))

    await env.finish(check=False)
    report(env, "rollbacks across two writes of x7", injections)
    window = env.params["WINDOW"]
    written = sorted(cycle for cycle, count in x7_writes.items() if count)
    twice = any(b - a < window for a, b in zip(written, written[1:]))
    both_ports = any(count >= 2 for count in x7_writes.values())
    env.log.info("x7 written in %d cycles, by both ports in %d", len(written),
                 sum(1 for count in x7_writes.values() if count >= 2))

    # Small has one write port, so only the two writes within the window apply there
    reached = twice and len(env.ref.rollbacks) >= len(points) and (both_ports or env.params["ISSUE"] < 2)
    cover(env.log, "Register written twice in the window, by two ports in one cycle", reached)
    summary = env.ref.invariant_summary()
    for line in summary:
        env.log.info("  %s", line)
    env.check()
    for rollback in env.ref.rollbacks:
        assert ("rf", 7) in rollback.verified["pri"], f"x7 not read back after {rollback}"
        assert ("rf", 7) in rollback.verified["chk"], f"checker x7 not read back after {rollback}"
    assert not failed(injections), failed(injections)
