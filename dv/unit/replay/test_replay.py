"""Replay buffer tests against the log model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from replay_model import LogModel

CLOCK_PS = 2500
STREAMS = ("r", "b", "irq")


class SocSource:
    """SoC side of one stream: random payloads, held until taken."""

    def __init__(self, rng, make, rate):
        self.rng = rng
        self.make = make
        self.rate = rate
        self.pending = None
        self.sent = 0
        self.limit = None

    def offer(self):
        if self.pending is None and (self.limit is None or self.sent < self.limit):
            if self.rng.random() < self.rate:
                self.pending = self.make()
        return self.pending

    def after(self, taken, dropped):
        if taken or dropped:
            self.pending = None
            self.sent += 1


class ReplayBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.window = int(dut.WINDOW.value)
        self.data_w = int(dut.AXI_DATA_W.value)
        depths = {"r": int(dut.R_DEPTH.value), "b": int(dut.B_DEPTH.value),
                  "irq": int(dut.IRQ_DEPTH.value)}
        self.models = {name: LogModel(name, self.window, depths[name]) for name in STREAMS}
        rng = self.rng
        self.sources = {
            "r": SocSource(rng, lambda: (rng.randrange(16), rng.getrandbits(self.data_w),
                                         rng.randrange(4), rng.randrange(2)), 0.6),
            "b": SocSource(rng, lambda: (rng.randrange(16), rng.randrange(4)), 0.4),
            "irq": SocSource(rng, lambda: rng.randrange(256), 0.2),
        }
        self.core_rate = {name: 0.6 for name in STREAMS}
        self.rollback_rate = 0.0
        self.hold_rate = 0.0
        self.safe = False
        self.forced = {}
        self.cycle = 0
        self.release = False
        self.double = set()
        self.uncorrectable_next = False
        self.uncorrectable_seen = 0
        dut._log.info("window %d, data width %d, depths %s", self.window, self.data_w, depths)

    def drive_idle(self):
        dut = self.dut
        for name in ("i_rollback_valid", "i_hold", "i_safe_state", "i_m_axi_rvalid",
                     "i_m_axi_bvalid", "i_irq_valid", "i_axi_rready", "i_axi_bready",
                     "i_irq_ack"):
            getattr(dut, name).value = 0
        dut.i_rollback_distance.value = 0

    async def start(self, clock=True):
        if clock:
            self.dut.i_rst_n.value = 0
            self.drive_idle()
            cocotb.start_soon(Clock(self.dut.i_clk, CLOCK_PS, unit="ps").start())
        await self.reset(4)

    async def reset(self, cycles):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        self.drive_idle()
        for index in range(cycles):
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            self.cycle += 1
            if index > 0:
                for name in ("o_m_axi_rready", "o_m_axi_bready", "o_irq_ready", "o_axi_rvalid",
                             "o_axi_bvalid", "o_irq_valid"):
                    assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        self.release = True
        for model in self.models.values():
            model.reset()
        self.double = set()
        self.uncorrectable_next = False

    def drive_incoming(self, offers):
        dut = self.dut
        dut.i_m_axi_rvalid.value = int(offers["r"] is not None)
        if offers["r"] is not None:
            (dut.i_m_axi_rid.value, dut.i_m_axi_rdata.value, dut.i_m_axi_rresp.value,
             dut.i_m_axi_rlast.value) = offers["r"]
        dut.i_m_axi_bvalid.value = int(offers["b"] is not None)
        if offers["b"] is not None:
            dut.i_m_axi_bid.value, dut.i_m_axi_bresp.value = offers["b"]
        dut.i_irq_valid.value = int(offers["irq"] is not None)
        if offers["irq"] is not None:
            dut.i_irq_id.value = offers["irq"]

    def read_presented(self):
        dut = self.dut
        seen = {"r": None, "b": None, "irq": None}
        if int(dut.o_axi_rvalid.value):
            seen["r"] = (int(dut.o_axi_rid.value), int(dut.o_axi_rdata.value),
                         int(dut.o_axi_rresp.value), int(dut.o_axi_rlast.value))
        if int(dut.o_axi_bvalid.value):
            seen["b"] = (int(dut.o_axi_bid.value), int(dut.o_axi_bresp.value))
        if int(dut.o_irq_valid.value):
            seen["irq"] = int(dut.o_irq_id.value)
        return seen

    async def step(self, core_ready=None):
        dut = self.dut
        rng = self.rng
        await FallingEdge(dut.i_clk)
        if self.release:
            dut.i_rst_n.value = 1
            self.release = False
        cycle = self.cycle

        offers = {name: source.offer() for name, source in self.sources.items()}
        if core_ready is None:
            core_ready = {name: rng.random() < rate for name, rate in self.core_rate.items()}
        rollback, distance = False, 0
        if cycle in self.forced:
            rollback, distance = True, self.forced[cycle]
        elif not self.safe and rng.random() < self.rollback_rate:
            rollback = True
            distance = rng.choice([self.window, rng.randint(1, self.window)])
        hold = not rollback and rng.random() < self.hold_rate

        self.drive_incoming(offers)
        dut.i_axi_rready.value = int(core_ready["r"])
        dut.i_axi_bready.value = int(core_ready["b"])
        dut.i_irq_ack.value = int(core_ready["irq"])
        dut.i_rollback_valid.value = int(rollback)
        dut.i_rollback_distance.value = distance
        dut.i_hold.value = int(hold)
        dut.i_safe_state.value = int(self.safe)

        await ReadOnly()
        seen = self.read_presented()
        readies = {"r": int(dut.o_m_axi_rready.value), "b": int(dut.o_m_axi_bready.value),
                   "irq": int(dut.o_irq_ready.value)}
        flagged = int(dut.o_uncorrectable.value)
        assert flagged == int(self.uncorrectable_next), f"cycle {cycle}: o_uncorrectable {flagged}"
        self.uncorrectable_seen += flagged
        self.uncorrectable_next = (seen["r"] is not None and core_ready["r"] and not rollback
                                   and not hold and self.models["r"].next in self.double)
        delivered = {}
        for name in STREAMS:
            model = self.models[name]
            assert readies[name] == int(model.ready), (
                f"cycle {cycle}: {name} SoC ready {readies[name]}, model {model.ready} "
                f"(held {model.held()} of {model.depth})")
            expected = model.expect(self.safe)
            assert seen[name] == expected, (
                f"cycle {cycle}: {name} presented {seen[name]}, model {expected}")
            delivered[name] = seen[name] is not None and core_ready[name] and not rollback \
                and not hold
            taken = model.update(cycle, seen[name], core_ready[name], offers[name], rollback,
                                 distance, hold, self.safe)
            self.sources[name].after(taken, offers[name] is not None and self.safe and readies[name])
        self.cycle += 1
        return seen, readies, delivered, rollback

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=4000):
        self.rollback_rate = 0.0
        for source in self.sources.values():
            source.limit = source.sent + (1 if source.pending is not None else 0)
        self.core_rate = {name: 1.0 for name in STREAMS}
        for _ in range(limit):
            settled = all(model.next == len(model.arrivals) and not model.recent
                          for model in self.models.values())
            if settled and all(source.pending is None for source in self.sources.values()):
                return
            await self.step()
        raise AssertionError("logs did not drain")

    def check_exactly_once(self):
        for name in STREAMS:
            model = self.models[name]
            consumed = [payload for _, payload in model.consumed]
            assert consumed == model.arrivals, (
                f"{name}: {len(consumed)} committed deliveries for {len(model.arrivals)} arrivals")
            self.dut._log.info("%s: %d arrivals delivered once each in the committed run, "
                               "%d deliveries presented again", name, len(model.arrivals),
                               model.redeliveries)


@cocotb.test()
async def test_full_window_on_full_log(dut):
    """Rollback of exactly N with a full log and the SoC stalled, then a second during replay."""
    bench = ReplayBench(dut, 101)
    await bench.start()
    window = bench.window
    model = bench.models["r"]
    depth = model.depth
    bench.sources["b"].rate = 0.0
    bench.sources["irq"].rate = 0.0
    bench.sources["r"].rate = 1.0
    closed = {name: False for name in STREAMS}

    # Fill the R log while the core takes nothing
    while model.held() < depth:
        await bench.step(core_ready=closed)
    seen, readies, _, _ = await bench.step(core_ready=closed)
    assert not readies["r"] and bench.sources["r"].pending is not None, "SoC not stalled"
    dut._log.info("R log full with %d beats, SoC held off", depth)

    # Deliver the oldest beat, then broadcast C = N as its free time arrives
    first = model.arrivals[0]
    seen, readies, delivered, _ = await bench.step(core_ready={"r": True, "b": False, "irq": False})
    assert delivered["r"] and seen["r"] == first
    delivery_cycle = bench.cycle - 1
    for _ in range(window - 1):
        await bench.step(core_ready=closed)
    bench.forced[bench.cycle] = window
    assert bench.cycle == delivery_cycle + window
    seen, readies, _, rollback = await bench.step(core_ready=closed)
    assert rollback and not readies["r"]
    seen, readies, _, _ = await bench.step(core_ready=closed)
    assert not readies["r"], "entry freed in the cycle that rewound to it"
    assert seen["r"] == first, "rewound beat not presented again"
    dut._log.info("broadcast C=%d in cycle %d kept beat 0 of cycle %d", window,
                  delivery_cycle + window, delivery_cycle)

    # Replay three beats, then a second error rolls back two of them
    for _ in range(3):
        seen, readies, delivered, _ = await bench.step(core_ready={"r": True, "b": False,
                                                                    "irq": False})
        assert delivered["r"]
    bench.forced[bench.cycle] = 2
    await bench.step(core_ready=closed)
    seen, _, _, _ = await bench.step(core_ready=closed)
    assert seen["r"] == model.arrivals[1], "second rollback did not rewind to beat 1"
    dut._log.info("second rollback C=2 during the replay rewound to beat 1")

    await bench.drain()
    bench.check_exactly_once()


@cocotb.test()
async def test_random_exactly_once(dut):
    """Random rollbacks, holds and core readies: every entry delivered once when committed."""
    for seed in (111, 112, 113):
        bench = ReplayBench(dut, seed)
        await bench.start(clock=seed == 111)
        bench.rollback_rate = 0.08
        bench.hold_rate = 0.05
        bench.core_rate = {"r": 0.7, "b": 0.5, "irq": 0.4}
        await bench.run(2000)
        await bench.drain()
        bench.check_exactly_once()
        full = {name: model.full_cycles for name, model in bench.models.items()}
        dut._log.info("seed %d: SoC ready low in %s cycles, each with a full log", seed, full)


@cocotb.test()
async def test_back_to_back_rollbacks(dut):
    """Broadcasts in consecutive cycles and at full distance on busy logs."""
    bench = ReplayBench(dut, 121)
    await bench.start()
    bench.core_rate = {"r": 0.9, "b": 0.9, "irq": 0.9}
    for name in STREAMS:
        bench.sources[name].rate = 0.9
    for cycle in range(30, 1500, 17):
        bench.forced[cycle] = bench.window
        bench.forced[cycle + 1] = bench.rng.randint(1, bench.window)
    await bench.run(1500)
    await bench.drain()
    bench.check_exactly_once()


@cocotb.test()
async def test_soc_ready_only_full(dut):
    """SoC-side ready falls only with a full log, and rises as entries are freed."""
    bench = ReplayBench(dut, 131)
    await bench.start()
    for name in STREAMS:
        bench.sources[name].rate = 1.0
    bench.core_rate = {"r": 0.2, "b": 0.2, "irq": 0.2}
    await bench.run(600)
    full = {name: model.full_cycles for name, model in bench.models.items()}
    dut._log.info("ready low in %s cycles, each with a full log", full)
    assert all(count > 1 for count in full.values())
    await bench.drain()
    bench.check_exactly_once()


@cocotb.test()
async def test_safe_state(dut):
    """Safe state: readies high, arrivals dropped, nothing presented."""
    bench = ReplayBench(dut, 141)
    await bench.start()
    bench.rollback_rate = 0.05
    await bench.run(200)
    # Fill every log before escalating
    bench.core_rate = {name: 0.0 for name in STREAMS}
    for name in STREAMS:
        bench.sources[name].rate = 1.0
    await bench.run(40)
    assert all(model.held() == model.depth for model in bench.models.values())
    bench.safe = True
    for _ in range(100):
        seen, readies, _, _ = await bench.step()
    assert all(readies.values())
    assert all(value is None for value in seen.values())
    await bench.reset(3)
    bench.safe = False
    bench.core_rate = {name: 0.6 for name in STREAMS}
    await bench.run(200)
    await bench.drain()
    bench.check_exactly_once()


@cocotb.test()
async def test_reset_in_flight(dut):
    """Reset with entries held, then an arrival in the first cycle after it."""
    bench = ReplayBench(dut, 151)
    await bench.start()
    bench.core_rate = {"r": 0.3, "b": 0.3, "irq": 0.3}
    await bench.run(40)
    assert any(model.held() for model in bench.models.values())
    await bench.reset(3)
    for source in bench.sources.values():
        source.pending = None
        source.rate = 1.0
    await bench.run(100)
    await bench.drain()
    bench.check_exactly_once()


@cocotb.test()
async def test_upset_correction(dut):
    """Upsets in held R beats: single errors corrected, a double error flagged per delivery."""
    bench = ReplayBench(dut, 161)
    await bench.start()
    rng = bench.rng
    model = bench.models["r"]
    lanes = bench.data_w // 64
    data_lsb = lanes * 8 + 3
    bench.sources["r"].rate = 1.0
    closed = {name: False for name in STREAMS}
    while model.held() < model.depth:
        await bench.step(core_ready=closed)
    await bench.step(core_ready=closed)
    ram = dut.u_r.u_ram.mem_r
    head = int(dut.u_r.deliver_ptr_r.value) % model.depth
    await Timer(1, unit="ps")

    # Flip one data or check bit in the beats behind the head, two bits in the last
    for offset in range(1, model.depth - 1):
        row = (head + offset) % model.depth
        position = rng.randrange(data_lsb - lanes * 8, data_lsb + bench.data_w)
        ram[row].value = int(ram[row].value) ^ (1 << position)
    index = model.depth - 1
    row = (head + index) % model.depth
    lane = rng.randrange(lanes)
    first, second = rng.sample(range(64), 2)
    mask = (1 << (lane * 64 + first)) | (1 << (lane * 64 + second))
    ram[row].value = int(ram[row].value) ^ (mask << data_lsb)
    arrival = model.arrivals[index]
    model.arrivals[index] = (arrival[0], arrival[1] ^ mask) + arrival[2:]
    bench.double.add(index)
    dut._log.info("flipped one bit in %d held beats and two in one", model.depth - 2)

    # Deliver everything, rewinding over the double once
    bench.core_rate = {"r": 1.0, "b": 0.0, "irq": 0.0}
    while model.next <= index:
        await bench.step()
    bench.forced[bench.cycle] = 2
    await bench.drain()
    bench.check_exactly_once()
    dut._log.info("double error flagged on %d deliveries", bench.uncorrectable_seen)
    assert bench.uncorrectable_seen == 2


@cocotb.test()
async def test_full_rate(dut):
    """An arrival every cycle with the core always ready: latency one cycle, SoC ready held."""
    bench = ReplayBench(dut, 171)
    await bench.start()
    for name in STREAMS:
        bench.sources[name].rate = 1.0
    bench.core_rate = {name: 1.0 for name in STREAMS}
    await bench.run(300)
    for name in STREAMS:
        model = bench.models[name]
        waits = [cycle - model.arrival_cycle[index]
                 for index, (cycle, _) in enumerate(model.consumed)]
        low = model.full_cycles - 1
        dut._log.info("%s: %d delivered, latency %d to %d cycles, SoC ready low in %d of 300 "
                      "cycles with depth %d", name, len(waits), min(waits), max(waits), low,
                      model.depth)
        assert min(waits) == 1
        if model.depth >= bench.window + 2:
            assert low == 0 and max(waits) == 1, f"{name} log too shallow for full rate"
    await bench.drain()
    bench.check_exactly_once()
