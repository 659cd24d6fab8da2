"""Unit tests of the integer register file and its delayed-write buffer."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from irf_model import REG_COUNT, IrfModel

PERIOD_NS = 10
REG_ADDR_W = 5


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

    async def reset(self, cycles=2):
        await FallingEdge(self.dut.i_clk)
        self.drive_idle()
        self.dut.i_rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.model.reset()

    async def cycle(self, writes=(), reads=None, hold=False, rollback=None):
        """Run one cycle. writes is a list of (port, address, data), reads a
        list of addresses, one a read port, checked against the model."""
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
        await Timer(PERIOD_NS // 4, unit="ns")

        got = unpack(int(dut.o_rd_data.value), self.xlen, self.read_ports)
        for port, address in enumerate(reads):
            expected = self.model.read(address)
            assert got[port] == expected, (
                f"cycle {self.model.cycle}: read port {port} x{address} "
                f"gave {got[port]:#x}, expected {expected:#x}"
            )
        self.reads_checked += len(reads)

        port_order = [(address, value) for _, address, value in sorted(writes)]
        await RisingEdge(dut.i_clk)
        self.model.step(port_order, hold=hold, rollback=rollback)
        await FallingEdge(dut.i_clk)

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
            await bench.cycle(writes=writes, reads=reads, hold=hold, rollback=rollback)
        dut._log.info("seed %d done, %d reads checked", seed, bench.reads_checked)
        await bench.read_all()
