# Random error stress

import os

import cocotb

from pmltb.cover import cover
from pmltb.core import read_int
from pmltb.env import build_of, make_env
from pmltb.stress import Cover, StressBench

# Cycles of each seed, STRESS_CYCLES in the environment for a longer run
CYCLES = int(os.environ.get("STRESS_CYCLES", "7000"))
RUNS = 3
MODULE_COVER = Cover()
DONE = []


def run_seed(index):
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1")) * 1000 + index


async def stress(dut, index):
    seed = run_seed(index)
    build = build_of(dut)
    bench = StressBench(dut, build, seed, CYCLES, MODULE_COVER)
    await bench.start()
    await bench.run()
    DONE.append(index)

    # List the cover points reached so far by the tests of this module
    bench.log.info("stress: cover points after %d of %d seeds:", len(DONE), RUNS)
    for name, count in MODULE_COVER.lines(build):
        if len(DONE) == RUNS:
            cover(bench.log, f"stress: {name}", count > 0)
        else:
            bench.log.info("  %-66s %d", name, count)
    failures = bench.failures()
    for text in failures[:12]:
        bench.log.error("stress: %s", text)
    assert not failures, f"{len(failures)} failure(s), first: {failures[0]}"


@cocotb.test()
async def test_stress_0(dut):
    """Random errors, resets and backpressure on the first seed of the job."""
    await stress(dut, 0)


@cocotb.test()
async def test_stress_1(dut):
    """Random errors, resets and backpressure on the second seed of the job."""
    await stress(dut, 1)


@cocotb.test()
async def test_stress_2(dut):
    """Random errors, resets and backpressure on the third seed of the job."""
    await stress(dut, 2)


@cocotb.test()
async def test_link_up_after_escalation(dut):
    """After an escalation that follows crossing rollbacks, and a core reset, every link comes up again."""
    bench = StressBench(dut, build_of(dut), 5, 0, Cover())
    env = bench.env
    await bench.start()
    await env.reset()
    stuck = []

    # Answer each rollback command of port 0 with an own rollback a little later
    answer = {"delay": None}

    def own_after_command(port, p, now, sample, drive):
        if port == 0 and sample["rb_valid"] == 1 and answer["delay"] is not None:
            bench.port.cops[0].roll_back_at(p + answer["delay"], 1)
            answer["delay"] = None

    bench.port.watchers.append(own_after_command)
    for round_index, delay in enumerate((1, 2, 1, 3)):
        await env.run(60)
        if stuck:
            break
        await env.run_until(lambda: bench.hub.outstanding(0) >= 1, 200, "a request outstanding")

        # Roll the hub back, answer its command with an own rollback, roll back again and escalate
        answer["delay"] = delay
        first = env.inject("pri", "state", bit=env.pri.layout.trace_offset + round_index)
        await env.wait_cycle(first.broadcast + 5)
        env.chk.inject_state_flip(env.chk.layout.trace_offset + 40 + round_index)
        env.ref.state_flips[("chk", env.cycle + 1)] = 1 << (env.chk.layout.trace_offset + 40 + round_index)
        await env.run(8)
        env.pri.inject_restore_flip(env.pri.layout.trace_offset + 3)
        env.inject("pri", "output", "rf_write")
        await env.run_until(lambda: env.ref.safe_from is not None, 100, "the escalation")
        bench.log.info("round %d: broadcasts %s, escalation in cycle %d (%s)", round_index,
                       sorted(env.ref.broadcasts.items()), env.ref.safe_from, env.ref.safe_cause)
        await env.run(40)
        await env.reset()
        up = {}

        def ready():
            mask = read_int(dut.o_pri_cop_req_ready) or 0
            for port in range(bench.ports):
                if (mask >> port) & 1 and port not in up:
                    up[port] = env.cycle
            return len(up) == bench.ports

        for _ in range(200):
            if ready():
                break
            await env.run(1)
        bench.log.info("round %d (own rollback %d port cycles after the command): links up in cycles %s",
                       round_index, delay, up)
        if len(up) < bench.ports:
            stuck.append(f"round {round_index}: port(s) {[p for p in range(bench.ports) if p not in up]} "
                         f"not up within 200 cycles of the reset")
    for text in stuck:
        bench.log.error("%s", text)
    assert not stuck, stuck[0]


@cocotb.test()
async def test_tcm_copy_of_a_copy(dut):
    """A rollback to the cycle after a broadcast presents there the TCM word that cycle received."""
    env = await make_env(dut, seed=7, program_ops=3000, budget=20000, profile={"tcm": 0.8, "alu": 0.2})
    wrong = []
    for round_index in range(8):
        await env.quiet()
        await env.run(round_index % 2)

        # Roll back once, from a TCM error or a comparator fault, with TCM reads in flight
        start = env.cycle
        if round_index % 4 < 2:
            env.inject("pri", "output", "rf_write")
        else:
            env.soc.inject_flip(bits=(5 + round_index,))
        await env.run_until(lambda: any(k > start for k in env.ref.broadcasts), 300, "the first rollback")
        first = min(k for k in env.ref.broadcasts if k > start)

        # Flip a primary output in the cycle after the broadcast, so that the next target is that cycle
        await env.wait_cycle(first)
        env.inject("pri", "output", "rf_write")
        await env.run(12)
        later = sorted((k, c) for k, c in env.ref.broadcasts.items() if k > first)
        request = env.ref.boundary.tcm_requests.get(first, (False, 0))[0]
        env.log.info("round %d: rollback k=%d C=%d with%s a TCM request in it, then %s", round_index, first,
                     env.ref.broadcasts[first], "" if request else "out", later)
        if later[:1] != [(first + 5, 4)]:
            wrong.append(f"round {round_index}: expected k={first + 5} C=4 after k={first}, seen {later}")
    env.check()
    assert not wrong, wrong[0]
