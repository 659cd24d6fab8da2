"""Unit tests of the control register file and its sparse delayed-write
buffer, with upsets deposited into its covered storage."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from csr_model import CSR_COUNT, CsrModel, tag_code, word_code

PERIOD_NS = 10

# Structures named by o_double_where
STORE_CSR_WORD = 2
STORE_CSR_TAG = 3
STORE_SCRUB = 4

# Check results of a cycle, as (report, tag report, corrected, double)
QUIET = (0, 0, 0, 0)
SINGLE = (1, 0, 1, 0)
TAG_SINGLE = (1, 1, 1, 0)
CHECK_SINGLE = (0, 0, 1, 0)
SCRUB_SINGLE = (0, 0, 1, 0)
DOUBLE = (0, 0, 0, 1)

# Bits of a tag code {check[4:0], valid, tag[5:0]}
TAG_VALID_BIT = 6
TAG_CHECK_LOW = 7


class FileWord:
    """A control-file word as one {check, data} value, though the data and the
    check bits are stored in two arrays."""

    def __init__(self, dut, address):
        self.data = dut.u_file.mem_r[address]
        self.check = dut.u_file_check.mem_r[address]
        self.width = len(self.data)

    @property
    def value(self):
        return (int(self.check.value) << self.width) | int(self.data.value)

    @value.setter
    def value(self, word):
        self.data.value = word & ((1 << self.width) - 1)
        self.check.value = word >> self.width


def file_word(dut, address):
    return FileWord(dut, address)


def flip(handle, *bits):
    """Invert bits of a stored word in place."""
    mask = 0
    for bit in bits:
        mask |= 1 << bit
    handle.value = int(handle.value) ^ mask


class CsrBench:
    def __init__(self, dut):
        self.dut = dut
        self.xlen = int(dut.XLEN.value)
        self.window = int(dut.WINDOW.value)
        self.slots = int(dut.SLOTS.value)
        self.model = CsrModel(self.window, self.slots)
        self.code = word_code(self.xlen)
        self.reads_checked = 0
        self.taken = 0
        self.throttled = 0
        self.last_read = 0
        self.results = QUIET
        dut._log.info("build: XLEN %d, WINDOW %d, SLOTS %d", self.xlen, self.window, self.slots)

    def random_data(self, rng):
        return rng.getrandbits(self.xlen)

    async def start(self):
        # Hold reset from time 0, so that no edge samples an undriven input
        self.dut.i_rst_n.value = 0
        self.dut.i_clk.value = 0
        self.drive_idle()
        cocotb.start_soon(Clock(self.dut.i_clk, PERIOD_NS, unit="ns").start(start_high=False))
        await self.reset()

    def drive_idle(self):
        dut = self.dut
        dut.i_rollback_valid.value = 0
        dut.i_rollback_distance.value = 0
        dut.i_hold.value = 0
        dut.i_wr_valid.value = 0
        dut.i_wr_grant.value = 0
        dut.i_wr_addr.value = 0
        dut.i_wr_data.value = 0
        dut.i_rd_addr.value = 0
        dut.i_scrub_valid.value = 0
        dut.i_scrub_addr.value = 0
        dut.i_fence.value = 0

    async def reset(self, cycles=2):
        await FallingEdge(self.dut.i_clk)
        self.drive_idle()
        self.dut.i_rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.model.reset()

    def ready(self):
        return int(self.dut.o_wr_ready.value)

    async def cycle(self, write=None, grant=None, read=0, hold=False, rollback=None, scrub=None,
                    expect=QUIET, where=None, read_value=None):
        """Run one cycle. write is (address, data) or None; grant defaults
        to the block's own ready, as the primary channel sees it. expect is
        the cycle's (report, tag report, corrected, double), or None for
        any; read_value replaces the model's read where an upset word is read raw."""
        dut = self.dut
        await Timer(1, unit="ns")
        ready = self.ready()
        expected_ready = int(self.model.ready())
        assert ready == expected_ready, (
            f"cycle {self.model.cycle}: ready {ready}, expected {expected_ready}"
        )
        overflow = int(dut.o_overflow.value)
        assert overflow == int(self.model.overflow), (
            f"cycle {self.model.cycle}: overflow {overflow}, expected {int(self.model.overflow)}"
        )
        if grant is None:
            grant = ready
        address, data = write if write is not None else (0, 0)
        dut.i_wr_valid.value = int(write is not None)
        dut.i_wr_grant.value = int(grant)
        dut.i_wr_addr.value = address
        dut.i_wr_data.value = data
        dut.i_rd_addr.value = read
        dut.i_hold.value = int(hold)
        dut.i_rollback_valid.value = int(rollback is not None)
        dut.i_rollback_distance.value = 0 if rollback is None else rollback
        dut.i_scrub_valid.value = int(scrub is not None)
        dut.i_scrub_addr.value = 0 if scrub is None else scrub
        await Timer(PERIOD_NS // 4, unit="ns")

        self.results = (
            int(dut.o_report.value),
            int(dut.o_tag_report.value),
            int(dut.o_corrected.value),
            int(dut.o_double.value),
        )
        if expect is not None:
            assert self.results == expect, (
                f"cycle {self.model.cycle}: report, tag report, corrected, double "
                f"{self.results}, "
                f"expected {expect}"
            )
        if where is not None:
            found = int(dut.o_double_where.value)
            assert found == where, f"cycle {self.model.cycle}: double in {found}, expected {where}"

        got = int(dut.o_rd_data.value)
        self.last_read = got
        expected = self.model.read(read) if read_value is None else read_value
        assert got == expected, (
            f"cycle {self.model.cycle}: read csr {read} gave {got:#x}, expected {expected:#x}"
        )
        self.reads_checked += 1
        if write is not None and not ready:
            self.throttled += 1

        await RisingEdge(dut.i_clk)
        taken = self.model.step(
            write is not None, grant, address, data, hold=hold, rollback=rollback
        )
        self.taken += int(taken)
        await FallingEdge(dut.i_clk)
        return taken

    async def read_all(self):
        for address in range(CSR_COUNT):
            await self.cycle(read=address)

    @property
    def check_w(self):
        return 8 if self.xlen == 64 else 7

    async def idle(self, cycles, read=0):
        for _ in range(cycles):
            await self.cycle(read=read)

    async def push(self, address, data):
        """Write once the ready allows, check that the entry holds both
        codewords at the end of the write cycle, and return its slot and
        cycle."""
        while not self.model.ready():
            await self.cycle()
        slot = int(self.dut.tail_r.value)
        written = self.model.cycle
        assert await self.cycle(write=(address, data)), "write refused"
        stored = self.entry_word(slot)
        assert stored == self.code.encode(data), (
            f"entry {slot} holds {stored:#x}, expected {self.code.encode(data):#x}"
        )
        stored = int(self.dut.tag_code_r[slot].value)
        assert stored == tag_code(address), (
            f"tag code {stored:#x} of entry {slot}, expected {tag_code(address):#x}"
        )
        return slot, written

    async def commit(self, address, data):
        """Write and wait until the word sits in the control file."""
        await self.push(address, data)
        await self.idle(self.window + 1)
        return int(file_word(self.dut, address).value)

    def entry_word(self, slot):
        return int(self.dut.u_check.mem_r[slot].value) << self.xlen | int(
            self.dut.u_data.mem_r[slot].value
        )


@cocotb.test()
async def reset_reads_zero(dut):
    """Every control register reads zero after reset and ready is high."""
    bench = CsrBench(dut)
    await bench.start()
    await bench.read_all()
    dut._log.info("reset image checked, %d reads", bench.reads_checked)


@cocotb.test()
async def throttle_at_limit(dut):
    """Back-to-back writes are throttled to SLOTS in any WINDOW cycles."""
    bench = CsrBench(dut)
    await bench.start()
    rng = random.Random(21)
    windows = 8
    taken_cycles = []
    for _ in range(windows * bench.window):
        address = rng.randrange(4)
        cycle = bench.model.cycle
        if await bench.cycle(write=(address, bench.random_data(rng)), read=rng.randrange(4)):
            taken_cycles.append(cycle)
    for start in range(taken_cycles[0], taken_cycles[-1]):
        inside = [cycle for cycle in taken_cycles if start <= cycle < start + bench.window]
        assert len(inside) <= bench.slots, f"{len(inside)} writes in window at {start}"
    # The throttle must let exactly SLOTS writes through every WINDOW cycles
    expected = bench.slots * windows
    assert len(taken_cycles) == expected, f"{len(taken_cycles)} writes taken, expected {expected}"
    await bench.read_all()
    dut._log.info(
        "throttle checked: %d taken, %d throttled cycles", len(taken_cycles), bench.throttled
    )


async def broadcast_write_case(bench, distance, old_offset, rng):
    """Write V1 old_offset cycles before the broadcast, then offer V2 in the
    broadcast cycle of a rollback of distance; V2 must never appear."""
    register = 5
    for _ in range(bench.window + 2):
        await bench.cycle(read=register)
    base = bench.random_data(rng)
    while not bench.model.ready():
        await bench.cycle(read=register)
    await bench.cycle(write=(register, base), read=register)
    for _ in range(bench.window + 1):
        await bench.cycle(read=register)
    assert bench.model.read(register) == base

    first = bench.random_data(rng)
    taken = await bench.cycle(write=(register, first), read=register)
    assert taken, "setup write was throttled"
    for _ in range(old_offset - 1):
        await bench.cycle(read=register)
    second = bench.random_data(rng)
    taken = await bench.cycle(
        write=(register, second), grant=1, read=register, rollback=distance
    )
    assert not taken
    expected = first if old_offset > distance else base
    assert bench.model.read(register) == expected
    for _ in range(bench.window + 2):
        await bench.cycle(read=register)
        assert bench.model.read(register) == expected


@cocotb.test()
async def write_in_broadcast_cycle(dut):
    """A write offered in the broadcast cycle is refused, for C = 1, 2 and
    the window, with the earlier write just inside and just outside C."""
    bench = CsrBench(dut)
    await bench.start()
    rng = random.Random(22)
    for distance in sorted({1, 2, bench.window}):
        for old_offset in sorted({distance, distance + 1} & set(range(1, bench.window + 2))):
            await broadcast_write_case(bench, distance, old_offset, rng)
            dut._log.info(
                "broadcast write with C %d, earlier write %d cycles back checked",
                distance,
                old_offset,
            )
    assert not bench.model.overflow


@cocotb.test()
async def rollback_while_full(dut):
    """Fill the buffer to its limit and roll back by every distance."""
    bench = CsrBench(dut)
    await bench.start()
    rng = random.Random(23)
    for distance in range(bench.window + 1):
        for spacing in (1, 2):
            for _ in range(bench.window + 1):
                await bench.cycle(read=rng.randrange(8))
            for _ in range(bench.slots * spacing):
                await bench.cycle(
                    write=(rng.randrange(8), bench.random_data(rng)), read=rng.randrange(8)
                )
            await bench.cycle(
                write=(rng.randrange(8), bench.random_data(rng)),
                read=rng.randrange(8),
                rollback=distance,
            )
            for address in range(8):
                await bench.cycle(read=address)
        dut._log.info("full-buffer rollback of %d checked", distance)
    await bench.read_all()
    assert not bench.model.overflow


@cocotb.test()
async def hold_ignores_writes(dut):
    """A write in a stalled cycle is ignored even when granted."""
    bench = CsrBench(dut)
    await bench.start()
    await bench.cycle(write=(3, 0x55), hold=True, read=3)
    await bench.cycle(read=3)
    await bench.cycle(write=(3, 0x66), read=3)
    for _ in range(bench.window + 1):
        await bench.cycle(write=(3, 0x77), hold=True, grant=1, read=3)
    assert bench.model.read(3) == 0x66
    dut._log.info("hold checked, %d reads", bench.reads_checked)


@cocotb.test()
async def overflow_on_forced_grant(dut):
    """A grant forced against the block's own state raises a sticky
    overflow, drops the write and leaves the buffer working."""
    bench = CsrBench(dut)
    await bench.start()
    rng = random.Random(24)
    if bench.slots >= bench.window:
        dut._log.info("ready never falls with SLOTS %d, nothing to force", bench.slots)
        return
    while bench.model.ready():
        await bench.cycle(write=(rng.randrange(8), bench.random_data(rng)))
    await bench.cycle(write=(6, 0xDEAD), grant=1, read=6)
    assert bench.model.overflow
    for _ in range(4 * bench.window):
        write = None
        if rng.random() < 0.4:
            write = (rng.randrange(8), bench.random_data(rng))
        rollback = bench.window if rng.random() < 0.05 else None
        await bench.cycle(write=write, read=rng.randrange(8), rollback=rollback)
    await bench.read_all()
    dut._log.info("overflow checked and sticky")
    await bench.reset()
    await bench.cycle(read=6)
    assert not bench.model.overflow
    dut._log.info("overflow cleared by reset")


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with writes in the buffer clears everything, and a write in the
    first cycle after reset is taken."""
    bench = CsrBench(dut)
    await bench.start()
    rng = random.Random(25)
    for _ in range(bench.window + 3):
        await bench.cycle(write=(rng.randrange(4), bench.random_data(rng)))
    await bench.reset(cycles=1)
    assert await bench.cycle(write=(2, 0xABCD), read=2)
    await bench.read_all()
    dut._log.info("reset in traffic checked, %d reads", bench.reads_checked)


@cocotb.test()
async def reset_writes_no_entry(dut):
    """A reset and the idle cycles after it write no buffer entry, so a word
    stored before the reset is still there."""
    bench = CsrBench(dut)
    await bench.start()
    rng = random.Random(26)
    slots = int(dut.SLOTS.value)
    for _ in range(bench.window + 3):
        await bench.cycle(write=(rng.randrange(4), bench.random_data(rng)))

    # Store a known codeword in every slot while reset is held
    await FallingEdge(dut.i_clk)
    bench.drive_idle()
    dut.i_rst_n.value = 0
    await FallingEdge(dut.i_clk)
    stored = []
    for slot in range(slots):
        word = bench.code.encode(bench.random_data(rng))
        dut.u_data.mem_r[slot].value = word & ((1 << bench.xlen) - 1)
        dut.u_check.mem_r[slot].value = word >> bench.xlen
        stored.append(word)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    bench.model.reset()

    # Check the stored words after the first edges out of reset
    for _ in range(3):
        await bench.cycle()
    for slot in range(slots):
        got = bench.entry_word(slot)
        assert got == stored[slot], f"entry {slot} changed to {got:#x} after reset, expected {stored[slot]:#x}"
    await bench.read_all()
    dut._log.info("%d buffer entries kept across reset", slots)


@cocotb.test()
async def random_stream(dut):
    """Random writes, reads, stalls and rollbacks on fixed seeds."""
    bench = CsrBench(dut)
    await bench.start()
    for seed, rate in ((301, 0.15), (302, 0.5), (303, 0.9)):
        rng = random.Random(seed)
        hot = rng.sample(range(CSR_COUNT), 5)
        for _ in range(1500):
            write = None
            if rng.random() < rate:
                address = rng.choice(hot) if rng.random() < 0.7 else rng.randrange(CSR_COUNT)
                write = (address, bench.random_data(rng))
            read = rng.choice(hot) if rng.random() < 0.7 else rng.randrange(CSR_COUNT)
            rollback = None
            if rng.random() < 0.05:
                rollback = rng.randrange(bench.window + 1)
            hold = rng.random() < 0.05
            grant = None if rng.random() < 0.9 else 0
            await bench.cycle(write=write, grant=grant, read=read, hold=hold, rollback=rollback)
        assert not bench.model.overflow
        dut._log.info(
            "seed %d at write rate %.2f done: %d taken, %d throttled, %d reads",
            seed,
            rate,
            bench.taken,
            bench.throttled,
            bench.reads_checked,
        )
    await bench.read_all()


@cocotb.test()
async def checker_follows_delayed_grant(dut):
    """Run the block as the checker channel: every input is the primary's of
    two cycles before, the grant is the primary's ready, rollbacks arrive
    with distance C - 2 and the checker stalls for two cycles after each.
    Its own ready must agree with the grant, its reads must match the
    primary's and no overflow may occur."""
    bench = CsrBench(dut)
    await bench.start()
    skew = 2
    primary = CsrModel(bench.window, bench.slots)
    rng = random.Random(26)
    hot = rng.sample(range(CSR_COUNT), 4)
    history = []
    stalls = {0, 1}
    quiet_until = 0
    agreements = 0
    rollbacks = 0
    for wall in range(3000):
        # Primary cycle
        rollback = None
        if wall >= quiet_until and rng.random() < 0.06:
            rollback = rng.randint(1, min(bench.window, wall))
            quiet_until = wall + 4
            stalls |= {wall + 1, wall + 2}
            rollbacks += 1
        offer = None
        if rng.random() < 0.35:
            offer = (rng.choice(hot), bench.random_data(rng))
        address = rng.choice(hot)
        ready = primary.ready()
        history.append((offer, ready, address, primary.read(address)))
        primary.step(
            offer is not None,
            ready,
            *(offer if offer else (0, 0)),
            rollback=rollback,
        )

        # Checker cycle, two behind
        checker_rollback = None
        if rollback is not None and rollback >= skew:
            checker_rollback = rollback - skew
        if wall < skew:
            await bench.cycle(hold=True, rollback=checker_rollback)
            continue
        offer, grant, address, primary_read = history[wall - skew]
        hold = wall in stalls
        if offer is not None and not hold and checker_rollback is None:
            assert bench.model.ready() == grant, f"cycle {wall}: own ready differs from grant"
            agreements += 1
        await bench.cycle(
            write=offer, grant=grant, read=address, hold=hold, rollback=checker_rollback
        )
        if not hold:
            assert bench.last_read == primary_read, (
                f"cycle {wall}: checker read {bench.last_read:#x}, primary read {primary_read:#x}"
            )
    assert not bench.model.overflow
    dut._log.info(
        "checker run done: %d rollbacks, %d offers with matching grant, %d taken",
        rollbacks,
        agreements,
        bench.taken,
    )


@cocotb.test()
async def entry_word_repair(dut):
    """A single upset in an entry is read raw and found in the next cycle. A
    data bit is reported and a check bit only counted, and either is
    repaired two cycles after the read, into the entry or, when the entry
    retires first, into its file word. With a lead of WINDOW - 2 the entry
    retires in the landing cycle itself, and with a lead of 1 the read is in
    the cycle after the write."""
    bench = CsrBench(dut)
    await bench.start()
    rng = random.Random(31)
    register = 9
    window = bench.window
    for lead in sorted({1, 2, window - 2, window - 1, window}):
        for part in ("data", "check"):
            await bench.idle(window + 1)
            data = bench.random_data(rng)
            slot, written = await bench.push(register, data)
            await bench.idle(written + lead - bench.model.cycle)
            codeword = bench.code.encode(data)
            raw = data
            if part == "data":
                bit = rng.randrange(bench.xlen)
                flip(dut.u_data.mem_r[slot], bit)
                raw ^= 1 << bit
            else:
                bit = rng.randrange(bench.check_w)
                flip(dut.u_check.mem_r[slot], bit)
            await bench.cycle(read=register, read_value=raw)
            if part == "data":
                await bench.cycle(expect=SINGLE)
                await bench.cycle(rollback=2)
            else:
                await bench.cycle(expect=CHECK_SINGLE)
                await bench.cycle()
            landing = bench.model.cycle - 1
            if written + window <= landing:
                place = "file word"
                stored = int(file_word(dut, register).value)
            else:
                place = "entry"
                stored = bench.entry_word(slot)
            assert stored == codeword, f"{place} holds {stored:#x}, expected {codeword:#x}"
            await bench.idle(window + 1, read=register)
            dut._log.info("%s bit %d of an entry read %d cycles after its write: %s repaired",
                          part, bit, lead, place)


@cocotb.test()
async def tag_code_correction(dut):
    """A single upset in an entry's tag or valid bit is reported as a tag
    report and corrected in the same cycle. An upset check bit is corrected
    and counted with no report, and the entry still reads and retires as
    written."""
    bench = CsrBench(dut)
    await bench.start()
    rng = random.Random(32)
    register = 9
    other = 40
    cases = [(0, "tag", TAG_SINGLE), (TAG_VALID_BIT, "valid", TAG_SINGLE)]
    cases += [(TAG_CHECK_LOW + bit, f"check {bit}", CHECK_SINGLE) for bit in range(5)]
    for bit, name, expect in cases:
        await bench.idle(bench.window + 1)
        data = bench.random_data(rng)
        slot, _ = await bench.push(register, data)
        await bench.idle(1)
        flip(dut.tag_code_r[slot], bit)
        await bench.cycle(read=other, expect=expect)
        stored = int(dut.tag_code_r[slot].value)
        assert stored == tag_code(register), (
            f"tag code {stored:#x} after correction, expected {tag_code(register):#x}"
        )
        if expect == TAG_SINGLE:
            await bench.cycle(rollback=2)
        await bench.idle(bench.window + 1, read=register)
        if expect == CHECK_SINGLE:
            stored = int(file_word(dut, register).value)
            assert stored == bench.code.encode(data), "entry retired with another word"
        dut._log.info("%s bit upset in a tag code corrected", name)


@cocotb.test()
async def tag_upset_at_retire(dut):
    """A tag upset in the retire cycle still sends the word to the register
    that was written."""
    bench = CsrBench(dut)
    await bench.start()
    rng = random.Random(33)
    register = 9
    data = bench.random_data(rng)
    slot, written = await bench.push(register, data)
    await bench.idle(written + bench.window - bench.model.cycle)
    codeword = bench.code.encode(data)
    flip(dut.tag_code_r[slot], 1)
    await bench.cycle(read=40, expect=TAG_SINGLE)
    stored = int(file_word(dut, register).value)
    assert stored == codeword, f"file word {stored:#x}, expected {codeword:#x}"
    await bench.cycle(rollback=2)
    await bench.cycle(read=register)
    await bench.cycle(read=register ^ 2)
    dut._log.info("entry retired with its corrected tag")


@cocotb.test()
async def file_word_repair(dut):
    """A single upset in a control-file word is read raw and repaired two
    cycles after the read, at the end of the broadcast cycle for a data bit,
    which is reported. A check bit is counted with no report."""
    bench = CsrBench(dut)
    await bench.start()
    rng = random.Random(34)
    register = 17
    for part in ("data", "check"):
        data = bench.random_data(rng)
        codeword = await bench.commit(register, data)
        assert codeword == bench.code.encode(data), f"file word {codeword:#x} after the retire"
        raw = data
        if part == "data":
            bit = rng.randrange(bench.xlen)
            raw ^= 1 << bit
        else:
            bit = bench.xlen + rng.randrange(bench.check_w)
        flip(file_word(dut, register), bit)
        await bench.cycle(read=register, read_value=raw)
        if part == "data":
            await bench.cycle(expect=SINGLE)
            await bench.cycle(rollback=2)
        else:
            await bench.cycle(expect=CHECK_SINGLE)
            await bench.cycle()
        stored = int(file_word(dut, register).value)
        assert stored == codeword, f"file word {stored:#x}, expected {codeword:#x}"
        await bench.idle(2, read=register)
        dut._log.info("%s bit %d of a file word repaired after a read", part, bit)


@cocotb.test()
async def scrub_repair(dut):
    """The scrubber finds a single upset in a file word, reports nothing,
    flags the correction and repairs the word two cycles after its read."""
    bench = CsrBench(dut)
    await bench.start()
    rng = random.Random(35)
    register = 23
    codeword = await bench.commit(register, bench.random_data(rng))
    bit = rng.randrange(bench.xlen + bench.check_w)
    flip(file_word(dut, register), bit)
    await bench.cycle(scrub=register)
    await bench.cycle(expect=SCRUB_SINGLE)
    await bench.cycle()
    stored = int(file_word(dut, register).value)
    assert stored == codeword, f"file word {stored:#x}, expected {codeword:#x}"
    await bench.cycle(scrub=register)
    await bench.cycle(read=register)
    dut._log.info("bit %d of a file word repaired by the scrubber", bit)

    await bench.cycle(scrub=CSR_COUNT - 1)
    await bench.cycle()
    dut._log.info("a never-written word scrubbed without a finding")


@cocotb.test()
async def scrub_repair_dropped_by_retire(dut):
    """A scrub repair is dropped when a retire writes the word at the end of
    the scrub cycle t, of t + 1 or of t + 2, and the newer word stays."""
    bench = CsrBench(dut)
    await bench.start()
    rng = random.Random(36)
    register = 29
    window = bench.window
    for offset in range(3):
        await bench.commit(register, bench.random_data(rng))
        flip(file_word(dut, register), rng.randrange(bench.xlen))
        scrub_cycle = bench.model.cycle + window
        write_cycle = scrub_cycle + offset - window
        newer = bench.random_data(rng)
        while bench.model.cycle <= scrub_cycle + 2:
            cycle = bench.model.cycle
            if cycle == write_cycle:
                assert await bench.cycle(write=(register, newer))
            elif cycle == scrub_cycle:
                await bench.cycle(scrub=register)
            elif cycle == scrub_cycle + 1:
                await bench.cycle(expect=SCRUB_SINGLE)
            else:
                await bench.cycle()
        stored = int(file_word(dut, register).value) & ((1 << bench.xlen) - 1)
        assert stored == newer, f"file word holds {stored:#x}, expected the newer {newer:#x}"
        await bench.cycle(scrub=register)
        await bench.cycle(read=register)
        dut._log.info("scrub repair dropped for a retire at the end of t + %d", offset)


@cocotb.test()
async def read_repair_before_scrub(dut):
    """When a read and the scrubber both find a single, the read's word is
    repaired and the scrubbed word waits for its next scrub."""
    bench = CsrBench(dut)
    await bench.start()
    rng = random.Random(37)
    read_register, scrub_register = 3, 4
    read_data = bench.random_data(rng)
    read_code = await bench.commit(read_register, read_data)
    scrub_code = await bench.commit(scrub_register, bench.random_data(rng))
    flip(file_word(dut, read_register), 0)
    flip(file_word(dut, scrub_register), 1)
    await bench.cycle(read=read_register, scrub=scrub_register, read_value=read_data ^ 1)
    await bench.cycle(expect=SINGLE)
    await bench.cycle(rollback=2)
    assert int(file_word(dut, read_register).value) == read_code, "read word not repaired"
    assert int(file_word(dut, scrub_register).value) == scrub_code ^ 2, "scrubbed word changed"
    await bench.cycle(scrub=scrub_register)
    await bench.cycle(expect=SCRUB_SINGLE)
    await bench.cycle()
    assert int(file_word(dut, scrub_register).value) == scrub_code, "scrubbed word not repaired"
    dut._log.info("read repaired first, scrubbed word repaired by its next scrub")


@cocotb.test()
async def upset_after_write(dut):
    """An upset in an entry in the cycle after its write, with a read of the
    entry in that cycle. A data bit is reported by the read check and a tag
    or valid bit by the tag check, and a check bit of either codeword is
    repaired with no report. Nothing escalates."""
    bench = CsrBench(dut)
    await bench.start()
    rng = random.Random(38)
    register = 9
    for part in ("data", "check", "tag", "valid", "tag check"):
        await bench.idle(bench.window + 1)
        before = bench.model.read(register)
        data = bench.random_data(rng)
        slot, _ = await bench.push(register, data)
        raw = data
        if part == "data":
            bit = rng.randrange(bench.xlen)
            flip(dut.u_data.mem_r[slot], bit)
            raw ^= 1 << bit
        elif part == "check":
            flip(dut.u_check.mem_r[slot], rng.randrange(bench.check_w))
        elif part == "tag":
            flip(dut.tag_code_r[slot], rng.randrange(TAG_VALID_BIT))
            raw = before
        elif part == "valid":
            flip(dut.tag_code_r[slot], TAG_VALID_BIT)
            raw = before
        else:
            flip(dut.tag_code_r[slot], TAG_CHECK_LOW + rng.randrange(5))

        if part in ("tag", "valid"):
            # The read misses the entry, and the rollback removes the write
            await bench.cycle(read=register, read_value=raw, expect=TAG_SINGLE)
            stored = int(dut.tag_code_r[slot].value)
            assert stored == tag_code(register), f"tag code {stored:#x} after correction"
            await bench.cycle(rollback=2)
        elif part == "tag check":
            await bench.cycle(read=register, expect=CHECK_SINGLE)
            stored = int(dut.tag_code_r[slot].value)
            assert stored == tag_code(register), f"tag code {stored:#x} after correction"
            await bench.cycle()
        else:
            await bench.cycle(read=register, read_value=raw)
            if part == "data":
                await bench.cycle(expect=SINGLE)
                await bench.cycle(rollback=2)
            else:
                await bench.cycle(expect=CHECK_SINGLE)
                await bench.cycle()
            stored = bench.entry_word(slot)
            assert stored == bench.code.encode(data), f"entry holds {stored:#x} after the repair"
        await bench.idle(bench.window + 1, read=register)
        dut._log.info("%s upset in the cycle after the write handled", part)


@cocotb.test()
async def tag_check_bit_with_data_upset(dut):
    """A check-bit single in an entry's tag code raises no report, so a read
    of the entry in that cycle is still checked and finds a data upset."""
    bench = CsrBench(dut)
    await bench.start()
    rng = random.Random(41)
    register = 9
    data = bench.random_data(rng)
    slot, written = await bench.push(register, data)
    flip(dut.tag_code_r[slot], TAG_CHECK_LOW + 3)
    flip(dut.u_data.mem_r[slot], 7)
    await bench.cycle(read=register, read_value=data ^ (1 << 7), expect=CHECK_SINGLE)
    assert int(dut.tag_code_r[slot].value) == tag_code(register), "tag code not corrected"
    await bench.cycle(expect=SINGLE)
    await bench.cycle(rollback=2)
    if written + bench.window < bench.model.cycle:
        stored = int(file_word(dut, register).value)
    else:
        stored = bench.entry_word(slot)
    assert stored == bench.code.encode(data), f"word {stored:#x} after the repair"
    await bench.idle(bench.window + 1, read=register)
    dut._log.info("read of an entry with a tag check-bit single checked and repaired")


@cocotb.test()
async def entry_kept_by_rollback_zero(dut):
    """A checker rollback of distance 0 in the cycle after a write keeps the
    entry with its check bits, and it reads and retires clean."""
    bench = CsrBench(dut)
    await bench.start()
    rng = random.Random(39)
    register = 9
    data = bench.random_data(rng)
    slot, _ = await bench.push(register, data)
    await bench.cycle(rollback=0, read=register)
    await bench.cycle(read=register)
    assert bench.entry_word(slot) == bench.code.encode(data), "entry changed by the rollback"
    await bench.idle(bench.window + 1, read=register)
    stored = int(file_word(dut, register).value)
    assert stored == bench.code.encode(data), f"file word {stored:#x} after the retire"
    dut._log.info("entry kept by a rollback of distance 0 read and retired clean")


@cocotb.test()
async def double_upsets(dut):
    """A double upset in an entry, a tag code, a read file word or a scrubbed
    file word is flagged with its structure."""
    bench = CsrBench(dut)
    await bench.start()
    rng = random.Random(40)
    register = 12

    data = bench.random_data(rng)
    slot, _ = await bench.push(register, data)
    await bench.idle(1)
    flip(dut.u_data.mem_r[slot], 0, 1)
    await bench.cycle(read=register, read_value=data ^ 3)
    await bench.cycle(expect=DOUBLE, where=STORE_CSR_WORD)
    dut._log.info("entry double flagged")
    await bench.reset()

    slot, _ = await bench.push(register, data)
    await bench.idle(1)
    flip(dut.tag_code_r[slot], 0, 1)
    await bench.cycle(read=40, expect=DOUBLE, where=STORE_CSR_TAG)
    dut._log.info("tag double flagged")
    await bench.reset()

    await bench.commit(register, data)
    flip(file_word(dut, register), 0, bench.xlen)
    await bench.cycle(read=register, read_value=data ^ 1)
    await bench.cycle(expect=DOUBLE, where=STORE_CSR_WORD)
    dut._log.info("file word double flagged")
    await bench.reset()

    await bench.commit(register, data)
    flip(file_word(dut, register), 2, 3)
    await bench.cycle(scrub=register)
    await bench.cycle(expect=DOUBLE, where=STORE_SCRUB)
    dut._log.info("scrubbed double flagged")
    await bench.reset()


@cocotb.test()
async def read_through_flipped_valid(dut):
    """A read that picks a never-written entry through a flipped valid bit is
    left to the tag report, so power-up contents never escalate."""
    slots = int(dut.SLOTS.value)
    entry = slots - 1
    for name in ("i_rollback_valid", "i_rollback_distance", "i_hold", "i_wr_valid", "i_wr_grant",
                 "i_wr_addr", "i_wr_data", "i_rd_addr", "i_scrub_valid", "i_scrub_addr"):
        getattr(dut, name).value = 0

    # Give the entry power-up contents that decode as a double
    dut.u_data.mem_r[entry].value = 0
    dut.u_check.mem_r[entry].value = 0b11
    dut.i_rst_n.value = 0
    cocotb.start_soon(Clock(dut.i_clk, PERIOD_NS, unit="ns").start(start_high=False))
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    for _ in range(3):
        await FallingEdge(dut.i_clk)

    # Flip the valid bit and read control register 0, which the entry's tag names
    seen = []
    code = int(dut.tag_code_r[entry].value)
    dut.tag_code_r[entry].value = code ^ (1 << TAG_VALID_BIT)
    for read in (0, 5):
        dut.i_rd_addr.value = read
        await Timer(PERIOD_NS // 4, unit="ns")
        seen.append((int(dut.o_report.value), int(dut.o_tag_report.value),
                     int(dut.o_corrected.value), int(dut.o_double.value)))
        await FallingEdge(dut.i_clk)
    dut._log.info("check results of the flip cycle and the next: %s", seen)
    assert seen[0] == TAG_SINGLE, f"tag single expected in the flip cycle, seen {seen[0]}"
    assert seen[1] == QUIET, f"the read through the flipped valid bit was checked: {seen[1]}"
