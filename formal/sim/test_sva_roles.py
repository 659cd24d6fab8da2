"""Random mode pins, resets and channel traffic into the role selects and
presentations with their properties bound in."""

import random

import cocotb

from sva_bench import Run, start

LOCKSTEP, SPLIT_PRI, SPLIT_CHK = 0, 1, 2
PRIMARY, CHECKER = 0, 1

# Inputs driven at random in every cycle
TRAFFIC = ("i_request", "i_report", "i_lead_rollback_valid", "i_lead_rollback_distance", "i_lead_stall",
           "i_check_rollback_valid", "i_check_rollback_distance", "i_check_stall", "i_restore_valid",
           "i_restore_state", "i_csr_wr_ready", "i_axi_awready", "i_axi_wready", "i_axi_arready",
           "i_axi_bvalid", "i_axi_bid", "i_axi_bresp", "i_axi_b_word", "i_axi_rvalid", "i_axi_rid",
           "i_axi_rdata", "i_axi_rresp", "i_axi_rlast", "i_axi_r_word", "i_tcm_data", "i_tcm_poison",
           "i_tcm_code", "i_tcm_held", "i_tcm_poison_copies", "i_irq_valid", "i_irq_id", "i_irq_word",
           "i_cop_req_ready", "i_cop_rsp_valid", "i_cop_rsp_data", "i_cop_rsp_word", "i_skew_inputs",
           "i_check_axi_rid", "i_check_axi_rdata", "i_check_axi_rresp", "i_check_axi_rlast",
           "i_check_axi_bid", "i_check_axi_bresp", "i_check_irq_id", "i_check_tcm_data",
           "i_check_tcm_poison", "i_check_cop_rsp_data")


def mode_of(split, lead):
    if not split:
        return LOCKSTEP
    return SPLIT_CHK if lead else SPLIT_PRI


@cocotb.test()
async def random_roles(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    request_w = int(dut.REQUEST_W.value)
    valids = int(dut.REQUEST_VALIDS.value)
    widths = {name: len(getattr(dut, name)) for name in TRAFFIC}
    run = Run(dut, f"role selects, {request_w} request bits, {widths['i_skew_inputs']} skew-line bits")

    # Pins and traffic before the first reset
    dut.i_split.value = 0
    dut.i_split_lead.value = 0
    dut.i_late_rst_n.value = 0
    for name in TRAFFIC:
        getattr(dut, name).value = 0
    await start(dut)

    expected = LOCKSTEP
    split = lead = 0
    reset_left = 0
    late_rst_n = 0
    lead_stall = 0
    mismatches = 0
    async for cycle in run.cycles():
        # Check the mode and the lead's request against the pins of the last reset
        mode = int(dut.o_mode.value)
        if mode != expected:
            mismatches += 1
            dut._log.error("cycle %d: mode %d, expected %d", cycle, mode, expected)
        source = CHECKER if expected == SPLIT_CHK else PRIMARY
        request = (int(dut.i_request.value) >> (source * request_w)) & ((1 << request_w) - 1)
        if lead_stall or not late_rst_n:
            request &= ~valids
        if int(dut.o_lead_request.value) != request:
            mismatches += 1
            dut._log.error("cycle %d: lead request not that of the %s", cycle,
                           "checker" if source == CHECKER else "primary")
        run.count(("lockstep cycles", "primary-lead cycles", "checker-lead cycles")[mode])

        # Reset now and then for a few cycles, and move the pins at any time.
        # The late reset falls with the reset and rises a cycle after it.
        rst_n = int(dut.i_rst_n.value)
        if reset_left:
            reset_left -= 1
        elif rng.random() < 1 / 200:
            reset_left = rng.randint(1, 4)
            run.count("resets")
        if rng.random() < 0.1:
            split = int(rng.random() < 0.6)
            lead = rng.getrandbits(1)
        dut.i_rst_n.value = int(reset_left == 0)
        late_rst_n = int(reset_left == 0 and rst_n == 1)
        dut.i_late_rst_n.value = late_rst_n
        dut.i_split.value = split
        dut.i_split_lead.value = lead
        if reset_left:
            expected = mode_of(split, lead)

        # Free traffic on every channel input, with the stalls low most of the time
        for name in TRAFFIC:
            getattr(dut, name).value = rng.getrandbits(widths[name])
        lead_stall = int(rng.random() < 0.2)
        dut.i_lead_stall.value = lead_stall
        dut.i_check_stall.value = int(rng.random() < 0.2)

    assert mismatches == 0, f"{mismatches} mode or lead-select mismatches against the model"
