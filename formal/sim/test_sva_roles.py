"""Random mode pins, resets and channel traffic into the role selects with
their properties bound in."""

import random

import cocotb

from sva_bench import Run, start

LOCKSTEP, SPLIT_PRI, SPLIT_CHK = 0, 1, 2


def mode_of(split, lead):
    if not split:
        return LOCKSTEP
    return SPLIT_CHK if lead else SPLIT_PRI


@cocotb.test()
async def random_roles(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    widths = {"request": int(dut.REQUEST_W.value), "report": int(dut.REPORT_W.value),
              "present": int(dut.PRESENT_W.value)}
    run = Run(dut, "role selects, {request} request, {report} report and {present} presentation bits"
              .format(**widths))

    # Pins before the first reset
    dut.i_split.value = 0
    dut.i_split_lead.value = 0
    await start(dut)

    expected = LOCKSTEP
    split = lead = 0
    reset_left = 0
    mismatches = 0
    async for cycle in run.cycles():
        # Check the mode and the lead select against the pins of the last reset
        mode = int(dut.o_mode.value)
        if mode != expected:
            mismatches += 1
            dut._log.error("cycle %d: mode %d, expected %d", cycle, mode, expected)
        source = dut.i_chk_request if expected == SPLIT_CHK else dut.i_pri_request
        if int(dut.o_lead_request.value) != int(source.value):
            mismatches += 1
            dut._log.error("cycle %d: lead request not that of the %s", cycle,
                           "checker" if expected == SPLIT_CHK else "primary")
        run.count(("lockstep cycles", "primary-lead cycles", "checker-lead cycles")[mode])

        # Reset now and then for a few cycles, and move the pins at any time
        if reset_left:
            reset_left -= 1
        elif rng.random() < 1 / 200:
            reset_left = rng.randint(1, 4)
            run.count("resets")
        if rng.random() < 0.1:
            split = int(rng.random() < 0.6)
            lead = rng.getrandbits(1)
        dut.i_rst_n.value = int(reset_left == 0)
        dut.i_split.value = split
        dut.i_split_lead.value = lead
        if reset_left:
            expected = mode_of(split, lead)

        # Free traffic on every channel input
        for name, width in (("i_pri_request", "request"), ("i_chk_request", "request"),
                            ("i_pri_report", "report"), ("i_chk_report", "report"),
                            ("i_lead_present", "present"), ("i_check_present", "present")):
            getattr(dut, name).value = rng.getrandbits(widths[width])
        for name in ("i_lead_rollback_valid", "i_lead_stall", "i_check_rollback_valid",
                     "i_check_stall", "i_pri_restore_valid", "i_chk_restore_valid"):
            getattr(dut, name).value = rng.getrandbits(1)
        dut.i_lead_rollback_distance.value = rng.getrandbits(4)
        dut.i_check_rollback_distance.value = rng.getrandbits(4)

    assert mismatches == 0, f"{mismatches} mode or lead-select mismatches against the model"
