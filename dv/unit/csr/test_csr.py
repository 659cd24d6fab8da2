"""Unit tests of the control register file and its sparse delayed-write
buffer."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from csr_model import CSR_COUNT, CsrModel

PERIOD_NS = 10


class CsrBench:
    def __init__(self, dut):
        self.dut = dut
        self.xlen = int(dut.XLEN.value)
        self.window = int(dut.WINDOW.value)
        self.slots = int(dut.SLOTS.value)
        self.model = CsrModel(self.window, self.slots)
        self.reads_checked = 0
        self.taken = 0
        self.throttled = 0
        self.last_read = 0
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

    async def cycle(self, write=None, grant=None, read=0, hold=False, rollback=None):
        """Run one cycle. write is (address, data) or None; grant defaults
        to the block's own ready, as the primary channel sees it."""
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
        await Timer(PERIOD_NS // 4, unit="ns")

        got = int(dut.o_rd_data.value)
        self.last_read = got
        expected = self.model.read(read)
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
