"""Random register writes, reads and rollbacks with the properties bound in."""

import random

import cocotb

from sva_bench import Run, start

# A few registers, so that the tracked one is read and written often
ADDRESSES = 4
ADDRESS_BITS = 5


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= value << (index * width)
    return word


@cocotb.test()
async def random_traffic(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    window = int(dut.WINDOW.value)
    xlen = int(dut.XLEN.value)
    issue = int(dut.ISSUE.value)
    reads = int(dut.READ_PORTS.value)
    run = Run(dut, f"register file, window {window}, issue {issue}")

    # Idle inputs before reset ends
    for port in ("i_rollback_valid", "i_rollback_distance", "i_hold", "i_wr_valid",
                 "i_wr_addr", "i_wr_data", "i_rd_addr", "i_scrub_valid", "i_scrub_addr"):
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
        dut.i_wr_valid.value = rng.getrandbits(issue)
        dut.i_wr_addr.value = pack([rng.randrange(ADDRESSES) for _ in range(issue)], ADDRESS_BITS)
        dut.i_wr_data.value = pack([rng.getrandbits(xlen) for _ in range(issue)], xlen)
        dut.i_rd_addr.value = pack([rng.randrange(ADDRESSES) for _ in range(reads)], ADDRESS_BITS)
        dut.i_scrub_valid.value = int(rng.random() < 0.3)
        dut.i_scrub_addr.value = rng.randrange(ADDRESSES)
        since_reset += 1
