"""Random error reports into the rollback coordinator with its properties
bound in."""

import random

import cocotb

from sva_bench import Run, start


def drive_store(dut, rng, rate):
    """Drive covered-state reports, half of them with the tag flag."""
    pri_store = rng.random() < rate
    chk_store = rng.random() < rate
    dut.i_pri_store_valid.value = int(pri_store)
    dut.i_pri_store_tag.value = int(pri_store and rng.random() < 0.5)
    dut.i_chk_store_valid.value = int(chk_store)
    dut.i_chk_store_tag.value = int(chk_store and rng.random() < 0.5)
    return pri_store or chk_store


@cocotb.test()
async def random_reports(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    window = int(dut.WINDOW.value)
    ports = int(dut.LINK_PORTS.value)
    run = Run(dut, f"coordinator, window {window}, {ports} link ports")

    # Idle inputs before reset ends
    for port in ("i_cmp_state_valid", "i_cmp_output_valid", "i_tcm_valid", "i_tcm_age",
                 "i_link_valid", "i_link_age", "i_overflow", "i_data_fault", "i_egress_idle",
                 "i_link_wait", "i_pri_store_valid", "i_pri_store_tag", "i_chk_store_valid",
                 "i_chk_store_tag", "i_store_fault", "i_restrobe", "i_check_restrobe",
                 "i_lead_restore_fail",
                 "i_check_restore_fail", "i_cmp_groups", "i_tcm_addr", "i_lead_store_signature",
                 "i_check_store_signature", "i_lead_store_double", "i_check_store_double",
                 "i_lead_repair_written", "i_check_repair_written"):
        getattr(dut, port).value = 0
    dut.i_retry_limit.value = 2
    dut.i_safe_timeout.value = rng.randrange(24)
    await start(dut)

    reset_left = 0
    wait_left = 0
    restrobe_due = False
    check_restrobe_due = False
    broadcasts = [False, False, False]
    early = 0
    async for cycle in run.cycles():
        # Reset some time after each escalation, with a new time-out
        # Re-strobe now and then in the cycle after a broadcast
        broadcast = bool(int(dut.o_rollback_valid.value))
        distance = int(dut.o_rollback_distance.value)
        dut.i_restrobe.value = int(restrobe_due and not broadcast)
        # The check role's re-strobe needs a restore of its own, C of 3 or more
        dut.i_check_restrobe.value = int(check_restrobe_due and not (broadcast and distance >= 2))
        # Fail a restore check now and then two or three cycles after a broadcast
        checkable = broadcasts[1] or broadcasts[2]
        broadcasts = [broadcast, broadcasts[0], broadcasts[1]]
        dut.i_lead_restore_fail.value = int(checkable and rng.random() < 0.05)
        dut.i_check_restore_fail.value = int(checkable and rng.random() < 0.05)
        restrobe_due = broadcast and rng.random() < 0.3
        check_restrobe_due = broadcast and distance >= 3 and rng.random() < 0.3
        if reset_left:
            reset_left -= 1
            dut.i_rst_n.value = int(reset_left == 0)
            restrobe_due = False
            check_restrobe_due = False
            # Crowd covered-state reports into cycles 0 to 2, where a report
            # can name a cycle before cycle 0
            if reset_left == 0:
                early = 2
                if drive_store(dut, rng, 0.3):
                    run.count("covered-state reports in cycles 0 to 2")
            continue
        if int(dut.o_safe_state.value) and rng.random() < 1 / 40:
            dut.i_rst_n.value = 0
            dut.i_safe_timeout.value = rng.randrange(24)
            reset_left = 2
            run.count("resets")
            continue
        if int(dut.o_rollback_valid.value):
            run.count("broadcasts")
            if int(dut.o_retry_count.value):
                run.count("retries")
            # Hold the window for a link that answers slowly
            if rng.random() < 0.5:
                wait_left = rng.randint(1, 3 * window)
        dut.i_link_wait.value = int(wait_left > 0 or rng.random() < 0.01)
        wait_left = max(wait_left - 1, 0)
        if rng.random() < 0.002:
            dut.i_retry_limit.value = rng.choice((0, 1, 2, 3, 15))
        if int(dut.o_escalate_valid.value):
            run.count("escalations")

        # Reports are rare, so that most rollbacks are not retries
        dut.i_cmp_state_valid.value = int(rng.random() < 0.01)
        dut.i_cmp_output_valid.value = int(rng.random() < 0.01)
        dut.i_tcm_valid.value = int(rng.random() < 0.01)
        dut.i_tcm_age.value = rng.choice((2, 2, 2, rng.randrange(window + 2)))
        link_valid = 0
        link_age = 0
        for port in range(ports):
            link_valid |= int(rng.random() < 0.005) << port
            link_age |= rng.randrange(window + 1) << (5 * port)
        dut.i_link_valid.value = link_valid
        dut.i_link_age.value = link_age
        dut.i_overflow.value = int(rng.random() < 0.0005)
        dut.i_data_fault.value = int(rng.random() < 0.0005)
        if drive_store(dut, rng, 0.3 if early else 0.005) and early:
            run.count("covered-state reports in cycles 0 to 2")
        early = max(early - 1, 0)
        dut.i_store_fault.value = int(rng.random() < 0.0002)
        dut.i_lead_store_signature.value = rng.choice((0, (2 << 21) | 0x105, (2 << 21) | 0x3))
        dut.i_check_store_signature.value = rng.choice((0, (3 << 21) | 0x207))
        dut.i_cmp_groups.value = rng.choice((1, 4))
        dut.i_lead_repair_written.value = int(rng.random() < 0.1)
        dut.i_egress_idle.value = int(rng.random() < 0.2)
