"""Random mode inputs, resets, fences and channel traffic into the roles unit
with its properties bound in."""

import random

import cocotb

from sva_bench import Run, start

NONE = 0

# Inputs driven at random in every cycle
TRAFFIC = ("i_request", "i_report", "i_restrobe", "i_restore_valid", "i_restore_state", "i_csr_wr_ready",
           "i_axi_awready", "i_axi_wready", "i_axi_arready", "i_axi_bvalid", "i_axi_bid", "i_axi_bresp",
           "i_axi_b_word", "i_axi_rvalid", "i_axi_rid", "i_axi_rdata", "i_axi_rresp", "i_axi_rlast",
           "i_axi_r_word", "i_tcm_data", "i_tcm_poison", "i_tcm_code", "i_tcm_held", "i_tcm_poison_copies",
           "i_irq_valid", "i_irq_id", "i_irq_word", "i_cop_req_ready", "i_cop_rsp_valid", "i_cop_rsp_data",
           "i_cop_rsp_word", "i_tap1", "i_tap2", "i_present_axi_rid", "i_present_axi_rdata",
           "i_present_axi_rresp", "i_present_axi_rlast", "i_present_axi_bid", "i_present_axi_bresp",
           "i_present_irq_id", "i_present_tcm_data", "i_present_tcm_poison", "i_present_cop_rsp_data")


def mode_of(run, lead, channels):
    """Running set and lead that the mode inputs select in a build."""
    run &= (1 << channels) - 1
    if lead == 3 or not (run >> lead) & 1:
        return 0b011, 0
    return run, lead


def roles_of(run, lead):
    """Lead, mid and check codes of a running set."""
    others = [(lead + step) % 3 for step in (1, 2) if (run >> ((lead + step) % 3)) & 1]
    if len(others) == 2:
        return lead + 1, others[0] + 1, others[1] + 1
    return lead + 1, NONE, others[0] + 1 if others else NONE


def unpack_roles(value):
    """Fields of roles_t: fenced, check, mid, lead, running."""
    return {"running": value & 7, "lead": (value >> 3) & 3, "mid": (value >> 5) & 3,
            "check": (value >> 7) & 3, "fenced": (value >> 9) & 7}


@cocotb.test()
async def random_roles(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    channels = int(dut.CHANNELS.value)
    window = int(dut.WINDOW.value)
    widths = {name: len(getattr(dut, name)) for name in TRAFFIC}
    run = Run(dut, f"roles of {channels} channels, {widths['i_tap1']} skew-line bits")

    # Mode inputs and traffic before the first reset
    dut.i_mode_run.value = 0
    dut.i_mode_lead.value = 0
    dut.i_late_rst_n.value = 0
    for name in ("i_rollback_valid", "i_rollback_distance", "i_lead_stall", "i_safe_state", "i_fence_valid",
                 "i_fence_channel") + TRAFFIC:
        getattr(dut, name).value = 0
    await start(dut)

    expected = mode_of(0, 0, channels)
    pins = (0, 0)
    reset_left = 0
    safe = 0
    degraded = False
    mismatches = 0
    async for cycle in run.cycles():
        # Check the roles against the mode inputs of the last reset, before any fence
        roles = unpack_roles(int(dut.o_roles.value))
        if int(dut.i_rst_n.value) and not degraded:
            lead, mid, check = roles_of(*expected)
            want = {"running": expected[0], "lead": lead, "mid": mid, "check": check,
                    "fenced": ((1 << channels) - 1) & ~expected[0]}
            if roles != want:
                mismatches += 1
                dut._log.error("cycle %d: roles %s, expected %s", cycle, roles, want)
        run.count({0: "split cycles", 1: "split cycles", 2: "lockstep cycles", 3: "voting cycles"}[
            bin(roles["running"]).count("1")])

        # Reset now and then for a few cycles, and move the mode inputs at any time.
        # The late reset falls with the reset and rises a cycle after it.
        rst_n = int(dut.i_rst_n.value)
        if reset_left:
            reset_left -= 1
        elif rng.random() < 1 / 300:
            reset_left = rng.randint(1, 4)
            safe = 0
            run.count("resets")
        if rng.random() < 0.1:
            pins = (0b111 if rng.random() < 0.4 else rng.getrandbits(3), rng.getrandbits(2))
        dut.i_rst_n.value = int(reset_left == 0)
        late_rst_n = int(reset_left == 0 and rst_n == 1)
        dut.i_late_rst_n.value = late_rst_n
        dut.i_mode_run.value, dut.i_mode_lead.value = pins
        if reset_left:
            expected = mode_of(*pins, channels)
            degraded = False

        # A broadcast now and then, a fence in voting mode now and then, and the
        # safe state rarely
        rollback = int(late_rst_n and not safe and rng.random() < 0.15)
        dut.i_rollback_valid.value = rollback
        dut.i_rollback_distance.value = rng.randint(1, window) if rollback else 0
        fence = int(rollback and roles["mid"] != NONE and rng.random() < 0.05)
        dut.i_fence_valid.value = fence
        dut.i_fence_channel.value = rng.choice((roles["lead"], roles["mid"], roles["check"])) if fence else 0
        if fence:
            degraded = True
            run.count("fences")
        if rollback:
            run.count("broadcasts")
        if late_rst_n and rng.random() < 1 / 2000:
            safe = 1
            run.count("safe states")
        dut.i_safe_state.value = safe
        dut.i_lead_stall.value = int(safe or not late_rst_n or rng.random() < 0.1)

        # Free traffic on every channel input
        for name in TRAFFIC:
            getattr(dut, name).value = rng.getrandbits(widths[name])

    assert mismatches == 0, f"{mismatches} role mismatches against the mode inputs"
