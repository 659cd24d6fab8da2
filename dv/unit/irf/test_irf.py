"""Unit tests of the integer register file and its delayed-write buffer."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from irf_model import REG_COUNT, IrfModel, check_bits, check_width, tag_code

PERIOD_NS = 10
REG_ADDR_W = 5

# Check results of a clean cycle, and the structures named by a double
CLEAR = {"report": 0, "tag_report": 0, "corrected": 0, "double": 0}
TAG_CODE_W = 11
TAG_DATA_W = 6
REPORT = {"report": 1, "corrected": 1}
TAG_REPORT = {"report": 1, "tag_report": 1, "corrected": 1}
CORRECTED = {"corrected": 1}
STORE_RF_WORD = 0
STORE_RF_TAG = 1
STORE_SCRUB = 4


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack(word, width, count):
    mask = (1 << width) - 1
    return [(word >> (index * width)) & mask for index in range(count)]


class IrfBench:
    def __init__(self, dut):
        self.dut = dut
        self.xlen = int(dut.XLEN.value)
        self.issue = int(dut.ISSUE.value)
        self.read_ports = int(dut.READ_PORTS.value)
        self.window = int(dut.WINDOW.value)
        self.model = IrfModel(self.window)
        self.reads_checked = 0
        self.repairs_written = 0
        dut._log.info(
            "build: XLEN %d, ISSUE %d, READ_PORTS %d, WINDOW %d",
            self.xlen,
            self.issue,
            self.read_ports,
            self.window,
        )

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

    async def cycle(
        self,
        writes=(),
        reads=None,
        hold=False,
        rollback=None,
        scrub=None,
        check_reads=True,
        expect=None,
        reported=None,
    ):
        """Run one cycle. writes is a list of (port, address, data), reads a
        list of addresses, one a read port, checked against the model unless
        check_reads is false. scrub is an address to scrub. expect holds the
        check results of the cycle (all clear when None, unchecked when
        False). reported is the address of a read whose data single the
        check will report. Returns the read data and the check results."""
        dut = self.dut
        valid = [0] * self.issue
        addresses = [0] * self.issue
        data = [0] * self.issue
        for port, address, value in writes:
            valid[port] = 1
            addresses[port] = address
            data[port] = value
        if reads is None:
            reads = [0] * self.read_ports
        dut.i_wr_valid.value = pack(valid, 1)
        dut.i_wr_addr.value = pack(addresses, REG_ADDR_W)
        dut.i_wr_data.value = pack(data, self.xlen)
        dut.i_rd_addr.value = pack(reads, REG_ADDR_W)
        dut.i_hold.value = int(hold)
        dut.i_rollback_valid.value = int(rollback is not None)
        dut.i_rollback_distance.value = 0 if rollback is None else rollback
        dut.i_scrub_valid.value = int(scrub is not None)
        dut.i_scrub_addr.value = 0 if scrub is None else scrub
        await Timer(PERIOD_NS // 4, unit="ns")

        got = unpack(int(dut.o_rd_data.value), self.xlen, self.read_ports)
        if check_reads:
            for port, address in enumerate(reads):
                expected = self.model.read(address)
                assert got[port] == expected, (
                    f"cycle {self.model.cycle}: read port {port} x{address} "
                    f"gave {got[port]:#x}, expected {expected:#x}"
                )
            self.reads_checked += len(reads)

        # Check the repair-written flag in every cycle
        written = int(dut.o_repair_written.value)
        landing = self.model.repair_written(rollback)
        assert written == landing, (
            f"cycle {self.model.cycle}: repair written is {written}, expected {int(landing)}"
        )
        self.repairs_written += written
        if reported is not None:
            self.model.report_repair(reported)

        flags = self.flags()
        if expect is not False:
            wanted = dict(CLEAR)
            wanted.update(expect or {})
            for name, value in wanted.items():
                assert flags[name] == value, (
                    f"cycle {self.model.cycle}: {name} is {flags[name]}, expected {value} "
                    f"(all results {flags})"
                )

        port_order = [(address, value) for _, address, value in sorted(writes)]
        await RisingEdge(dut.i_clk)
        self.model.step(port_order, hold=hold, rollback=rollback)
        await FallingEdge(dut.i_clk)
        return got, flags

    def flags(self):
        dut = self.dut
        flags = {
            "report": int(dut.o_report.value),
            "tag_report": int(dut.o_tag_report.value),
            "corrected": int(dut.o_corrected.value),
            "double": int(dut.o_double.value),
        }
        if flags["double"]:
            flags["where"] = int(dut.o_double_where.value)
        return flags

    async def read_all(self):
        """Read every register on every read port."""
        for base in range(0, REG_COUNT, self.read_ports):
            for shift in range(self.read_ports):
                reads = [
                    (base + (port + shift) % self.read_ports) % REG_COUNT
                    for port in range(self.read_ports)
                ]
                await self.cycle(reads=reads)

    def image(self):
        return self.model.image()

    # Storage of the check bits, read and flipped from outside
    @property
    def check_w(self):
        return len(self.dut.g_port[0].u_check.mem_r[0].value)

    def slot(self):
        """Ring slot that the current cycle writes."""
        return int(self.dut.slot_r.value)

    def ring_data(self, port, slot):
        return self.dut.g_port[port].u_data.mem_r[slot]

    def ring_check(self, port, slot):
        return self.dut.g_port[port].u_check.mem_r[slot]

    def file_word(self, address):
        return self.dut.u_file.mem_r[address]

    @staticmethod
    def flip(handle, *bits):
        value = int(handle.value)
        for bit in bits:
            value ^= 1 << bit
        handle.value = value

    def tag_code(self, slot, port):
        word = int(self.dut.tag_code_r.value)
        return (word >> ((slot * self.issue + port) * TAG_CODE_W)) & ((1 << TAG_CODE_W) - 1)

    def flip_tag_code(self, slot, port, *bits):
        base = (slot * self.issue + port) * TAG_CODE_W
        self.flip(self.dut.tag_code_r, *(base + bit for bit in bits))

    def check_stored_codes(self):
        """Compare every entry's valid and tag, every valid entry's check
        bits and every retired file word with the encoder of the model."""
        for slot in range(self.window):
            for port in range(self.issue):
                code = self.tag_code(slot, port)
                valid = code >> (TAG_DATA_W - 1) & 1
                tag = code & ((1 << (TAG_DATA_W - 1)) - 1)
                assert code == tag_code(valid, tag), (
                    f"cycle {self.model.cycle}: entry {slot}/{port} valid and tag {code:#x}"
                )
                if valid:
                    data = int(self.ring_data(port, slot).value)
                    check = int(self.ring_check(port, slot).value)
                    assert check == check_bits(data, self.xlen), (
                        f"cycle {self.model.cycle}: entry {slot}/{port} check {check:#x} "
                        f"for data {data:#x}"
                    )
        for address in self.model.retired:
            word = int(self.file_word(address).value)
            data = self.model.committed[address]
            assert word == check_bits(data, self.xlen) << self.xlen | data, (
                f"cycle {self.model.cycle}: file word {address} is {word:#x}"
            )

    async def idle(self, count, expect=None):
        for _ in range(count):
            await self.cycle(expect=expect)

    async def retire_word(self, address, value, port=0):
        """Write a register and wait until it sits in the file."""
        await self.cycle(writes=[(port, address, value)])
        await self.idle(self.window + 1)


@cocotb.test()
async def reset_reads_zero(dut):
    """Every register reads zero after reset."""
    bench = IrfBench(dut)
    await bench.start()
    await bench.read_all()
    assert bench.image() == [0] * REG_COUNT
    dut._log.info("reset image checked, %d reads", bench.reads_checked)


@cocotb.test()
async def write_twice_in_window(dut):
    """A register written twice within the window reads each value in turn
    and the younger one after both retire."""
    bench = IrfBench(dut)
    await bench.start()
    rng = random.Random(11)
    reads = [5] * bench.read_ports
    first = bench.random_data(rng)
    second = bench.random_data(rng)
    await bench.cycle(writes=[(0, 5, first)], reads=reads)
    await bench.cycle(reads=reads)
    await bench.cycle(writes=[(bench.issue - 1, 5, second)], reads=reads)
    for _ in range(2 * bench.window + 2):
        await bench.cycle(reads=reads)
    assert bench.model.read(5) == second
    dut._log.info("double write checked, %d reads", bench.reads_checked)


@cocotb.test()
async def two_ports_one_register(dut):
    """Both write ports to one register in one cycle: the higher port wins,
    in the buffer and after retire."""
    bench = IrfBench(dut)
    await bench.start()
    if bench.issue < 2:
        dut._log.info("single write port in this build, nothing to collide")
        return
    rng = random.Random(12)
    for register in (0, 7, 31):
        writes = [(port, register, bench.random_data(rng)) for port in range(bench.issue)]
        reads = [register] * bench.read_ports
        await bench.cycle(writes=writes, reads=reads)
        for _ in range(bench.window + 2):
            await bench.cycle(reads=reads)
        assert bench.model.read(register) == writes[-1][2]
    dut._log.info("port collision checked, %d reads", bench.reads_checked)


@cocotb.test()
async def every_port_every_slot(dut):
    """Rewrite one register per entry every window, so that each entry of
    the ring holds exactly one live copy, and read every entry on every port
    at every age."""
    bench = IrfBench(dut)
    await bench.start()
    rng = random.Random(13)
    entries = bench.window * bench.issue
    for cycle in range(entries * bench.window + bench.window):
        slot = cycle % bench.window
        writes = [
            (port, slot * bench.issue + port, bench.random_data(rng)) for port in range(bench.issue)
        ]
        reads = [(cycle // bench.window + port) % entries for port in range(bench.read_ports)]
        await bench.cycle(writes=writes, reads=reads)
    dut._log.info("entry sweep checked, %d reads", bench.reads_checked)
    # One register rewritten in every slot, read while each copy is youngest
    for age in range(bench.window):
        await bench.cycle(
            writes=[(age % bench.issue, 3, bench.random_data(rng))],
            reads=[3] * bench.read_ports,
        )
    for _ in range(bench.window + 1):
        await bench.cycle(reads=[3] * bench.read_ports)
    dut._log.info("slot sweep checked, %d reads", bench.reads_checked)


async def rollback_case(bench, distance, rng, writes_in_broadcast):
    """Write for more than a window, roll back by distance and check that
    every register holds its value from distance cycles before."""
    for _ in range(bench.window + 3):
        writes = [
            (port, rng.randrange(8), bench.random_data(rng)) for port in range(bench.issue)
        ]
        await bench.cycle(writes=writes, reads=[rng.randrange(8) for _ in range(bench.read_ports)])
    broadcast = bench.model.cycle
    writes = []
    if writes_in_broadcast:
        writes = [(port, port + 1, bench.random_data(rng)) for port in range(bench.issue)]
    await bench.cycle(writes=writes, rollback=distance)
    target = bench.model.image_at(broadcast - distance)
    assert bench.image() == target, f"model image after rollback {distance} is wrong"
    await bench.read_all()


@cocotb.test()
async def rollback_every_distance(dut):
    """Rollback of every distance from 0 to the window, with and without
    writes in the broadcast cycle."""
    bench = IrfBench(dut)
    await bench.start()
    rng = random.Random(14)
    for distance in range(bench.window + 1):
        for busy in (False, True):
            await rollback_case(bench, distance, rng, busy)
            dut._log.info("rollback of %d checked, writes in broadcast %s", distance, busy)
    dut._log.info("rollbacks checked, %d reads", bench.reads_checked)


@cocotb.test()
async def back_to_back_rollbacks(dut):
    """A second rollback inside the window of the first."""
    bench = IrfBench(dut)
    await bench.start()
    rng = random.Random(15)
    for first, gap, second in ((2, 1, 3), (1, 0, bench.window), (bench.window, 2, bench.window)):
        for _ in range(bench.window + 1):
            writes = [
                (port, rng.randrange(6), bench.random_data(rng)) for port in range(bench.issue)
            ]
            await bench.cycle(writes=writes)
        await bench.cycle(rollback=first, reads=[rng.randrange(6) for _ in range(bench.read_ports)])
        for _ in range(gap):
            await bench.cycle(writes=[(0, rng.randrange(6), bench.random_data(rng))])
        await bench.cycle(rollback=second)
        await bench.read_all()
        dut._log.info("rollback %d then %d after %d cycles checked", first, second, gap)


@cocotb.test()
async def hold_ignores_writes(dut):
    """Writes in a stalled cycle are ignored, reads still work."""
    bench = IrfBench(dut)
    await bench.start()
    rng = random.Random(16)
    await bench.cycle(writes=[(0, 9, bench.random_data(rng))])
    await bench.cycle(
        writes=[(port, 9, bench.random_data(rng)) for port in range(bench.issue)],
        hold=True,
        reads=[9] * bench.read_ports,
    )
    for _ in range(bench.window + 2):
        await bench.cycle(reads=[9] * bench.read_ports)
    await bench.cycle(writes=[(0, 10, bench.random_data(rng))], hold=True)
    await bench.read_all()
    dut._log.info("hold checked, %d reads", bench.reads_checked)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic clears every register, and a write in the first
    cycle after reset is kept."""
    bench = IrfBench(dut)
    await bench.start()
    rng = random.Random(17)
    for _ in range(bench.window // 2 + 3):
        writes = [(port, rng.randrange(4), bench.random_data(rng)) for port in range(bench.issue)]
        await bench.cycle(writes=writes)
    await bench.reset(cycles=1)
    await bench.cycle(writes=[(0, 1, 0x1234)], reads=list(range(bench.read_ports)))
    await bench.read_all()
    assert bench.model.read(1) == 0x1234
    dut._log.info("reset in traffic checked, %d reads", bench.reads_checked)


@cocotb.test()
async def random_stream(dut):
    """Random writes, reads, stalls and rollbacks on fixed seeds."""
    bench = IrfBench(dut)
    await bench.start()
    for seed in (101, 202, 303):
        rng = random.Random(seed)
        scrub_rng = random.Random(seed + 1)
        hot = rng.sample(range(REG_COUNT), 6)
        for _ in range(1500):
            writes = []
            for port in range(bench.issue):
                if rng.random() < 0.7:
                    address = rng.choice(hot) if rng.random() < 0.7 else rng.randrange(REG_COUNT)
                    writes.append((port, address, bench.random_data(rng)))
            reads = [
                rng.choice(hot) if rng.random() < 0.6 else rng.randrange(REG_COUNT)
                for _ in range(bench.read_ports)
            ]
            rollback = None
            if rng.random() < 0.06:
                rollback = rng.randrange(bench.window + 1)
            hold = rng.random() < 0.05
            scrub = scrub_rng.randrange(REG_COUNT) if scrub_rng.random() < 0.3 else None
            await bench.cycle(
                writes=writes, reads=reads, hold=hold, rollback=rollback, scrub=scrub
            )
        dut._log.info("seed %d done, %d reads checked", seed, bench.reads_checked)
        await bench.read_all()


# Flipped bits in covered storage. The coordinator's answer to a report in
# cycle r is a rollback of distance 2 in cycle r + 1, which the tests drive.

YOUNG = range(20, 28)


def young_writes(bench, rng, register, every_port=False):
    """Writes to registers other than the one under test and register 0."""
    return [
        (port, rng.choice([r for r in YOUNG if r != register]), bench.random_data(rng))
        for port in range(bench.issue)
        if every_port or rng.random() < 0.7
    ]


async def ring_single_case(bench, rng, where, read_age, port, register):
    """Flip one bit of a ring entry and read it read_age cycles after its
    write. Return where the repaired word ended up."""
    value = bench.random_data(rng)
    slot = bench.slot()
    write_cycle = bench.model.cycle
    await bench.cycle(writes=[(port, register, value)])
    for _ in range(read_age - 1):
        await bench.cycle(writes=young_writes(bench, rng, register))

    data = bench.ring_data(port, slot)
    check = bench.ring_check(port, slot)
    good_data, good_check = int(data.value), int(check.value)
    assert good_data == value
    if where == "data":
        bit = rng.randrange(bench.xlen)
        bench.flip(data, bit)
    else:
        bit = rng.randrange(bench.check_w)
        bench.flip(check, bit)

    # Read with a write on every port, so that an entry read in its retire
    # cycle has its slot rewritten. A data single is reported and answered
    # with a rollback, a check-bit single is only counted.
    got, _ = await bench.cycle(
        writes=young_writes(bench, rng, register, every_port=True),
        reads=[register] * bench.read_ports,
        check_reads=where == "check",
        reported=register if where == "data" else None,
    )
    if where == "data":
        assert got[0] == value ^ (1 << bit), "the read path must return the raw word"
        await bench.cycle(writes=young_writes(bench, rng, register), expect=REPORT)
        await bench.cycle(writes=young_writes(bench, rng, register), rollback=2)
    else:
        await bench.cycle(writes=young_writes(bench, rng, register), expect=CORRECTED)
        await bench.cycle(writes=young_writes(bench, rng, register))

    # The entry retires at the end of its write cycle plus the window
    landing = bench.model.cycle - 1
    if landing < write_cycle + bench.window:
        assert int(data.value) == good_data and int(check.value) == good_check, (
            f"entry {slot}/{port} not repaired: {int(check.value):#x} {int(data.value):#x}"
        )
        place = "entry"
    else:
        word = int(bench.file_word(register).value)
        assert word == (good_check << bench.xlen) | good_data, (
            f"file word {register} not repaired: {word:#x}"
        )
        place = "file"
    await bench.read_all()
    return place


@cocotb.test()
async def ring_word_single(dut):
    """A single in a ring entry, read at every age from the cycle after its
    write, is found in the next cycle and repaired two cycles after the read,
    with younger writes in the slots that the rollback clears. A data single
    is reported, a check-bit single is not. An entry that retires before or
    in the landing cycle takes the repair into its file word."""
    bench = IrfBench(dut)
    await bench.start()
    rng = random.Random(31)
    for where in ("data", "check"):
        for read_age in range(1, bench.window + 1):
            port = read_age % bench.issue
            register = 1 + read_age
            place = await ring_single_case(bench, rng, where, read_age, port, register)
            dut._log.info(
                "ring %s single read at age %d on port %d repaired in the %s",
                where,
                read_age,
                port,
                place,
            )


@cocotb.test()
async def ring_entry_cleared(dut):
    """A repair aimed at an entry that a rollback clears is dropped."""
    bench = IrfBench(dut)
    await bench.start()
    rng = random.Random(32)
    for delay in (1, 2):
        register = 4 + delay
        slot = bench.slot()
        write_cycle = bench.model.cycle
        await bench.cycle(writes=[(0, register, bench.random_data(rng))])
        await bench.idle(1)
        data = bench.ring_data(0, slot)
        flipped = int(data.value) ^ 1
        bench.flip(data, 0)
        await bench.cycle(reads=[register] * bench.read_ports, check_reads=False, reported=register)
        if delay == 2:
            await bench.cycle(expect=REPORT)
        distance = bench.model.cycle - write_cycle
        await bench.cycle(rollback=distance, expect=REPORT if delay == 1 else None)
        if delay == 1:
            await bench.idle(1)
        assert int(data.value) == flipped, "a repair landed on a cleared entry"
        await bench.read_all()
        dut._log.info("entry cleared by a rollback of %d, repair dropped", distance)


@cocotb.test()
async def repair_written_kinds(dut):
    """The repair-written flag rises in the landing cycle of a reported
    read's repair into a file word, into a ring entry and through a retire,
    and stays low for a repair that a rollback drops."""
    bench = IrfBench(dut)
    await bench.start()
    rng = random.Random(41)

    # Repair a file word
    before = bench.repairs_written
    await file_single_case(bench, rng, 6, [rng.randrange(bench.xlen)], False)
    await bench.cycle(expect=REPORT)
    await bench.cycle(rollback=2)
    assert bench.repairs_written == before + 1, "no flag for the file word repair"
    await bench.read_all()
    dut._log.info("repair written flagged for a file word")

    # Repair a ring entry, then one whose entry retires as the repair lands
    for read_age, wanted in ((1, "entry"), (bench.window - 2, "file")):
        before = bench.repairs_written
        place = await ring_single_case(bench, rng, "data", read_age, 0, 7)
        assert place == wanted, f"read at age {read_age} repaired the {place}"
        assert bench.repairs_written == before + 1, f"no flag for the repair read at age {read_age}"
        dut._log.info("repair written flagged for a read at age %d, landing in the %s", read_age, place)

    # Drop a repair whose entry a rollback clears
    before = bench.repairs_written
    slot = bench.slot()
    write_cycle = bench.model.cycle
    await bench.cycle(writes=[(0, 9, bench.random_data(rng))])
    bench.flip(bench.ring_data(0, slot), 2)
    await bench.cycle(reads=[9] * bench.read_ports, check_reads=False, reported=9)
    await bench.cycle(expect=REPORT)
    await bench.cycle(rollback=bench.model.cycle - write_cycle)
    await bench.idle(2)
    assert bench.repairs_written == before, "flag for a dropped repair"
    await bench.read_all()
    dut._log.info("no repair written flag for a dropped repair")


@cocotb.test()
async def ring_tag_single(dut):
    """A single in an entry's valid bit, tag or tag check bits is reported
    and corrected in the cycle it is seen, and a retire uses the corrected
    tag."""
    bench = IrfBench(dut)
    await bench.start()
    rng = random.Random(33)
    for bit in (0, 4, 5, 6, 10):
        port = bit % bench.issue
        register = 8 + bit % 4
        slot = bench.slot()
        await bench.cycle(writes=[(port, register, bench.random_data(rng))])
        empty_slot = bench.slot()
        await bench.idle(1)

        # Flip a live entry. A check-bit single is corrected with no report.
        reported = bit < TAG_DATA_W
        expect = TAG_REPORT if reported else CORRECTED
        good = bench.tag_code(slot, port)
        bench.flip_tag_code(slot, port, bit)
        await bench.cycle(expect=expect)
        assert bench.tag_code(slot, port) == good, "the tag was not corrected"

        # Flip an empty entry, seen in the cycle of the rollback that answers
        # the report. Its stale word may be read as register 0 and checked in
        # the next cycle.
        bench.flip_tag_code(empty_slot, 0, bit)
        await bench.cycle(rollback=2 if reported else None, check_reads=False, expect=expect)
        assert bench.tag_code(empty_slot, 0) == 0, "the cleared entry was not cleared"
        await bench.cycle(expect=False)
        await bench.read_all()
        dut._log.info("tag bit %d corrected on a live and an empty entry", bit)

    # Flip the valid and tag or the check bits of an entry in its retire cycle
    for bit in list(range(REG_ADDR_W)) + [TAG_DATA_W, TAG_CODE_W - 1]:
        register = 12 + bit % 8
        slot = bench.slot()
        await bench.cycle(writes=[(0, register, bench.random_data(rng))])
        await bench.idle(bench.window - 1)
        assert bench.slot() == slot
        bench.flip_tag_code(slot, 0, bit)
        if bit < TAG_DATA_W:
            await bench.cycle(check_reads=False, expect=TAG_REPORT)
            await bench.cycle(rollback=2)
        else:
            await bench.cycle(expect=CORRECTED)
        await bench.read_all()
        bench.check_stored_codes()
        dut._log.info("tag bit %d corrected in the retire cycle", bit)

    # Read a register whose retiring entry has a flipped tag. The read misses
    # the entry and returns the older file word, which the retire replaces at
    # the end of the cycle, so the word cannot be checked a cycle later.
    register = 21
    await bench.cycle(writes=[(0, register, bench.random_data(rng))])
    await bench.idle(bench.window + 1)
    slot = bench.slot()
    await bench.cycle(writes=[(0, register, bench.random_data(rng))])
    await bench.idle(bench.window - 1)
    assert bench.slot() == slot
    bench.flip_tag_code(slot, 0, 0)
    reads = [register] * bench.read_ports
    await bench.cycle(reads=reads, check_reads=False, expect=TAG_REPORT)
    await bench.cycle(rollback=2)
    await bench.read_all()
    dut._log.info("file word replaced by a retire through a flipped tag left unchecked")


@cocotb.test()
async def ring_tag_double(dut):
    """Two flips in an entry's valid and tag are a double, seen every
    cycle until the entry is rewritten."""
    bench = IrfBench(dut)
    await bench.start()
    rng = random.Random(34)
    slot = bench.slot()
    await bench.cycle(writes=[(0, 3, bench.random_data(rng))])
    await bench.idle(1)
    bench.flip_tag_code(slot, 0, 1, 7)
    double = {"double": 1, "where": STORE_RF_TAG, "tag_report": 0}
    await bench.cycle(expect=double)
    await bench.cycle(expect=double)
    dut._log.info("tag double reported in two cycles")


async def file_single_case(bench, rng, register, bits, scrub):
    value = bench.random_data(rng)
    await bench.retire_word(register, value)
    word = bench.file_word(register)
    good = int(word.value)
    assert good & ((1 << bench.xlen) - 1) == value
    bench.flip(word, *bits)
    data_flipped = any(bit < bench.xlen for bit in bits)
    if scrub:
        await bench.cycle(scrub=register)
    else:
        await bench.cycle(
            reads=[register] + [0] * (bench.read_ports - 1),
            check_reads=not data_flipped,
            reported=register if data_flipped and len(bits) == 1 else None,
        )
    return word, good


@cocotb.test()
async def file_word_single(dut):
    """A single in a file word, read or scrubbed, is repaired two cycles
    after the read. Only a read of a flipped data bit raises a report."""
    bench = IrfBench(dut)
    await bench.start()
    rng = random.Random(35)
    for scrub in (False, True):
        for bit in (0, bench.xlen - 1, bench.xlen, bench.xlen + bench.check_w - 1):
            register = 1 + bit % 16
            word, good = await file_single_case(bench, rng, register, [bit], scrub)
            if scrub:
                await bench.cycle(expect=CORRECTED)
                await bench.cycle()
            elif bit < bench.xlen:
                await bench.cycle(expect=REPORT)
                await bench.cycle(rollback=2)
            else:
                await bench.cycle(expect=CORRECTED)
                await bench.cycle()
            assert int(word.value) == good, f"file word {register} not repaired"
            await bench.read_all()
            dut._log.info("file bit %d repaired, found by %s", bit, "scrub" if scrub else "read")

    # A scrub of a word never written checks nothing
    await bench.cycle(scrub=0)
    await bench.cycle()
    dut._log.info("unwritten word scrubbed without a result")


@cocotb.test()
async def file_word_double(dut):
    """A double in a file word is named as a read or a scrub double."""
    bench = IrfBench(dut)
    await bench.start()
    rng = random.Random(36)
    for scrub, where in ((False, STORE_RF_WORD), (True, STORE_SCRUB)):
        await file_single_case(bench, rng, 9, [2, bench.xlen + 1], scrub)
        await bench.cycle(expect={"double": 1, "where": where})
        dut._log.info("file double named %d", where)


@cocotb.test()
async def scrub_meets_retire(dut):
    """A scrub repair is dropped when a retire writes the word in the read
    cycle or either of the next two, and a later retire overwrites it."""
    bench = IrfBench(dut)
    await bench.start()
    rng = random.Random(37)
    for offset in range(4):
        register = 4 + offset
        await bench.retire_word(register, bench.random_data(rng))
        bench.flip(bench.file_word(register), 3)
        await bench.cycle(writes=[(0, register, bench.random_data(rng))])
        await bench.idle(bench.window - offset - 1)
        await bench.cycle(scrub=register)
        await bench.cycle(expect={"corrected": 1})
        await bench.idle(3)
        await bench.read_all()
        dut._log.info("scrub with a retire %d cycles after it checked", offset)


@cocotb.test()
async def two_singles_one_cycle(dut):
    """Two singles found in one cycle: the lowest read port is repaired and
    the other word is repaired after its next read. A scrub single found in
    the same cycle as a read single is not repaired. Data singles are
    reported and check-bit singles are only counted."""
    bench = IrfBench(dut)
    await bench.start()
    rng = random.Random(38)
    if bench.read_ports < 2:
        dut._log.info("single read port in this build")
        return
    for bit, name in ((1, "data"), (bench.xlen, "check-bit")):
        reported = bit < bench.xlen
        expect = REPORT if reported else CORRECTED
        goods = {}
        for register in (10, 11, 12):
            await bench.cycle(writes=[(0, register, bench.random_data(rng))])
        await bench.idle(bench.window + 1)
        for register in (10, 11, 12):
            goods[register] = int(bench.file_word(register).value)
            bench.flip(bench.file_word(register), bit)
        reads = [10, 11] + [0] * (bench.read_ports - 2)
        await bench.cycle(reads=reads, scrub=12, check_reads=not reported, reported=10 if reported else None)
        await bench.cycle(expect=expect)
        await bench.cycle(rollback=2 if reported else None)
        assert int(bench.file_word(10).value) == goods[10]
        assert int(bench.file_word(11).value) != goods[11]
        assert int(bench.file_word(12).value) != goods[12]
        for register in (11, 12):
            await bench.cycle(
                reads=[register] * bench.read_ports,
                check_reads=not reported,
                reported=register if reported else None,
            )
            await bench.cycle(expect=expect)
            await bench.cycle(rollback=2 if reported else None)
            assert int(bench.file_word(register).value) == goods[register]
        await bench.read_all()
        dut._log.info("two %s singles in one cycle repaired one after the other", name)


@cocotb.test()
async def flip_after_write(dut):
    """A flip in an entry in the cycle after its write, with a read of the
    entry in that cycle, is found like any other single: a data, valid or
    tag single is reported and corrected, a check-bit single is corrected
    with no report, and neither escalates. In a broadcast cycle that clears
    the entry, a read single is still reported and its repair dropped."""
    bench = IrfBench(dut)
    await bench.start()
    rng = random.Random(39)
    port = bench.issue - 1
    register = 14
    check_bit = bench.check_w - 1
    cases = [
        ("ring data", lambda slot: bench.flip(bench.ring_data(port, slot), 5)),
        ("ring check", lambda slot: bench.flip(bench.ring_check(port, slot), check_bit)),
        ("ring tag", lambda slot: bench.flip_tag_code(slot, port, 3)),
        ("ring valid", lambda slot: bench.flip_tag_code(slot, port, 5)),
        ("ring tag check", lambda slot: bench.flip_tag_code(slot, port, 8)),
    ]
    for name, upset in cases:
        for broadcast in (False, True):
            slot = bench.slot()
            value = bench.random_data(rng)
            await bench.cycle(writes=[(port, register, value)])
            upset(slot)
            reads = [register] * bench.read_ports
            tag_flip = name in ("ring tag", "ring valid")
            read_clean = name in ("ring check", "ring tag check")

            # Cycle s + 1: the tag check and the read
            expect = None
            if tag_flip:
                expect = TAG_REPORT
            elif name == "ring tag check":
                expect = CORRECTED
            await bench.cycle(
                reads=reads,
                check_reads=read_clean,
                rollback=1 if broadcast else None,
                expect=expect,
                reported=register if name == "ring data" else None,
            )

            # Cycle s + 2: the read check, or the rollback for a tag report
            if name == "ring data":
                await bench.cycle(expect=REPORT)
                if not broadcast:
                    await bench.cycle(rollback=2)
            elif name == "ring check":
                await bench.cycle(expect=CORRECTED)
                await bench.cycle()
            elif tag_flip and not broadcast:
                await bench.cycle(rollback=2)
            else:
                await bench.cycle()

            # A tag report names the write cycle, so its rollback clears
            # the entry too
            if not broadcast and not tag_flip:
                data = int(bench.ring_data(port, slot).value)
                check = int(bench.ring_check(port, slot).value)
                assert data == value, f"{name}: entry data {data:#x} not repaired"
                assert check == check_bits(value, bench.xlen), f"{name}: check {check:#x}"
                assert bench.tag_code(slot, port) == tag_code(1, register), f"{name}: tag"
            else:
                assert bench.tag_code(slot, port) == 0, f"{name}: entry not cleared"
            await bench.read_all()
            dut._log.info("%s flip after the write checked, broadcast %s", name, broadcast)


@cocotb.test()
async def stored_codewords(dut):
    """Every stored entry, valid and tag and retired file word carries the
    check bits of the code, from random writes, stalls and rollbacks."""
    bench = IrfBench(dut)
    await bench.start()
    rng = random.Random(40)
    assert bench.check_w == check_width(bench.xlen)
    for _ in range(600):
        writes = [
            (port, rng.randrange(REG_COUNT), bench.random_data(rng))
            for port in range(bench.issue)
            if rng.random() < 0.8
        ]
        rollback = rng.randrange(bench.window + 1) if rng.random() < 0.05 else None
        await bench.cycle(
            writes=writes,
            reads=[rng.randrange(REG_COUNT) for _ in range(bench.read_ports)],
            hold=rng.random() < 0.05,
            rollback=rollback,
        )
        bench.check_stored_codes()
    dut._log.info(
        "stored codewords checked over 600 cycles, %d registers retired",
        len(bench.model.retired),
    )
