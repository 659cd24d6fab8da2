"""Replay buffer tests against the log model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from replay_model import LogModel
from pmltb.cover import cover
from unit.commit.held_code import B, IRQ, r_layout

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
        self.double = {name: set() for name in STREAMS}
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
        self.double = {name: set() for name in STREAMS}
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
        self.uncorrectable_next = any(
            seen[name] is not None and core_ready[name] and not rollback and not hold
            and self.models[name].next in self.double[name] for name in STREAMS)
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


class HeldLog:
    """Stored entries of one replay log, written from outside the design."""

    def __init__(self, bench, name):
        self.bench = bench
        self.name = name
        log = getattr(bench.dut, f"u_{name}")
        self.ram = log.u_ram.mem_r
        self.pointer = log.deliver_ptr_r
        self.model = bench.models[name]
        self.layout = {"r": r_layout(bench.data_w), "b": B, "irq": IRQ}[name]

    def values(self, payload):
        if self.name == "r":
            return dict(zip(("id", "data", "resp", "last"), payload))
        if self.name == "b":
            return dict(zip(("id", "resp"), payload))
        return {"id": payload}

    def payload(self, values):
        if self.name == "r":
            return (values["id"], values["data"], values["resp"], values["last"])
        if self.name == "b":
            return (values["id"], values["resp"])
        return values["id"]

    def held(self):
        """Arrivals not yet delivered, from the presented one on."""
        return len(self.model.arrivals) - self.model.next

    def flip(self, offset, mask, check=True):
        """Deposit flips into an undelivered entry; two flips leave it as read."""
        index = self.model.next + offset
        row = (int(self.pointer.value) + offset) % self.model.depth
        stored = int(self.ram[row].value)
        expected = self.layout.pack(self.values(self.model.arrivals[index]))
        assert not check or stored == expected, (f"{self.name} entry {index}: stored "
                                                 f"{stored:#x}, expected {expected:#x}")
        self.ram[row].value = stored ^ mask
        if bin(mask).count("1") > 1:
            self.model.arrivals[index] = self.payload(self.layout.unpack(stored ^ mask))
            self.bench.double[self.name].add(index)


async def fill_logs(bench):
    """Fill every log while the core takes nothing."""
    closed = {name: False for name in STREAMS}
    for source in bench.sources.values():
        source.rate = 1.0
        source.limit = None
    while any(model.held() < model.depth for model in bench.models.values()):
        await bench.step(core_ready=closed)
    await bench.step(core_ready=closed)
    await Timer(1, unit="ps")


@cocotb.test()
async def test_upset_correction(dut):
    """One flip in every held entry of every log, each field in turn: all corrected."""
    bench = ReplayBench(dut, 161)
    await bench.start()
    rng = bench.rng
    await fill_logs(bench)
    every_class = True
    for name in STREAMS:
        log = HeldLog(bench, name)
        classes = log.layout.classes()
        every_class &= log.held() >= len(classes)
        for offset in range(log.held()):
            log.flip(offset, log.layout.one_flip(rng, classes[offset % len(classes)]))
        dut._log.info("%s: one flip in each of %d held entries over %s", name, log.held(),
                      classes)

    # One more single flip in another codeword of an R beat
    log = HeldLog(bench, "r")
    log.flip(1, log.layout.one_flip(rng, "check"), check=False)
    dut._log.info("r: entry 1 holds single flips in two codewords")

    # Deliver everything, rewinding over some deliveries once
    bench.core_rate = {name: 1.0 for name in STREAMS}
    await bench.run(6)
    bench.forced[bench.cycle] = 3
    await bench.drain()
    bench.check_exactly_once()
    assert bench.uncorrectable_seen == 0, "a single flip was reported"
    dut._log.info("every single flip corrected on presentation")
    cover(dut._log, "Single flip corrected in every field class of each replay log", every_class)


@cocotb.test()
async def test_upset_double(dut):
    """Two flips in each field class of a held R, B and interrupt entry: reported per delivery."""
    bench = ReplayBench(dut, 181)
    await bench.start()
    rng = bench.rng
    rounds = max(len(HeldLog(bench, name).layout.classes()) for name in STREAMS)
    for round_index in range(rounds):
        await fill_logs(bench)
        kinds = {}
        target = {name: bench.models[name].next + 4 for name in STREAMS}
        for offset, name in enumerate(STREAMS, start=1):
            log = HeldLog(bench, name)
            classes = log.layout.classes()
            kinds[name] = classes[round_index % len(classes)]
            log.flip(0, log.layout.one_flip(rng, kinds[name]))
            log.flip(offset, log.layout.two_flips(rng, kinds[name]))

        # Deliver through the bad entries, then rewind over them once
        seen_before = bench.uncorrectable_seen
        bench.core_rate = {name: 1.0 for name in STREAMS}
        for _ in range(100):
            if all(bench.models[name].next >= target[name] for name in STREAMS):
                break
            await bench.step()
        assert all(bench.models[name].next >= target[name] for name in STREAMS)
        bench.forced[bench.cycle] = bench.window
        await bench.drain()
        bench.check_exactly_once()
        reports = bench.uncorrectable_seen - seen_before
        dut._log.info("two flips in %s: presented as read, %d reported deliveries", kinds,
                      reports)
        assert reports >= 2 * len(STREAMS), "bad deliveries not reported"
        await bench.reset(3)
    cover(dut._log, "Each delivery of an uncorrectable R, B and interrupt entry reported",
          rounds == len(r_layout(bench.data_w).classes()))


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
