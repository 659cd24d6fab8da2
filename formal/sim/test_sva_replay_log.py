"""Random arrivals, deliveries and rollbacks through one replay log with its
properties bound in."""

import random

import cocotb

from sva_bench import Run, start


@cocotb.test()
async def random_traffic(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    window = int(dut.WINDOW.value)
    width = int(dut.FIELDS_W.value)
    run = Run(dut, f"replay log, window {window}, depth {int(dut.DEPTH.value)}")

    # Idle inputs before reset ends
    for port in ("i_rollback_valid", "i_rollback_distance", "i_hold", "i_safe_state",
                 "i_in_valid", "i_in_data", "i_out_ready"):
        getattr(dut, port).value = 0
    await start(dut)

    safe = False
    reset_left = 0
    ready_bias = 0.7
    async for cycle in run.cycles():
        # Reset now and then, and always some time after a safe state
        if reset_left:
            reset_left -= 1
            dut.i_rst_n.value = int(reset_left == 0)
            continue
        if rng.random() < 1 / 3000 or (safe and rng.random() < 1 / 200):
            dut.i_rst_n.value = 0
            reset_left = 2
            safe = False
            run.count("resets")
            continue

        # Change the core's pace in phases so that the log fills
        if cycle % 500 == 0:
            ready_bias = rng.choice((0.1, 0.5, 0.9, 1.0))

        rollback = not safe and rng.random() < 0.05
        if not safe and rng.random() < 1 / 4000:
            safe = True
            run.count("safe states")
        dut.i_safe_state.value = int(safe)
        dut.i_rollback_valid.value = int(rollback)
        dut.i_rollback_distance.value = rng.randint(1, window) if rollback else 0
        dut.i_hold.value = int(rng.random() < 0.1)
        dut.i_in_valid.value = int(rng.random() < 0.6)
        dut.i_in_data.value = rng.getrandbits(width)
        dut.i_out_ready.value = int(rng.random() < ready_bias)
        if rollback:
            run.count("rollbacks")
