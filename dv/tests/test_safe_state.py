# Safe-state and core reset tests

import random

import cocotb
from cocotb.triggers import FallingEdge

from pmltb.cover import cover
from pmltb.soc import BoundaryBench

SEED = 41
REQUEST_POINT = "Safe-state request after the egress goes idle, and after the timeout"


def build_of(dut):
    return "small" if "small" in dut._name else "large"


def repeat_fault(bench, first, count=40):
    """Mismatch the read addresses in every cycle from first on, until escalation."""
    for cycle in range(first, first + count):
        bench.core.output_fault(cycle)


async def escalate(bench, first, limit=120):
    repeat_fault(bench, first)
    await bench.run_until(bench.model.in_safe_state, limit, "the escalation")
    bench.log.info("broadcasts before escalation (cycle, C): %s", bench.model.broadcast_list)
    bench.log.info("safe state from cycle %d", bench.model.safe_start)


@cocotb.test()
async def safe_state_write_burst(dut):
    """Escalation during a write burst: the burst ends with zero strobes and WLAST."""
    build = build_of(dut)
    bench = BoundaryBench(dut, build, SEED, limit=3000)
    width = bench.params["AXI_DATA_W"]
    rng = random.Random(SEED)
    program = bench.core.program
    base = 0x6000_0000
    program.write(base, [(rng.getrandbits(width), (1 << width // 8) - 1) for _ in range(16)], at=5,
                  data_width=width)
    program.write(base + 0x1000, [(rng.getrandbits(width), (1 << width // 8) - 1) for _ in range(4)], at=21,
                  data_width=width)
    model = bench.model

    # Let three beats out, then hold the egress W channel
    def hold(cycle):
        if len(model.egress_transfers["w"]) >= 3 and not hasattr(hold, "done"):
            hold.done = cycle
            bench.soc.stall_egress(True, ("w",))

    bench.hooks.append(hold)
    await bench.start()
    bench.log.info("%s: 16-beat write burst from cycle 5, egress W held after 3 beats", build)
    await bench.run(30)
    await escalate(bench, bench.cycle)
    safe = model.safe_start
    owed = list(model.safe_open_bursts)
    bench.log.info("beats owed at escalation: %d, %d of them with data", len(owed),
                   sum(1 for beat in owed if beat[1]))

    await bench.run(10)
    bench.soc.stall_egress(False, ("w",))
    await bench.run_until(lambda: not model.safe_open_bursts and model.b_received == len(model.aw_accepted),
                          200, "the begun bursts to complete")
    await bench.run_until(lambda: model.safe_request_cycle is not None, 200, "o_safe_state_req")
    await bench.run(10)
    after = [(cycle, payload) for cycle, payload in model.egress_transfers["w"] if cycle >= safe]
    bench.log.info("W beats after escalation: %d, last with WLAST %d, all zero %s", len(after),
                   after[-1][1][2] if after else -1, all(p[0] == 0 and p[1] == 0 for _, p in after[1:]))
    bench.log.info("egress idle in cycle %s, o_safe_state_req in cycle %s", model.safe_idle_cycle,
                   model.safe_request_cycle)
    cover(bench.log, "Zero-strobe completion of a begun burst in the safe state", any(p[1] == 0 for _, p in after))
    model.finish()
    model.check_clean()
    sent = len(model.egress_transfers["aw"])
    beats = sum(aw[2] + 1 for aw in model.aw_accepted)
    assert len(model.egress_transfers["w"]) == beats, f"{beats} beats owed to the AWs that left"
    assert model.egress_transfers["w"][-1][1][2] == 1, "the last beat has no WLAST"
    assert model.b_received == sent, "a write response was not accepted"
    assert any(p[1] == 0 for _, p in after), "no zero-strobe beat completed the burst"


@cocotb.test()
async def safe_state_read_burst(dut):
    """Escalation during a read burst: the remaining beats are accepted and discarded."""
    build = build_of(dut)
    bench = BoundaryBench(dut, build, SEED + 1, limit=3000)
    width = bench.params["AXI_DATA_W"]
    program = bench.core.program
    program.read(0x6100_0000, 16, at=5, data_width=width)
    program.read(0x6100_1000, 4, at=30, data_width=width)
    bench.soc.set_backpressure(r=0.85)
    model = bench.model

    await bench.start()
    bench.log.info("%s: 16-beat read burst from cycle 5, slow R channel", build)
    await bench.run(24)
    await escalate(bench, bench.cycle)
    beats_before = model.r_last_received
    bench.log.info("R beats in by escalation: %d", len(model.egress_transfers["r"]))
    await bench.run_until(lambda: model.egress_valid["ar"] is None
                          and model.r_last_received == len(model.ar_accepted), 400, "the read bursts to end")
    await bench.run_until(lambda: model.safe_request_cycle is not None, 400, "o_safe_state_req")
    await bench.run(10)
    bench.log.info("R beats in at the end: %d, egress idle in cycle %s, o_safe_state_req in cycle %s",
                   len(model.egress_transfers["r"]), model.safe_idle_cycle, model.safe_request_cycle)
    cover(bench.log, REQUEST_POINT, model.safe_idle_cycle is not None and beats_before == 0
          and model.safe_request_cycle >= model.safe_idle_cycle)
    model.finish()
    model.check_clean()
    assert beats_before == 0, "the read burst ended before the escalation"
    assert model.safe_request_cycle >= model.safe_idle_cycle, "o_safe_state_req before the egress was idle"
    assert len(model.egress_transfers["ar"]) <= 2
    assert model.r_last_received == len(model.egress_transfers["ar"]), "a read burst was left outstanding"


@cocotb.test()
async def safe_state_timeout(dut):
    """Escalation with a write response that never comes: the request rises after the timeout."""
    build = build_of(dut)
    bench = BoundaryBench(dut, build, SEED + 2, limit=3000)
    width = bench.params["AXI_DATA_W"]
    timeout = bench.params["SAFE_TIMEOUT"]
    program = bench.core.program
    program.write(0x6200_0000, [(1, 0xFF)] * 2, at=5, data_width=width)
    bench.soc.set_backpressure(b=1.0)
    model = bench.model

    await bench.start()
    await bench.run(30)
    await escalate(bench, bench.cycle)
    escalation = model.safe_start - 1
    bench.log.info("%s: escalation in cycle %d, write response withheld", build, escalation)
    await bench.run_until(lambda: model.safe_request_cycle is not None, timeout + 50, "o_safe_state_req")
    bench.log.info("o_safe_state_req in cycle %d, %d cycles after escalation", model.safe_request_cycle,
                   model.safe_request_cycle - escalation)
    cover(bench.log, REQUEST_POINT, timeout <= model.safe_request_cycle - escalation <= timeout + 2)
    await bench.run(10)
    model.finish()
    model.check_clean()
    assert timeout <= model.safe_request_cycle - escalation <= timeout + 2


@cocotb.test()
async def reset_with_uncommitted_writes(dut):
    """Core reset under write traffic: no uncommitted write leaves, and an access in cycle 0 works."""
    build = build_of(dut)
    bench = BoundaryBench(dut, build, SEED + 3, limit=3000)
    n = bench.params["WINDOW"]
    width = bench.params["AXI_DATA_W"]
    rng = random.Random(SEED + 3)
    program = bench.core.program
    for index in range(16):
        beats = [(rng.getrandbits(width), (1 << width // 8) - 1) for _ in range(4)]
        program.write(0x6300_0000 + index * 0x100, beats, at=4 * index, ident=index, data_width=width)
    program.read(0x6400_0000, 2, at=0, data_width=width)
    program.tcm_read(0, 0x77)
    model = bench.model
    seen = {}
    bench.hooks.append(lambda cycle: seen.__setitem__(cycle, dict(bench.soc.sample)))

    await bench.start()
    bench.log.info("%s: a write beat per cycle from cycle 0", build)
    await bench.run(30)
    pending = {name: len(queue.pending) for name, queue in model.queues.items()}
    uncommitted = [entry.cycle for entry in model.queues["w"].pending if entry.cycle > bench.cycle - n]
    bench.log.info("cycle %d: core reset with %s entries held, W beats of cycles %s uncommitted",
                   bench.cycle, pending, uncommitted)
    assert uncommitted, "no uncommitted write at the reset"
    out_before = len(model.egress_transfers["w"])

    # Reset the core domain mid-cycle and hold it for a few cycles
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    for _ in range(5):
        await bench.tick()
    dut.i_rst_n.value = 1
    await bench.run_until(lambda: bench.cycle >= 0, 20, "cycle 0 after reset")
    bench.log.info("reset released, cycle 0 again after %d edges", bench.edges)

    # First cycle after reset
    await bench.run(3 * n + 24)
    first = seen[0]
    bench.log.info("cycle 0: awvalid %d awready %d, wvalid %d wready %d, arvalid %d arready %d, tcm request %d",
                   first["i_pri_axi_awvalid"], first["o_pri_axi_awready"], first["i_pri_axi_wvalid"],
                   first["o_pri_axi_wready"], first["i_pri_axi_arvalid"], first["o_pri_axi_arready"],
                   first["i_pri_tcm_req"])
    aw_cycles = [cycle for cycle, _ in model.egress_transfers["aw"]]
    bench.log.info("first AW on the egress after reset in cycle %s", aw_cycles[:1])
    bench.log.info("write beats out before reset %d, after reset %d", out_before, len(model.egress_transfers["w"]))

    # Count the beats that left before the first write of the new run could
    late = [cycle for cycle, _ in model.egress_transfers["w"][out_before:] if cycle < n]
    cover(bench.log, "Uncommitted writes dropped by a core reset", bool(uncommitted) and not late)
    model.finish(drained=False)
    model.check_clean()

    # Collect the first-cycle findings together
    problems = []
    if first["o_pri_axi_awready"] != 1 or first["o_pri_axi_wready"] != 1:
        problems.append("write not taken in cycle 0")
    if first["o_pri_axi_arready"] != 1:
        problems.append("read not taken in cycle 0")
    if not aw_cycles or aw_cycles[0] != n:
        problems.append(f"first AW after reset left in cycle {aw_cycles[:1]}, expected {n}")
    low = [name for name in ("o_m_axi_bready", "o_m_axi_rready", "o_irq_ready") if first[name] != 1]
    if low:
        problems.append("SoC-side readies low in cycle 0 with empty logs: " + ", ".join(low))
    if seen[1]["o_pri_tcm_data"] != bench.soc.tcm.word(0x77):
        problems.append("TCM read of cycle 0 returned a wrong word")
    assert not problems, "; ".join(problems)
