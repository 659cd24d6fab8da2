"""Unit tests of the lockstep skew line and duplex comparator against its cycle model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, Timer

from lockstep_model import (
    BUILDS,
    GROUPS,
    Cycle,
    LockstepModel,
    group_widths,
    skew_width,
)

SEED = 7321
WALK_POINT = ("Comparator self-test flip walked past bit 0 of a group, with the two trees "
              "tested in random order")

class Harness:
    """Drives one cycle at a time, keeps the checker two cycles behind by default."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        state_w = int(dut.STATE_W.value)
        self.build = BUILDS["large" if state_w == 1024 else "small"]
        self.widths = group_widths(self.build)
        self.skew_w = skew_width(self.build)
        self.window = self.build["WINDOW"]
        self.model = LockstepModel(self.widths)
        self.checked = 0
        self.plant = None

    def check_parameters(self):
        dut = self.dut
        names = {
            "state": "STATE_W", "rf_write": "RFW_W", "csr_write": "CSRW_W", "axi": "AXI_W",
            "tcm": "TCM_W", "irq": "IRQ_W", "cop": "COP_W", "read_addr": "RA_W",
        }
        for g, p in names.items():
            assert int(getattr(dut, p).value) == self.widths[g], f"{p} differs from the layout"
        assert int(dut.SKEW_W.value) == self.skew_w, "SKEW_W differs from the layout"
        assert int(dut.WINDOW.value) == self.window

    async def start(self):
        self.dut.i_rst_n.value = 0
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        await self.reset()

    def random_values(self):
        return {g: self.rng.getrandbits(w) for g, w in self.widths.items()}

    def next_cycle(self, **kw):
        """A cycle whose checker operands repeat the primary's of two cycles ago."""
        c = Cycle(**kw)
        if not c.pri:
            c.pri = self.random_values()
        if not c.chk:
            back = self.model.hist[-2] if len(self.model.hist) >= 2 else None
            c.chk = dict(back.pri) if back else self.random_values()
        if "pri_inputs" not in kw:
            c.pri_inputs = self.rng.getrandbits(self.skew_w)
        return c

    def _drive(self, c):
        dut = self.dut
        dut.i_rst_n.value = c.rst_n
        dut.i_split.value = c.split
        dut.i_rollback_valid.value = c.rb_valid
        dut.i_rollback_distance.value = c.rb_dist
        dut.i_pri_valid.value = c.pri_valid
        dut.i_chk_valid.value = c.chk_valid
        dut.i_pri_inputs.value = c.pri_inputs
        for g in GROUPS:
            getattr(dut, f"i_pri_{g}").value = c.pri[g]
            getattr(dut, f"i_chk_{g}").value = c.chk[g]
        dut.i_selftest_valid.value = c.st_valid
        dut.i_selftest_tree.value = c.st_tree
        dut.i_selftest_group.value = c.st_group

    async def cycle(self, c=None, **kw):
        c = c or self.next_cycle(**kw)
        await FallingEdge(self.dut.i_clk)
        self._drive(c)
        self.model.push(c)
        if self.plant:
            await Timer(1, unit="ns")
            self.plant()
        await Timer(1, unit="ns")
        want = self.model.expected()
        if want is None:
            return None
        seen = {k: int(getattr(self.dut, k).value) for k in want}
        bad = {k: (hex(seen[k]), hex(want[k])) for k in want if seen[k] != want[k]}
        assert not bad, f"cycle {len(self.model.hist) - 1}: (seen, expected) {bad}"
        self.checked += 1
        return seen

    async def reset(self, cycles=4, split=0):
        for _ in range(cycles):
            await self.cycle(rst_n=0, split=split, pri_valid=0, chk_valid=0)

    def mismatch(self, c, group, bit=None):
        """Flip one bit of the checker operand of a group."""
        w = self.widths[group]
        bit = self.rng.randrange(w) if bit is None else bit
        c.chk[group] ^= 1 << bit
        return c


async def setup(dut, seed=SEED):
    h = Harness(dut, seed)
    h.check_parameters()
    await h.start()
    dut._log.info("state %d bits, skew %d bits, window %d", h.widths["state"], h.skew_w, h.window)
    return h


@cocotb.test()
async def skew_line(dut):
    """The checker sees the primary inputs exactly two cycles later, zero after reset."""
    h = await setup(dut)
    seen = await h.cycle()
    assert seen["o_chk_inputs"] == 0
    values = []
    for i in range(40):
        c = h.next_cycle()
        values.append(c.pri_inputs)
        seen = await h.cycle(c)
        if i >= 2:
            assert seen["o_chk_inputs"] == values[i - 2]
    dut._log.info("skew line checked over %d cycles", len(values))


@cocotb.test()
async def group_report_timing(dut):
    """A state mismatch reports in t + 2, an output-group mismatch in t + 3."""
    h = await setup(dut)
    await h.reset()
    for _ in range(6):
        await h.cycle()
    for index, group in enumerate(GROUPS):
        for bit in (0, h.widths[group] - 1, None):
            # Primary cycle t, checker copy in t + 2
            t_cycle = h.next_cycle()
            await h.cycle(t_cycle)
            await h.cycle()
            c = h.mismatch(h.next_cycle(), group, bit)
            seen_t2 = await h.cycle(c)
            seen_t3 = await h.cycle()
            if group == "state":
                assert seen_t2["o_report_state"] == 1 and seen_t2["o_report_groups"] == 1
                assert seen_t3["o_report_output"] == 0
            else:
                assert seen_t2["o_report_state"] == 0
                assert seen_t3["o_report_output"] == 1
                assert seen_t3["o_report_groups"] == 1 << index
            for _ in range(3):
                seen = await h.cycle()
                assert seen["o_report_groups"] == 0
        dut._log.info("group %s reports in the right cycle", group)


@cocotb.test()
async def stalled_and_discarded(dut):
    """No compare on stalled or discarded cycles; the state group ignores discards."""
    h = await setup(dut)
    await h.reset()
    for _ in range(6):
        await h.cycle()

    # Primary stalled in t
    await h.cycle(pri_valid=0)
    await h.cycle()
    c = h.mismatch(h.mismatch(h.next_cycle(), "axi"), "state")
    seen = await h.cycle(c)
    assert seen["o_report_state"] == 0
    seen = await h.cycle()
    assert seen["o_report_output"] == 0

    # Checker stalled in t + 2
    await h.cycle()
    await h.cycle()
    c = h.mismatch(h.mismatch(h.next_cycle(chk_valid=0), "rf_write"), "state")
    seen = await h.cycle(c)
    assert seen["o_report_state"] == 0
    seen = await h.cycle()
    assert seen["o_report_output"] == 0
    dut._log.info("stalled cycles are not compared")

    # Broadcast in k = t + back: output groups of t are dropped when t >= k - C,
    # the state group of t is still compared
    for dist in range(1, h.window + 1):
        for back in range(0, 3):
            for _ in range(4):
                await h.cycle()
            for j in range(3):
                c = h.next_cycle(rb_valid=int(j == back), rb_dist=dist if j == back else 0)
                if j == 2:
                    h.mismatch(h.mismatch(c, "cop"), "state")
                seen = await h.cycle(c)
            assert seen["o_report_state"] == 1, (dist, back)
            seen = await h.cycle()
            assert seen["o_report_output"] == int(back == 2 and dist < 2), (dist, back)
    dut._log.info("discarded cycles are not compared")

    # State group compared in the first cycle after a restore
    await h.cycle(rb_valid=1, rb_dist=2)
    await h.cycle(chk_valid=0)
    await h.cycle(chk_valid=0)
    c = h.mismatch(h.next_cycle(), "state")
    seen = await h.cycle(c)
    assert seen["o_report_state"] == 1
    # and on a discarded cycle when the checker runs
    await h.cycle()
    await h.cycle()
    c = h.mismatch(h.next_cycle(rb_valid=1, rb_dist=3), "state")
    seen = await h.cycle(c)
    assert seen["o_report_state"] == 1
    dut._log.info("state group kept for restored and discarded cycles")


@cocotb.test()
async def selftest_one_tree(dut):
    """The self-test flips one tree only, and the other still reports traffic."""
    h = await setup(dut)
    await h.reset()
    for _ in range(6):
        await h.cycle()
    for tree in (0, 1):
        for index, group in enumerate(GROUPS):
            other = GROUPS[(index + 3) % len(GROUPS)]
            # Clean traffic: the flip is seen by the flipped tree and not reported
            c = h.next_cycle(st_valid=1, st_tree=tree, st_group=index)
            seen = await h.cycle(c)
            assert seen["o_report_state"] == 0
            seen = await h.cycle()
            assert seen["o_selftest_done"] == 1 and seen["o_selftest_pass"] == 1
            assert seen["o_report_groups"] == 0 and seen["o_tree_fault"] == 0

            # Real mismatch in another group during the self-test is still reported
            c = h.mismatch(h.next_cycle(st_valid=1, st_tree=tree, st_group=index), other)
            seen_now = await h.cycle(c)
            seen = await h.cycle()
            assert seen["o_selftest_pass"] == 1 and seen["o_tree_fault"] == 0
            other_index = GROUPS.index(other)
            if other == "state":
                assert seen_now["o_report_state"] == 1
            else:
                assert seen["o_report_groups"] == 1 << other_index
        dut._log.info("self-test on tree %d passes and leaves traffic reported", tree)


# Verilator cannot force a port of an inlined submodule through VPI, so this
# test runs on the event-driven simulator only.
@cocotb.test(skip=cocotb.SIM_NAME.lower().startswith("verilator"))
async def tree_fault(dut):
    """A forced operand fault in one tree raises the tree fault."""
    h = await setup(dut)
    await h.reset()
    for _ in range(4):
        await h.cycle()
    tree = dut.g_tree[1].u_cmp_tree
    for group in GROUPS:
        # Force the operand of one tree for a cycle
        operand = getattr(tree, f"i_pri_{group}")
        c = h.next_cycle()
        await FallingEdge(dut.i_clk)
        h._drive(c)
        h.model.push(c)
        operand.value = Force(h.model.hist[-3].pri[group] ^ 1)
        c = h.next_cycle()
        await FallingEdge(dut.i_clk)
        operand.value = Release()
        h._drive(c)
        h.model.push(c)
        await Timer(1, unit="ns")
        assert int(dut.o_tree_fault.value) == 1, group
        seen = await h.cycle()
        assert seen["o_tree_fault"] == 0
    dut._log.info("tree fault raised for every group")
    for _ in range(4):
        await h.cycle()


def sweep_order():
    """Comparator self-tests in the scheduler's order: groups of tree 0, then of tree 1."""
    while True:
        for tree in (0, 1):
            for index in range(len(GROUPS)):
                yield tree, index


async def sweep_until_fail(h, limit):
    """Run self-tests on clean traffic until one fails; return its count and test."""
    order = sweep_order()
    last = None
    for count in range(1, limit + 2):
        tree, index = next(order)
        seen = await h.cycle(h.next_cycle(st_valid=1, st_tree=tree, st_group=index))
        assert seen["o_report_groups"] == 0 and seen["o_tree_fault"] == 0
        if last is not None and seen["o_selftest_pass"] == 0:
            return count - 1, last
        last = (tree, index)
        if count % 4096 == 0:
            h.dut._log.info("%d of %d self-tests passed", count, limit)
    return None, None


async def stuck_leaf_found(dut, tree, group, bit, leaves):
    """Hold one XOR leaf of one tree at 0 and sweep until a self-test fails."""
    h = await setup(dut, SEED + 2)
    await h.reset()
    for _ in range(6):
        await h.cycle()
    sweep = 2 * len(GROUPS) * max(h.widths.values())
    dut._log.info("leaf %s bit %d of tree %d held at 0, sweep of %d self-tests", group, bit, tree,
                  sweep)

    # Force the whole leaf vector every cycle from the tree's own operands, with
    # the one leaf cleared, because the simulator does not force a single bit of
    # a vector
    operands = dut.g_tree[tree].u_cmp_tree
    pri = getattr(operands, f"i_pri_{group}")
    chk = getattr(operands, f"i_chk_{group}")

    def plant():
        leaves.value = Force((int(pri.value) ^ int(chk.value)) & ~(1 << bit))

    checker = dut.g_tree[tree].u_cmp_tree.plain_check_on
    checker.value = Force(0)
    h.model.stuck[(tree, group, bit)] = 0
    h.plant = plant
    try:
        count, failed = await sweep_until_fail(h, sweep)
    finally:
        h.plant = None
        leaves.value = Release()
        checker.value = Release()
        h.model.stuck.clear()
    assert count is not None, f"stuck leaf not found in {sweep} self-tests"
    assert failed == (tree, GROUPS.index(group)), failed
    dut._log.info("stuck leaf reported by self-test %d of the sweep", count)
    for _ in range(4):
        await h.cycle()
    return count


# Verilator cannot force a net of an inlined submodule through VPI, so the
# stuck-leaf tests run on the event-driven simulator only.
@cocotb.test(skip=cocotb.SIM_NAME.lower().startswith("verilator"))
async def stuck_state_leaf(dut):
    """A stuck-at-0 XOR leaf deep in the state tree is reported within one sweep."""
    state_w = int(dut.STATE_W.value)
    bit = 700 if state_w > 700 else state_w - 37
    leaves = dut.g_tree[0].u_cmp_tree.g_state_level[0].node
    count = await stuck_leaf_found(dut, 0, "state", bit, leaves)
    assert count == 2 * len(GROUPS) * bit + 1, count


@cocotb.test(skip=cocotb.SIM_NAME.lower().startswith("verilator"))
async def stuck_output_leaf(dut):
    """A stuck-at-0 XOR leaf of an output group is reported within one sweep."""
    bit = 150
    leaves = dut.g_tree[1].u_cmp_tree.axi_diff
    count = await stuck_leaf_found(dut, 1, "axi", bit, leaves)
    assert count == 2 * len(GROUPS) * bit + len(GROUPS) + GROUPS.index("axi") + 1, count


@cocotb.test()
async def selftest_walk_order(dut):
    """Tests in any order move a group's bit only after both trees tested it."""
    h = await setup(dut, SEED + 3)
    await h.reset()
    for _ in range(6):
        await h.cycle()
    rng = h.rng
    for _ in range(1500):
        kw = {}
        if rng.random() < 0.6:
            kw.update(st_valid=1, st_tree=rng.randint(0, 1), st_group=rng.choice((0, 4, 5, 7)))
        await h.cycle(h.next_cycle(**kw))
    walked = {g: h.model.walk_bit[g] for g in ("state", "tcm", "irq", "read_addr")}
    dut._log.info("bits reached after random-order tests: %s", walked)
    assert walked["state"] > 20 and walked["irq"] == 0
    dut._log.info("cover: %s: reached", WALK_POINT)


@cocotb.test()
async def random_traffic(dut):
    """Seeded random traffic, mismatches, stalls, broadcasts, self-tests and resets."""
    h = await setup(dut, SEED + 1)
    rng = h.rng
    hold = 0
    reports = 0
    for _ in range(3000):
        if rng.random() < 0.005:
            await h.reset(rng.randint(1, 3))
            hold = 2
            continue
        kw = {}
        if hold:
            kw["chk_valid"] = 0
            hold -= 1
        elif rng.random() < 0.03:
            kw["chk_valid"] = 0
        if rng.random() < 0.03:
            kw["pri_valid"] = 0
        if rng.random() < 0.04:
            kw["rb_valid"] = 1
            kw["rb_dist"] = rng.randint(1, h.window)
        if rng.random() < 0.05:
            kw.update(st_valid=1, st_tree=rng.randint(0, 1), st_group=rng.randrange(len(GROUPS)))
        c = h.next_cycle(**kw)
        if rng.random() < 0.1:
            h.mismatch(c, rng.choice(GROUPS))
        seen = await h.cycle(c)
        if kw.get("rb_valid"):
            hold = 2
        if seen:
            reports += int(seen["o_report_state"] or seen["o_report_output"])
    dut._log.info("%d cycles checked, %d reporting", h.checked, reports)
    assert reports > 100


@cocotb.test()
async def split_mode_quiet(dut):
    """In split mode the skew line stays clear and no mismatch, tree fault or
    disagreement is reported, while lockstep after the next reset reports again."""
    h = await setup(dut)
    await h.reset(split=1)
    reports = 0
    for i in range(200):
        c = h.next_cycle(split=1, chk=h.random_values())
        if h.rng.random() < 0.2:
            c.st_valid = 1
            c.st_tree = h.rng.getrandbits(1)
            c.st_group = h.rng.randrange(len(GROUPS))
        seen = await h.cycle(c)
        if seen is not None:
            reports += seen["o_report_state"] + seen["o_report_output"] + seen["o_tree_fault"]
            assert seen["o_chk_inputs"] == 0, f"cycle {i}: skew line not clear in split mode"
    assert reports == 0, f"{reports} comparator reports in split mode"
    dut._log.info("split mode: 200 cycles of unrelated channels, no report")

    # Back in lockstep, a mismatch reports as before
    await h.reset(split=0)
    for _ in range(4):
        await h.cycle()
    c = h.mismatch(h.next_cycle(), "state")
    seen = await h.cycle(c)
    assert seen["o_report_state"] == 1, "no state report in lockstep after split mode"
    dut._log.info("lockstep after split: checked %d cycles against the model", h.checked)
