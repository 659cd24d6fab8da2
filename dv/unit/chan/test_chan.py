"""Unit tests of the channel: scrub walker and covered-state report flags."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from scrub_model import CSR_COUNT, REG_COUNT, WORDS, ScrubModel
from unit.csr.csr_model import CsrModel

PERIOD_NS = 10
QUIET_INPUTS = (
    "i_rollback_valid", "i_rollback_distance", "i_hold", "i_rf_wr_valid", "i_rf_wr_addr",
    "i_rf_wr_data", "i_rf_rd_addr", "i_csr_wr_valid", "i_csr_wr_grant", "i_csr_wr_addr",
    "i_csr_wr_data", "i_csr_rd_addr", "i_state", "i_scrub_interval", "i_fence",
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


# Signature fields: detector, structure and word
SIG_PRI_STORE = 2
SIG_CHK_STORE = 3
SIG_THIRD_STORE = 6
STRUCTURE = {
    "register-file word": 0, "ring tag": 1, "control-file word": 2, "sparse-buffer tag": 3,
    "scrub read": 4, "snapshot slice": 5, "ring entry data": 6, "sparse-buffer entry data": 7,
    "restore check": 8,
}


class FindingBench(StoreBench):
    """Samples every finding output of the channel, signature included."""

    def __init__(self, dut):
        super().__init__(dut)
        self.detector = (SIG_PRI_STORE, SIG_CHK_STORE, SIG_THIRD_STORE)[int(dut.CHANNEL.value)]
        self.state_w = int(dut.STATE_W.value)
        self.csr_check_w = self.rf_check_w

    def signature(self, structure, word=0):
        return (self.detector << 21) | (STRUCTURE[structure] << 8) | word

    async def step(self, flips=()):
        for flip in flips:
            flip()
        await Timer(PERIOD_NS // 4, unit="ns")
        dut = self.dut
        seen = {
            "report": int(dut.o_store_report.value),
            "tag report": int(dut.o_store_tag_report.value),
            "corrected": int(dut.o_store_corrected.value),
            "double": int(dut.o_store_double.value),
            "signature": int(dut.o_store_signature.value),
            "repair written": int(dut.o_repair_written.value),
            "restore fail": int(dut.o_restore_fail.value),
            "re-strobe": int(dut.o_restrobe.value),
        }
        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        self.quiet()
        dut.i_rollback_valid.value = 0
        dut.i_rollback_distance.value = 0
        return seen

    async def settle(self, count):
        for _ in range(count):
            await self.step()

    async def write_csr(self, address, data):
        """Write one control register and return the buffer entry it went to."""
        dut = self.dut
        entry = int(dut.u_csr.tail_r.value)
        dut.i_csr_wr_valid.value = 1
        dut.i_csr_wr_grant.value = 1
        dut.i_csr_wr_addr.value = address
        dut.i_csr_wr_data.value = data
        await self.step()
        return entry

    def flip_csr_word(self, address, bit):
        return lambda: flip_bits(self.dut.u_csr.u_file.mem_r[address], bit)

    def flip_csr_check(self, address, bit):
        return lambda: flip_bits(self.dut.u_csr.u_file_check.mem_r[address], bit)

    def flip_ring_data(self, slot, port, bit):
        return lambda: flip_bits(self.dut.u_irf.g_port[port].u_data.mem_r[slot], bit)

    def flip_buffer_data(self, entry, bit):
        return lambda: flip_bits(self.dut.u_csr.u_data.mem_r[entry], bit)

    async def read_check(self, flips, address=None, csr_address=None):
        """Read with upsets in cycle t, then return the findings of t + 1 and t + 2."""
        dut = self.dut
        if address is not None:
            dut.i_rf_rd_addr.value = address
        if csr_address is not None:
            dut.i_csr_rd_addr.value = csr_address
        first = await self.step(flips)
        assert first["report"] == 0 and first["signature"] == 0, f"read cycle: {first}"
        dut.i_csr_rd_addr.value = 0
        return await self.step(), await self.step()


def flagged(seen, signature, report=1, tag=0, double=0):
    want = {"report": report, "tag report": tag, "double": double, "signature": signature}
    got = {key: seen[key] for key in want}
    return got == want, f"got {got}, expected {want}"


@cocotb.test()
async def read_signatures(dut):
    """Read reports of each structure give their word in the signature, and
    their repairs raise the repair flag when they land."""
    bench = FindingBench(dut)
    await bench.start()
    bench.quiet()
    await bench.settle(3)
    rng = random.Random(505)
    xlen = bench.xlen

    # Register-file word
    await bench.write_register(5, rng.getrandbits(xlen))
    await bench.settle(bench.window + 3)
    report, landing = await bench.read_check([bench.flip_rf_word(5, rng.randrange(xlen))], address=5)
    ok, text = flagged(report, bench.signature("register-file word", 5))
    assert ok, f"register-file word: {text}"
    assert landing["repair written"] == 1 and report["repair written"] == 0
    dut._log.info("register-file word 5: signature %#x, repair written", report["signature"])

    # Check-bit single: counted, no signature, no repair flag
    report, landing = await bench.read_check([bench.flip_rf_word(5, xlen + rng.randrange(bench.rf_check_w))],
                                             address=5)
    ok, text = flagged(report, 0, report=0)
    assert ok and report["corrected"] == 1, f"register-file check bit: {text}"
    assert landing["repair written"] == 0, "a check-bit repair raised the repair flag"
    dut._log.info("register-file check bit: no signature, no repair flag")

    # Ring entry data, read in the cycle after its write
    port = bench.issue - 1
    slot = await bench.write_register(9, rng.getrandbits(xlen), port=port)
    report, landing = await bench.read_check([bench.flip_ring_data(slot, port, rng.randrange(xlen))], address=9)
    ok, text = flagged(report, bench.signature("ring entry data", slot * bench.issue + port))
    assert ok, f"ring entry slot {slot} port {port}: {text}"
    assert landing["repair written"] == 1
    await bench.settle(bench.window + 2)
    dut._log.info("ring entry %d: signature %#x, repair written", slot * bench.issue + port, report["signature"])

    # Control-file word
    await bench.write_csr(3, rng.getrandbits(xlen))
    await bench.settle(bench.window + 3)
    report, landing = await bench.read_check([bench.flip_csr_word(3, rng.randrange(xlen))], csr_address=3)
    ok, text = flagged(report, bench.signature("control-file word", 3))
    assert ok, f"control-file word: {text}"
    assert landing["repair written"] == 1
    dut._log.info("control-file word 3: signature %#x, repair written", report["signature"])

    # Sparse-buffer entry data
    entry = await bench.write_csr(12, rng.getrandbits(xlen))
    report, landing = await bench.read_check([bench.flip_buffer_data(entry, rng.randrange(xlen))], csr_address=12)
    ok, text = flagged(report, bench.signature("sparse-buffer entry data", entry))
    assert ok, f"sparse-buffer entry {entry}: {text}"
    assert landing["repair written"] == 1
    await bench.settle(bench.window + 2)
    dut._log.info("sparse-buffer entry %d: signature %#x, repair written", entry, report["signature"])

    # Double in a read word: the signature names it and nothing is repaired
    bits = rng.sample(range(xlen), 2)
    # Flip both bits in one deposit, because a second deposit in the same
    # time step would read the word before the first
    report, landing = await bench.read_check([lambda: flip_bits(dut.u_irf.u_file.mem_r[5], *bits)], address=5)
    ok, text = flagged(report, bench.signature("register-file word", 5), report=0, double=1)
    assert ok, f"register-file double: {text}"
    assert landing["repair written"] == 0
    dut._log.info("register-file double: signature %#x", report["signature"])


@cocotb.test()
async def tag_and_order_signatures(dut):
    """Tag reports name their entry, doubles come first, and the register file
    comes before the control file."""
    bench = FindingBench(dut)
    await bench.start()
    bench.quiet()
    await bench.settle(3)
    rng = random.Random(506)
    csr_entries = len(dut.u_csr.tag_code_r)

    slot = rng.randrange(bench.window)
    port = rng.randrange(bench.issue)
    seen = await bench.step([bench.flip_rf_tag(slot, port, rng.randrange(RF_TAG_W + 1))])
    ok, text = flagged(seen, bench.signature("ring tag", slot * bench.issue + port), tag=1)
    assert ok, f"ring tag: {text}"
    await bench.settle(2)

    entry = rng.randrange(csr_entries)
    seen = await bench.step([bench.flip_csr_tag(entry, rng.randrange(CSR_TAG_W + 1))])
    ok, text = flagged(seen, bench.signature("sparse-buffer tag", entry), tag=1)
    assert ok, f"sparse-buffer tag: {text}"
    await bench.settle(2)

    # Both tags at once: the register file first
    seen = await bench.step([bench.flip_rf_tag(slot, port, 0), bench.flip_csr_tag(entry, 0)])
    ok, text = flagged(seen, bench.signature("ring tag", slot * bench.issue + port), tag=1)
    assert ok, f"ring and sparse-buffer tags: {text}"
    await bench.settle(2)

    # A sparse-buffer tag double before a ring tag single
    seen = await bench.step([bench.flip_rf_tag(slot, port, 1),
                             lambda: flip_bits(dut.u_csr.tag_code_r[entry], 0, 1)])
    ok, text = flagged(seen, bench.signature("sparse-buffer tag", entry), tag=1, double=1)
    assert ok, f"double before single: {text}"
    dut._log.info("tag signatures and their order checked")


@cocotb.test()
async def scrub_double_signature(dut):
    """A scrubbed double names the scrub read and the register."""
    bench = FindingBench(dut)
    await bench.start()
    bench.quiet()
    rng = random.Random(507)
    # Register 0 is left unwritten, because the idle reads name it
    await bench.write_register(2, rng.getrandbits(bench.xlen))
    await bench.settle(bench.window + 3)
    flip_bits(dut.u_irf.u_file.mem_r[2], *rng.sample(range(bench.xlen), 2))
    doubles = []
    for _ in range(8):
        dut.i_scrub_interval.value = 1
        seen = await bench.step()
        if seen["double"]:
            doubles.append(seen["signature"])
    dut.i_scrub_interval.value = 0
    assert doubles == [bench.signature("scrub read", 2)], f"scrub doubles {doubles}"
    dut._log.info("scrub double: signature %#x", doubles[0])


async def restore(bench, rng, distance, differ=False, snapshot_flips=()):
    """Restore, then present the restored state, one bit off if asked, and
    return the findings of the cycle after the restore."""
    dut = bench.dut
    for flip in snapshot_flips:
        flip()
    dut.i_rollback_valid.value = 1
    dut.i_rollback_distance.value = distance
    await Timer(PERIOD_NS // 4, unit="ns")
    restored = int(dut.o_restore_state.value)
    await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_rollback_valid.value = 0
    dut.i_rollback_distance.value = 0
    dut.i_state.value = restored ^ ((1 << rng.randrange(bench.state_w)) if differ else 0)
    return await bench.step()


@cocotb.test()
async def restore_check_signatures(dut):
    """A presented state one bit off the restored snapshot fails the restore
    check once, in the cycle after the check; a clean load and distance 0 do
    not; a snapshot double comes first and names its slice."""
    bench = FindingBench(dut)
    await bench.start()
    bench.quiet()
    rng = random.Random(508)
    for _ in range(bench.window + 2):
        dut.i_state.value = rng.getrandbits(bench.state_w)
        await bench.step()
    for distance, differ in ((2, False), (2, True), (0, True), (bench.window, True)):
        check = await restore(bench, rng, distance, differ)
        assert check["restore fail"] == 0 and check["signature"] == 0, f"cycle of the check: {check}"
        seen = await bench.step()
        fail = int(differ and distance > 0)
        assert seen["restore fail"] == fail, f"distance {distance}, differ {differ}: {seen}"
        assert seen["signature"] == (bench.signature("restore check") if fail else 0), seen
        assert seen["report"] == 0, "the restore check is not a store report"
        after = await bench.step()
        assert after["restore fail"] == 0 and after["signature"] == 0
        for _ in range(bench.window + 2):
            dut.i_state.value = rng.getrandbits(bench.state_w)
            await bench.step()
        dut._log.info("restore at distance %d, differ %s: restore fail %d", distance, differ, fail)

    # Snapshot double in slice 1, bits of bank 0
    distance = 1
    slot = (int(dut.u_shadow.slot_r.value) - distance) % bench.window
    row = dut.u_shadow.g_bank[0].u_ring.mem_r[slot]
    code_w = 72
    flips = [lambda: flip_bits(row, code_w + 3, code_w + 10)]
    seen = await restore(bench, rng, distance, True, flips)
    assert seen["double"] == 1 and seen["signature"] == bench.signature("snapshot slice", 1), seen
    await bench.settle(2)
    dut._log.info("snapshot double: signature %#x", seen["signature"])


@cocotb.test()
async def fenced_channel(dut):
    """A fenced channel raises nothing under upsets, reads, scrubbing and
    restores, and nothing writes a repair or correction into it."""
    bench = FindingBench(dut)
    await bench.start()
    dut.i_fence.value = 1
    await ChanBench(dut).reset()
    bench.quiet()
    rng = random.Random(509)
    xlen = bench.xlen
    await bench.write_register(4, rng.getrandbits(xlen))
    await bench.write_csr(6, rng.getrandbits(xlen))
    await bench.settle(bench.window + 3)
    dut.i_scrub_interval.value = 1
    quiet = {"report": 0, "tag report": 0, "corrected": 0, "double": 0, "signature": 0,
             "repair written": 0, "restore fail": 0, "re-strobe": 0}
    csr_entries = len(dut.u_csr.tag_code_r)
    for cycle in range(300):
        flips = []
        choice = rng.randrange(6)
        if choice == 0:
            flips.append(bench.flip_rf_word(4, rng.randrange(xlen + bench.rf_check_w)))
        elif choice == 1:
            flips.append(bench.flip_rf_tag(rng.randrange(bench.window), rng.randrange(bench.issue),
                                           rng.randrange(bench.rf_code_w)))
        elif choice == 2:
            flips.append(bench.flip_csr_tag(rng.randrange(csr_entries), rng.randrange(CSR_TAG_W + 1 + TAG_CHECK_W)))
        elif choice == 3:
            flips.append(bench.flip_csr_word(6, rng.randrange(xlen)))
        elif choice == 4:
            flip_bits(dut.u_shadow.g_bank[0].u_ring.mem_r[rng.randrange(bench.window)], rng.randrange(72))
            dut.i_rollback_valid.value = 1
            dut.i_rollback_distance.value = rng.randrange(1, bench.window + 1)
        dut.i_rf_rd_addr.value = 4
        dut.i_csr_rd_addr.value = 6
        dut.i_state.value = rng.getrandbits(bench.state_w)
        seen = await bench.step(flips)
        assert seen == quiet, f"cycle {cycle}: fenced channel gave {seen}"
    assert int(dut.o_scrub_index.value) == 0, "the fenced scrubber stepped"
    dut._log.info("fenced channel quiet over 300 cycles of upsets and reads")

    # Upsets stay where they are. The ring slot of the last cycle is the
    # last one the pointer rewrites.
    dut.i_scrub_interval.value = 0
    rf_word = int(dut.u_irf.u_file.mem_r[4].value)
    flip_bits(dut.u_irf.u_file.mem_r[4], 0)
    slot = (int(dut.u_irf.slot_r.value) - 1) % bench.window
    tag = bench.rf_tag_code(slot, 0)
    bench.flip_rf_tag(slot, 0, 0)()
    for _ in range(2):
        dut.i_rf_rd_addr.value = 4
        await bench.step()
    assert bench.rf_tag_code(slot, 0) == tag ^ 1, "a tag correction reached the fenced ring"
    for _ in range(2):
        await bench.step()
    assert int(dut.u_irf.u_file.mem_r[4].value) == rf_word ^ 1, "a repair reached the fenced register file"
    dut._log.info("no repair or correction written into the fenced channel")


@cocotb.test()
async def fence_at_run_time(dut):
    """A fence that rises in the cycle after a restore or a read voids the
    re-strobe and every finding registered before it, and stops the scrubber
    on its word."""
    bench = FindingBench(dut)
    await bench.start()
    bench.quiet()
    rng = random.Random(510)
    xlen = bench.xlen
    outputs = {"restore valid": "o_restore_valid", "re-strobe": "o_restrobe", "report": "o_store_report",
               "restore fail": "o_restore_fail", "signature": "o_store_signature"}
    inner = {"re-strobe": "shadow_restrobe", "report": "rf_report", "restore fail": "shadow_restore_fail"}

    async def sample(fence, flips=()):
        for flip in flips:
            flip()
        dut.i_fence.value = fence
        dut.i_hold.value = fence
        await Timer(PERIOD_NS // 4, unit="ns")
        seen = {key: int(getattr(dut, name).value) for key, name in outputs.items()}
        found = {key: int(getattr(dut, name).value) for key, name in inner.items()}
        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        bench.quiet()
        dut.i_rollback_valid.value = 0
        dut.i_rollback_distance.value = 0
        return seen, found

    async def fill():
        dut.i_fence.value = 0
        dut.i_hold.value = 0
        await ChanBench(dut).reset()
        bench.quiet()
        await bench.write_register(3, rng.getrandbits(xlen))
        for _ in range(bench.window + 3):
            dut.i_state.value = rng.getrandbits(bench.state_w)
            await sample(0)

    quiet = {key: 0 for key in outputs}

    # Re-strobe of a restored data single
    await fill()
    distance = 2
    slot = (int(dut.u_shadow.slot_r.value) - distance) % bench.window
    dut.i_rollback_valid.value = 1
    dut.i_rollback_distance.value = distance
    await sample(0, [lambda: flip_bits(dut.u_shadow.g_bank[0].u_ring.mem_r[slot], rng.randrange(64))])
    seen, found = await sample(1)
    assert found["re-strobe"] == 1, "the snapshot single did not flag a re-strobe"
    assert seen == quiet, f"fenced in the re-strobe cycle: {seen}"
    dut._log.info("re-strobe voided by a fence in its cycle")

    # Read report of the cycle before the fence
    await fill()
    dut.i_rf_rd_addr.value = 3
    await sample(0, [bench.flip_rf_word(3, rng.randrange(xlen))])
    seen, found = await sample(1)
    assert found["report"] == 1, "the register-file single was not found"
    assert seen == quiet, f"fenced in the report cycle: {seen}"
    dut._log.info("read report dropped by a fence in its cycle")

    # Restore check of a restore before the fence
    await fill()
    dut.i_rollback_valid.value = 1
    dut.i_rollback_distance.value = distance
    await Timer(PERIOD_NS // 8, unit="ns")
    restored = int(dut.o_restore_state.value)
    await sample(0)
    dut.i_state.value = restored ^ (1 << rng.randrange(bench.state_w))
    seen, found = await sample(1)
    assert seen == quiet, f"fenced in the check cycle: {seen}"
    seen, found = await sample(1)
    assert found["restore fail"] == 1, "the restore check did not fail"
    assert seen == quiet, f"fenced in the report cycle: {seen}"
    dut._log.info("restore-check report dropped by a fence before it")

    # Scrubber stopped on its word
    dut.i_scrub_interval.value = 1
    index = int(dut.o_scrub_index.value)
    for _ in range(20):
        await sample(1)
    assert int(dut.o_scrub_index.value) == index, "the scrubber stepped after the fence"
    dut.i_scrub_interval.value = 0
    dut._log.info("scrubber held on word %d under the fence", index)



@cocotb.test()
async def csr_overflow_flag(dut):
    """A write granted against a full sparse buffer raises the overflow in the
    next cycle while the channel is not fenced, and a fence hides it."""
    bench = FindingBench(dut)
    await bench.start()
    bench.quiet()
    rng = random.Random(511)
    model = CsrModel(bench.window, int(dut.CSR_SLOTS.value))

    async def cycle(fence=0, write=False):
        dut.i_fence.value = fence
        dut.i_csr_wr_valid.value = int(write)
        dut.i_csr_wr_grant.value = int(write)
        dut.i_csr_wr_addr.value = rng.randrange(CSR_COUNT)
        dut.i_csr_wr_data.value = rng.getrandbits(bench.xlen)
        await Timer(PERIOD_NS // 4, unit="ns")
        flag = int(model.overflow and not fence)
        seen = int(dut.o_csr_overflow.value)
        assert seen == flag, f"cycle {model.cycle}, fence {fence}: overflow {seen}, expected {flag}"
        if not fence:
            ready = int(dut.o_csr_wr_ready.value)
            wanted = int(model.ready())
            assert ready == wanted, f"cycle {model.cycle}: ready {ready}, expected {wanted}"
        await bench.step()
        model.step(write, write, int(dut.i_csr_wr_addr.value))

    # Fill the buffer with granted writes
    while model.ready():
        await cycle(write=True)
    await cycle()
    assert not model.overflow

    # Force one more write past the ready
    while model.ready():
        await cycle()
    await cycle(write=True)
    assert model.overflow
    for _ in range(2 * bench.window):
        await cycle()
    dut._log.info("overflow raised in the cycle after the forced write and held")

    # Fence the channel with the overflow still set
    for _ in range(bench.window):
        await cycle(fence=1)
    dut._log.info("overflow hidden from the first cycle of the fence")

    # Overflow the buffer of a channel fenced from reset
    dut.i_fence.value = 1
    await ChanBench(dut).reset()
    bench.quiet()
    model.reset()
    forced = 0
    while not model.overflow:
        await cycle(fence=1, write=True)
        forced += 1
    for _ in range(2 * bench.window):
        await cycle(fence=1)
    dut._log.info("fenced channel kept the overflow low after %d forced writes", forced)
