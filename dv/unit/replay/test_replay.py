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
        self.layouts = {"r": r_layout(self.data_w), "b": B, "irq": IRQ}
        self.flips = {name: {} for name in STREAMS}
        self.uncorrectable_next = False
        self.uncorrectable_seen = 0
        self.corrected_seen = {name: 0 for name in STREAMS}
        self.words_checked = 0
        self.found_during = {"hold": 0, "rollback": 0}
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
        self.flips = {name: {} for name in STREAMS}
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

    def stored_word(self, name, index):
        """Codeword of an arrival as the specification stores it, with deposited flips."""
        payload = self.models[name].arrivals[index]
        if name == "r":
            values = dict(zip(("id", "data", "resp", "last"), payload))
        elif name == "b":
            values = dict(zip(("id", "resp"), payload))
        else:
            values = {"id": payload}
        return self.layouts[name].pack(values) ^ self.flips[name].get(index, 0)

    def check_words(self, cycle):
        """The raw codeword of the entry each log would present, check bits included."""
        ports = {"r": self.dut.o_axi_r_word, "b": self.dut.o_axi_b_word,
                 "irq": self.dut.o_irq_word}
        for name in STREAMS:
            model = self.models[name]
            if not model.pending(self.safe):
                continue
            word = int(ports[name].value)
            expected = self.stored_word(name, model.next)
            assert word == expected, (f"cycle {cycle}: {name} word {word:#x}, "
                                      f"expected {expected:#x}")
            self.words_checked += 1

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

        # A corrected entry is flagged only in the cycle the primary takes it
        valids = {"r": dut.o_axi_rvalid, "b": dut.o_axi_bvalid, "irq": dut.o_irq_valid}
        corrected = {}
        for name in STREAMS:
            corrected[name] = int(getattr(dut, f"u_{name}").o_out_corrected.value)
            taken = int(valids[name].value) and core_ready[name] and not rollback and not hold
            assert taken or not corrected[name], f"cycle {cycle}: {name} corrected with no handshake"
            self.corrected_seen[name] += corrected[name]
        assert int(dut.o_corrected.value) == int(any(corrected.values())), f"cycle {cycle}: o_corrected"

        for name in STREAMS:
            finding = int(getattr(dut, f"u_{name}").o_out_bad.value)
            expected = int(self.models[name].found(self.safe))
            assert finding == expected, (f"cycle {cycle}: {name} finding {finding}, "
                                         f"model {expected}")
        self.uncorrectable_next = any(model.found(self.safe) for model in self.models.values())
        if self.uncorrectable_next:
            self.found_during["hold"] += int(hold)
            self.found_during["rollback"] += int(rollback)
        self.check_words(cycle)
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
        assert not any(bench.corrected_seen.values()), f"corrected with no upset: {bench.corrected_seen}"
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


def uncorrectable(layout, mask):
    """Whether deposited flips leave a codeword of the entry uncorrectable."""
    result = False
    for codeword in list(range(layout.lanes)) + ["fields"]:
        count = sum((mask >> bit) & 1 for bit in layout.bits_of_codeword(codeword))
        assert count <= 2, "the model classifies at most two flips in a codeword"
        result |= count == 2
    return result


class HeldLog:
    """Stored entries of one replay log, written from outside the design."""

    def __init__(self, bench, name):
        self.bench = bench
        self.name = name
        log = getattr(bench.dut, f"u_{name}")
        self.ram = log.u_ram.mem_r
        self.pointer = log.deliver_ptr_r
        self.model = bench.models[name]
        self.layout = bench.layouts[name]

    def held(self):
        """Arrivals not yet delivered, from the presented one on."""
        return len(self.model.arrivals) - self.model.next

    def flip(self, offset, mask):
        """Deposit flips into an undelivered entry, between two clock edges."""
        pointer = int(self.pointer.value)
        assert pointer == self.model.next % (2 * self.model.depth), "log moved since the model"
        index = self.model.next + offset
        row = (pointer + offset) % self.model.depth
        stored = int(self.ram[row].value)
        expected = self.bench.stored_word(self.name, index)
        assert stored == expected, (f"{self.name} entry {index}: stored {stored:#x}, "
                                    f"expected {expected:#x}")
        self.ram[row].value = stored ^ mask
        flips = self.bench.flips[self.name].get(index, 0) ^ mask
        self.bench.flips[self.name][index] = flips
        if uncorrectable(self.layout, flips):
            self.model.bad.add(index)

        # A flip into the entry that the log would present is found in this cycle
        if offset == 0 and self.model.found(self.bench.safe):
            self.bench.uncorrectable_next = True


async def fill_logs(bench):
    """Fill every log while the core takes nothing."""
    closed = {name: False for name in STREAMS}
    bench.rollback_rate = 0.0
    bench.hold_rate = 0.0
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
    flipped = {}
    for name in STREAMS:
        log = HeldLog(bench, name)
        classes = log.layout.classes()
        every_class &= log.held() >= len(classes)
        flipped[name] = log.held()
        for offset in range(log.held()):
            log.flip(offset, log.layout.one_flip(rng, classes[offset % len(classes)]))
        dut._log.info("%s: one flip in each of %d held entries over %s", name, log.held(),
                      classes)

    # One more single flip in another codeword of an R beat
    # Let the first deposit into that entry land before reading it back.
    await Timer(1, unit="ps")
    log = HeldLog(bench, "r")
    log.flip(1, log.layout.one_flip(rng, "check"))
    dut._log.info("r: entry 1 holds single flips in two codewords")

    # Deliver everything, rewinding over some deliveries once
    bench.core_rate = {name: 1.0 for name in STREAMS}
    await bench.run(6)
    bench.forced[bench.cycle] = 3
    await bench.drain()
    bench.check_exactly_once()
    assert bench.uncorrectable_seen == 0, "a single flip was reported"
    dut._log.info("every single flip corrected on presentation")

    # Every flipped entry is taken at least once, and a rewound one again
    dut._log.info("corrected deliveries %s of %s flipped entries", bench.corrected_seen, flipped)
    assert all(bench.corrected_seen[name] >= flipped[name] for name in STREAMS)
    cover(dut._log, "Single flip corrected in every field class of each replay log", every_class)


@cocotb.test()
async def test_upset_double(dut):
    """Two flips in each field class of an R, B and interrupt entry: never presented, found."""
    bench = ReplayBench(dut, 181)
    await bench.start()
    rng = bench.rng
    rounds = max(len(layout.classes()) for layout in bench.layouts.values())
    for round_index in range(rounds):
        await fill_logs(bench)
        kinds = {}
        bad = {}
        for offset, name in enumerate(STREAMS, start=1):
            log = HeldLog(bench, name)
            classes = log.layout.classes()
            kinds[name] = classes[round_index % len(classes)]
            log.flip(0, log.layout.one_flip(rng, kinds[name]))
            log.flip(offset, log.layout.two_flips(rng, kinds[name]))
            bad[name] = bench.models[name].next + offset

        # Run into the bad entries with rollbacks and holds, then settle on them
        seen_before = bench.uncorrectable_seen
        bench.core_rate = {name: 1.0 for name in STREAMS}
        bench.rollback_rate = 0.1
        bench.hold_rate = 0.1
        await bench.run(60)
        bench.rollback_rate = 0.0
        bench.hold_rate = 0.0
        await bench.run(bench.window + 4)
        for name in STREAMS:
            model = bench.models[name]
            assert model.next == bad[name], f"{name} stopped at entry {model.next}, not {bad[name]}"
            assert model.found(False)
        reports = bench.uncorrectable_seen - seen_before
        dut._log.info("two flips in %s: held back, found in %d cycles", kinds, reports)

        # Escalate as the coordinator would, two cycles after a finding
        bench.safe = True
        for _ in range(4):
            seen, _, _, _ = await bench.step()
            assert all(value is None for value in seen.values())
        bench.safe = False
        await bench.reset(3)
    dut._log.info("found during a hold in %d cycles, during a broadcast in %d",
                  bench.found_during["hold"], bench.found_during["rollback"])
    cover(dut._log, "Uncorrectable R, B and interrupt entries held back and found every cycle",
          rounds == len(bench.layouts["r"].classes()))
    cover(dut._log, "Uncorrectable entry found in a held cycle and in a broadcast cycle",
          bench.found_during["hold"] > 0 and bench.found_during["rollback"] > 0)


@cocotb.test()
async def test_upset_presented(dut):
    """Two flips deposited into the presented entry: valid falls, found in the same cycle."""
    bench = ReplayBench(dut, 191)
    await bench.start()
    rng = bench.rng
    for name in STREAMS:
        await fill_logs(bench)
        log = HeldLog(bench, name)
        kind = rng.choice(log.layout.classes())
        log.flip(0, log.layout.two_flips(rng, kind))
        assert bench.uncorrectable_next, "finding not expected in the cycle of the deposit"
        opened = {other: other != name for other in STREAMS}
        for _ in range(3):
            seen, _, _, _ = await bench.step(core_ready=opened)
            assert seen[name] is None, f"{name} presented after two flips"
        bench.safe = True
        await bench.run(3)
        bench.safe = False
        await bench.reset(3)
        dut._log.info("%s: two flips in %s of the presented entry, held back from the next "
                      "sample and reported", name, kind)
    assert bench.words_checked > 0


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
