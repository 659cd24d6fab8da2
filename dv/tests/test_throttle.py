# Error-free stalls and the control-register throttle

import os

import cocotb

from pmltb.core import mix_profile, mix_write_rate
from pmltb.cover import cover
from pmltb.env import make_env

# The default run plays the test plan's mix this many times faster; PML_LONG=1 plays it as given
SPEEDUP = 20
SHORT_CYCLES = 4000
LONG_CYCLES = 200_000
REFUSED_POINT = "Control-register write refused by the throttle, and in a broadcast cycle"


@cocotb.test()
async def test_no_error_free_stalls(dut):
    """Without errors nothing stalls but the throttle, and the throttle stays under 1%."""
    long = bool(os.environ.get("PML_LONG"))
    speedup = 1 if long else SPEEDUP
    cycles = LONG_CYCLES if long else SHORT_CYCLES
    env = await make_env(dut, seed=41, program_ops=int(cycles * 0.85), budget=cycles * 2,
                         profile=mix_profile(speedup))
    env.soc.irq_rate = 0.002
    step = cycles // 4
    while not (env.pri.done and env.chk.done):
        await env.run_until(lambda: env.pri.done or env.cycle % step == 0, cycles * 2, "progress")
        env.log.info("cycle %d: pc %d, throttled %d, control-register writes %d", env.cycle, env.pri.pc,
                     env.ref.throttle["pri"], env.ref.csr_writes["pri"])
        if env.pri.done:
            break
        await env.run(1)
    await env.finish(check=False)

    # Scale by the write rate actually played, as the throttle grows with the burst rate
    ref = env.ref
    measured = ref.throttle_figure("pri")
    played = ref.csr_writes["pri"] / ref.cycles
    at_mix = measured * mix_write_rate() / played if played else 0.0
    ready_low = dict(ref.boundary.core_ready_low) if ref.boundary is not None else {}
    env.log.info("%s build: %d cycles, %d control-register writes (%.2f per 1000 cycles), "
                 "%d throttled cycles", env.build, ref.cycles, ref.csr_writes["pri"],
                 1000 * ref.csr_writes["pri"] / ref.cycles, ref.throttle["pri"])
    env.log.info("%s build: throttle %.3f%% of cycles with %.2f writes per 1000 cycles (%dx the mix), "
                 "%.3f%% at the mix's %.2f (target under 1%%)", env.build, 100 * measured, 1000 * played,
                 speedup, 100 * at_mix, 1000 * mix_write_rate())
    env.log.info("%s build: stall cycles %s, broadcasts %d, core-side AXI ready low %s", env.build,
                 ref.stall_cycles, len(env.broadcasts), ready_low)
    cover(env.log, REFUSED_POINT, ref.throttle["pri"] > 0)
    env.check()
    assert not env.broadcasts, f"rollbacks without errors: {env.broadcasts}"
    assert ref.stall_cycles == {"pri": 0, "chk": 2}, f"stalls without errors: {ref.stall_cycles}"
    assert not any(ready_low.values()), f"core-side AXI ready low with the egress always ready: {ready_low}"
    assert at_mix < 0.01, f"throttle {100 * at_mix:.3f}% of cycles"


@cocotb.test()
async def test_csr_write_in_broadcast_cycle(dut):
    """A control-register write offered in the broadcast cycle is refused and replayed."""
    points = (100, 250, 400)
    script = {}
    for p in points:
        script.update({p - 3: {"kind": "nop"}, p - 2: {"kind": "nop"}, p - 1: {"kind": "nop"},
                       p: {"kind": "csr_trap"}})
    env = await make_env(dut, seed=42, program_ops=600, budget=4000, script=script)
    offered = []
    refused = []
    for p in points:
        await env.quiet()
        await env.wait_pc(env.pri, p - 3)
        injection = env.inject("pri", "output", "tcm")
        await env.expect(injection)
        k = injection.broadcast
        view = env.ref.tracks["pri"].views.get(k)
        offered.append(bool(view and view.csr_write[0]))
        refused.append(bool(offered[-1] and not view.csr_wr_ready))
        env.log.info("trap entry at pc %d, broadcast in cycle %d with C = %s, write offered in it: %s", p, k,
                     injection.seen, offered[-1])
        assert injection.ok, injection.row()
    cover(env.log, REFUSED_POINT, any(refused))
    await env.finish()
    assert any(offered), "no control-register write landed in a broadcast cycle"
