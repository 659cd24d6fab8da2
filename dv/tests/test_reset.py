# Core-domain reset

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from pmltb.env import make_env
from pmltb.core import read_int, write_int
from pmltb.cover import cover
from pmltb.modes import build_channels
from test_regs import ID, ID_VALUE

RESET_CYCLES = 5

# Valids and readies that the block drives. The port side of a link is not in
# reset during a core reset: it takes and drops the coprocessor's late
# responses, so o_cop_rsp_ready may stay high.
CHANNEL_QUIET = ("csr_wr_ready", "axi_awready", "axi_wready", "axi_arready", "axi_bvalid", "axi_rvalid",
                 "irq_valid", "restore_valid", "rollback_valid", "cop_req_ready", "cop_rsp_valid")
SOC_QUIET = ("o_m_axi_awvalid", "o_m_axi_wvalid", "o_m_axi_arvalid", "o_m_axi_bready", "o_m_axi_rready",
             "o_tcm_req", "o_irq_ready", "o_cop_req_valid", "o_cop_rollback_valid", "o_apb_pready")


def quiet_low(build):
    """Every valid and ready that the block drives."""
    return [f"o_{c}_{name}" for c in build_channels(build) for name in CHANNEL_QUIET] + list(SOC_QUIET)


def quiet_high(build):
    """Every channel's stall."""
    return [f"o_{c}_stall" for c in build_channels(build)]


class ResetWatch:
    """Samples the block's valids, readies and stalls at every edge of a reset."""

    def __init__(self, env):
        self.env = env
        self.errors = []
        self.edges = 0
        self.low = quiet_low(env.build)
        self.high = quiet_high(env.build)

    def __call__(self, edge):
        # The first edge after the assertion resets the logic; check the cycles after it
        self.edges += 1
        if edge < 1:
            return
        dut = self.env.dut
        wrong = [name for name in self.low if read_int(getattr(dut, name)) != 0]
        wrong += [name for name in self.high if read_int(getattr(dut, name)) != 1]
        if wrong:
            self.errors.append(f"reset {self.env.resets}, cycle after edge {edge - 1} of the reset: "
                               + ", ".join(wrong))


def boot_access(model):
    """AW with two W beats and an AR, pending from cycle 0."""
    return {"aw_pending": 1, "aw_id": 1, "aw_offset": 5, "aw_len": 1, "aw_attr": model._attr(0),
            "w_left": 2, "w_seed": 0x1234_5678, "b_pending": 1,
            "ar_pending": 1, "ar_id": 2, "ar_offset": 9, "ar_len": 0, "ar_attr": model._attr(0), "r_left": 1}


def check_cycle0(env, watch):
    env.log.info("reset %d: cycle 0 began on rising edge %d after release", env.resets, env.cycle0_edge)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Core-domain resets during a write burst, during a replay and with uncommitted writes."""
    env = await make_env(dut, seed=31, program_ops=700, budget=4000)
    env.soc.set_backpressure(0.2)
    env.soc.irq_rate = 0.03
    n = env.params["WINDOW"]
    watch = ResetWatch(env)

    def burst_open():
        s = env.soc.sample or {}
        return s.get("o_m_axi_wvalid") == 1 and s.get("o_m_axi_wlast") == 0

    def uncommitted_write():
        s = env.soc.sample or {}
        return s.get("i_pri_axi_awvalid") == 1 and s.get("o_pri_axi_awready") == 1

    # During an egress write burst
    await env.run(60)
    await env.run_until(burst_open, 2000, "an egress write burst in progress")
    env.log.info("reset in cycle %d with an egress write burst open", env.cycle)
    irqs = len(env.soc.irq_sent)
    reached = {"burst": burst_open()}
    await env.reset(cycles=5, during=watch)
    check_cycle0(env, watch)

    # During the replay of a rollback
    await env.run(80)
    injection = env.inject("pri", "output", "rf_write")
    await env.wait_cycle(injection.broadcast + 2)
    env.log.info("reset in cycle %d, two cycles into the replay of broadcast %s", env.cycle, env.broadcasts)
    reached["replay"] = any(k == injection.broadcast for k, _ in env.broadcasts)
    await env.reset(cycles=3, during=watch)
    check_cycle0(env, watch)

    # Right after a core-side AW handshake, so its entry is still uncommitted
    await env.run(40)
    await env.run_until(uncommitted_write, 2000, "a core-side AW handshake")
    env.log.info("reset in cycle %d with an AW handshaked %d cycles before its window closes", env.cycle, n)
    reached["uncommitted"] = uncommitted_write()
    await env.reset(cycles=4, during=watch)
    check_cycle0(env, watch)

    env.log.info("%d reset edges sampled, %d interrupts sent before the first reset", watch.edges, irqs)
    cover(env.log, "Reset with an open egress burst, in a replay, with uncommitted writes", all(reached.values()))
    await env.finish(check=False)
    for error in watch.errors:
        env.log.error("%s", error)
    env.check()
    assert not watch.errors, watch.errors[:4]


async def apb_read_from_cycle0(env, address):
    """APB read with its setup phase in cycle 0 and its access phase in cycle 1."""
    dut = env.dut
    generation = env.resets + 1
    while env.resets < generation or env.cycle != 0:
        await FallingEdge(dut.i_clk)
        await Timer(2, "ps")
    dut.i_apb_psel.value = 1
    dut.i_apb_penable.value = 0
    dut.i_apb_pwrite.value = 0
    dut.i_apb_paddr.value = address
    await FallingEdge(dut.i_clk)
    dut.i_apb_penable.value = 1
    await RisingEdge(dut.i_clk)
    result = (read_int(dut.o_apb_pready), read_int(dut.o_apb_prdata), read_int(dut.o_apb_pslverr))
    await FallingEdge(dut.i_clk)
    dut.i_apb_psel.value = 0
    dut.i_apb_penable.value = 0
    return result


@cocotb.test()
async def test_access_in_first_cycle(dut):
    """Register, control-register, AXI, TCM, interrupt and APB accesses in cycle 0."""
    env = await make_env(dut, seed=32, program_ops=300, budget=3000)
    env.set_core_option("boot", boot_access(env.pri.model))
    problems = []
    taken = set()

    for first in ("alu", "csr_cfg", "tcm"):
        env.set_script({0: {"kind": first, "dest0": 3, "dest1": 4 if env.params["ISSUE"] > 1 else None}})
        seen = {}

        def cycle_end(cycle, sample, seen=seen):
            if cycle == 0:
                seen["irq"] = sample.get("i_irq_valid") == 1 and sample.get("o_irq_ready") == 1
                seen["tcm"] = sample.get("o_tcm_req")

        def during(edge):
            # An interrupt waits at its port through the reset
            if edge == 3:
                env.soc.send_irq(0xA5)

        env._cycle_callbacks = [cycle_end]
        apb = cocotb.start_soon(apb_read_from_cycle0(env, ID))
        await env.reset(cycles=RESET_CYCLES, during=during)
        await env.run(4)
        seen["apb"] = apb.result() if apb.done() else None
        view = env.ref.tracks["pri"].views[0]
        ready = dict(zip(("awready", "wready", "arready"), (view.skewed[0], view.skewed[1], view.skewed[5])))
        env.log.info("first op %s: cycle 0 readies %s, CSR ready %d, TCM request %s, interrupt taken %s, "
                     "APB %s", first, ready, view.csr_wr_ready, seen.get("tcm"), seen.get("irq"), seen.get("apb"))
        for name, value in ready.items():
            if value != 1:
                problems.append(f"{first}: o_pri_axi_{name} low in cycle 0")
        if view.csr_wr_ready != 1:
            problems.append(f"{first}: o_pri_csr_wr_ready low in cycle 0")

        # Note each port that took its access in cycle 0
        taken.update(name for name, value in ready.items() if value == 1)
        if first == "alu" and any(valid for valid, _, _ in view.rf_writes):
            taken.add("register")
        if first == "csr_cfg" and view.csr_write[0] and view.csr_wr_ready == 1:
            taken.add("control register")
        if first == "tcm" and seen.get("tcm") == 1:
            taken.add("tcm")
        if seen.get("irq"):
            taken.add("irq")
        if seen.get("apb") == (1, ID_VALUE, 0):
            taken.add("apb")
        if first == "tcm" and seen.get("tcm") != 1:
            problems.append("o_tcm_req low for a request in cycle 0")
        if not seen.get("irq"):
            problems.append(f"{first}: interrupt not taken in cycle 0")
        apb = seen.get("apb")
        if apb is None or apb[0] != 1 or apb[1] != ID_VALUE or apb[2] != 0:
            problems.append(f"{first}: APB ID read set up in cycle 0 gave {apb}, expected (1, {ID_VALUE:#x}, 0)")
        env._cycle_callbacks = []
        await env.finish(check=False)
        env.check()

    ports = {"awready", "wready", "arready", "register", "control register", "tcm", "irq", "apb"}
    env.log.info("ports that took an access in cycle 0: %s", ", ".join(sorted(taken)))
    cover(env.log, "Access on each port in cycle 0", ports <= taken)
    for problem in problems:
        env.log.error("%s", problem)
    assert not problems, problems


async def follow_release(env, late):
    """Read the units' synchronizer at six edges of a release and, if late, clear its first stage after edge 1."""
    dut = env.dut
    sync = dut.u_top.u_reset_sync.stage_r
    taken = None
    values = []
    await RisingEdge(dut.i_rst_n)
    for edge in range(1, 7):
        await RisingEdge(dut.i_clk)
        await Timer(1, "ps")
        value = read_int(sync)
        if late and edge == 1:
            # Clear the first stage just after the edge that took the release,
            # as a first flop that resolved to the old level would leave it
            taken = value
            write_int(sync, len(sync), value & ~1)
            await Timer(1, "ps")
            value = read_int(sync)
            env.log.info("stage_r cleared after edge 1, %s before and %s after", taken, value)
        values.append(value)
    return taken, values


@cocotb.test()
async def test_release_one_edge_late(dut):
    """Cycle 0 and an AXI access in it after a release that the units' synchronizer takes one edge late."""
    env = await make_env(dut, seed=33, program_ops=300, budget=3000)
    env.set_core_option("boot", boot_access(env.pri.model))
    watch = ResetWatch(env)
    first = {}
    env.at_cycle_end(lambda cycle, sample: first.update(sample) if cycle == 0 else None)
    problems = []
    reached = False

    for late in (False, True):
        case = "late release" if late else "usual release"
        first.clear()
        follow = cocotb.start_soon(follow_release(env, late))
        await env.reset(cycles=RESET_CYCLES, during=watch)
        taken, values = await follow

        # Find the edge at which the units leave reset
        units = next((edge for edge, value in enumerate(values, 1) if value is not None and value & 2), None)
        env.log.info("%s: stage_r after edges 1 to 6 %s, units out of reset at edge %s, cycle 0 at edge %d",
                     case, values, units, env.cycle0_edge)
        if late and not (taken is not None and taken & 1 and values[0] == 0):
            problems.append(f"{case}: stage_r {taken} after edge 1 not cleared to 0 (read {values[0]})")
        if units != 2 + late:
            problems.append(f"{case}: units out of reset at edge {units}, expected {2 + late}")
        if units is None or env.cycle0_edge != units + 1:
            problems.append(f"{case}: o_pri_stall fell at edge {env.cycle0_edge}, units out of reset at {units}")

        # Check the access presented in cycle 0
        handshakes = {name: (first.get(f"i_pri_axi_{name}valid"), first.get(f"o_pri_axi_{name}ready"))
                      for name in ("aw", "w", "ar")}
        env.log.info("%s: cycle 0 valid and ready %s", case, handshakes)
        for name, (valid, ready) in handshakes.items():
            if valid != 1 or ready != 1:
                problems.append(f"{case}: cycle 0 {name} valid {valid}, ready {ready}, expected both high")
        reached = reached or (late and units == 3)

        await env.finish(check=False)
        env.check()

    cover(env.log, "Release taken one edge late by the units' synchronizer", reached)
    for error in watch.errors:
        env.log.error("%s", error)
    for problem in problems:
        env.log.error("%s", problem)
    assert not watch.errors, watch.errors[:4]
    assert not problems, problems
