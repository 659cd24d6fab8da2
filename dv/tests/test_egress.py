# Commit-buffer egress tests

import random

import cocotb

from pmltb.cover import cover
from pmltb.soc import BoundaryBench, FaultScheduler

SEED = 11


def build_of(dut):
    return "small" if "small" in dut._name else "large"


def beat_data(rng, width):
    return rng.getrandbits(width), rng.getrandbits(width // 8)


async def drain(bench, program, limit):
    core = bench.core
    model = bench.model

    def done():
        st = core.state
        queues_empty = not any(queue.pending for queue in model.queues.values())
        logs_done = all(log.pointer == len(log.entries) for log in model.logs.values())
        return (st["aw"] == len(program.aw) and st["w"] == len(program.w) and st["ar"] == len(program.ar)
                and queues_empty and logs_done
                and model.b_received == len(model.aw_accepted)
                and model.r_last_received == len(model.ar_accepted))

    await bench.run_until(done, limit, "the traffic to drain")
    await bench.run(2 * bench.params["WINDOW"] + 4)


@cocotb.test()
async def egress_sustained(dut):
    """Egress always ready: one write beat per cycle with exactly N added."""
    build = build_of(dut)
    bench = BoundaryBench(dut, build, SEED, limit=3000)
    n = bench.params["WINDOW"]
    width = bench.params["AXI_DATA_W"]
    rng = random.Random(SEED)
    bursts, length = 48, 4

    # Present each AW with the first beat of its burst
    program = bench.core.program
    for index in range(bursts):
        beats = [beat_data(rng, width) for _ in range(length)]
        program.write(0x1000_0000 + index * length * width // 8, beats, at=index * length,
                      ident=index % 16, data_width=width)
    program.ready["b"] = 1.0

    await bench.start()
    bench.log.info("%s: %d bursts of %d beats, egress always ready, N = %d", build, bursts, length, n)
    await drain(bench, program, 800)

    model = bench.model
    core_cycles = [entry.cycle for entry in model.queues["w"].history]
    egress_cycles = [cycle for cycle, _ in model.egress_transfers["w"]]
    latencies = model.queues["w"].latencies
    beats = bursts * length
    core_span = core_cycles[-1] - core_cycles[0] + 1
    egress_span = egress_cycles[-1] - egress_cycles[0] + 1
    bench.log.info("core side: %d beats in %d cycles (%.3f per cycle)", len(core_cycles), core_span,
                  len(core_cycles) / core_span)
    bench.log.info("egress: %d beats in %d cycles (%.3f per cycle)", len(egress_cycles), egress_span,
                  len(egress_cycles) / egress_span)
    bench.log.info("added latency: min %d, max %d cycles", min(latencies), max(latencies))
    bench.log.info("core-side readies low: %s", model.core_ready_low)
    sustained = len(egress_cycles) == egress_span == beats and set(latencies) == {n}
    cover(bench.log, "One write beat per cycle for 192 cycles with latency N", sustained and beats == 192)

    model.finish()
    model.check_clean()
    assert len(egress_cycles) == beats, f"{len(egress_cycles)} beats left, expected {beats}"
    assert core_span == beats, f"core side took {core_span} cycles for {beats} beats"
    assert egress_span == beats, f"egress took {egress_span} cycles for {beats} beats"
    assert set(latencies) == {n}, f"added latency {sorted(set(latencies))}, expected exactly {n}"
    assert not any(model.core_ready_low.values()), f"core-side ready fell: {model.core_ready_low}"


@cocotb.test()
async def egress_address_ahead(dut):
    """AW handshakes far ahead of their data: each AW leaves exactly N later up to the owing limit."""
    build = build_of(dut)
    bench = BoundaryBench(dut, build, SEED + 3, limit=2000)
    n = bench.params["WINDOW"]
    width = bench.params["AXI_DATA_W"]
    rng = random.Random(SEED + 3)
    bursts, length = 24, 4

    program = bench.core.program
    for index in range(bursts):
        beats = [beat_data(rng, width) for _ in range(length)]
        program.write(0x1100_0000 + index * length * width // 8, beats, ident=index % 16, data_width=width)

    await bench.start()
    bench.log.info("%s: %d AWs sent back to back ahead of %d beats", build, bursts, bursts * length)
    await drain(bench, program, 600)

    model = bench.model
    latencies = model.queues["aw"].latencies
    bench.log.info("AW added latency: min %d, max %d cycles", min(latencies), max(latencies))
    model.finish()
    model.check_clean()
    # Only twice the window of presented AWs may owe W beats, so later AWs wait
    owing_limit = 2 * n
    assert set(latencies[:owing_limit]) == {n}, f"AW added latency {sorted(set(latencies))}, expected {n}"
    assert min(latencies) >= n, f"AW added latency {min(latencies)} below {n}"


def random_traffic(program, rng, width, writes, reads, span):
    bytes_per_beat = width // 8
    for step in sorted(rng.randrange(span) for _ in range(writes)):
        beats = [beat_data(rng, width) for _ in range(rng.randint(1, 4))]
        address = 0x2000_0000 + rng.randrange(256) * 4 * bytes_per_beat
        program.write(address, beats, at=step, ident=rng.randrange(16), data_width=width)
    for step in sorted(rng.randrange(span) for _ in range(reads)):
        address = 0x2000_0000 + rng.randrange(256) * 4 * bytes_per_beat
        program.read(address, rng.randint(1, 4), at=step, ident=rng.randrange(16), data_width=width)


@cocotb.test()
async def egress_backpressure_rollbacks(dut):
    """Random egress backpressure and random rollbacks: every beat against the model."""
    build = build_of(dut)
    bench = BoundaryBench(dut, build, SEED + 1, limit=4000)
    n = bench.params["WINDOW"]
    width = bench.params["AXI_DATA_W"]
    rng = random.Random(SEED + 1)

    program = bench.core.program
    random_traffic(program, rng, width, writes=150, reads=60, span=900)
    program.ready.update({"r": 0.8, "b": 0.8})
    bench.soc.set_backpressure(0.3)
    for step in range(30, 900, 7):
        program.tcm_read(step, rng.randrange(1 << 16))
    faults = FaultScheduler(bench, rng, 2 * n + 8, 900)

    await bench.start()
    bench.log.info("%s: %d writes, %d reads, 30%% backpressure, random faults", build, len(program.aw),
                  len(program.ar))
    for _ in range(4):
        await bench.run(250)
        bench.log.info("cycle %d: %d AW, %d W, %d AR out, %d broadcasts", bench.cycle,
                      len(bench.model.egress_transfers["aw"]), len(bench.model.egress_transfers["w"]),
                      len(bench.model.egress_transfers["ar"]), len(bench.model.broadcast_list))
    await drain(bench, program, 2000)

    model = bench.model
    distances = sorted(set(model.broadcasts.values()))
    bench.log.info("broadcasts: %d with distances %s", len(model.broadcasts), distances)
    bench.log.info("write beats out: %d, reads out: %d", len(model.egress_transfers["w"]),
                  len(model.egress_transfers["ar"]))
    bench.log.info("entries squashed by rollbacks: %s, of them in their cycle h + N: %s", model.squashed,
                   model.gated)
    cover(bench.log, "AW, W and AR entries squashed by a rollback", all(model.squashed.values()))
    model.finish()
    model.check_clean()
    bench.log.info("faults injected: %d", len(faults.injected))
    assert len(model.broadcasts) >= len(faults.injected) - 1, "too few of the injected faults rolled back"
    assert 3 in model.broadcasts.values() and 4 in model.broadcasts.values()
    assert all(model.squashed.values()), "no entry of some queue was ever squashed"
    assert len(model.egress_transfers["w"]) == len(program.w)
    assert len(model.egress_transfers["ar"]) == len(program.ar)


@cocotb.test()
async def egress_stalled(dut):
    """Egress stalled under one beat per cycle: the ready falls when full and nothing is lost."""
    build = build_of(dut)
    bench = BoundaryBench(dut, build, SEED + 2, limit=3000)
    n = bench.params["WINDOW"]
    width = bench.params["AXI_DATA_W"]
    rng = random.Random(SEED + 2)

    program = bench.core.program
    for index in range(8):
        beats = [beat_data(rng, width) for _ in range(8)]
        program.write(0x3000_0000 + index * 8 * width // 8, beats, ident=index, data_width=width)
    bench.soc.stall_egress(True, ("aw", "w"))

    await bench.start()
    model = bench.model
    fell = {}

    def watch(cycle):
        for name in ("aw", "w"):
            if name not in fell and model.previous is not None and model.previous[f"o_pri_axi_{name}ready"] == 0:
                fell[name] = (cycle, model.queues[name].occupancy())

    bench.hooks.append(watch)
    bench.log.info("%s: egress AW and W stalled, core sends a beat per cycle", build)
    await bench.run(6 * n + 24)
    for name, (cycle, occupancy) in sorted(fell.items()):
        bench.log.info("core-side %sready fell in cycle %d with %d entries held", name, cycle, occupancy)
    cover(bench.log, "Core-side ready falls with the egress stalled", "w" in fell)
    assert "w" in fell, "wready never fell with the egress stalled"

    bench.soc.stall_egress(False, ("aw", "w"))
    bench.log.info("cycle %d: egress released", bench.cycle)
    await drain(bench, program, 600)
    model.finish()
    model.check_clean()
    assert len(model.egress_transfers["w"]) == len(program.w), "write beats lost"
    assert fell["w"][1] >= n + 1, f"wready fell with {fell['w'][1]} entries, below N + 1"
