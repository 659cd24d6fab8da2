# Lockstep corner cases: repeated errors, resets, bad restores, retries

import cocotb

from pmltb.cover import cover
from pmltb.env import Injection, make_env
from pmltb.refmodel_boundary import SECDED_COLUMNS
from pmltb.store import Store, codeword_bit

STATUS = 0x014
CAUSE_DISTANCE = 1
CAUSE_RETRY = 2
CAUSE_BEFORE_RESET = 4
CAUSE_STORED = 7
ESCALATION_POINT = "Escalation by distance, by retry limit and by a target before cycle 0"
RESTORE_POINT = "Bad restore found by the restore check, and by the state group when the check bits agree"
STATE_SLICE_W = 64


def silent_restore_flip(core, rng):
    """Arm a restore flip of four trace bits in one slice whose check-bit columns cancel.

    The restore check compares check bits only, so such a load passes it and is
    left to the comparator's state group. Returns the flipped bits.
    """
    layout = core.layout
    base = STATE_SLICE_W * -(-layout.trace_offset // STATE_SLICE_W)
    assert base + STATE_SLICE_W <= layout.state_w, "no whole slice in the trace field"
    while True:
        picked = rng.sample(range(STATE_SLICE_W), 3)
        column = SECDED_COLUMNS[picked[0]] ^ SECDED_COLUMNS[picked[1]] ^ SECDED_COLUMNS[picked[2]]
        if column in SECDED_COLUMNS and SECDED_COLUMNS.index(column) not in picked:
            bits = [base + index for index in picked + [SECDED_COLUMNS.index(column)]]
            break
    for bit in bits:
        core.inject_restore_flip(bit)
    return bits


def check_injections(env, title, injections):
    env.log.info("%s", title)
    bad = []
    for injection in injections:
        env.log.info("  %s%s", injection.row(), "" if injection.ok else "   <-- differs")
        if not injection.ok:
            bad.append(injection.row())
    return bad


async def expect_escalation(env, cycle, cause, what):
    """Check that the block is in the safe state from the given cycle and reports the cause."""
    await env.wait_cycle(cycle + 4)
    stalls = (env.ref.tracks["pri"].views.get(cycle), env.ref.tracks["chk"].views.get(cycle))
    stalled = all(view is not None and view.stall for view in stalls)
    before = [view for view in (env.ref.tracks["pri"].views.get(cycle - 1),) if view is not None]
    assert stalled, f"{what}: both stalls high from cycle {cycle} expected"
    assert not any(view.stall for view in before), f"{what}: o_pri_stall already high in cycle {cycle - 1}"
    assert not [b for b in env.broadcasts if b[0] >= cycle], f"{what}: broadcast in the safe state"
    await env.run(64)
    status, error = await env.apb_read(STATUS)
    env.log.info("%s: safe state from cycle %d, STATUS 0x%08x", what, cycle, status or 0)
    assert error == 0, f"{what}: STATUS read answered with PSLVERR"
    assert status & 1, f"{what}: STATUS safe-state bit low"
    assert (status >> 8) & 7 == cause, f"{what}: escalation cause {(status >> 8) & 7}, expected {cause}"
    return stalled and status & 1 and (status >> 8) & 7


@cocotb.test()
async def test_second_error_during_replay(dut):
    """A second error while the first rollback replays, from the same and from another group."""
    env = await make_env(dut, seed=21, program_ops=1000, budget=5000)
    env.soc.set_backpressure(0.1)
    injections = []
    replays = {}
    for first, second, delay in ((("pri", "output", "rf_write"), ("pri", "output", "rf_write"), 1),
                                 (("pri", "output", "axi"), ("chk", "state", None), 3),
                                 (("chk", "output", "tcm"), ("pri", "state", None), 2)):
        await env.quiet()
        await env.run(env.rng.randint(5, 30))
        one = env.inject(*first)
        injections.append(await env.expect(one))
        await env.wait_cycle(one.broadcast + delay)
        two = env.inject(*second)
        env.log.info("second error in cycle %d, %d cycles into the replay", two.cycle, two.cycle - one.broadcast - 1)
        injections.append(await env.expect(two))

        # Count a second error that was reported during the replay and rolled back
        in_replay = one.seen and one.broadcast < two.cycle <= one.broadcast + one.distance
        same = (first[1], first[2]) == (second[1], second[2])
        replays[same] = replays.get(same, False) or bool(in_replay and two.seen)

    await env.finish(check=False)
    bad = check_injections(env, "first and second errors", injections)
    cover(env.log, "Second error in a replay, same group and other group", replays.get(True) and replays.get(False))
    env.check()
    assert not bad, bad


@cocotb.test()
async def test_two_reports_in_one_cycle(dut):
    """Two reports in the same cycle give one rollback."""
    env = await make_env(dut, seed=22, program_ops=800, budget=4000)
    injections = []

    # Two output groups of one cycle
    await env.quiet()
    await env.run(11)
    injections.append(env.inject("pri", "output", "rf_write"))
    injections.append(env.inject("pri", "output", "tcm"))
    for injection in injections[-2:]:
        await env.expect(injection)

    # An output group of cycle t and the state group of t + 1 are both reported in t + 3
    await env.quiet()
    await env.run(7)
    output = env.inject("pri", "output", "axi")
    await env.run(1)
    state = env.inject("pri", "state")
    assert output.broadcast == state.broadcast
    injections += [await env.expect(output), await env.expect(state)]

    await env.finish(check=False)
    bad = check_injections(env, "pairs of reports in one cycle", injections)
    pairs = (injections[0:2], injections[2:4])
    shared = [a.broadcast == b.broadcast and a.ok and b.ok for a, b in pairs]
    cover(env.log, "Two reports in one cycle", all(shared))
    env.check()
    assert not bad, bad


@cocotb.test()
async def test_errors_after_reset(dut):
    """Errors in the first cycles after reset; a target before cycle 0 escalates."""
    env = await make_env(dut, seed=23, program_ops=300, budget=3000)
    bit = env.rng.randrange(env.params["STATE_W"])

    # State of cycle 0 wrong in the primary: the report names cycle -1
    await env.reset(during=lambda edge: edge == 3 and env.pri.inject_state_flip(bit))
    causes = [await expect_escalation(env, 3, CAUSE_BEFORE_RESET, "primary state flip in cycle 0")]

    # Errors whose report names cycle 0: a rollback to cycle 0
    injections = []
    for channel, kind, group, cycle in (("pri", "output", "rf_write", 0), ("pri", "state", None, 1),
                                        ("chk", "output", "read_addr", 2), ("chk", "state", None, 3)):
        core = env.pri if channel == "pri" else env.chk
        if kind == "output":
            # Armed during reset, so it lands in the channel's first unstalled cycle
            flip = env.rng.randrange(4096)
            await env.reset(during=lambda edge: edge == 3 and core.inject_output_flip(group, flip))
            injection = Injection(channel, kind, group, flip, cycle, 4, 4)
        else:
            await env.reset()
            await env.wait_cycle(cycle - 1)
            injection = env.inject(channel, kind, group)
        env.log.info("%s %s error in cycle %d after reset", channel, kind, injection.cycle)
        injections.append(await env.expect(injection))
        await env.run(3 * env.params["WINDOW"])
        env.check()

    # State of cycle 0 wrong in the checker: also names cycle -1
    await env.reset(during=lambda edge: edge == 3 and env.chk.inject_state_flip(bit))
    causes.append(await expect_escalation(env, 3, CAUSE_BEFORE_RESET, "checker state flip in its first cycle"))

    # A clean run after all that
    await env.reset()
    await env.finish(check=False)
    bad = check_injections(env, "errors right after reset", injections)
    cover(env.log, ESCALATION_POINT, causes == [CAUSE_BEFORE_RESET] * 2)
    env.check()
    assert not bad, bad


@cocotb.test()
async def test_restored_state_mismatch(dut):
    """A bad restore in either channel is found by the restore check, or by the state group when it cannot see it."""
    env = await make_env(dut, seed=24, program_ops=600, budget=4000)
    n = env.params["WINDOW"]
    causes = []
    outcomes = []
    for channel in ("pri", "chk"):
        core = env.pri if channel == "pri" else env.chk

        # Flip one bit of the load, which the restore check in k + 1 finds and reports in k + 2, naming
        # k - 4 (C = 7)
        await env.quiet()
        await env.run(env.rng.randint(5, 20))
        core.inject_restore_flip(env.rng.randrange(env.params["STATE_W"]))
        injection = await env.expect(env.inject("pri", "output", "rf_write"))
        k = injection.broadcast
        assert injection.ok, injection.row()
        env.log.info("%s restore flipped in broadcast cycle %d; the restore check names cycle %d, C = 7, N = %d",
                     channel, k, k - 4, n)
        if n >= 7:
            # The checker runs in k + 3, so the state group sees the bad restore of k there too. The
            # rollback of k + 3 reloads the snapshot of k - 4, which drops that report, and the run goes on.
            await env.quiet()
            seen = [b for b in env.broadcasts if b[0] >= k]
            expected = [(k, 4), (k + 3, 7)]
            env.log.info("%s restore check: broadcasts %s, expected %s, safe state %s", channel, seen, expected,
                         "none" if env.ref.safe_from is None else f"from {env.ref.safe_from}")
            assert seen == expected, f"{channel} restore check: expected {expected}, seen {seen}"
            assert env.ref.safe_from is None, f"{channel} restore check: escalation after the rollback of C = 7"
            outcomes.append("rollback")
        else:
            causes.append(await expect_escalation(env, k + 3, CAUSE_DISTANCE, f"{channel} restore check"))
            outcomes.append("escalation")
        env.check()
        await env.reset()

        # Flip four bits that keep the check bits, so that only the state group sees it and names k - 5 (C = 9)
        await env.quiet()
        await env.run(env.rng.randint(5, 20))
        bits = silent_restore_flip(core, env.rng)
        injection = await env.expect(env.inject("pri", "output", "rf_write"))
        k = injection.broadcast
        assert injection.ok, injection.row()
        env.log.info("%s restore flipped in bits %s in broadcast cycle %d; the state group names cycle %d, "
                     "C = 9 > N = %d", channel, bits, k, k - 5, n)
        causes.append(await expect_escalation(env, k + 4, CAUSE_DISTANCE, f"{channel} restore mismatch"))
        outcomes.append("state group")
        env.check()
        await env.reset()
    cover(env.log, ESCALATION_POINT, bool(causes) and all(cause == CAUSE_DISTANCE for cause in causes))
    cover(env.log, RESTORE_POINT, len(outcomes) == 4)

    await env.finish()


@cocotb.test()
async def test_retry_limit(dut):
    """A fault that repeats on every replay escalates after exactly the retry limit."""
    point = 120
    env = await make_env(dut, seed=25, program_ops=400, budget=3000,
                         script={point - 1: {"kind": "nop"}, point: {"kind": "alu"}})
    limit = env.params["RETRY_LIMIT"]
    causes = []
    retries = []
    for channel in ("pri", "chk"):
        core = env.pri if channel == "pri" else env.chk
        core.inject_persistent(point, env.rng.randrange(env.params["XLEN"]))
        await env.wait_pc(env.pri, point)
        first = env.cycle + 1
        expected = [(first + 4 + 5 * i, 4) for i in range(limit + 1)]
        escalation = first + 4 + 5 * (limit + 1)
        await env.wait_cycle(escalation + 2)
        seen = [b for b in env.broadcasts if b[0] >= first]
        env.log.info("%s: wrong value at pc %d first in cycle %d; broadcasts %s; escalation expected from %d",
                     channel, point, first, seen, escalation)
        assert seen == expected, f"expected {expected}, seen {seen}"
        retries.append(len(seen))
        causes.append(await expect_escalation(env, escalation, CAUSE_RETRY, f"{channel} repeating fault"))
        env.check()
        await env.reset()
    cover(env.log, ESCALATION_POINT, causes == [CAUSE_RETRY] * 2)
    cover(env.log, "Retry count reaching the limit", retries == [limit + 1] * 2)
    await env.finish()


@cocotb.test()
async def test_retired_word_upset(dut):
    """A flipped register-file word is corrected with one rollback, and two flipped bits escalate."""
    env = await make_env(dut, seed=27, program_ops=300, budget=4000)
    env.ref.store_strict = True
    store = Store(env)
    xlen = env.params["XLEN"]
    outcomes = []
    for channel in ("pri", "chk"):
        core = env.pri if channel == "pri" else env.chk
        for count in (1, 2):
            # Flip a retired word in the cycle the channel reads it
            await env.quiet()
            while True:
                cycle = await store.next_cycle()
                addresses, _ = core.model.read_addresses(core.layout.unpack(core.state))
                where = env.ref.store_location(channel, "rf", addresses[0], cycle)
                if cycle > 12 and where is not None and where[0] == "rf_word":
                    break
            bits = [codeword_bit("rf_word", env.params, "data", cycle % xlen)]
            if count == 2:
                bits.append(codeword_bit("rf_word", env.params, "check", 1))
            store.deposit(channel, "rf_word", where[1], bits)
            distance = 2 if channel == "pri" else 4
            if count == 1:
                await env.wait_cycle(cycle + 3 * env.params["WINDOW"])
                seen = [b for b in env.broadcasts if b[0] >= cycle]
                env.log.info("%s x%d flipped and read in %d: broadcasts %s", channel, where[1], cycle, seen)
                assert seen == [(cycle + 2, distance)], f"expected [({cycle + 2}, {distance})], seen {seen}"
                assert env.ref.safe_from is None, "escalation for a single upset"
                outcomes.append("corrected")
            else:
                cause = await expect_escalation(env, cycle + 2, CAUSE_STORED, f"{channel} double in x{where[1]}")
                outcomes.append(cause)
                env.check()
                await env.reset()
    cover(env.log, "Retired-word upset corrected, and escalated with cause 7 when double",
          outcomes == ["corrected", CAUSE_STORED] * 2)
    await env.finish()


@cocotb.test()
async def test_checker_skew(dut):
    """The checker is stalled for exactly two cycles after every rollback and stays two cycles behind."""
    env = await make_env(dut, seed=26, program_ops=1200, budget=6000)
    env.soc.set_backpressure(0.1)
    env.soc.irq_rate = 0.03
    seen = []

    def on_rollback(cycle, distance):
        seen.append(cycle)
    env.on_rollback(on_rollback)

    kinds = [("pri", "state", None), ("pri", "output", "rf_write"), ("chk", "state", None),
             ("chk", "output", "axi"), ("pri", "output", "irq"), ("chk", "output", "tcm")]
    checked = 0
    for index in range(12):
        await env.quiet(env.rng.choice((2 * env.params["WINDOW"] + 6, 3 * env.params["WINDOW"])))
        await env.run(env.rng.randint(3, 25))
        env.inject(*kinds[index % len(kinds)])
        await env.run(12)

        # Checker stalled in k + 1 and k + 2 only, then two cycles behind the primary
        while seen and seen[0] + 3 <= env.cycle:
            k = seen.pop(0)
            if any(b[0] in (k + 1, k + 2, k + 3) for b in env.broadcasts):
                continue
            views = [env.ref.tracks["chk"].views.get(k + i) for i in range(4)]
            pri = env.ref.tracks["pri"].views.get(k + 1)
            pattern = [v.stall for v in views[1:]]
            env.log.info("broadcast %d: checker stalls in k+1..k+3 %s", k, pattern)
            assert pattern == [1, 1, 0], f"checker stalls after broadcast {k}: {pattern}"
            assert views[3].state == pri.state, f"checker state in {k + 3} is not the primary's of {k + 1}"
            checked += 1
    env.log.info("%d broadcasts, skew checked after %d of them", len(env.broadcasts), checked)
    assert checked >= 8, "too few rollbacks could be checked"
    await env.finish()
