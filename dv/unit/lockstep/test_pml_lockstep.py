"""Unit tests of the skew line and the comparator voter against its cycle model."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, Timer

from lockstep_model import (
    BUILDS,
    CHAN_CHK,
    CHAN_NONE,
    CHAN_PRI,
    CHAN_THIRD,
    CHECK,
    GROUPS,
    LEAD,
    MID,
    OUTPUT_GROUPS,
    Cycle,
    LockstepModel,
    Roles,
    group_parity,
    group_widths,
    skew_fields,
    skew_parity_mask,
    skew_width,
    voting_roles,
)

SEED = 7321
WALK_POINT = ("Comparator self-test flip walked past bit 0 of a group, with the two trees "
              "tested in random order")
ON_VERILATOR = cocotb.SIM_NAME.lower().startswith("verilator")
SMALL = os.environ.get("PML_BUILD") == "small"
ROLE_NAMES = {LEAD: "lead", MID: "mid", CHECK: "check"}

# Flops and nets that a test plants flips in, by the model's deposit key
STAGES = {
    "skew_d1": "skew_d1_r",
    "skew_d2": "skew_d2_r",
    "skew_d1_parity": "skew_d1_parity_r",
    "skew_d2_parity": "skew_d2_parity_r",
    "lead_parity_d1": "lead_parity_d1_r",
    "lead_parity_d2": "lead_parity_d2_r",
    "mid_parity_d1": "mid_parity_d1_r",
}
OPERAND_STAGES = {
    "lead_d1": ("lead_state_d1_r", "lead_outputs_d1_r"),
    "lead_d2": ("lead_state_d2_r", "lead_outputs_d2_r"),
    "mid_d1": ("mid_state_d1_r", "mid_outputs_d1_r"),
}


class Harness:
    """Drives one cycle at a time, each channel trailing the lead by its skew."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.channels = int(dut.CHANNELS.value)
        state_w = int(dut.STATE_W.value)
        self.build = BUILDS["large" if state_w == 1024 else "small"]
        self.widths = group_widths(self.build)
        self.skew_w = skew_width(self.build)
        self.window = self.build["WINDOW"]
        self.model = LockstepModel(self.widths, self.channels, skew_parity_mask(self.build))
        self.roles = Roles()
        self.checked = 0
        self.plant = None
        self.forced = []
        self.stream = []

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
        assert self.channels == self.build["CHANNELS"]

    async def start(self):
        self.dut.i_rst_n.value = 0
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        await self.reset()

    def random_values(self):
        return {g: self.rng.getrandbits(w) for g, w in self.widths.items()}

    def channel(self, c, role):
        """Physical index of the channel in a role in cycle c."""
        code = c.roles.code(role)
        assert code != CHAN_NONE, f"no {ROLE_NAMES[role]} channel"
        return code - 1

    def next_cycle(self, **kw):
        """A cycle in which each channel with a role repeats the lead's operands of
        its skew earlier."""
        roles = kw.pop("roles", self.roles)
        wanted = {role: kw.pop(f"{ROLE_NAMES[role]}_valid", 1) for role in (LEAD, MID, CHECK)}
        c = Cycle(roles=roles, **kw)
        c.program = self.random_values()
        hist = self.stream
        self.stream.append(c)
        if not c.ch:
            for i in range(self.channels):
                skew = roles.skew(i + 1)
                if skew == 0:
                    c.ch.append(dict(c.program))
                elif skew is not None and len(hist) > skew:
                    c.ch.append(dict(hist[-1 - skew].program))
                else:
                    c.ch.append(self.random_values())
        if not c.valid:
            c.valid = [1] * self.channels
            for role, on in wanted.items():
                code = roles.code(role)
                if code != CHAN_NONE and code <= self.channels and not on:
                    c.valid[code - 1] = 0
        if not c.parity:
            c.parity = [group_parity(values) for values in c.ch]
        if "inputs" not in kw:
            c.inputs = self.rng.getrandbits(self.skew_w)
        return c

    def _drive(self, c):
        dut = self.dut
        dut.i_rst_n.value = c.rst_n
        dut.i_roles.value = c.roles.pack(self.channels)
        dut.i_rollback_valid.value = c.rb_valid
        dut.i_rollback_distance.value = c.rb_dist
        dut.i_valid.value = sum(v << i for i, v in enumerate(c.valid))
        dut.i_lead_inputs.value = c.inputs
        for g in GROUPS:
            width = self.widths[g]
            getattr(dut, f"i_{g}").value = sum(c.ch[i][g] << (i * width)
                                               for i in range(self.channels))
        dut.i_parity.value = sum(p << (8 * i) for i, p in enumerate(c.parity))
        dut.i_selftest_valid.value = c.st_valid
        dut.i_selftest_tree.value = c.st_tree
        dut.i_selftest_group.value = c.st_group

    def pack_outputs(self, values):
        """Output groups packed from the top, register writes highest."""
        packed = 0
        for g in OUTPUT_GROUPS:
            packed = (packed << self.widths[g]) | values.get(g, 0)
        return packed

    def _plant(self, c):
        dut = self.dut
        for key, mask in c.deposit.items():
            if key in STAGES:
                handle = getattr(dut, STAGES[key])
                handle.value = int(handle.value) ^ mask
            else:
                state_name, outputs_name = OPERAND_STAGES[key]
                if mask.get("state"):
                    handle = getattr(dut, state_name)
                    handle.value = int(handle.value) ^ mask["state"]
                outputs = self.pack_outputs(mask)
                if outputs:
                    handle = getattr(dut, outputs_name)
                    handle.value = int(handle.value) ^ outputs
        for name, masks in c.force.items():
            role = {"lead": LEAD, "mid": MID, "check": CHECK}[name]
            values = flipped_select(c, role, self.channels)
            operand = {g: values[g] ^ masks.get(g, 0) for g in GROUPS}
            outputs_w = sum(self.widths[g] for g in OUTPUT_GROUPS)
            handle = getattr(dut, f"{name}_select")
            handle.value = Force((operand["state"] << outputs_w) | self.pack_outputs(operand))
            self.forced.append(handle)

    def read(self, names):
        return {k: int(getattr(self.dut, k).value) for k in names}

    async def cycle(self, c=None, check=True, **kw):
        c = c or self.next_cycle(**kw)
        await FallingEdge(self.dut.i_clk)
        for handle in self.forced:
            handle.value = Release()
        self.forced = []
        self._drive(c)
        self._plant(c)
        self.model.push(c)
        if self.plant:
            await Timer(1, unit="ns")
            self.plant()
        await Timer(1, unit="ns")
        want = self.model.expected()
        if want is None:
            return None
        seen = self.read(want)
        if check:
            bad = {k: (hex(seen[k]), hex(want[k])) for k in want if seen[k] != want[k]}
            assert not bad, f"cycle {len(self.model.hist) - 1}: (seen, expected) {bad}"
            self.checked += 1
        return seen

    async def reset(self, cycles=4, roles=None):
        if roles is not None:
            self.roles = roles
        for _ in range(cycles):
            await self.cycle(rst_n=0, valid=[0] * self.channels)

    def mismatch(self, c, group, bit=None, role=CHECK):
        """Flip one bit of one role's operand of a group, with its parity."""
        w = self.widths[group]
        bit = self.rng.randrange(w) if bit is None else bit
        index = self.channel(c, role)
        c.ch[index][group] ^= 1 << bit
        c.parity[index] = group_parity(c.ch[index])
        return c

    async def run(self, count):
        for _ in range(count):
            await self.cycle()


def flipped_select(c, role, channels):
    """Operand at a role select's output before a force."""
    code = c.roles.code(role)
    if code == CHAN_NONE or code > channels:
        return {g: 0 for g in GROUPS}
    return c.ch[code - 1]


async def setup(dut, seed=SEED, roles=None):
    h = Harness(dut, seed)
    h.check_parameters()
    if roles is not None:
        h.roles = roles
    await h.start()
    dut._log.info("%d channels, state %d bits, skew %d bits, window %d", h.channels,
                  h.widths["state"], h.skew_w, h.window)
    return h


def lockstep_pairs(channels):
    """Every lockstep of two channels of the build, each way round."""
    codes = range(1, channels + 1)
    return [Roles(lead=a, mid=CHAN_NONE, check=b) for a in codes for b in codes if a != b]


def fence(roles, role):
    """Roles after a degradation fences the channel in the given role."""
    if role == LEAD:
        return Roles(lead=roles.mid, mid=CHAN_NONE, check=roles.check)
    if role == CHECK:
        return Roles(lead=roles.lead, mid=CHAN_NONE, check=roles.mid)
    return Roles(lead=roles.lead, mid=CHAN_NONE, check=roles.check)


@cocotb.test()
async def skew_line(dut):
    """Tap 1 and tap 2 carry the lead's inputs one and two cycles later, zero after reset."""
    h = await setup(dut)
    seen = await h.cycle()
    assert seen["o_tap1"] == 0 and seen["o_tap2"] == 0
    values = []
    for i in range(40):
        c = h.next_cycle()
        values.append(c.inputs)
        seen = await h.cycle(c)
        if i >= 1:
            assert seen["o_tap1"] == values[i - 1]
        if i >= 2:
            assert seen["o_tap2"] == values[i - 2]
    dut._log.info("skew line checked over %d cycles", len(values))


@cocotb.test()
async def group_report_timing(dut):
    """A state mismatch reports in t + 2, an output-group mismatch in t + 3."""
    h = await setup(dut)
    await h.reset()
    await h.run(6)
    for index, group in enumerate(GROUPS):
        for bit in (0, h.widths[group] - 1, None):
            # Lead cycle t, check channel copy in t + 2
            await h.run(2)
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
                assert seen["o_odd_channel"] == CHAN_NONE
        dut._log.info("group %s reports in the right cycle", group)


@cocotb.test()
async def stalled_and_discarded(dut):
    """No compare on stalled or discarded cycles; the state group ignores discards."""
    h = await setup(dut)
    await h.reset()
    await h.run(6)

    # Lead stalled in t
    await h.cycle(lead_valid=0)
    await h.cycle()
    c = h.mismatch(h.mismatch(h.next_cycle(), "axi"), "state")
    seen = await h.cycle(c)
    assert seen["o_report_state"] == 0
    seen = await h.cycle()
    assert seen["o_report_output"] == 0

    # Check channel stalled in t + 2
    await h.run(2)
    c = h.mismatch(h.mismatch(h.next_cycle(check_valid=0), "rf_write"), "state")
    seen = await h.cycle(c)
    assert seen["o_report_state"] == 0
    seen = await h.cycle()
    assert seen["o_report_output"] == 0
    dut._log.info("stalled cycles are not compared")

    # Broadcast in k = t + back: output groups of t are dropped when t >= k - C,
    # the state group of t is still compared
    for dist in range(1, h.window + 1):
        for back in range(0, 3):
            await h.run(4)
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
    await h.cycle(check_valid=0)
    await h.cycle(check_valid=0)
    c = h.mismatch(h.next_cycle(), "state")
    seen = await h.cycle(c)
    assert seen["o_report_state"] == 1
    # and on a discarded cycle when the check channel runs
    await h.run(2)
    c = h.mismatch(h.next_cycle(rb_valid=1, rb_dist=3), "state")
    seen = await h.cycle(c)
    assert seen["o_report_state"] == 1
    dut._log.info("state group kept for restored and discarded cycles")


@cocotb.test()
async def selftest_one_tree(dut):
    """The self-test flips one tree only, and the other still reports traffic."""
    h = await setup(dut)
    await h.reset()
    await h.run(6)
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


async def force_tree(h, tree, group):
    """Force one tree's first operand of a group to differ for one cycle, and
    return the outputs of that cycle and the next two."""
    dut = h.dut
    operand = getattr(dut.g_tree[tree].u_cmp_tree, f"i_first_{group}")
    c = h.next_cycle()
    await FallingEdge(dut.i_clk)
    h._drive(c)
    h.model.push(c)
    operand.value = Force(int(operand.value) ^ 1)
    await Timer(1, unit="ns")
    names = ["o_report_state", "o_report_groups", "o_tree_fault", "o_odd_valid",
             "o_odd_channel"]
    seen = [h.read(names)]
    c = h.next_cycle()
    await FallingEdge(dut.i_clk)
    operand.value = Release()
    h._drive(c)
    h.model.push(c)
    await Timer(1, unit="ns")
    seen.append(h.read(names))
    seen.append(await h.cycle(check=False))
    return seen


# Verilator cannot force a port of an inlined submodule through VPI, so this
# test runs on the event-driven simulator only.
@cocotb.test(skip=ON_VERILATOR)
async def tree_fault(dut):
    """A forced operand fault in one tree raises the tree fault."""
    h = await setup(dut)
    await h.reset()
    await h.run(4)
    for group in GROUPS:
        seen = await force_tree(h, 1, group)
        assert seen[1]["o_tree_fault"] == 1, group
        assert seen[2]["o_tree_fault"] == 0, group
    dut._log.info("tree fault raised for every group")
    await h.run(4)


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
    await h.run(6)
    sweep = 2 * len(GROUPS) * max(h.widths.values())
    dut._log.info("leaf %s bit %d of tree %d held at 0, sweep of %d self-tests", group, bit, tree,
                  sweep)

    # Force the whole leaf vector every cycle from the tree's own operands, with
    # the one leaf cleared, because the simulator does not force a single bit of
    # a vector
    operands = dut.g_tree[tree].u_cmp_tree
    first = getattr(operands, f"i_first_{group}")
    second = getattr(operands, f"i_second_{group}")

    def plant():
        leaves.value = Force((int(first.value) ^ int(second.value)) & ~(1 << bit))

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
    await h.run(4)
    return count


# Verilator cannot force a net of an inlined submodule through VPI, so the
# stuck-leaf tests run on the event-driven simulator only.
@cocotb.test(skip=ON_VERILATOR)
async def stuck_state_leaf(dut):
    """A stuck-at-0 XOR leaf deep in the state tree is reported within one sweep."""
    state_w = int(dut.STATE_W.value)
    bit = 700 if state_w > 700 else state_w - 37
    leaves = dut.g_tree[0].u_cmp_tree.g_state_level[0].node
    count = await stuck_leaf_found(dut, 0, "state", bit, leaves)
    assert count == 2 * len(GROUPS) * bit + 1, count


@cocotb.test(skip=ON_VERILATOR)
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
    await h.run(6)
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
            kw["check_valid"] = 0
            hold -= 1
        elif rng.random() < 0.03:
            kw["check_valid"] = 0
        if rng.random() < 0.03:
            kw["lead_valid"] = 0
        if rng.random() < 0.04:
            kw["rb_valid"] = 1
            kw["rb_dist"] = rng.randint(1, h.window)
        if rng.random() < 0.05:
            kw.update(st_valid=1, st_tree=rng.randint(0, 1), st_group=rng.randrange(len(GROUPS)))
        c = h.next_cycle(**kw)
        if rng.random() < 0.1:
            h.mismatch(c, rng.choice(GROUPS), role=rng.choice((LEAD, CHECK)))
        if rng.random() < 0.02:
            c.parity[rng.randrange(h.channels)] ^= 1 << rng.randrange(8)
        seen = await h.cycle(c)
        if kw.get("rb_valid"):
            hold = 2
        if seen:
            reports += int(seen["o_report_state"] or seen["o_report_output"])
    dut._log.info("%d cycles checked, %d reporting", h.checked, reports)
    assert reports > 100


@cocotb.test()
async def lockstep_roles(dut):
    """Every lockstep pair of the build compares the lead with the check channel,
    names no odd channel and checks no parity."""
    h = await setup(dut, SEED + 4)
    for roles in lockstep_pairs(h.channels):
        await h.reset(roles=roles)
        await h.run(4)
        for group in GROUPS:
            for role in (LEAD, CHECK):
                skew = 0 if role == LEAD else 2
                cycles = [h.next_cycle() for _ in range(5)]
                h.mismatch(cycles[skew], group, role=role)
                # Parity flips change nothing in lockstep
                cycles[1].parity[h.channel(cycles[1], CHECK)] ^= 1 << GROUPS.index(group)
                cycles[1].deposit = {"skew_d1_parity": 1,
                                     "lead_parity_d2": 1 << GROUPS.index(group)}
                seen = [await h.cycle(c) for c in cycles]
                report = seen[2] if group == "state" else seen[3]
                assert report["o_report_groups"] == 1 << GROUPS.index(group), (roles, group)
                assert all(s["o_odd_channel"] == CHAN_NONE for s in seen)
                assert all(s["o_parity_tap1"] == 0 and s["o_parity_tap2"] == 0
                           and s["o_parity_groups"] == 0 for s in seen)
        dut._log.info("lockstep of lead %d and check %d reports every group", roles.lead,
                      roles.check)


@cocotb.test()
async def split_mode_quiet(dut):
    """In split mode the skew line stays clear and no mismatch, tree fault or
    disagreement is reported, while lockstep after the next reset reports again."""
    h = await setup(dut)
    for lead in range(1, h.channels + 1):
        await h.reset(roles=Roles(lead=lead, mid=CHAN_NONE, check=CHAN_NONE))
        reports = 0
        for i in range(200):
            c = h.next_cycle()
            if h.rng.random() < 0.2:
                c.st_valid = 1
                c.st_tree = h.rng.getrandbits(1)
                c.st_group = h.rng.randrange(len(GROUPS))
            seen = await h.cycle(c)
            if seen is not None:
                reports += seen["o_report_state"] + seen["o_report_output"] + seen["o_tree_fault"]
                assert seen["o_tap1"] == 0 and seen["o_tap2"] == 0, \
                    f"cycle {i}: skew line not clear in split mode"
        assert reports == 0, f"{reports} comparator reports in split mode"
        dut._log.info("split mode of channel %d: 200 cycles of unrelated channels, no report",
                      lead)

    # Back in lockstep, a mismatch reports as before
    await h.reset(roles=Roles())
    await h.run(4)
    c = h.mismatch(h.next_cycle(), "state")
    seen = await h.cycle(c)
    assert seen["o_report_state"] == 1, "no state report in lockstep after split mode"
    dut._log.info("lockstep after split: checked %d cycles against the model", h.checked)


# Voting mode, Large build only

async def mismatch_in_role(h, role, group, bit=None, stalls=None):
    """Run the lead's cycle t with one role's copy of a group flipped, and return
    the outputs of cycles t to t + 4."""
    skew = {LEAD: 0, MID: 1, CHECK: 2}[role]
    cycles = [h.next_cycle(**(stalls or {}).get(i, {})) for i in range(5)]
    h.mismatch(cycles[skew], group, bit, role=role)
    return [await h.cycle(c) for c in cycles]


@cocotb.test(skip=SMALL)
async def voting_pair_compare(dut):
    """In voting mode every pair is compared, the channel that differs from the two
    others is named a cycle after the report, and a stalled channel leaves one pair."""
    h = await setup(dut, SEED + 5)
    for lead in (CHAN_PRI, CHAN_CHK, CHAN_THIRD):
        await h.reset(roles=voting_roles(lead))
        await h.run(4)
        for role in (LEAD, MID, CHECK):
            code = h.roles.code(role)
            for group in GROUPS:
                seen = await mismatch_in_role(h, role, group)
                report = 2 if group == "state" else 3
                assert seen[report]["o_report_groups"] == 1 << GROUPS.index(group)
                assert seen[report + 1]["o_odd_valid"] == 1
                assert seen[report + 1]["o_odd_channel"] == code, (lead, role, group)
                assert seen[report]["o_tree_fault"] == 0 and seen[report + 1]["o_tree_fault"] == 0
                await h.run(2)
        dut._log.info("lead %d: each role's mismatch is named in every group", lead)

        # One channel stalled leaves a single pair, which names no channel
        for stalled, role in ((MID, CHECK), (CHECK, MID), (MID, LEAD)):
            skew = {MID: 1, CHECK: 2}[stalled]
            stalls = {skew: {f"{ROLE_NAMES[stalled]}_valid": 0}}
            for group in ("state", "axi"):
                seen = await mismatch_in_role(h, role, group, stalls=stalls)
                report = 2 if group == "state" else 3
                assert seen[report]["o_report_groups"] == 1 << GROUPS.index(group)
                assert seen[report + 1]["o_odd_channel"] == CHAN_NONE
                await h.run(2)
        dut._log.info("lead %d: a stalled channel leaves one pair and no odd channel", lead)



@cocotb.test(skip=SMALL)
async def voting_lead_one_partner(dut):
    """With the mid or the check channel stalled, the lead still takes part in
    the other pair: its mismatch reports and names no channel, and its operand
    parity is checked in that pair."""
    h = await setup(dut, SEED + 12)
    for lead in (CHAN_PRI, CHAN_CHK, CHAN_THIRD):
        await h.reset(roles=voting_roles(lead))
        await h.run(4)
        for stalled in (MID, CHECK):
            skew = {MID: 1, CHECK: 2}[stalled]
            stalls = {skew: {f"{ROLE_NAMES[stalled]}_valid": 0}}

            # Lead's state differs from the one partner that runs
            seen = await mismatch_in_role(h, LEAD, "state", stalls=stalls)
            assert seen[2]["o_report_state"] == 1, (lead, stalled)
            assert seen[2]["o_parity_state"] == 0, (lead, stalled)
            assert seen[3]["o_odd_valid"] == 1 and seen[3]["o_odd_channel"] == CHAN_NONE, (lead, stalled)
            await h.run(2)

            # Lead's parity of one group flipped, seen at its operand
            for group in ("state", "csr_write"):
                index = GROUPS.index(group)
                cycles = [h.next_cycle(**stalls.get(i, {})) for i in range(5)]
                cycles[0].parity[h.channel(cycles[0], LEAD)] ^= 1 << index
                seen = [await h.cycle(c) for c in cycles]
                report = 2 if group == "state" else 3
                groups = seen[report]["o_parity_groups"] >> (8 * LEAD) & 0xFF
                assert groups == 1 << index, (lead, stalled, group, seen[report])
                assert seen[report]["o_report_groups"] == 0, (lead, stalled, group)
                await h.run(2)
            dut._log.info("lead %d with the %s channel stalled: mismatch reported, parity checked", lead,
                          ROLE_NAMES[stalled])


@cocotb.test(skip=SMALL)
async def voting_odd_table(dut):
    """The groups of one report cycle name one channel only when they agree."""
    h = await setup(dut, SEED + 6, roles=voting_roles(CHAN_PRI))
    await h.run(4)
    skews = {LEAD: 0, MID: 1, CHECK: 2}
    cases = 0
    for first in (LEAD, MID, CHECK):
        for second in (LEAD, MID, CHECK):
            # Outputs of the lead's cycle t and the state of t + 1 report in t + 3
            cycles = [h.next_cycle() for _ in range(6)]
            h.mismatch(cycles[skews[first]], "rf_write", role=first)
            h.mismatch(cycles[skews[second] + 1], "state", role=second)
            seen = [await h.cycle(c) for c in cycles]
            assert seen[3]["o_report_groups"] == 0b11
            want = h.roles.code(first) if first == second else CHAN_NONE
            assert seen[4]["o_odd_channel"] == want, (first, second)
            cases += 1
            await h.run(2)

    # All three differ in one group
    cycles = [h.next_cycle() for _ in range(5)]
    h.mismatch(cycles[0], "tcm", 0, role=LEAD)
    h.mismatch(cycles[1], "tcm", 1, role=MID)
    seen = [await h.cycle(c) for c in cycles]
    assert seen[3]["o_report_groups"] == 1 << GROUPS.index("tcm")
    assert seen[4]["o_odd_valid"] == 1 and seen[4]["o_odd_channel"] == CHAN_NONE
    await h.run(2)

    # Two channels differ alike, so the third is named
    for group in ("state", "cop"):
        cycles = [h.next_cycle() for _ in range(5)]
        h.mismatch(cycles[0], group, 5, role=LEAD)
        h.mismatch(cycles[1], group, 5, role=MID)
        seen = [await h.cycle(c) for c in cycles]
        report = 2 if group == "state" else 3
        assert seen[report + 1]["o_odd_channel"] == h.roles.code(CHECK)
        await h.run(2)
    dut._log.info("odd channel table checked in %d pairings and the two special rows", cases)


@cocotb.test(skip=SMALL or ON_VERILATOR)
async def voting_latent_pair(dut):
    """One pair that differs alone is a latent fault, reported, naming no channel."""
    h = await setup(dut, SEED + 7, roles=voting_roles(CHAN_CHK))
    await h.run(4)
    for tree in (0, 1, 2):
        for group in ("state", "csr_write", "irq"):
            seen = await force_tree(h, tree, group)
            bit = 1 << GROUPS.index(group)
            if group == "state":
                assert seen[0]["o_report_groups"] == bit, (tree, group, seen)
                assert seen[1]["o_odd_valid"] == 1 and seen[1]["o_odd_channel"] == CHAN_NONE
            else:
                assert seen[1]["o_report_groups"] == bit, (tree, group, seen)
                assert seen[2]["o_odd_valid"] == 1 and seen[2]["o_odd_channel"] == CHAN_NONE
            assert seen[1]["o_tree_fault"] == 1 and seen[2]["o_tree_fault"] == 0, (tree, group)
            await h.run(3)
        dut._log.info("tree %d differing alone is a latent fault", tree)


def parity_bit_of(h, field):
    low, width = skew_fields(h.build)[field]
    return 1 << (low + h.rng.randrange(width))


# Check point, what is planted, the cycle offsets of the report and the output
PARITY_POINTS = [
    ("tap 1", "skew_d1", "tcm_code", [(1, "o_parity_tap1"), (2, "o_parity_tap2")]),
    ("tap 1 parity", "skew_d1_parity", None, [(1, "o_parity_tap1"), (2, "o_parity_tap2")]),
    ("tap 2", "skew_d2", "awready", [(1, "o_parity_tap2")]),
    ("tap 2 parity", "skew_d2_parity", None, [(1, "o_parity_tap2")]),
]


@cocotb.test(skip=SMALL)
async def voting_parity_points(dut):
    """A flip at each check point reports in its own cycle, and the comparator
    report of the same cycle names no channel."""
    h = await setup(dut, SEED + 8, roles=voting_roles(CHAN_THIRD))
    await h.run(4)

    # Skew-line taps
    for name, key, field, reports in PARITY_POINTS:
        c = h.next_cycle()
        c.deposit = {key: parity_bit_of(h, field) if field else 1}
        seen = [await h.cycle(c)] + [await h.cycle() for _ in range(3)]
        for offset, port in reports:
            assert seen[offset][port] == 1, (name, offset, port)
        flagged = sum(s["o_parity_tap1"] + s["o_parity_tap2"] for s in seen)
        assert flagged == len(reports), name
        await h.run(2)
    c = h.next_cycle()
    c.deposit = {"skew_d1": parity_bit_of(h, "r_word")}
    seen = [await h.cycle(c)] + [await h.cycle() for _ in range(3)]
    assert all(s["o_parity_tap1"] == 0 and s["o_parity_tap2"] == 0 for s in seen)
    dut._log.info("skew-line taps report in w + 1, and a codeword flip is left to its channel")

    # Operand stages: the compare of the planted stage's consumer
    stages = [("lead_d1", LEAD, 1), ("lead_d2", LEAD, 0), ("mid_d1", MID, 0)]
    for key, operand, delay in stages:
        for group in ("state", "rf_write", "read_addr"):
            index = GROUPS.index(group)
            bit = 1 << h.rng.randrange(h.widths[group])
            for planted in (key, key.replace("_d", "_parity_d")):
                c = h.next_cycle()
                c.deposit = {planted: {group: bit} if planted == key else 1 << index}
                seen = [await h.cycle(c)] + [await h.cycle() for _ in range(4)]
                report = delay + (0 if group == "state" else 1)
                groups = seen[report]["o_parity_groups"] >> (8 * operand) & 0xFF
                assert groups == 1 << index, (planted, group, seen[report])
                if planted == key:
                    assert seen[report]["o_report_groups"] == 1 << index
                assert seen[report + 1]["o_odd_channel"] == CHAN_NONE
                await h.run(2)
        dut._log.info("%s stage flips report at the %s operand", key, ROLE_NAMES[operand])

    # A channel's group parity, seen at the operand of its role
    for role, delay in ((LEAD, 2), (MID, 1), (CHECK, 0)):
        for group in ("state", "axi"):
            index = GROUPS.index(group)
            c = h.next_cycle()
            c.parity[h.channel(c, role)] ^= 1 << index
            seen = [await h.cycle(c)] + [await h.cycle() for _ in range(4)]
            report = delay + (0 if group == "state" else 1)
            groups = seen[report]["o_parity_groups"] >> (8 * role) & 0xFF
            assert groups == 1 << index, (role, group)
            assert seen[report]["o_report_groups"] == 0
            await h.run(2)
    dut._log.info("a channel's parity flip reports at its role's operand")


@cocotb.test(skip=SMALL)
async def voting_tap_parity_stalls(dut):
    """A tap is checked only in the cycles in which its channel takes it, so a
    flip seen by a stalled channel raises nothing there, and after reset the
    stalled mid and check channels leave both taps unchecked."""
    h = await setup(dut, SEED + 11, roles=voting_roles(CHAN_CHK))
    await h.run(4)

    # Stage, whether the mid channel runs in w and the check channel in w + 1,
    # and the offsets of the reports expected
    cases = [
        ("skew_d1", 0, 1, [(2, "o_parity_tap2")]),
        ("skew_d1", 1, 0, [(1, "o_parity_tap1")]),
        ("skew_d1", 0, 0, []),
        ("skew_d1_parity", 0, 1, [(2, "o_parity_tap2")]),
        ("skew_d2", 1, 0, []),
        ("skew_d2_parity", 1, 0, []),
    ]
    for key, mid_runs, check_runs, reports in cases:
        field = "tcm_held" if key == "skew_d1" else "csr_wr_ready"
        planted = parity_bit_of(h, field) if key in ("skew_d1", "skew_d2") else 1
        check_first = check_runs if key.startswith("skew_d2") else 1
        c = h.next_cycle(mid_valid=mid_runs, check_valid=check_first)
        c.deposit = {key: planted}
        seen = [await h.cycle(c), await h.cycle(check_valid=check_runs)]
        seen += [await h.cycle() for _ in range(2)]
        flagged = [(offset, port) for offset, s in enumerate(seen)
                   for port in ("o_parity_tap1", "o_parity_tap2") if s[port]]
        assert flagged == reports, (key, mid_runs, check_runs, flagged)
        dut._log.info("%s flip, mid %s, check %s: reports %s", key,
                      "running" if mid_runs else "stalled", "running" if check_runs else "stalled",
                      flagged or "none")
        await h.run(2)

    # First cycles after reset: the mid channel is stalled in cycle 0 and the
    # check channel in cycles 0 and 1. Only the parity bits are flipped, because
    # the stages' data must start from zero.
    await h.reset()
    c = h.next_cycle(mid_valid=0, check_valid=0)
    c.deposit = {"skew_d1_parity": 1, "skew_d2_parity": 1}
    seen = [await h.cycle(c), await h.cycle(check_valid=0)] + [await h.cycle() for _ in range(2)]
    assert all(s["o_parity_tap1"] == 0 and s["o_parity_tap2"] == 0 for s in seen), seen
    dut._log.info("parity flips in both stages in cycle 0 raise nothing while the channels are stalled")


@cocotb.test(skip=SMALL or ON_VERILATOR)
async def voting_select_parity(dut):
    """A fault forced on a role select's output reports at that operand and names
    no channel."""
    h = await setup(dut, SEED + 9, roles=voting_roles(CHAN_PRI))
    await h.run(4)
    for name, role, delay in (("lead", LEAD, 2), ("mid", MID, 1), ("check", CHECK, 0)):
        for group in ("state", "tcm"):
            index = GROUPS.index(group)
            c = h.next_cycle()
            c.force = {name: {group: 1 << h.rng.randrange(h.widths[group])}}
            seen = [await h.cycle(c)] + [await h.cycle() for _ in range(4)]
            report = delay + (0 if group == "state" else 1)
            assert seen[report]["o_parity_groups"] >> (8 * role) & 0xFF == 1 << index
            assert seen[report]["o_report_groups"] == 1 << index
            assert seen[report + 1]["o_odd_channel"] == CHAN_NONE
            await h.run(2)
        dut._log.info("%s select fault reports at its operand", name)


@cocotb.test(skip=SMALL)
async def voting_selftest_walk(dut):
    """Voting-mode self-tests walk three trees, the flipped bit moves after the
    third, and leaving voting mode forgets the trees tested."""
    h = await setup(dut, SEED + 10, roles=voting_roles(CHAN_PRI))
    await h.run(4)

    async def probe(tree, group):
        """Self-test with a real mismatch in the bit the model says is flipped,
        which cancels the flip in the tested tree."""
        index = GROUPS.index(group)
        bit = h.model.walk_bit[group]
        role = MID if tree == 2 else LEAD
        skew = {LEAD: 0, MID: 1}[role]
        cycles = [h.next_cycle() for _ in range(4)]
        h.mismatch(cycles[skew], group, bit, role=role)
        cycles[2].st_valid, cycles[2].st_tree, cycles[2].st_group = 1, tree, index
        seen = [await h.cycle(c) for c in cycles]
        assert seen[3]["o_selftest_done"] == 1 and seen[3]["o_selftest_pass"] == 0, (tree, group)
        return seen

    for tree in (0, 1, 2):
        for index, group in enumerate(GROUPS):
            # Clean traffic: the tested tree sees its flip, the other two report nothing
            before = h.model.walk_bit[group]
            seen = await h.cycle(st_valid=1, st_tree=tree, st_group=index)
            assert seen["o_report_state"] == 0
            seen = await h.cycle()
            assert seen["o_selftest_pass"] == 1 and seen["o_tree_fault"] == 0
            assert seen["o_report_groups"] == 0
            step = 1 if tree == 2 else 0
            assert h.model.walk_bit[group] == (before + step) % h.widths[group], (tree, group)
        dut._log.info("tree %d tested in every group", tree)

    # The flipped bit is where the walk says, in each tree
    for tree in (0, 1, 2):
        for group in ("state", "axi"):
            seen = await probe(tree, group)
            await h.run(2)

    # A group tested in two trees forgets them when a fence leaves lockstep
    group = "cop"
    index = GROUPS.index(group)
    bit = h.model.walk_bit[group]
    await h.cycle(st_valid=1, st_tree=0, st_group=index)
    await h.cycle(st_valid=1, st_tree=1, st_group=index)
    h.roles = fence(h.roles, MID)
    await h.cycle(st_valid=1, st_tree=0, st_group=index)
    assert h.model.walk_bit[group] == bit
    await h.run(2)
    seen = await probe(1, group)
    assert h.model.walk_bit[group] == (bit + 1) % h.widths[group]
    dut._log.info("the walk forgets its trees at a fence and keeps its bit")


@cocotb.test(skip=SMALL)
async def voting_random(dut):
    """Seeded random voting-mode traffic with stalls, broadcasts, mismatches in any
    role, self-tests over three trees, stage flips, parity flips, fences and resets."""
    h = await setup(dut, SEED + 11, roles=voting_roles(CHAN_PRI))
    rng = h.rng
    counts = {"reports": 0, "named": 0, "parity": 0, "latent": 0}
    keys = ["skew_d1", "skew_d2", "skew_d1_parity", "skew_d2_parity", "lead_d1", "lead_d2",
            "mid_d1", "lead_parity_d1", "lead_parity_d2", "mid_parity_d1"]
    # The skew line's exact-delay assertion holds outside voting mode, so a
    # skew-line flip is planted only two cycles or more before a fence
    line_flip = -10
    for cycle in range(4000):
        if rng.random() < 0.004:
            await h.reset(rng.randint(1, 3), roles=voting_roles(rng.randint(1, 3)))
            continue
        if h.roles.voting and cycle - line_flip > 2 and rng.random() < 0.003:
            h.roles = fence(h.roles, rng.choice((LEAD, MID, CHECK)))
        kw = {}
        for role in (LEAD, MID, CHECK):
            if rng.random() < 0.03:
                kw[f"{ROLE_NAMES[role]}_valid"] = 0
        if rng.random() < 0.04:
            kw["rb_valid"] = 1
            kw["rb_dist"] = rng.randint(1, h.window)
        if rng.random() < 0.05:
            trees = 3 if h.roles.voting else 2
            kw.update(st_valid=1, st_tree=rng.randrange(trees), st_group=rng.randrange(8))
        c = h.next_cycle(**kw)
        if rng.random() < 0.1:
            roles = (LEAD, MID, CHECK) if h.roles.voting else (LEAD, CHECK)
            h.mismatch(c, rng.choice(GROUPS), role=rng.choice(roles))
        if rng.random() < 0.02:
            c.parity[rng.randrange(h.channels)] ^= 1 << rng.randrange(8)
        if rng.random() < 0.02:
            key = rng.choice(keys)
            if key in ("skew_d1", "skew_d2") and not h.roles.voting:
                key += "_parity"
            if key in ("skew_d1", "skew_d2"):
                c.deposit[key] = 1 << rng.randrange(h.skew_w)
                line_flip = cycle
            elif key in ("lead_d1", "lead_d2", "mid_d1"):
                group = rng.choice(GROUPS)
                c.deposit[key] = {group: 1 << rng.randrange(h.widths[group])}
            elif "parity_d" in key:
                c.deposit[key] = 1 << rng.randrange(8)
            else:
                c.deposit[key] = 1
        seen = await h.cycle(c)
        if seen:
            counts["reports"] += int(seen["o_report_state"] or seen["o_report_output"])
            counts["named"] += int(seen["o_odd_channel"] != CHAN_NONE)
            counts["parity"] += int(seen["o_parity_tap1"] or seen["o_parity_tap2"]
                                    or seen["o_parity_groups"] != 0)
            counts["latent"] += seen["o_tree_fault"]
    dut._log.info("%d cycles checked: %s", h.checked, counts)
    assert counts["reports"] > 100 and counts["named"] > 50 and counts["parity"] > 20
