"""Unit tests of the channel: scrub walker and covered-state report flags."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from scrub_model import CSR_COUNT, REG_COUNT, WORDS, ScrubModel

PERIOD_NS = 10
QUIET_INPUTS = (
    "i_rollback_valid", "i_rollback_distance", "i_hold", "i_rf_wr_valid", "i_rf_wr_addr",
    "i_rf_wr_data", "i_rf_rd_addr", "i_csr_wr_valid", "i_csr_wr_grant", "i_csr_wr_addr",
    "i_csr_wr_data", "i_csr_rd_addr", "i_state", "i_scrub_interval",
)


class ChanBench:
    def __init__(self, dut):
        self.dut = dut
        self.model = ScrubModel()
        self.cycle_count = 0
        self.steps = 0
        self.rf_reads = set()
        self.csr_reads = set()

    async def start(self):
        # Hold reset from time 0, so that no edge samples an undriven input
        dut = self.dut
        dut.i_clk.value = 0
        dut.i_rst_n.value = 0
        for name in QUIET_INPUTS:
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.i_clk, PERIOD_NS, unit="ns").start(start_high=False))
        await self.reset()

    async def reset(self, cycles=2):
        self.dut.i_rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.model.reset()
        self.cycle_count = 0

    async def cycle(self, interval):
        dut = self.dut
        model = self.model
        dut.i_scrub_interval.value = interval
        await Timer(PERIOD_NS // 4, unit="ns")
        rf_addr, csr_addr = model.target(interval)
        got = {
            "index": int(dut.o_scrub_index.value),
            "sweeps": int(dut.o_scrub_sweeps.value),
            "register-file read": int(dut.rf_scrub_valid.value),
            "control-file read": int(dut.csr_scrub_valid.value),
        }
        wanted = {
            "index": model.index,
            "sweeps": model.sweeps,
            "register-file read": int(rf_addr is not None),
            "control-file read": int(csr_addr is not None),
        }
        assert got == wanted, f"cycle {self.cycle_count}, interval {interval}: got {got}, expected {wanted}"
        if rf_addr is not None:
            assert int(dut.rf_scrub_addr.value) == rf_addr, f"cycle {self.cycle_count}: register-file address"
            self.rf_reads.add(rf_addr)
        if csr_addr is not None:
            assert int(dut.csr_scrub_addr.value) == csr_addr, f"cycle {self.cycle_count}: control-file address"
            self.csr_reads.add(csr_addr)
        await RisingEdge(dut.i_clk)
        self.steps += model.step(interval)
        self.cycle_count += 1
        await FallingEdge(dut.i_clk)
        return rf_addr is not None or csr_addr is not None


@cocotb.test()
async def sweep_order(dut):
    """Two full sweeps at interval 1: register file 0 to 31, then control file 0 to 63."""
    bench = ChanBench(dut)
    await bench.start()
    order = []
    for _ in range(2 * WORDS + 1):
        index = bench.model.index
        if await bench.cycle(1):
            order.append(index)
    assert order[:WORDS] == list(range(WORDS)), order[:WORDS]
    assert int(dut.o_scrub_sweeps.value) == 2
    assert bench.rf_reads == set(range(REG_COUNT)) and bench.csr_reads == set(range(CSR_COUNT))
    dut._log.info("two sweeps in order, %d steps in %d cycles", bench.steps, bench.cycle_count)


@cocotb.test()
async def step_pattern(dut):
    """Steps every interval cycles, the first one interval cycles after reset."""
    bench = ChanBench(dut)
    await bench.start()
    for interval in (1, 2, 3, 7, 256):
        await bench.reset()
        stepped = []
        for cycle in range(4 * interval + 1):
            if await bench.cycle(interval):
                stepped.append(cycle)
        assert stepped == [interval * n for n in range(1, 5)], f"interval {interval}: steps in {stepped}"
        dut._log.info("interval %d steps in cycles %s", interval, stepped)


@cocotb.test()
async def interval_changes(dut):
    """Interval 0 parks the walker, leaving 0 restarts the count, and a lower
    interval than the running count steps at once."""
    bench = ChanBench(dut)
    await bench.start()
    for _ in range(25):
        await bench.cycle(4)
    parked = bench.model.index
    for _ in range(20):
        assert not await bench.cycle(0)
    assert int(dut.o_scrub_index.value) == parked
    stepped = [cycle for cycle in range(10) if await bench.cycle(5)]
    assert stepped == [5], f"steps after leaving zero in {stepped}"
    for _ in range(7):
        assert not await bench.cycle(20)
    assert await bench.cycle(3), "an interval below the running count steps at once"
    dut._log.info("parking, restart and lowered interval checked, index %d", bench.model.index)


@cocotb.test()
async def sweep_count_wraps(dut):
    """The sweep count wraps from 0xFFFF to 0."""
    bench = ChanBench(dut)
    await bench.start()
    dut.scrub_sweeps_r.value = 0xFFFF
    bench.model.sweeps = 0xFFFF
    await FallingEdge(dut.i_clk)
    bench.cycle_count += 1
    bench.model.step(0)
    for _ in range(WORDS + 1):
        await bench.cycle(1)
    assert int(dut.o_scrub_sweeps.value) == 0
    dut._log.info("sweep count wrapped to 0")


@cocotb.test()
async def random_intervals(dut):
    """Random interval writes against the model."""
    bench = ChanBench(dut)
    await bench.start()
    rng = random.Random(501)
    interval = 3
    for _ in range(3000):
        if rng.random() < 0.02:
            interval = rng.choice((0, 1, 2, 3, 5, 9, rng.randrange(1, 40)))
        await bench.cycle(interval)
    assert int(dut.o_store_double.value) == 0 and int(dut.o_store_corrected.value) == 0
    dut._log.info("%d cycles, %d steps, index %d, sweeps %d", bench.cycle_count, bench.steps,
                  bench.model.index, bench.model.sweeps)


# Valid and tag codewords: {check, valid, tag}
RF_TAG_W = 5
CSR_TAG_W = 6
TAG_CHECK_W = 5


def flip_bits(handle, *bits):
    value = int(handle.value)
    for bit in bits:
        value ^= 1 << bit
    handle.value = value


class StoreBench:
    """Drives writes and reads of one channel and flips stored bits between edges."""

    def __init__(self, dut):
        self.dut = dut
        self.issue = int(dut.ISSUE.value)
        self.xlen = int(dut.XLEN.value)
        self.window = int(dut.WINDOW.value)
        self.rf_code_w = RF_TAG_W + 1 + TAG_CHECK_W
        self.rf_check_w = 8 if self.xlen == 64 else 7

    async def start(self):
        await ChanBench(self.dut).start()

    def quiet(self):
        dut = self.dut
        dut.i_rf_wr_valid.value = 0
        dut.i_csr_wr_valid.value = 0
        dut.i_csr_wr_grant.value = 0
        # Read only words never written, which are not checked
        dut.i_rf_rd_addr.value = 0

    async def cycle(self, flips=()):
        """Flip bits at the start of a cycle, then sample its store flags."""
        for flip in flips:
            flip()
        await Timer(PERIOD_NS // 4, unit="ns")
        seen = {
            "report": int(self.dut.o_store_report.value),
            "tag report": int(self.dut.o_store_tag_report.value),
            "corrected": int(self.dut.o_store_corrected.value),
        }
        await RisingEdge(self.dut.i_clk)
        await FallingEdge(self.dut.i_clk)
        self.quiet()
        return seen

    async def idle(self, count):
        for _ in range(count):
            seen = await self.cycle()
            assert seen == {"report": 0, "tag report": 0, "corrected": 0}, seen

    async def write_register(self, address, data, port=0):
        """Write one register through one port and return the ring slot it went to."""
        dut = self.dut
        slot = int(dut.u_irf.slot_r.value)
        dut.i_rf_wr_valid.value = 1 << port
        dut.i_rf_wr_addr.value = address << (port * 5)
        dut.i_rf_wr_data.value = data << (port * self.xlen)
        await self.cycle()
        return slot

    def rf_tag_code(self, slot, port):
        word = int(self.dut.u_irf.tag_code_r.value)
        return (word >> ((slot * self.issue + port) * self.rf_code_w)) & ((1 << self.rf_code_w) - 1)

    def flip_rf_tag(self, slot, port, bit):
        base = (slot * self.issue + port) * self.rf_code_w
        return lambda: flip_bits(self.dut.u_irf.tag_code_r, base + bit)

    def flip_csr_tag(self, entry, bit):
        return lambda: flip_bits(self.dut.u_csr.tag_code_r[entry], bit)

    def flip_rf_word(self, address, bit):
        return lambda: flip_bits(self.dut.u_irf.u_file.mem_r[address], bit)


def tag_expectation(kind):
    """Flags of a single in a {valid, tag} codeword: only a valid or tag bit reports."""
    reported = int(kind != "check")
    return {"report": reported, "tag report": reported, "corrected": 1}


@cocotb.test()
async def tag_reports(dut):
    """Singles in the valid and tag codewords of the ring and the sparse buffer:
    a valid or tag bit raises a tag report, a check bit is only counted."""
    bench = StoreBench(dut)
    await bench.start()
    bench.quiet()
    await bench.idle(3)
    rng = random.Random(502)
    rf_bits = {"tag": rng.randrange(RF_TAG_W), "valid": RF_TAG_W, "check": RF_TAG_W + 1 + rng.randrange(TAG_CHECK_W)}
    csr_bits = {"tag": rng.randrange(CSR_TAG_W), "valid": CSR_TAG_W,
                "check": CSR_TAG_W + 1 + rng.randrange(TAG_CHECK_W)}
    csr_entries = len(dut.u_csr.tag_code_r)

    for kind, bit in rf_bits.items():
        # Entry written two cycles before the flip, on a port chosen by the case
        port = ("tag", "valid", "check").index(kind) % bench.issue
        slot = await bench.write_register(7, rng.getrandbits(bench.xlen), port=port)
        clean = bench.rf_tag_code(slot, port)
        await bench.idle(1)
        seen = await bench.cycle([bench.flip_rf_tag(slot, port, bit)])
        assert seen == tag_expectation(kind), f"ring entry {kind} bit {bit}: {seen}"
        assert bench.rf_tag_code(slot, port) == clean, f"ring entry {kind} bit not corrected"
        await bench.idle(bench.window + 2)

        # Empty entry, the all-zero codeword
        slot = (int(dut.u_irf.slot_r.value) + 1) % bench.window
        seen = await bench.cycle([bench.flip_rf_tag(slot, 0, bit)])
        assert seen == tag_expectation(kind), f"empty ring entry {kind} bit {bit}: {seen}"
        assert bench.rf_tag_code(slot, 0) == 0, f"empty ring entry {kind} bit not corrected"
        await bench.idle(2)
        dut._log.info("ring %s bit %d: %s", kind, bit, seen)

    for kind, bit in csr_bits.items():
        entry = rng.randrange(csr_entries)
        seen = await bench.cycle([bench.flip_csr_tag(entry, bit)])
        assert seen == tag_expectation(kind), f"sparse-buffer entry {kind} bit {bit}: {seen}"
        assert int(dut.u_csr.tag_code_r[entry].value) == 0, f"sparse-buffer {kind} bit not corrected"
        await bench.idle(2)
        dut._log.info("sparse buffer %s bit %d: %s", kind, bit, seen)


@cocotb.test()
async def read_reports(dut):
    """A single in a read register-file word reports with no tag flag, a check
    bit is only counted, and the repair restores the codeword."""
    bench = StoreBench(dut)
    await bench.start()
    bench.quiet()
    await bench.idle(3)
    rng = random.Random(503)
    address = 5
    await bench.write_register(address, rng.getrandbits(bench.xlen))
    await bench.idle(bench.window + 3)
    clean = int(dut.u_irf.u_file.mem_r[address].value)
    cases = (("data", rng.randrange(bench.xlen)), ("check", bench.xlen + rng.randrange(bench.rf_check_w)))
    for kind, bit in cases:
        dut.i_rf_rd_addr.value = address
        seen = await bench.cycle([bench.flip_rf_word(address, bit)])
        assert seen == {"report": 0, "tag report": 0, "corrected": 0}, f"read cycle: {seen}"
        seen = await bench.cycle()
        want = {"report": int(kind == "data"), "tag report": 0, "corrected": 1}
        assert seen == want, f"{kind} bit {bit} of a read word: {seen}, expected {want}"
        await bench.idle(3)
        stored = int(dut.u_irf.u_file.mem_r[address].value)
        assert stored == clean, f"{kind} bit {bit}: word {stored:#x} after the repair, expected {clean:#x}"
        dut._log.info("register-file word %s bit %d: %s, repaired", kind, bit, seen)


@cocotb.test()
async def restore_check_bits(dut):
    """A restored snapshot whose only single is in a check bit is counted with
    no re-strobe, and a data-bit single re-strobes."""
    bench = StoreBench(dut)
    await bench.start()
    bench.quiet()
    rng = random.Random(504)
    state_w = int(dut.STATE_W.value)
    for _ in range(bench.window + 2):
        dut.i_state.value = rng.getrandbits(state_w)
        await bench.cycle()
    distance = 2
    # Slice 0 lies in bank 0 as {check, data}
    for kind, bit in (("check", 64 + rng.randrange(8)), ("data", rng.randrange(64))):
        slot = (int(dut.u_shadow.slot_r.value) - distance) % bench.window
        flip_bits(dut.u_shadow.g_bank[0].u_ring.mem_r[slot], bit)
        dut.i_rollback_valid.value = 1
        dut.i_rollback_distance.value = distance
        await Timer(PERIOD_NS // 4, unit="ns")
        assert int(dut.o_restore_valid.value) == 1 and int(dut.o_restrobe.value) == 0
        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rollback_valid.value = 0
        dut.i_rollback_distance.value = 0
        await Timer(PERIOD_NS // 4, unit="ns")
        restrobe = int(dut.o_restrobe.value)
        corrected = int(dut.o_store_corrected.value)
        assert restrobe == int(kind == "data"), f"{kind} bit {bit}: re-strobe {restrobe}"
        assert int(dut.o_restore_valid.value) == restrobe and corrected == 1
        assert int(dut.o_store_report.value) == 0
        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        flip_bits(dut.u_shadow.g_bank[0].u_ring.mem_r[slot], bit)
        for _ in range(bench.window + 2):
            dut.i_state.value = rng.getrandbits(state_w)
            await bench.cycle()
        dut._log.info("snapshot %s bit %d restored: re-strobe %d, counted", kind, bit, restrobe)
