# Replay-buffer tests

import random

import cocotb

from pmltb.cover import cover
from pmltb.soc import BoundaryBench, FaultScheduler

SEED = 21


def build_of(dut):
    return "small" if "small" in dut._name else "large"


def soc_arrivals(bench):
    model = bench.model
    return {
        "r": [payload for _, payload in model.egress_transfers["r"]],
        "b": [payload for _, payload in model.egress_transfers["b"]],
        "irq": [(identifier,) for _, identifier in bench.soc.irq_sent],
    }


def check_exactly_once(bench):
    """The committed execution consumed every SoC arrival once, in order."""
    arrivals = soc_arrivals(bench)
    for name, sent in arrivals.items():
        got = bench.core.received[name]
        bench.log.info("%s: %d arrived, %d consumed in the committed execution, %d presented again",
                       name, len(sent), len(got), bench.model.rewound[name])
        assert got == sent[:len(got)], f"{name}: committed deliveries differ from the SoC's order"
        assert len(got) == len(sent), f"{name}: {len(sent) - len(got)} arrivals never consumed"


@cocotb.test()
async def replay_full_log_rollback_n(dut):
    """Rollback of exactly N with the R log full and the SoC stalled, then an error during replay."""
    build = build_of(dut)
    bench = BoundaryBench(dut, build, SEED, limit=3000)
    n = bench.params["WINDOW"]
    width = bench.params["AXI_DATA_W"]
    program = bench.core.program
    for index in range(8):
        program.read(0x4100_0000 + index * 16 * width // 8 % 0x1000 + index * 0x1000, 16, ident=index,
                     data_width=width)

    # Take one beat in cycle d only, then everything once the rollbacks are over
    plan = {"d": None}

    def rready(step):
        d = plan["d"]
        return d is not None and (step == d or step >= d + 3 * n + 12)

    program.ready["r"] = rready
    await bench.start()
    model = bench.model
    log = model.logs["r"]

    # Fill the log until the SoC-side ready falls
    await bench.run_until(lambda: len(log.occupancy_at_ready_low) >= 3, 400, "the R log to fill")
    cycle = bench.cycle
    d = cycle + 4
    plan["d"] = d
    bench.log.info("%s: R log full with %d beats in cycle %d, one delivery planned in cycle %d",
                   build, log.occupancy(), cycle, d)

    # Write a beat per cycle across the rollbacks so that some leave the window in the broadcast cycle
    for index in range(24):
        program.write(0x4400_0000 + index * 0x40, [(index + 1, (1 << width // 8) - 1)], at=d - 8 + index,
                      data_width=width)

    # Roll back exactly N from cycle d + N, then again during the replay
    expected = []
    if n == 4:
        bench.core.state_fault(d + 1)
        k = d + n
        expected.append((k, n))
    else:
        address = 0x0123
        program.tcm_read(d + 1, address)
        bench.soc.inject_flip(address, (5,))
        first = d + 4
        bench.core.state_fault(first + 1)
        k = first + 4
        expected += [(first, 3), (k, n)]
    bench.core.output_fault(k + 2)
    expected.append((k + 6, 4))

    await bench.run_until(lambda: bench.cycle > k + 12, 200, "the rollbacks")
    seen = [(cycle, distance) for cycle, distance in model.broadcast_list]
    bench.log.info("broadcasts (cycle, C): %s, expected %s", seen, expected)
    delivered = [entry for entry in log.entries if entry.deliveries and entry.deliveries[0] == d]
    assert delivered, f"no R beat delivered in cycle {d}"
    bench.log.info("beat delivered in cycle %d was presented in cycles %s", d, delivered[0].deliveries)

    # Drain and check every delivery
    await bench.run_until(lambda: log.pointer == len(log.entries) and bench.core.state["ar"] == 8
                          and model.r_last_received == 8 and bench.core.state["aw"] == 24
                          and model.b_received == 24, 1500, "the R log to drain")
    await bench.run(2 * n + 4)
    model.finish()
    model.check_clean()
    assert seen == expected, f"broadcasts {seen}, expected {expected}"
    assert len(delivered[0].deliveries) >= 2, "the beat of cycle d was not presented again"
    bench.log.info("write beats squashed in their cycle h + N: %d", model.gated["w"])
    cover(bench.log, "Write beat squashed in its cycle h + N by a rollback of N", model.gated["w"] > 0 and (k, n) in seen)
    full = [cycle for cycle, occupancy in log.occupancy_at_ready_low if occupancy == log.peak_occupancy]
    cover(bench.log, "SoC-side R ready low with the log full", bool(full))

    # The beat of cycle d leaves the window in k = d + N, the cycle that rolls back to it
    rewound = k == d + n and (k, n) in seen and len(delivered[0].deliveries) >= 2
    cover(bench.log, "Delivery rewound in the cycle it would have been freed", rewound)
    assert model.gated["w"] > 0, "no write beat was squashed in its cycle h + N"
    check_exactly_once(bench)


@cocotb.test()
async def replay_exactly_once(dut):
    """Random R, B and interrupt traffic under random rollbacks: each delivered exactly once."""
    build = build_of(dut)
    bench = BoundaryBench(dut, build, SEED + 1, limit=4000)
    n = bench.params["WINDOW"]
    width = bench.params["AXI_DATA_W"]
    rng = random.Random(SEED + 1)
    program = bench.core.program
    for step in sorted(rng.randrange(1000) for _ in range(60)):
        beats = [(rng.getrandbits(width), (1 << width // 8) - 1) for _ in range(rng.randint(1, 4))]
        program.write(0x4200_0000 + rng.randrange(64) * 0x40, beats, at=step, ident=rng.randrange(16),
                      data_width=width)
    for step in sorted(rng.randrange(1000) for _ in range(60)):
        program.read(0x4300_0000 + rng.randrange(64) * 0x40, rng.randint(1, 4), at=step, ident=rng.randrange(16),
                     data_width=width)
    program.ready.update({"r": 0.6, "b": 0.6, "irq": 0.5})
    bench.soc.set_backpressure(0.25)
    bench.soc.irq_rate = 0.08
    faults = FaultScheduler(bench, rng, 2 * n + 8, 1000, kinds=("state", "output"))

    await bench.start()
    bench.log.info("%s: %d writes, %d reads, interrupts at 8%%, random rollbacks", build, len(program.aw),
                   len(program.ar))
    for _ in range(4):
        await bench.run(250)
        bench.log.info("cycle %d: %d R, %d B, %d interrupts arrived, %d broadcasts", bench.cycle,
                       len(bench.model.logs["r"].entries), len(bench.model.logs["b"].entries),
                       len(bench.model.logs["irq"].entries), len(bench.model.broadcast_list))
    bench.soc.irq_rate = 0.0
    model = bench.model
    await bench.run_until(lambda: all(log.pointer == len(log.entries) for log in model.logs.values())
                          and bench.core.state["ar"] == len(program.ar) and bench.core.state["aw"] == len(program.aw)
                          and model.r_last_received == len(program.ar) and model.b_received == len(program.aw)
                          and bench.soc.irq_pending is None,
                          2000, "every response and interrupt to be delivered")
    await bench.run(2 * n + 4)
    bench.log.info("faults: %d, broadcasts: %d, log entries presented again: %s", len(faults.injected),
                   len(model.broadcast_list), model.rewound)
    cover(bench.log, "R, B and interrupt deliveries presented again after a rollback", all(model.rewound.values()))
    model.finish()
    model.check_clean()
    check_exactly_once(bench)
    assert all(model.rewound.values()), "some log was never rewound"
