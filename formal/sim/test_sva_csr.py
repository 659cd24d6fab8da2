"""Random control-register writes, reads and rollbacks with the properties
bound in. The grant is the block's own ready, as the primary sees it."""

import random

import cocotb

from sva_bench import Run, start

# A few addresses, so that the tracked register is read and written often
ADDRESSES = 4


@cocotb.test()
async def random_traffic(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    window = int(dut.WINDOW.value)
    xlen = int(dut.XLEN.value)
    run = Run(dut, f"control registers, window {window}, slots {int(dut.SLOTS.value)}")

    # Idle inputs before reset ends
    for port in ("i_rollback_valid", "i_rollback_distance", "i_hold", "i_wr_valid",
                 "i_wr_grant", "i_wr_addr", "i_wr_data", "i_rd_addr", "i_scrub_valid",
                 "i_scrub_addr"):
        getattr(dut, port).value = 0
    await start(dut)

    # Cycles since reset and the cycles that rollbacks discarded, because a
    # rollback never targets either
    since_reset = 0
    discarded = set()
    reset_left = 0
    async for cycle in run.cycles():
        if reset_left:
            reset_left -= 1
            dut.i_rst_n.value = int(reset_left == 0)
            continue
        if rng.random() < 1 / 2000:
            dut.i_rst_n.value = 0
            dut.i_rollback_valid.value = 0
            dut.i_wr_valid.value = 0
            reset_left = 2
            since_reset = 0
            discarded.clear()
            run.count("resets")
            continue

        # Pick a distance whose target is neither before reset nor discarded
        distance = None
        if rng.random() < 0.06:
            choices = [c for c in range(window + 1)
                       if c <= since_reset and since_reset - c not in discarded]
            if choices:
                distance = rng.choice(choices)
                discarded.update(range(since_reset - distance, since_reset + 1))
                run.count("rollbacks")
        dut.i_rollback_valid.value = int(distance is not None)
        dut.i_rollback_distance.value = distance or 0
        dut.i_hold.value = int(rng.random() < 0.1)
        dut.i_wr_valid.value = int(rng.random() < 0.5)
        dut.i_wr_grant.value = int(dut.o_wr_ready.value)
        dut.i_wr_addr.value = rng.randrange(ADDRESSES)
        dut.i_wr_data.value = rng.getrandbits(xlen)
        dut.i_rd_addr.value = rng.randrange(ADDRESSES)
        dut.i_scrub_valid.value = int(rng.random() < 0.3)
        dut.i_scrub_addr.value = rng.randrange(ADDRESSES)
        since_reset += 1
