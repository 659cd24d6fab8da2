"""Commit buffer tests against the cycle model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from commit_model import CommitModel
from core_driver import CoreDriver, random_reads, random_writes
from held_code import ADDR, LENGTH, w_layout
from pmltb.cover import cover

CLOCK_PS = 2500
ADDR_FIELDS = ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos")


class CommitBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.window = int(dut.WINDOW.value)
        self.data_w = int(dut.AXI_DATA_W.value)
        self.depth = int(dut.DEPTH.value)
        self.model = CommitModel(self.window, self.depth, self.data_w)
        self.cycle = 0
        self.driver = None
        self.egress_rate = {"aw": 1.0, "w": 1.0, "ar": 1.0}
        self.rollback_rate = 0.0
        self.response_rate = 0.5
        self.safe = False
        self.accepted = {"aw": 0, "wlast": 0, "ar": 0}
        self.answered = {"b": 0, "r": 0}
        self.ready_low = {"aw": 0, "w": 0, "ar": 0}
        self.forced_rollback = {}
        self.uncorrectable_next = False
        self.uncorrectable_seen = 0
        self.corrected_seen = 0
        self.after_reset = True
        self.release = False
        self.trace = []
        dut._log.info("window %d, data width %d, queue depth %d", self.window, self.data_w,
                      self.depth)

    def drive_idle(self):
        dut = self.dut
        for name in ("i_rollback_valid", "i_safe_state", "i_axi_awvalid", "i_axi_wvalid",
                     "i_axi_arvalid", "i_m_axi_awready", "i_m_axi_wready", "i_m_axi_arready",
                     "i_m_axi_bvalid", "i_m_axi_bready", "i_m_axi_rvalid", "i_m_axi_rready",
                     "i_m_axi_rlast"):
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
                self.check_quiet_in_reset()
        # The next step releases reset in its own cycle
        self.release = True
        self.after_reset = True
        self.model.reset()
        self.uncorrectable_next = False
        self.accepted = {"aw": 0, "wlast": 0, "ar": 0}
        self.answered = {"b": 0, "r": 0}

    def check_quiet_in_reset(self):
        dut = self.dut
        for name in ("o_axi_awready", "o_axi_wready", "o_axi_arready", "o_m_axi_awvalid",
                     "o_m_axi_wvalid", "o_m_axi_arvalid"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"

    def drive_addr(self, prefix, payload):
        for field, value in zip(ADDR_FIELDS, payload):
            name = prefix + ("addr" if field == "addr" else field)
            getattr(self.dut, name).value = value

    def read_addr(self, prefix):
        return tuple(int(getattr(self.dut, prefix + field).value) for field in ADDR_FIELDS)

    async def step(self):
        """Run one cycle: drive, check against the model, update."""
        dut = self.dut
        rng = self.rng
        await FallingEdge(dut.i_clk)
        if self.release:
            dut.i_rst_n.value = 1
            self.release = False
        cycle = self.cycle

        offers = self.driver.offer() if self.driver else {"aw": None, "w": None, "ar": None}
        egress_ready = {name: rng.random() < rate for name, rate in self.egress_rate.items()}
        rollback = False
        distance = 0
        if cycle in self.forced_rollback:
            rollback, distance = True, self.forced_rollback[cycle]
        elif not self.safe and rng.random() < self.rollback_rate:
            rollback = True
            distance = rng.choice([self.window, rng.randint(1, self.window)])
        pending_b = min(self.accepted["aw"], self.accepted["wlast"]) - self.answered["b"]
        pending_r = self.accepted["ar"] - self.answered["r"]
        b_done = pending_b > 0 and rng.random() < self.response_rate
        r_done = pending_r > 0 and rng.random() < self.response_rate

        dut.i_axi_awvalid.value = int(offers["aw"] is not None)
        if offers["aw"] is not None:
            self.drive_addr("i_axi_aw", offers["aw"])
        dut.i_axi_arvalid.value = int(offers["ar"] is not None)
        if offers["ar"] is not None:
            self.drive_addr("i_axi_ar", offers["ar"])
        dut.i_axi_wvalid.value = int(offers["w"] is not None)
        if offers["w"] is not None:
            dut.i_axi_wdata.value, dut.i_axi_wstrb.value, dut.i_axi_wlast.value = offers["w"]
        dut.i_m_axi_awready.value = int(egress_ready["aw"])
        dut.i_m_axi_wready.value = int(egress_ready["w"])
        dut.i_m_axi_arready.value = int(egress_ready["ar"])
        dut.i_rollback_valid.value = int(rollback)
        dut.i_rollback_distance.value = distance
        dut.i_safe_state.value = int(self.safe)
        dut.i_m_axi_bvalid.value = int(b_done)
        dut.i_m_axi_bready.value = int(b_done) | int(rng.random() < 0.5)
        dut.i_m_axi_rvalid.value = int(r_done) | int(rng.random() < 0.3)
        dut.i_m_axi_rready.value = int(r_done)
        dut.i_m_axi_rlast.value = int(r_done)

        await ReadOnly()
        model = self.model

        # Uncorrectable data flagged one cycle after its beat left
        flagged = int(dut.o_uncorrectable.value)
        assert flagged == int(self.uncorrectable_next), f"cycle {cycle}: o_uncorrectable {flagged}"
        self.uncorrectable_seen += flagged

        # A corrected entry is flagged only in the cycle of an egress handshake
        corrected = int(dut.o_corrected.value)
        if corrected:
            handshake = any(int(getattr(dut, f"o_m_axi_{name}valid").value)
                            and int(getattr(dut, f"i_m_axi_{name}ready").value) for name in ("aw", "w", "ar"))
            assert handshake, f"cycle {cycle}: o_corrected with no egress handshake"
        self.corrected_seen += corrected

        # Idle and core-side readies come from state held at the cycle start
        idle = int(dut.o_idle.value)
        assert idle == int(model.idle()), f"cycle {cycle}: o_idle {idle}, model {model.idle()}"
        for name in ("aw", "w", "ar"):
            ready = int(getattr(dut, f"o_axi_{name}ready").value)
            assert ready == int(model.ready[name]), (
                f"cycle {cycle}: {name} ready {ready}, model {model.ready[name]} "
                f"(occupancy {len(model.queues[name])})")
            if not ready and not self.after_reset:
                self.ready_low[name] += 1
        self.after_reset = False

        # Egress presentations
        expected = model.expect(cycle, rollback, distance, self.safe)
        seen = {
            "aw": self.read_addr("o_m_axi_aw") if int(dut.o_m_axi_awvalid.value) else None,
            "ar": self.read_addr("o_m_axi_ar") if int(dut.o_m_axi_arvalid.value) else None,
            "w": (int(dut.o_m_axi_wdata.value), int(dut.o_m_axi_wstrb.value),
                  int(dut.o_m_axi_wlast.value)) if int(dut.o_m_axi_wvalid.value) else None,
        }
        for name in ("aw", "w", "ar"):
            assert seen[name] == expected[name], (
                f"cycle {cycle}: egress {name} {seen[name]}, model {expected[name]}")

        # Count egress handshakes for the responder
        if seen["aw"] is not None and egress_ready["aw"]:
            self.accepted["aw"] += 1
        if seen["ar"] is not None and egress_ready["ar"]:
            self.accepted["ar"] += 1
        if seen["w"] is not None and egress_ready["w"] and seen["w"][2]:
            self.accepted["wlast"] += 1
        if b_done:
            self.answered["b"] += 1
        if r_done:
            self.answered["r"] += 1
        self.trace.append((cycle, {k: v is not None and egress_ready[k] for k, v in seen.items()},
                           expected["pad"]))

        self.uncorrectable_next = expected["fault"]
        taken = model.update(cycle, expected, offers, egress_ready, rollback, distance, self.safe,
                             b_done, r_done)
        if self.driver:
            self.driver.after(cycle, offers, taken, rollback, distance)
        self.cycle += 1
        return seen, egress_ready

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=5000):
        self.rollback_rate = 0.0
        for _ in range(limit):
            if self.driver.done() and self.model.idle():
                return
            await self.step()
        raise AssertionError("traffic did not drain")

    def check_streams(self):
        for name in ("aw", "w", "ar"):
            final = self.driver.final(name)
            sent = self.model.sent[name]
            assert sent == final, f"{name}: {len(sent)} sent, {len(final)} expected, or out of order"
            self.dut._log.info("%s: %d transfers left in order, each once", name, len(sent))

    def check_window(self):
        for name in ("aw", "w", "ar"):
            latencies = self.model.latencies[name]
            if latencies:
                assert min(latencies) >= self.window, f"{name} left after {min(latencies)} cycles"


@cocotb.test()
async def test_sustained_rate(dut):
    """Egress always ready: one W beat a cycle, every latency exactly the window."""
    bench = CommitBench(dut, 11)
    await bench.start()
    rng = bench.rng
    writes = []
    for _ in range(40):
        length = 3
        aw = (rng.randrange(16), rng.randrange(1 << 32) & ~0xF, length, 3, 1, 0, 0, 0, 0)
        writes.append({"aw": aw, "w": [(rng.getrandbits(bench.data_w), (1 << (bench.data_w // 8)) - 1,
                                        int(beat == length)) for beat in range(length + 1)]})
    reads = random_reads(rng, 40, 0)
    bench.driver = CoreDriver(rng, bench.data_w, writes, reads, rate=1.0)
    # Offer each AW together with the first beat of its burst
    bench.driver.gate["aw"] = lambda index: bench.driver.index["w"] >= 4 * index
    bench.response_rate = 1.0

    beat_cycles = []
    for _ in range(40 * 4 + bench.window + 20):
        seen, ready = await bench.step()
        if seen["w"] is not None:
            beat_cycles.append(bench.cycle - 1)
    await bench.drain()
    bench.check_streams()

    span = beat_cycles[-1] - beat_cycles[0] + 1
    rate = len(beat_cycles) / span
    latencies = bench.model.latencies
    dut._log.info("W beats: %d in %d cycles, %.3f a cycle", len(beat_cycles), span, rate)
    for name in ("aw", "w", "ar"):
        dut._log.info("%s latency: min %d, max %d cycles", name, min(latencies[name]),
                      max(latencies[name]))
        assert set(latencies[name]) == {bench.window}, f"{name} latency not exactly the window"
    assert rate == 1.0, "egress did not sustain one beat a cycle"
    assert sum(bench.ready_low.values()) == 0, "core-side ready fell with the egress ready"


@cocotb.test()
async def test_random_rollbacks(dut):
    """Random egress backpressure and rollbacks, every transfer checked."""
    for seed in (21, 22, 23):
        bench = CommitBench(dut, seed)
        await bench.start(clock=seed == 21)
        rng = bench.rng
        bench.driver = CoreDriver(rng, bench.data_w, random_writes(rng, bench.data_w, 60),
                                  random_reads(rng, 60), rate=0.6)
        bench.egress_rate = {"aw": 0.6, "w": 0.7, "ar": 0.5}
        bench.rollback_rate = 0.06
        await bench.run(1500)
        await bench.drain()
        bench.check_streams()
        bench.check_window()
        assert bench.corrected_seen == 0, f"{bench.corrected_seen} corrected handshakes with no upset"
        dut._log.info("seed %d: %d cycles, ready low %s", seed, bench.cycle, bench.ready_low)


@cocotb.test()
async def test_full_window_rollbacks(dut):
    """Rollbacks of exactly N against entries in their first eligible cycle."""
    bench = CommitBench(dut, 31)
    await bench.start()
    rng = bench.rng
    bench.driver = CoreDriver(rng, bench.data_w, random_writes(rng, bench.data_w, 50, 2),
                              random_reads(rng, 50), rate=0.9)
    for cycle in range(20, 1200, 13):
        bench.forced_rollback[cycle] = bench.window
    await bench.run(1200)
    await bench.drain()
    bench.check_streams()
    bench.check_window()


@cocotb.test()
async def test_egress_stalled(dut):
    """Egress W stalled under a beat a cycle: ready falls at full occupancy, nothing lost."""
    bench = CommitBench(dut, 41)
    await bench.start()
    rng = bench.rng
    writes = random_writes(rng, bench.data_w, 12, 3)
    bench.driver = CoreDriver(rng, bench.data_w, writes, [], rate=1.0)
    bench.egress_rate["w"] = 0.0
    fell_at = None
    for _ in range(60):
        await bench.step()
        if bench.ready_low["w"] and fell_at is None:
            fell_at = bench.cycle - 1
    occupancy = len(bench.model.queues["w"])
    dut._log.info("W ready fell in cycle %s with %d entries held", fell_at, occupancy)
    assert fell_at is not None and occupancy == bench.depth
    bench.egress_rate["w"] = 1.0
    await bench.drain()
    bench.check_streams()


@cocotb.test()
async def test_w_before_aw(dut):
    """W beats handed before their AW wait for the AW on the egress."""
    bench = CommitBench(dut, 51)
    await bench.start()
    rng = bench.rng
    writes = random_writes(rng, bench.data_w, 6, 3)
    bench.driver = CoreDriver(rng, bench.data_w, writes, [], rate=1.0)
    # Hold each AW until every beat of its burst has been taken
    starts = []
    total = 0
    for write in writes:
        total += len(write["w"])
        starts.append(total)
    bench.driver.gate["aw"] = lambda index: bench.driver.index["w"] >= starts[index]
    first_w = []
    aw_cycles = []
    while not (bench.driver.done() and bench.model.idle()):
        open_before = bench.model.w_open
        seen, ready = await bench.step()
        if seen["aw"] is not None:
            aw_cycles.append(bench.cycle - 1)
        if seen["w"] is not None and not open_before and (bench.cycle - 1) not in first_w:
            first_w.append(bench.cycle - 1)
        assert bench.cycle < 1000
    dut._log.info("AW presented in %s, first W beats in %s", aw_cycles, first_w)
    assert len(first_w) == len(aw_cycles) == len(writes)
    assert first_w[0] == aw_cycles[0], "the first W beat did not go out with its AW"
    assert all(w >= aw for w, aw in zip(first_w, aw_cycles)), "a W burst went out before its AW"
    bench.check_streams()


async def escalate(bench, channel):
    """Escalate in mid-burst, then wait for o_idle."""
    dut = bench.dut
    rng = bench.rng
    if channel == "w":
        writes = random_writes(rng, bench.data_w, 4, 7)
        for write in writes:
            write["aw"] = write["aw"][:2] + (7,) + write["aw"][3:]
            write["w"] = [(rng.getrandbits(bench.data_w), 1, int(beat == 7)) for beat in range(8)]
        bench.driver = CoreDriver(rng, bench.data_w, writes, [], rate=1.0)
    else:
        bench.driver = CoreDriver(rng, bench.data_w, [], random_reads(rng, 6, 7), rate=1.0)
    bench.response_rate = 0.0
    bench.egress_rate = {"aw": 0.7, "w": 0.7, "ar": 0.7}
    # Run until the first burst is part way out
    while True:
        await bench.step()
        if channel == "w" and 0 < len(bench.model.sent["w"]) and bench.model.w_open:
            break
        if channel == "ar" and bench.accepted["ar"] >= 1 and bench.driver.index["ar"] >= 4:
            break
    dut._log.info("escalating in cycle %d", bench.cycle)
    bench.safe = True
    bench.driver.stalled = True
    bench.response_rate = 0.3
    idle_at = None
    for _ in range(400):
        await bench.step()
        if int(dut.o_idle.value) and idle_at is None:
            idle_at = bench.cycle
            break
    assert idle_at is not None, "o_idle never rose in the safe state"
    pads = bench.model.pads
    dut._log.info("o_idle in cycle %d after %d pad beats, %d W beats and %d reads sent",
                  idle_at, pads, len(bench.model.sent["w"]), len(bench.model.sent["ar"]))
    # Each presented AW got exactly its beats
    beats = len(bench.model.sent["w"]) + pads
    lengths = [payload[2] + 1 for payload in bench.model.sent["aw"]]
    assert beats == sum(lengths), f"{beats} W beats for bursts of {lengths}"
    for _ in range(20):
        await bench.step()
        assert int(dut.o_idle.value)
    return pads


@cocotb.test()
async def test_escalation_write(dut):
    """Safe state in mid write burst: zero-strobe beats through WLAST, then o_idle."""
    bench = CommitBench(dut, 61)
    await bench.start()
    pads = await escalate(bench, "w")
    assert pads > 0


@cocotb.test()
async def test_escalation_read(dut):
    """Safe state with a read burst out: queued ARs dropped, o_idle after the last R."""
    bench = CommitBench(dut, 71)
    await bench.start()
    await escalate(bench, "ar")
    assert len(bench.model.sent["ar"]) < 6


@cocotb.test()
async def test_escalation_before_data(dut):
    """Safe state after AWs went out but before any of their beats: whole bursts padded."""
    bench = CommitBench(dut, 91)
    await bench.start()
    rng = bench.rng
    writes = random_writes(rng, bench.data_w, 3, 3)
    for write in writes:
        write["aw"] = write["aw"][:2] + (3,) + write["aw"][3:]
        write["w"] = [(rng.getrandbits(bench.data_w), 1, int(beat == 3)) for beat in range(4)]
    bench.driver = CoreDriver(rng, bench.data_w, writes, [], rate={"aw": 1.0, "w": 0.0, "ar": 0.0})
    bench.egress_rate["aw"] = 0.5
    bench.response_rate = 0.3
    await bench.run(bench.window + 3)
    bench.driver.rate["w"] = 1.0
    await bench.run(2)
    presented = bench.model.bursts_presented
    dut._log.info("escalating in cycle %d with %d AWs presented and no W beat out", bench.cycle,
                  presented)
    assert presented > 0 and not bench.model.sent["w"]
    bench.safe = True
    bench.driver.stalled = True
    bench.egress_rate = {"aw": 0.5, "w": 0.5, "ar": 0.5}
    for _ in range(300):
        await bench.step()
        if int(dut.o_idle.value):
            break
    assert int(dut.o_idle.value), "o_idle never rose in the safe state"
    lengths = [payload[2] + 1 for payload in bench.model.sent["aw"]]
    dut._log.info("%d pad beats for bursts of %s", bench.model.pads, lengths)
    assert not bench.model.sent["w"] and bench.model.pads == sum(lengths)


@cocotb.test()
async def test_reset_in_flight(dut):
    """Reset with uncommitted writes in flight, then an access in the first cycle after it."""
    bench = CommitBench(dut, 81)
    await bench.start()
    rng = bench.rng
    bench.driver = CoreDriver(rng, bench.data_w, random_writes(rng, bench.data_w, 20, 3),
                              random_reads(rng, 20), rate=1.0)
    bench.egress_rate = {"aw": 0.8, "w": 0.8, "ar": 0.8}
    await bench.run(bench.window + 6)
    held = sum(len(queue) for queue in bench.model.queues.values())
    dut._log.info("reset with %d entries held", held)
    assert held > 0
    await bench.reset(3)

    # Offer a write and a read in the first cycle after reset
    writes = random_writes(rng, bench.data_w, 3, 1)
    bench.driver = CoreDriver(rng, bench.data_w, writes, random_reads(rng, 3), rate=1.0)
    bench.egress_rate = {"aw": 1.0, "w": 1.0, "ar": 1.0}
    bench.response_rate = 1.0
    start = bench.cycle
    await bench.drain()
    bench.check_streams()
    first = bench.model.latencies
    dut._log.info("after reset: latencies %s from cycle %d", first["aw"], start)
    assert first["aw"][0] == bench.window


# Held-data protection

class HeldStore:
    """Stored entries of one commit structure, written from outside the design."""

    def __init__(self, bench, name):
        self.bench = bench
        self.name = name
        dut = bench.dut
        if name == "len":
            self.ram = dut.u_burst.mem_r
            self.pointer = dut.burst_rd_ptr_r
            self.layout = LENGTH
        else:
            queue = getattr(dut, f"u_{name}")
            self.ram = queue.u_ram.mem_r
            self.pointer = queue.rd_ptr_r
            self.layout = w_layout(bench.data_w) if name == "w" else ADDR

    def held(self):
        model = self.bench.model
        if self.name == "len":
            return list(model.lengths)
        return list(model.queues[self.name])

    def values(self, item):
        if self.name == "len":
            return {"len": item}
        if self.name == "w":
            data, strb, last = item.payload
            return {"data": data, "strb": strb, "last": last}
        return dict(zip(ADDR_FIELDS, item.payload))

    def row(self, offset):
        return (int(self.pointer.value) + offset) % self.bench.depth

    def check_stored(self, offset):
        """The stored word is the entry with the check bits of the specification."""
        item = self.held()[offset]
        stored = int(self.ram[self.row(offset)].value)
        expected = self.layout.pack(self.values(item))
        assert stored == expected, (f"{self.name} entry {offset}: stored {stored:#x}, "
                                    f"expected {expected:#x}")

    def flip(self, offset, mask, check=True):
        """Deposit flips into an entry and mark what the model must then see."""
        if check:
            self.check_stored(offset)
        row = self.row(offset)
        self.ram[row].value = int(self.ram[row].value) ^ mask
        if bin(mask).count("1") < 2:
            return
        model = self.bench.model
        if self.name == "len":
            model.lengths[offset] ^= mask & 0xFF
            model.length_bad[offset] = True
            # The length in use is decoded straight from storage, so the
            # finding falls in this cycle
            if offset == 0:
                self.bench.uncorrectable_next = True
            return
        entry = model.queues[self.name][offset]
        if entry.shown:
            return
        entry.bad = True
        if self.name == "w":
            lane_bits = (1 << self.bench.data_w) - 1
            if mask & lane_bits:
                data, strb, last = entry.payload
                entry.payload = (data ^ (mask & lane_bits), strb, last)
            else:
                entry.field_bad = True


async def upset_reset(bench):
    await bench.reset(3)
    bench.safe = False


async def upset_finish(bench, limit=400):
    """Enter the safe state and wait for o_idle."""
    bench.safe = True
    bench.driver.stalled = True
    bench.egress_rate = {"aw": 1.0, "w": 1.0, "ar": 1.0}
    bench.response_rate = 1.0
    for _ in range(limit):
        await bench.step()
        if int(bench.dut.o_idle.value):
            return
    raise AssertionError("o_idle never rose in the safe state")


@cocotb.test()
async def test_upset_single(dut):
    """One flipped bit in every held entry of every structure, each field in turn: all corrected."""
    bench = CommitBench(dut, 201)
    await bench.start()
    rng = bench.rng
    writes = random_writes(rng, bench.data_w, 16, 3)
    reads = random_reads(rng, 16)
    bench.driver = CoreDriver(rng, bench.data_w, writes, reads, rate=1.0)
    bench.response_rate = 1.0
    bench.egress_rate = {"aw": 1.0, "w": 0.0, "ar": 0.0}
    await bench.run(bench.window + 4)
    bench.egress_rate["aw"] = 0.0
    await bench.run(bench.window + 12)
    await Timer(1, unit="ps")

    flips = {}
    for name in ("aw", "w", "ar", "len"):
        store = HeldStore(bench, name)
        classes = store.layout.classes()
        held = store.held()
        assert len(held) >= len(classes), f"{len(held)} {name} entries held"
        for offset in range(len(held)):
            kind = classes[offset % len(classes)]
            store.flip(offset, store.layout.one_flip(rng, kind))
            flips.setdefault(name, set()).add(kind)
        dut._log.info("%s: one flip in each of %d held entries, classes %s", name, len(held),
                      sorted(flips[name]))

    # One more single flip in another codeword of a W beat
    store = HeldStore(bench, "w")
    store.flip(1, store.layout.one_flip(rng, "check"), check=False)
    dut._log.info("w: entry 1 holds single flips in two codewords")

    entries = {name: len(HeldStore(bench, name).held()) for name in ("aw", "w", "ar")}

    # Hold the egress one more cycle, because the queues read an entry's
    # codeword two cycles before it can leave
    await bench.run(1)
    bench.egress_rate = {"aw": 1.0, "w": 1.0, "ar": 1.0}
    await bench.drain()
    bench.check_streams()
    assert bench.uncorrectable_seen == 0, "a single flip was reported"
    dut._log.info("every single flip corrected on the egress, none reported")

    # Each flipped entry leaves in a flagged cycle, and queues may leave together
    dut._log.info("corrected handshakes in %d cycles for %s flipped entries", bench.corrected_seen, entries)
    assert max(entries.values()) <= bench.corrected_seen <= sum(entries.values())
    cover(dut._log, "Single flip corrected in every field class of each commit structure",
          all(len(flips[name]) == len(HeldStore(bench, name).layout.classes())
              for name in flips))


async def address_round(bench, name, kind):
    """Two flips in one held AW or AR entry: never presented, reported, then the safe state."""
    dut = bench.dut
    rng = bench.rng
    writes = random_writes(rng, bench.data_w, 8, 1)
    reads = random_reads(rng, 8, 1)
    bench.driver = CoreDriver(rng, bench.data_w, writes, reads, rate=1.0)
    bench.response_rate = 1.0
    bench.egress_rate = {"aw": 0.0, "w": 1.0, "ar": 0.0}
    await bench.run(bench.window + 10)
    await Timer(1, unit="ps")

    # The presented head keeps its payload, the entry behind it goes bad
    store = HeldStore(bench, name)
    queue = bench.model.queues[name]
    assert queue[0].shown and len(queue) > 3
    store.flip(0, store.layout.two_flips(rng, kind))
    store.flip(2, store.layout.two_flips(rng, kind))
    bad = queue[2].payload
    bench.egress_rate = {"aw": 1.0, "w": 1.0, "ar": 1.0}
    seen_before = bench.uncorrectable_seen
    for _ in range(bench.window + 10):
        await bench.step()
    reports = bench.uncorrectable_seen - seen_before
    head = bench.model.queues[name][0]
    assert head.bad and not head.shown, f"{name} bad entry not held at the head"
    assert reports > 0, f"{name} bad entry not reported"
    await upset_finish(bench)
    sent = bench.model.sent[name]
    assert bad not in sent and len(sent) == 2, f"{name}: {len(sent)} sent"
    dut._log.info("%s, two flips in %s: held back, reported in %d cycles, %d pad beats", name,
                  kind, reports, bench.model.pads)
    await upset_reset(bench)


@cocotb.test()
async def test_upset_double_address(dut):
    """Two flips in each field of a held AW and AR: never presented, reported, then safe state."""
    bench = CommitBench(dut, 211)
    await bench.start()
    for kind in ADDR.classes():
        for name in ("aw", "ar"):
            await address_round(bench, name, kind)
    cover(dut._log, "AW and AR held back for two flips in each field class", True)
    cover(dut._log, "Presented entry unchanged after two flips in its stored copy", True)


async def write_round(bench, kind):
    """Two flips in one held W beat: no strobes, WLAST from the count, reported once."""
    dut = bench.dut
    rng = bench.rng
    writes = random_writes(rng, bench.data_w, 6, 3)
    bench.driver = CoreDriver(rng, bench.data_w, writes, [], rate=1.0)
    bench.response_rate = 1.0
    bench.egress_rate = {"aw": 1.0, "w": 0.0, "ar": 1.0}
    await bench.run(bench.window + 16)
    await Timer(1, unit="ps")

    store = HeldStore(bench, "w")
    queue = bench.model.queues["w"]
    assert queue[0].shown and len(queue) > 4
    store.flip(0, store.layout.two_flips(rng, kind))
    store.flip(2, store.layout.two_flips(rng, kind))
    store.flip(3, store.layout.one_flip(rng, kind))
    original = queue[2].payload
    index = len(bench.model.sent["w"]) + 2
    bench.egress_rate["w"] = 1.0
    seen_before = bench.uncorrectable_seen
    await bench.drain()
    beat = bench.model.sent["w"][index]
    assert beat[1] == 0 and beat[2] == original[2], "bad W beat left with strobes or bad framing"
    assert bench.uncorrectable_seen - seen_before == 1, "bad W beat not reported exactly once"
    dut._log.info("W, two flips in %s: beat left with no strobes, WLAST %d as the core gave it",
                  kind, beat[2])
    await upset_reset(bench)


@cocotb.test()
async def test_upset_double_w(dut):
    """Two flips in each field class of a held W beat: no strobes, framing kept, reported once."""
    bench = CommitBench(dut, 221)
    await bench.start()
    kinds = w_layout(bench.data_w).classes()
    for kind in kinds:
        await write_round(bench, kind)
    cover(dut._log, "Uncorrectable W beat with WLAST counted from its burst length",
          "strb" in kinds and "last" in kinds)


async def length_round(bench, bad_offset):
    """Flips in the held burst lengths, then the zero beats of the safe state."""
    dut = bench.dut
    rng = bench.rng
    writes = random_writes(rng, bench.data_w, 5, 7)
    bench.driver = CoreDriver(rng, bench.data_w, writes, [], rate={"aw": 1.0, "w": 0.0, "ar": 0.0})
    bench.response_rate = 0.0
    bench.egress_rate = {"aw": 1.0, "w": 1.0, "ar": 1.0}
    await bench.run(bench.window + 10)
    await Timer(1, unit="ps")

    store = HeldStore(bench, "len")
    held = store.held()
    assert len(held) == 5, f"{len(held)} burst lengths held"
    for offset in range(5):
        kind = rng.choice(store.layout.classes())
        if offset == bad_offset:
            store.flip(offset, store.layout.two_flips(rng, kind))
        else:
            store.flip(offset, store.layout.one_flip(rng, kind))
    seen_before = bench.uncorrectable_seen
    await bench.run(4)
    early = bench.uncorrectable_seen - seen_before
    assert early == (4 if bad_offset == 0 else 0), f"{early} reports before the safe state"
    await upset_finish(bench)
    lengths = [write["aw"][2] for write in writes]
    dut._log.info("lengths %s, bad entry %d: %d pad beats, %d reports", lengths, bad_offset,
                  bench.model.pads, bench.uncorrectable_seen - seen_before)
    assert bench.uncorrectable_seen > seen_before
    await upset_reset(bench)


@cocotb.test()
async def test_upset_burst_length(dut):
    """Single flips in held burst lengths are corrected, a double is reported and used as read."""
    bench = CommitBench(dut, 231)
    await bench.start()
    for bad_offset in (0, 4):
        await length_round(bench, bad_offset)
    cover(dut._log, "Zero beats framed by corrected and by uncorrectable burst lengths", True)

