"""Unit tests of the shadow-state bank."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from shadow_model import ShadowModel

PERIOD_NS = 10


def lowest_bit(value):
    return (value & -value).bit_length() - 1


class ShadowBench:
    def __init__(self, dut, fence=False):
        self.dut = dut
        self.fence = fence
        self.state_w = int(dut.STATE_W.value)
        self.window = int(dut.WINDOW.value)
        self.model = ShadowModel(self.state_w, self.window, fence)
        self.layout = self.model.layout
        self.restores = 0
        self.restrobes = 0
        self.restore_fails = 0
        self.stale = 0
        self.doubles_named = 0
        self.check_rows = True
        dut._log.info(
            "build: STATE_W %d, WINDOW %d, %d slices, %d banks of %d bits",
            self.state_w, self.window, len(self.layout.slices), self.layout.banks, self.layout.bank_w,
        )

    async def start(self):
        # Hold reset from time 0, so that no edge samples an undriven input
        self.dut.i_clk.value = 0
        cocotb.start_soon(Clock(self.dut.i_clk, PERIOD_NS, unit="ns").start(start_high=False))
        await self.reset()

    async def reset(self, cycles=2):
        dut = self.dut
        dut.i_rollback_valid.value = 0
        dut.i_rollback_distance.value = 0
        dut.i_state.value = 0
        dut.i_fence.value = int(self.fence)
        dut.i_rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.i_clk)
            self.model.reset_edge()
        dut.i_rst_n.value = 1

    def row_handle(self, bank, slot):
        return self.dut.g_bank[bank].u_ring.mem_r[slot]

    def read_row(self, slot):
        row = 0
        for bank in range(self.layout.banks):
            row |= int(self.row_handle(bank, slot).value) << (bank * self.layout.bank_w)
        return row

    def flip(self, slot, positions):
        """Flip stored bits of one ring row in the bench and in the model."""
        # Write whole rows from the model, because a value read back in the
        # same time step does not show an earlier deposit yet
        self.model.flip(slot, positions)
        row = self.model.ring[slot]
        for bank in {self.layout.bank_of(position)[0] for position in positions}:
            low = bank * self.layout.bank_w
            width = min(self.layout.bank_w, self.layout.stored_w - low)
            self.row_handle(bank, slot).value = (row >> low) & ((1 << width) - 1)

    def compare_rows(self):
        for slot, expected in enumerate(self.model.ring):
            if expected is None:
                continue
            got = self.read_row(slot)
            assert got == expected, (
                f"cycle {self.model.cycle}: ring slot {slot} differs from the model, lowest wrong "
                f"stored bit {lowest_bit(got ^ expected)}"
            )

    async def cycle(self, state, rollback=None):
        dut = self.dut
        model = self.model
        dut.i_state.value = state
        dut.i_rollback_valid.value = int(rollback is not None)
        dut.i_rollback_distance.value = 0 if rollback is None else rollback
        await Timer(PERIOD_NS // 4, unit="ns")
        expected = model.expect(state, rollback)
        got = {
            "restore valid": int(dut.o_restore_valid.value),
            "re-strobe": int(dut.o_restrobe.value),
            "corrected": int(dut.o_corrected.value),
            "double": int(dut.o_double.value),
            "restore fail": int(dut.o_restore_fail.value),
        }
        wanted = {
            "restore valid": int(expected.valid),
            "re-strobe": int(expected.restrobe),
            "corrected": int(expected.corrected),
            "double": int(expected.double),
            "restore fail": int(expected.restore_fail),
        }
        self.restore_fails += expected.restore_fail
        assert got == wanted, f"cycle {model.cycle}, rollback {rollback}: got {got}, expected {wanted}"
        if expected.double:
            named = int(dut.o_double_slice.value)
            assert named == expected.double_slice, (
                f"cycle {model.cycle}: double named in slice {named}, expected the lowest, {expected.double_slice}"
            )
            self.doubles_named += 1
        if expected.valid:
            restored = int(dut.o_restore_state.value)
            wrong = restored ^ expected.state
            what = "re-strobe" if expected.restrobe else f"restore of distance {rollback}"
            assert wrong == 0, (
                f"cycle {model.cycle}: {what} has {bin(wrong).count('1')} wrong bits, "
                f"lowest at bit {lowest_bit(wrong)}"
            )
            self.restores += 1
            self.restrobes += expected.restrobe
            if rollback and not model.target_is_current(rollback):
                self.stale += 1
        await RisingEdge(dut.i_clk)
        model.step(state, rollback)
        await FallingEdge(dut.i_clk)
        if self.check_rows:
            self.compare_rows()
        return expected

    async def fill(self, rng, cycles=None):
        for _ in range(self.window if cycles is None else cycles):
            await self.cycle(rng.getrandbits(self.state_w))

    def data_positions(self, rng, slice_index, count):
        code = self.layout.slices[slice_index][2]
        return [self.layout.data_bit(slice_index, bit) for bit in rng.sample(range(code.width), count)]

    def any_positions(self, rng, slice_index, count):
        code = self.layout.slices[slice_index][2]
        bits = rng.sample(range(code.code_w), count)
        return [self.layout.slices[slice_index][1] + bit for bit in bits]


@cocotb.test()
async def restore_every_distance(dut):
    """Restore of every distance at every pointer position."""
    bench = ShadowBench(dut)
    await bench.start()
    rng = random.Random(31)
    await bench.fill(rng)
    for phase in range(bench.window):
        for distance in range(bench.window + 1):
            expected = await bench.cycle(rng.getrandbits(bench.state_w), rollback=distance)
            await bench.cycle(rng.getrandbits(bench.state_w))
            assert not expected.restrobe
        await bench.cycle(rng.getrandbits(bench.state_w))
        dut._log.info("distances 0 to %d checked at phase %d", bench.window, phase)
    assert bench.restrobes == 0


@cocotb.test()
async def back_to_back_restores(dut):
    """Rollbacks in consecutive cycles with all-ones and all-zero states."""
    bench = ShadowBench(dut)
    await bench.start()
    ones = (1 << bench.state_w) - 1
    for index in range(bench.window):
        await bench.cycle(ones if index % 2 else 0)
    for distance in range(bench.window, -1, -1):
        await bench.cycle(ones if distance % 2 else 0, rollback=distance)
    dut._log.info(
        "back-to-back restores checked, %d restores, %d of them of a discarded cycle's slot",
        bench.restores, bench.stale,
    )


@cocotb.test()
async def restore_after_reset(dut):
    """Reset in mid-traffic, then restores reaching back to the first cycle
    after reset, with distance 0 in that first cycle."""
    bench = ShadowBench(dut)
    await bench.start()
    rng = random.Random(32)
    await bench.fill(rng, bench.window + 3)
    await bench.reset(cycles=1)
    await bench.cycle(rng.getrandbits(bench.state_w), rollback=0)
    for _ in range(bench.window):
        await bench.cycle(rng.getrandbits(bench.state_w), rollback=bench.model.reach())
    dut._log.info("restores after reset checked, %d restores", bench.restores)


@cocotb.test()
async def random_restores(dut):
    """Random states and rollbacks on fixed seeds."""
    bench = ShadowBench(dut)
    await bench.start()
    for seed in (401, 402):
        rng = random.Random(seed)
        await bench.fill(rng)
        for _ in range(1000):
            rollback = None
            if rng.random() < 0.3:
                rollback = rng.randrange(bench.model.reach() + 1)
            await bench.cycle(rng.getrandbits(bench.state_w), rollback=rollback)
        dut._log.info("seed %d done, %d restores checked", seed, bench.restores)
    assert bench.restrobes == 0


@cocotb.test()
async def single_restrobes(dut):
    """A single in one slice of the restored snapshot, at every distance and
    phase: raw restore, then a re-strobe with the corrected state for a data
    bit, and only the count for a check bit."""
    bench = ShadowBench(dut)
    await bench.start()
    rng = random.Random(33)
    await bench.fill(rng)
    slices = len(bench.layout.slices)
    for phase in range(bench.window):
        for distance in range(1, bench.window + 1):
            clean = bench.model.ring[bench.model.target_slot(distance)]
            target_state = bench.layout.raw(clean)
            slice_index = rng.randrange(slices)
            in_data = (phase + distance) % 2 == 0
            if in_data:
                positions = bench.data_positions(rng, slice_index, 1)
            else:
                code = bench.layout.slices[slice_index][2]
                positions = [bench.layout.check_bit(slice_index, rng.randrange(code.check_w))]
            bench.flip(bench.model.target_slot(distance), positions)

            first = await bench.cycle(rng.getrandbits(bench.state_w), rollback=distance)
            wrong = first.state ^ target_state
            assert bin(wrong).count("1") == (1 if in_data else 0), "model restore is not the raw snapshot"
            second = await bench.cycle(rng.getrandbits(bench.state_w))
            assert second.restrobe == in_data and second.corrected and not second.double
            if in_data:
                assert second.state == target_state
            await bench.fill(rng)
        dut._log.info("singles at distances 1 to %d checked at phase %d", bench.window, phase)
    data_cases = sum(1 for p in range(bench.window) for d in range(1, bench.window + 1) if (p + d) % 2 == 0)
    assert bench.restrobes == data_cases


@cocotb.test()
async def check_bit_singles(dut):
    """Check-bit singles alone are counted with no re-strobe, and any data
    single or double beside them still re-strobes."""
    bench = ShadowBench(dut)
    await bench.start()
    rng = random.Random(37)
    await bench.fill(rng)
    slices = len(bench.layout.slices)

    def check_single(slice_index):
        code = bench.layout.slices[slice_index][2]
        return [bench.layout.check_bit(slice_index, rng.randrange(code.check_w))]

    cases = ("every slice", "one slice", "with a data single", "with a double")
    for case in cases:
        for distance in range(1, bench.window + 1):
            slot = bench.model.target_slot(distance)
            clean_state = bench.layout.raw(bench.model.ring[slot])
            chosen = range(slices) if case == "every slice" else [rng.randrange(slices)]
            for slice_index in chosen:
                bench.flip(slot, check_single(slice_index))
            other = (chosen[0] + 1) % slices
            if case == "with a data single":
                bench.flip(slot, bench.data_positions(rng, other, 1))
            if case == "with a double":
                bench.flip(slot, bench.data_positions(rng, other, 2))
            first = await bench.cycle(rng.getrandbits(bench.state_w), rollback=distance)
            if case in ("every slice", "one slice"):
                assert first.state == clean_state, "check-bit flips reached the raw restore"
            second = await bench.cycle(rng.getrandbits(bench.state_w))
            assert second.corrected
            if case in ("every slice", "one slice"):
                assert not second.restrobe and not second.valid and not second.double
            else:
                assert second.restrobe
                assert second.double == (case == "with a double")
            if case == "with a data single":
                assert second.state == clean_state
            await bench.fill(rng)
        dut._log.info("check-bit singles %s checked at distances 1 to %d", case, bench.window)


@cocotb.test()
async def double_restrobes(dut):
    """Two flips in one slice set the double flag, and that slice passes raw
    while a single in another slice is still corrected."""
    bench = ShadowBench(dut)
    await bench.start()
    rng = random.Random(34)
    await bench.fill(rng)
    slices = len(bench.layout.slices)
    for distance in range(1, bench.window + 1):
        slot = bench.model.target_slot(distance)
        clean_state = bench.layout.raw(bench.model.ring[slot])
        double_slice = rng.randrange(slices)
        double_positions = bench.data_positions(rng, double_slice, 2)
        bench.flip(slot, double_positions)
        with_single = slices > 1 and distance % 2 == 0
        if with_single:
            single_slice = (double_slice + 1 + rng.randrange(slices - 1)) % slices
            bench.flip(slot, bench.data_positions(rng, single_slice, 1))
        await bench.cycle(rng.getrandbits(bench.state_w), rollback=distance)
        second = await bench.cycle(rng.getrandbits(bench.state_w))
        assert second.restrobe and second.double and second.corrected == with_single
        left = second.state ^ clean_state
        assert bin(left).count("1") == 2, "the double slice should pass raw and nothing else stay wrong"
        await bench.fill(rng)
    dut._log.info("doubles at distances 1 to %d flagged", bench.window)

    # Check bits only
    slot = bench.model.target_slot(1)
    code = bench.layout.slices[0][2]
    bench.flip(slot, [bench.layout.check_bit(0, bit) for bit in rng.sample(range(code.check_w), 2)])
    await bench.cycle(rng.getrandbits(bench.state_w), rollback=1)
    second = await bench.cycle(rng.getrandbits(bench.state_w))
    assert second.restrobe and second.double and not second.corrected
    dut._log.info("double in check bits flagged")


@cocotb.test()
async def double_slice_named(dut):
    """The double names the lowest slice that holds one, for a double in any
    one slice and for doubles in two slices of the restored snapshot."""
    bench = ShadowBench(dut)
    await bench.start()
    rng = random.Random(40)
    await bench.fill(rng)
    slices = len(bench.layout.slices)

    # Pick every single slice, then every pair
    cases = [(index,) for index in range(slices)]
    cases += [(low, rng.randrange(low + 1, slices)) for low in range(slices - 1)]
    for chosen in cases:
        distance = rng.randrange(1, bench.window + 1)
        slot = bench.model.target_slot(distance)
        for slice_index in chosen:
            bench.flip(slot, bench.any_positions(rng, slice_index, 2))
        if rng.random() < 0.5:
            spare = [index for index in range(slices) if index not in chosen]
            if spare:
                bench.flip(slot, bench.data_positions(rng, rng.choice(spare), 1))
        await bench.cycle(rng.getrandbits(bench.state_w), rollback=distance)
        second = await bench.cycle(rng.getrandbits(bench.state_w))
        assert second.double and second.double_slice == min(chosen)
        await bench.fill(rng)
    assert bench.doubles_named == len(cases)
    dut._log.info(
        "lowest double slice named for %d single-slice and %d two-slice cases",
        slices, len(cases) - slices,
    )


@cocotb.test()
async def broadcast_suppresses_restrobe(dut):
    """A new rollback in k + 1 restores its own snapshot, and the flags of the
    earlier restore still show."""
    bench = ShadowBench(dut)
    await bench.start()
    rng = random.Random(35)
    await bench.fill(rng)
    slices = len(bench.layout.slices)
    for first_distance in range(1, bench.window + 1):
        for second_distance in range(0, bench.window + 1):
            if second_distance > bench.model.reach():
                continue
            slot = bench.model.target_slot(first_distance)
            bench.flip(slot, bench.data_positions(rng, rng.randrange(slices), 1))
            await bench.cycle(rng.getrandbits(bench.state_w), rollback=first_distance)
            second = await bench.cycle(rng.getrandbits(bench.state_w), rollback=second_distance)
            assert not second.restrobe and second.corrected
            await bench.cycle(rng.getrandbits(bench.state_w))
            await bench.fill(rng)
        dut._log.info("re-strobe after distance %d suppressed by every later rollback", first_distance)

    # Upset both snapshots: the later rollback re-strobes in k + 2
    for distance in range(1, bench.window + 1):
        bench.flip(bench.model.target_slot(distance), bench.data_positions(rng, 0, 1))
        later_slot = (bench.model.slot + 1 - distance) % bench.window
        bench.flip(later_slot, bench.data_positions(rng, slices - 1, 1))
        await bench.cycle(rng.getrandbits(bench.state_w), rollback=distance)
        second = await bench.cycle(rng.getrandbits(bench.state_w), rollback=distance)
        third = await bench.cycle(rng.getrandbits(bench.state_w))
        assert second.corrected and not second.restrobe
        assert third.restrobe and third.corrected
        await bench.fill(rng)
    dut._log.info("re-strobes of back-to-back rollbacks checked, %d re-strobes", bench.restrobes)


@cocotb.test()
async def upsets_not_restored(dut):
    """Upsets outside the restored row, and at distance 0, raise nothing."""
    bench = ShadowBench(dut)
    await bench.start()
    rng = random.Random(36)
    await bench.fill(rng)
    slices = len(bench.layout.slices)
    for distance in range(0, bench.window + 1):
        target = bench.model.target_slot(distance)
        for slot in range(bench.window):
            if slot != target or distance == 0:
                bench.flip(slot, bench.data_positions(rng, rng.randrange(slices), 2))
        await bench.cycle(rng.getrandbits(bench.state_w), rollback=distance)
        second = await bench.cycle(rng.getrandbits(bench.state_w))
        assert not (second.restrobe or second.corrected or second.double)
        await bench.fill(rng)
    assert bench.restrobes == 0
    dut._log.info("upsets outside the restored snapshot ignored at distances 0 to %d", bench.window)


@cocotb.test()
async def random_upsets(dut):
    """Random rollbacks with random one- and two-bit upsets in any row."""
    bench = ShadowBench(dut)
    await bench.start()
    rng = random.Random(403)
    await bench.fill(rng)
    upsets = 0
    for _ in range(1500):
        if rng.random() < 0.3:
            slot = rng.randrange(bench.window)
            slice_index = rng.randrange(len(bench.layout.slices))
            bench.flip(slot, bench.any_positions(rng, slice_index, rng.choice((1, 1, 2))))
            upsets += 1
        rollback = None
        if rng.random() < 0.3:
            rollback = rng.randrange(bench.model.reach() + 1)
        await bench.cycle(rng.getrandbits(bench.state_w), rollback=rollback)
    dut._log.info(
        "%d upsets, %d restores, %d re-strobes checked against the model",
        upsets, bench.restores, bench.restrobes,
    )
    assert bench.restrobes > 0


@cocotb.test()
async def restore_check(dut):
    """The state presented after a restore is checked against the restored
    snapshot and the result shows in the next cycle: a one-bit difference
    fails once, a clean load and distance 0 never fail."""
    bench = ShadowBench(dut)
    await bench.start()
    rng = random.Random(38)
    await bench.fill(rng)
    for distance in range(0, bench.window + 1):
        for differ in (False, True):
            restored = await bench.cycle(rng.getrandbits(bench.state_w), rollback=distance)
            presented = restored.state ^ (1 << rng.randrange(bench.state_w) if differ else 0)
            check = await bench.cycle(presented)
            assert not check.restore_fail, f"distance {distance}: fail in the cycle of the check"
            result = await bench.cycle(presented)
            assert result.restore_fail == (differ and distance > 0), f"distance {distance}, differ {differ}"
            assert not (await bench.cycle(presented)).restore_fail
            await bench.fill(rng)
        dut._log.info("restore check at distance %d: clean and one-bit cases", distance)

    # Check a re-strobe in the cycle after it, against the corrected state
    slices = len(bench.layout.slices)
    for differ in (False, True):
        distance = rng.randrange(1, bench.window + 1)
        bench.flip(bench.model.target_slot(distance), bench.data_positions(rng, rng.randrange(slices), 1))
        restored = await bench.cycle(rng.getrandbits(bench.state_w), rollback=distance)
        second = await bench.cycle(restored.state)
        assert second.restrobe and not second.restore_fail
        presented = second.state ^ (1 << rng.randrange(bench.state_w) if differ else 0)
        third = await bench.cycle(presented)
        assert not third.restore_fail, "the raw load before the re-strobe failed"
        fourth = await bench.cycle(presented)
        assert fourth.restore_fail == differ, f"re-strobe check, differ {differ}"
        assert not (await bench.cycle(presented)).restore_fail
        await bench.fill(rng)
        dut._log.info("re-strobe checked, differ %s", differ)


@cocotb.test()
async def fenced_quiet(dut):
    """A fenced bank raises no flag and no re-strobe, whatever it restores."""
    bench = ShadowBench(dut, fence=True)
    await bench.start()
    rng = random.Random(39)
    await bench.fill(rng)
    slices = len(bench.layout.slices)
    for _ in range(400):
        if rng.random() < 0.4:
            slot = rng.randrange(bench.window)
            bench.flip(slot, bench.any_positions(rng, rng.randrange(slices), rng.choice((1, 2))))
        rollback = None
        if rng.random() < 0.3:
            rollback = rng.randrange(bench.model.reach() + 1)
        expected = await bench.cycle(rng.getrandbits(bench.state_w), rollback=rollback)
        assert not (expected.restrobe or expected.corrected or expected.double or expected.restore_fail)
    dut._log.info("fenced bank quiet over 400 cycles, %d restores", bench.restores)
