"""Unit tests of the rollback coordinator against its cycle model."""

import copy
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from coord_model import (
    CHK_STORE_AGE,
    CMP_AGE,
    ESC_DATA,
    ESC_DISTANCE,
    ESC_LINK,
    ESC_OVERFLOW,
    ESC_RESET,
    ESC_RETRY,
    ESC_STORE,
    SKEW_FENCED,
    STORE_AGE,
    SUSPECT_CHK,
    SUSPECT_NONE,
    SUSPECT_PRI,
    SUSPECT_UNKNOWN,
    CoordModel,
    Reports,
    signature,
    store_signature,
)

SEED = 20260
AGE_W = 5
SIG_W = 24
DEFAULT_LIMIT = 2
DEFAULT_TIMEOUT = 1024
BUILD = os.environ.get("PML_BUILD", "")
WAIT_PLACEMENT_POINT = ("Last retry and cleared count for every placement of a link wait "
                        "around the retry window")

# Channel report fields and the ports that carry them, one bit a channel
CHANNEL_BITS = (
    ("store", "i_store_report"),
    ("tag", "i_store_tag"),
    ("double", "i_store_double"),
    ("repair", "i_repair_written"),
    ("restore", "i_restore_fail"),
    ("restrobe", "i_restrobe"),
    ("overflow", "i_overflow"),
)


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= int(value) << (index * width)
    return word


class Harness:
    """Drives one cycle at a time and checks every output against the model."""

    def __init__(self, dut):
        self.dut = dut
        self.window = int(dut.WINDOW.value)
        self.link_ports = int(dut.LINK_PORTS.value)
        self.channels = int(dut.CHANNELS.value)
        self.model = CoordModel(self.window, self.link_ports, self.channels)
        self.limit = DEFAULT_LIMIT
        self.timeout = DEFAULT_TIMEOUT
        self.idle = False
        self.in_reset = False
        self.degrade_enable = True
        self.lockstep()

    def lockstep(self, lead=0):
        """Run the primary and the checker, either of them leading."""
        self.skew = [SKEW_FENCED] * self.channels
        self.skew[lead] = 0
        self.skew[1 - lead] = 2
        self.voting = False

    def vote(self, lead=0):
        """Run all three channels, the mid channel after the lead."""
        self.skew = [0] * self.channels
        for step in range(3):
            self.skew[(lead + step) % 3] = step
        self.voting = True

    @property
    def lead(self):
        return self.skew.index(0) if 0 in self.skew else None

    async def start(self):
        self.dut.i_rst_n.value = 0
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        await self.reset()

    def _drive(self, rep, rst_n):
        dut = self.dut
        n = self.channels
        dut.i_rst_n.value = rst_n
        dut.i_cmp_state_valid.value = int(rep.state)
        dut.i_cmp_output_valid.value = int(rep.output)
        dut.i_cmp_groups.value = rep.cmp_groups
        dut.i_odd_valid.value = int(rep.odd != 0)
        dut.i_odd_channel.value = rep.odd
        dut.i_parity_tap1.value = int(rep.tap1)
        dut.i_parity_tap2.value = int(rep.tap2)
        dut.i_parity_state.value = pack(rep.parity_state, 1)
        dut.i_parity_output.value = pack([(m >> 1) & 0x7F for m in rep.parity_output], 7)
        dut.i_tcm_valid.value = int(rep.tcm)
        dut.i_tcm_age.value = rep.tcm_age
        dut.i_tcm_addr.value = rep.tcm_addr
        links = rep.links + [(False, 0)] * (self.link_ports - len(rep.links))
        dut.i_link_valid.value = pack([v for v, _ in links], 1)
        dut.i_link_age.value = pack([a for _, a in links], AGE_W)
        for field, port in CHANNEL_BITS:
            getattr(dut, port).value = pack(getattr(rep, "ch_" + field)[:n], 1)
        dut.i_store_where.value = pack(rep.ch_where[:n], 3)
        dut.i_store_signature.value = pack(rep.ch_sig[:n], SIG_W)
        dut.i_data_fault.value = int(rep.data_fault)
        dut.i_skew.value = pack(self.skew, 2)
        dut.i_voting.value = int(self.voting)
        dut.i_lead_restrobe.value = int(rep.restrobe)
        dut.i_link_wait.value = int(rep.link_wait)
        dut.i_retry_limit.value = self.limit
        dut.i_degrade_enable.value = int(self.degrade_enable)
        dut.i_safe_timeout.value = self.timeout
        dut.i_egress_idle.value = int(self.idle)

    def _read(self, names):
        return {name: int(getattr(self.dut, name).value) for name in names}

    def _names(self):
        return list(self.model.outputs()) + list(CoordModel.COMBINATIONAL)

    async def cycle(self, rep=None, rst_n=1):
        """Present one cycle of inputs, check the outputs, advance the model."""
        rep = copy.deepcopy(rep) if rep is not None else Reports()
        rep.normalize(self.lead)
        await FallingEdge(self.dut.i_clk)
        self._drive(rep, rst_n)
        await Timer(1, unit="ns")
        if not rst_n:
            # Registers are unknown until the first reset edge
            seen = self._read(self._names() if self.in_reset else ["o_lead_stall"])
            assert seen["o_lead_stall"] == 1, "lead stall low in reset"
            if self.in_reset:
                want = dict(self.model.outputs(), o_lead_stall=1, o_fence_valid=0, o_fence_channel=0)
                self._compare(seen, want)
            self.model.reset(self.skew)
            self.in_reset = True
            return seen
        self.in_reset = False
        seen = self._read(self._names())
        want = self.model.outputs()
        want.update(self.model.step(rep, self.limit, self.timeout, self.idle, self.skew,
                                    self.voting, self.degrade_enable))
        self._compare(seen, want, self.model.cycle - 1)
        return seen

    def _compare(self, seen, want, cycle=None):
        bad = {k: (seen[k], want[k]) for k in want if seen[k] != want[k]}
        assert not bad, f"cycle {cycle}: (seen, expected) {bad}"

    async def reset(self, cycles=3):
        for _ in range(cycles):
            await self.cycle(rst_n=0)

    async def run_to(self, cycle):
        while self.model.cycle < cycle:
            await self.cycle()

    async def idle_cycles(self, count):
        for _ in range(count):
            await self.cycle()

    @property
    def now(self):
        return self.model.cycle


async def setup(dut):
    h = Harness(dut)
    await h.start()
    dut._log.info("window %d, link ports %d, %d channels", h.window, h.link_ports, h.channels)
    return h


def link_report(h, port, age):
    links = [(False, 0)] * h.link_ports
    links[port] = (True, age)
    return links


@cocotb.test()
async def single_reports(dut):
    """One report of every source and age gives C = age + 1 or escalates."""
    h = await setup(dut)
    sources = ["state", "output", "tcm"] + [f"link{p}" for p in range(h.link_ports)]
    for source in sources:
        ages = [CMP_AGE] if source in ("state", "output") else range(0, h.window + 3)
        for age in ages:
            await h.reset()
            await h.run_to(40)
            if source == "state":
                rep = Reports(state=True)
            elif source == "output":
                rep = Reports(output=True)
            elif source == "tcm":
                rep = Reports(tcm=True, tcm_age=age)
            else:
                rep = Reports(links=link_report(h, int(source[4:]), age))
            await h.cycle(rep)
            seen = await h.cycle()
            if age + 1 <= h.window:
                assert seen["o_rollback_valid"] == 1, f"{source} age {age}: no broadcast"
                assert seen["o_rollback_distance"] == age + 1
            else:
                assert seen["o_rollback_valid"] == 0
                assert seen["o_escalate_valid"] == 1
                want = ESC_LINK if source.startswith("link") else ESC_DISTANCE
                assert seen["o_escalate_cause"] == want
            await h.idle_cycles(h.window + 4)
        dut._log.info("source %s checked", source)


@cocotb.test()
async def same_cycle_reports(dut):
    """Two reports in one cycle: the older suspect cycle wins."""
    h = await setup(dut)
    pairs = [
        (Reports(tcm=True, tcm_age=2, output=True), 4),
        (Reports(tcm=True, tcm_age=0, state=True), 4),
        (Reports(output=True, links=link_report(h, 0, h.window - 1)), h.window),
        (Reports(tcm=True, tcm_age=1, links=link_report(h, h.link_ports - 1, 0)), 2),
        (Reports(state=True, output=True), 4),
    ]
    for rep, want in pairs:
        await h.reset()
        await h.run_to(50)
        await h.cycle(rep)
        seen = await h.cycle()
        assert seen["o_rollback_valid"] == 1 and seen["o_rollback_distance"] == want
        await h.idle_cycles(h.window + 4)
    dut._log.info("larger distance wins in %d pairs", len(pairs))


@cocotb.test()
async def discarded_work_dropped(dut):
    """Reports that name a discarded cycle are dropped, the rest are kept."""
    h = await setup(dut)
    for c in (1, 3, h.window):
        for offset in range(0, 3):
            for x_back in range(0, c + 1):
                # Broadcast in k with distance c, report in k + offset on k - x_back
                await h.reset(1)
                await h.run_to(40)
                await h.cycle(Reports(tcm=True, tcm_age=c - 1))
                k = h.now
                await h.run_to(k + offset)
                age = h.now - (k - x_back)
                await h.cycle(Reports(tcm=True, tcm_age=age))
                seen = await h.cycle()
                assert seen["o_rollback_valid"] == 0, (c, offset, x_back)
        dut._log.info("distance %d: reports on cycles k - %d .. k dropped", c, c)

    # The cycle just before the restore target is live
    await h.reset()
    await h.run_to(40)
    await h.cycle(Reports(tcm=True, tcm_age=1))
    k = h.now
    await h.cycle(Reports(tcm=True, tcm_age=3))
    seen = await h.cycle()
    assert seen["o_rollback_valid"] == 1 and seen["o_rollback_distance"] == 4
    assert h.model.broadcasts == {k: 2, k + 1: 4}


@cocotb.test()
async def discarded_sweep(dut):
    """Every age against every recent broadcast, drop or keep as the model says."""
    h = await setup(dut)
    checked = 0
    for c in range(1, h.window + 1):
        for delay in range(0, 4):
            for age in range(0, h.window + 5):
                for kind in ("tcm", "output", "link"):
                    if kind == "output" and age != CMP_AGE:
                        continue
                    await h.reset(1)
                    await h.run_to(40)
                    await h.cycle(Reports(tcm=True, tcm_age=c - 1))
                    await h.idle_cycles(delay)
                    if kind == "tcm":
                        rep = Reports(tcm=True, tcm_age=age)
                    elif kind == "output":
                        rep = Reports(output=True)
                    else:
                        rep = Reports(links=link_report(h, 0, age))
                    await h.cycle(rep)
                    await h.idle_cycles(2)
                    checked += 1
    dut._log.info("%d report placements checked", checked)


@cocotb.test()
async def restored_state_report(dut):
    """A state mismatch in the first cycle after a restore names the cycle before the snapshot."""
    h = await setup(dut)
    n = h.window
    for c_first in (1, 2, 3, 4):
        await h.reset()
        await h.run_to(40)
        if c_first == 4:
            await h.cycle(Reports(output=True))
        else:
            await h.cycle(Reports(tcm=True, tcm_age=c_first - 1))
        k = h.now
        await h.idle_cycles(3)  # broadcast k, checker held in k + 1 and k + 2
        assert h.now == k + 3
        await h.cycle(Reports(state=True))
        seen = await h.cycle()
        want = c_first + 5
        if want <= n:
            assert seen["o_rollback_valid"] == 1 and seen["o_rollback_distance"] == want
        else:
            assert seen["o_escalate_valid"] == 1 and seen["o_escalate_cause"] == ESC_DISTANCE
        dut._log.info("restore distance %d: state report gives %d", c_first, want)
        await h.idle_cycles(n + 4)

    # Snapshot produced by an earlier broadcast cycle: escalate
    await h.reset()
    await h.run_to(40)
    await h.cycle(Reports(tcm=True, tcm_age=2))  # broadcast k1, C = 3
    k1 = h.now
    await h.run_to(k1 + 3)
    await h.cycle(Reports(tcm=True, tcm_age=2))  # broadcast k2 = k1 + 4, C = 3
    k2 = h.now
    assert k2 == k1 + 4 and h.model.broadcasts.get(k2) == 3
    await h.run_to(k2 + 3)
    await h.cycle(Reports(state=True))
    seen = await h.cycle()
    assert seen["o_rollback_valid"] == 0 and seen["o_escalate_valid"] == 1
    assert seen["o_escalate_cause"] == ESC_DISTANCE
    dut._log.info("state report on a snapshot from a broadcast cycle escalates")

    # Restore undone by a later broadcast: drop
    if n >= 8:
        await h.reset()
        await h.run_to(40)
        await h.cycle(Reports(tcm=True, tcm_age=0))  # broadcast k1, C = 1
        k1 = h.now
        await h.run_to(k1 + 2)
        await h.cycle(Reports(links=link_report(h, 0, 6)))  # broadcast k1 + 3, C = 7
        await h.cycle(Reports(state=True))
        seen = await h.cycle()
        assert seen["o_escalate_valid"] == 0
        assert seen["o_rollback_valid"] == 0, "state report about undone restore kept"
        dut._log.info("state report about an undone restore is dropped")


@cocotb.test()
async def reports_after_reset(dut):
    """Reports in the first cycles after reset: a target before cycle 0 escalates."""
    h = await setup(dut)
    cases = [
        (0, Reports(tcm=True, tcm_age=0), None),
        (0, Reports(tcm=True, tcm_age=1), ESC_RESET),
        (1, Reports(tcm=True, tcm_age=2), ESC_RESET),
        (2, Reports(tcm=True, tcm_age=2), None),
        (2, Reports(state=True), ESC_RESET),
        (3, Reports(state=True), None),
        (3, Reports(output=True), None),
        (2, Reports(output=True), ESC_RESET),
        (0, Reports(links=link_report(h, 0, 1)), ESC_RESET),
    ]
    for at, rep, cause in cases:
        await h.reset()
        await h.run_to(at)
        seen = await h.cycle(rep)
        assert seen["o_lead_stall"] == 0
        seen = await h.cycle()
        if cause is None:
            assert seen["o_rollback_valid"] == 1
        else:
            assert seen["o_escalate_valid"] == 1 and seen["o_escalate_cause"] == cause
        await h.idle_cycles(4)
    dut._log.info("%d reset cases checked", len(cases))


@cocotb.test()
async def store_reports_after_reset(dut):
    """Covered-state reports in the first cycles: a tag report treats a cycle
    before cycle 0 as discarded, a read report about one escalates."""
    h = await setup(dut)
    pri_tag = Reports(pri_store=True, pri_store_tag=True)
    chk_tag = Reports(chk_store=True, chk_store_tag=True)
    cases = [
        # (cycle, report, C or None when dropped, escalation cause)
        (0, pri_tag, 1, None),
        (1, pri_tag, 2, None),
        (0, chk_tag, None, None),
        (1, chk_tag, None, None),
        (2, chk_tag, 3, None),
        (3, chk_tag, 4, None),
        (0, Reports(pri_store=True), None, ESC_RESET),
        (1, Reports(pri_store=True), 2, None),
        (0, Reports(chk_store=True), None, ESC_RESET),
        (2, Reports(chk_store=True), None, ESC_RESET),
    ]
    for at, rep, want, cause in cases:
        await h.reset()
        await h.run_to(at)
        await h.cycle(rep)
        seen = await h.cycle()
        label = (at, rep.pri_store, rep.chk_store, rep.pri_store_tag or rep.chk_store_tag)
        if cause is not None:
            assert seen["o_escalate_valid"] == 1 and seen["o_escalate_cause"] == cause, (label, seen)
            assert seen["o_rollback_valid"] == 0
        elif want is None:
            assert seen["o_rollback_valid"] == 0 and seen["o_escalate_valid"] == 0, (label, seen)
        else:
            assert seen["o_escalate_valid"] == 0, (label, seen)
            assert seen["o_rollback_valid"] == 1 and seen["o_rollback_distance"] == want, (label, seen)
        await h.idle_cycles(4)
        dut._log.info("%s %s report in cycle %d: %s", "primary" if rep.pri_store else "checker",
                      "tag" if label[3] else "read", at,
                      f"cause {cause}" if cause is not None
                      else "dropped" if want is None else f"C = {want}")


async def periodic_reports(h, period, count, rep_fn):
    """Give a report every period cycles and collect broadcasts and escalations."""
    events = []
    for i in range(count):
        seen = await h.cycle(rep_fn())
        for _ in range(period - 1):
            seen = await h.cycle()
            if seen["o_rollback_valid"]:
                events.append(("rollback", seen["o_retry_count"]))
            if seen["o_escalate_valid"]:
                events.append(("escalate", seen["o_escalate_cause"]))
    return events


@cocotb.test()
async def retry_limit(dut):
    """Re-reports within N + 1 cycles count as retries and escalate past the limit."""
    h = await setup(dut)
    n = h.window
    for limit in (0, 1, 2, 3):
        h.limit = limit
        # Persistent upset: the output group re-reports every N + 1 cycles
        await h.reset()
        await h.run_to(40)
        events = await periodic_reports(h, n + 1, limit + 3, lambda: Reports(output=True))
        rollbacks = [e for e in events if e[0] == "rollback"]
        assert [e[1] for e in rollbacks] == list(range(limit + 1)), events
        assert events[limit + 1] == ("escalate", ESC_RETRY), events
        dut._log.info("limit %d: %d rollbacks then escalation", limit, len(rollbacks))

        # One cycle more between reports clears the count
        await h.reset()
        await h.run_to(40)
        events = await periodic_reports(h, n + 2, limit + 4, lambda: Reports(output=True))
        assert all(e == ("rollback", 0) for e in events), events

    # The five-cycle re-report pattern of a state upset
    h.limit = DEFAULT_LIMIT
    await h.reset()
    await h.run_to(40)
    events = await periodic_reports(h, 5, 6, lambda: Reports(state=True))
    if n + 1 >= 5:
        assert events[:3] == [("rollback", 0), ("rollback", 1), ("rollback", 2)], events
        assert events[3] == ("escalate", ESC_RETRY), events
    dut._log.info("five-cycle pattern: %s", events)


async def waited_reports(h, period, wait, count, rep_fn):
    """Report every period cycles, with a link wait in the wait cycles after each broadcast."""
    events = []
    wait_left = 0
    for _ in range(count):
        for step in range(period):
            rep = rep_fn() if step == 0 else Reports()
            rep.link_wait = wait_left > 0
            wait_left = max(wait_left - 1, 0)
            seen = await h.cycle(rep)
            if seen["o_rollback_valid"]:
                events.append(("rollback", seen["o_retry_count"], h.now - 1))
                wait_left = wait
            if seen["o_escalate_valid"]:
                events.append(("escalate", seen["o_escalate_cause"], h.now - 1))
    return events


@cocotb.test()
async def retry_window_paused(dut):
    """Cycles in which a link awaits a cut's answer do not count toward the retry window."""
    h = await setup(dut)
    n = h.window
    for limit in (0, 1, 2, 3):
        h.limit = limit
        for wait in (1, 3, 9):
            # A fault that re-reports N + 1 + wait cycles after each broadcast stays a retry
            await h.reset()
            await h.run_to(40)
            events = await waited_reports(h, n + 1 + wait, wait, limit + 3, lambda: Reports(output=True))
            rollbacks = [e[1] for e in events if e[0] == "rollback"]
            assert rollbacks == list(range(limit + 1)), (wait, events)
            assert events[limit + 1][:2] == ("escalate", ESC_RETRY), (wait, events)

            # One cycle later each time, the count clears
            await h.reset()
            await h.run_to(40)
            events = await waited_reports(h, n + 2 + wait, wait, limit + 4, lambda: Reports(output=True))
            assert all(e[:2] == ("rollback", 0) for e in events), (wait, events)
        dut._log.info("limit %d: waits of 1, 3 and 9 cycles keep the retry window open", limit)

    # The Small-build case: a state upset that re-reports five cycles after the answer
    h.limit = DEFAULT_LIMIT
    await h.reset()
    await h.run_to(40)
    events = await waited_reports(h, 5 + 8, 8, 6, lambda: Reports(state=True))
    assert [e[:2] for e in events[:4]] == [("rollback", 0), ("rollback", 1), ("rollback", 2),
                                           ("escalate", ESC_RETRY)], events
    dut._log.info("repeating state fault behind an 8-cycle answer escalates: %s", events[:4])


def counted_cycles(first, last, waits):
    """Cycles first to last in which no link waited."""
    return sum(1 for c in range(first, last + 1) if c not in waits)


@cocotb.test()
async def retry_window_edges(dut):
    """Last retry and the cycle the count clears, for every wait placement."""
    h = await setup(dut)
    n = h.window
    h.limit = 15
    checked = 0
    for start in range(0, 4):
        for length in range(0, 6):
            for gap in range(n - 1, n + length + 3):
                # Two broadcasts make the count 1, then a wait of length from k + 1 + start
                await h.reset(1)
                await h.run_to(40)
                await h.cycle(Reports(tcm=True, tcm_age=0))
                await h.cycle()
                await h.cycle(Reports(tcm=True, tcm_age=0))
                k = h.now
                waits = set(range(k + 1 + start, k + 1 + start + length))
                zero_seen = None
                while h.now < k + gap:
                    rep = Reports(link_wait=h.now in waits)
                    if h.now == k + gap - 1:
                        rep.tcm = True
                    seen = await h.cycle(rep)
                    if seen["o_retry_count"] == 0 and zero_seen is None:
                        zero_seen = h.now - 1
                seen = await h.cycle()
                assert seen["o_rollback_valid"] == 1

                # Count the cycles k to r - 1 that had no wait, as the specification does
                want = 2 if counted_cycles(k, k + gap - 2, waits) < n + 1 else 0
                assert seen["o_retry_count"] == want, (start, length, gap, seen)
                r_clear = k
                while counted_cycles(k, r_clear - 1, waits) < n + 1:
                    r_clear += 1
                want_zero = r_clear + 1 if r_clear < k + gap - 1 else None
                assert zero_seen == want_zero, (start, length, gap, zero_seen, want_zero)
                checked += 1
    dut._log.info("%d wait placements checked", checked)
    dut._log.info("cover: %s: reached", WAIT_PLACEMENT_POINT)


@cocotb.test()
async def retry_window_idle_waits(dut):
    """Waits with no broadcast pending and in the safe state change nothing."""
    h = await setup(dut)
    await h.run_to(40)
    for _ in range(30):
        seen = await h.cycle(Reports(link_wait=True))
        assert seen["o_retry_count"] == 0
    await h.cycle(Reports(output=True, link_wait=True))
    seen = await h.cycle(Reports(link_wait=True))
    assert seen["o_rollback_valid"] == 1 and seen["o_retry_count"] == 0
    await h.cycle(Reports(overflow=True))
    for _ in range(20):
        seen = await h.cycle(Reports(link_wait=True, output=True))
        assert seen["o_rollback_valid"] == 0 and seen["o_safe_state"] == 1
    dut._log.info("waits outside a retry window checked")


@cocotb.test()
async def random_traffic_waits(dut):
    """Seeded random reports with link waits after broadcasts, against the model."""
    h = await setup(dut)
    rng = random.Random(SEED + 7 * h.window)
    rollbacks = retries = escalations = 0
    wait_left = 0
    for _ in range(5000):
        if h.model.safe and rng.random() < 0.05:
            await h.reset(rng.randint(1, 3))
            h.limit = rng.choice([1, 2, 2, 3])
            continue
        p = 0.06 if rng.random() < 0.5 else 0.01
        rep = Reports(
            state=rng.random() < p,
            output=rng.random() < p,
            tcm=rng.random() < p,
            tcm_age=2,
            link_wait=wait_left > 0 or rng.random() < 0.02,
        )
        wait_left = max(wait_left - 1, 0)
        seen = await h.cycle(rep)
        if seen["o_rollback_valid"]:
            rollbacks += 1
            retries += int(seen["o_retry_count"] > 0)
            if rng.random() < 0.6:
                wait_left = rng.randint(1, 12)
        escalations += seen["o_escalate_valid"]
    dut._log.info("%d rollbacks, %d retries, %d escalations", rollbacks, retries, escalations)
    assert rollbacks > 50 and retries > 10 and escalations > 2


@cocotb.test()
async def distance_and_overflow(dut):
    """A distance above N, a link past the window, an overflow and a held-data fault escalate."""
    h = await setup(dut)
    n = h.window
    cases = [
        (Reports(tcm=True, tcm_age=n), ESC_DISTANCE),
        (Reports(tcm=True, tcm_age=31), ESC_DISTANCE),
        (Reports(links=link_report(h, h.link_ports - 1, n)), ESC_LINK),
        (Reports(overflow=True), ESC_OVERFLOW),
        (Reports(overflow=True, output=True), ESC_OVERFLOW),
        (Reports(data_fault=True), ESC_DATA),
        (Reports(data_fault=True, output=True), ESC_DATA),
        (Reports(data_fault=True, overflow=True), ESC_OVERFLOW),
        (Reports(output=True, links=link_report(h, 0, n + 1), tcm=True, tcm_age=n), ESC_DISTANCE),
    ]
    for rep, cause in cases:
        await h.reset()
        await h.run_to(40)
        await h.cycle(rep)
        seen = await h.cycle()
        assert seen["o_rollback_valid"] == 0
        assert seen["o_escalate_valid"] == 1 and seen["o_escalate_cause"] == cause
        assert seen["o_safe_state"] == 1 and seen["o_lead_stall"] == 1
        # No broadcast once safe
        for _ in range(10):
            seen = await h.cycle(Reports(output=True, tcm=True, tcm_age=1))
            assert seen["o_rollback_valid"] == 0 and seen["o_safe_state"] == 1
    dut._log.info("%d escalation cases checked", len(cases))


@cocotb.test()
async def safe_request(dut):
    """The safe-state request follows egress idle or the timeout and holds until reset."""
    h = await setup(dut)
    # Egress idle after a few cycles
    h.timeout = 100
    await h.run_to(40)
    await h.cycle(Reports(overflow=True))
    start = h.now
    for i in range(8):
        h.idle = i >= 5
        seen = await h.cycle()
        assert seen["o_safe_request"] == (1 if i >= 6 else 0), (i, seen)
    h.idle = False
    await h.idle_cycles(20)
    assert int(dut.o_safe_request.value) == 1
    dut._log.info("request on egress idle, escalation at %d", start)

    # Timeout
    for timeout in (0, 1, 7, 30):
        h.timeout = timeout
        await h.reset()
        await h.run_to(40)
        await h.cycle(Reports(overflow=True))
        s = h.now  # first cycle of the safe state
        rise = None
        for _ in range(timeout + 5):
            seen = await h.cycle()
            if seen["o_safe_request"] and rise is None:
                rise = h.now - 1
        assert rise == s + max(timeout, 1), (timeout, s, rise)
        dut._log.info("timeout %d: request %d cycles after escalation", timeout, rise - s)

    # Reset clears it, with an access in the first cycle after reset
    await h.reset()
    seen = await h.cycle(Reports(tcm=True, tcm_age=0))
    assert seen["o_safe_request"] == 0 and seen["o_safe_state"] == 0
    seen = await h.cycle()
    assert seen["o_rollback_valid"] == 1 and seen["o_rollback_distance"] == 1


@cocotb.test()
async def lead_command(dut):
    """The lead gets every broadcast and is stalled only in reset and its re-strobes."""
    h = await setup(dut)
    await h.reset()
    for _ in range(3):
        seen = await h.cycle()
        assert seen["o_lead_stall"] == 0
    for c in range(1, h.window + 1):
        await h.run_to(h.now + h.window + 3)
        await h.cycle(Reports(tcm=True, tcm_age=c - 1))
        seen = await h.cycle()
        assert seen["o_rollback_valid"] and seen["o_rollback_distance"] == c
        assert seen["o_lead_stall"] == 0
        for _ in range(3):
            seen = await h.cycle()
            assert seen["o_lead_stall"] == 0 and seen["o_rollback_valid"] == 0
        h.limit = 15
    dut._log.info("lead command for C = 1..%d", h.window)

    # Back-to-back broadcasts leave the lead running
    await h.reset()
    await h.run_to(40)
    await h.cycle(Reports(tcm=True, tcm_age=0))
    seen = await h.cycle(Reports(tcm=True, tcm_age=2))
    assert seen["o_rollback_valid"] == 1 and seen["o_lead_stall"] == 0
    stalls = []
    for _ in range(5):
        seen = await h.cycle()
        stalls.append(seen["o_lead_stall"])
    assert stalls == [0] * 5, stalls


@cocotb.test()
async def random_traffic(dut):
    """Seeded random reports, policies and resets against the model."""
    h = await setup(dut)
    rng = random.Random(SEED + h.window)
    rollbacks = escalations = resets = 0
    for _ in range(6000):
        if rng.random() < 0.004 or (h.model.safe and rng.random() < 0.05):
            await h.reset(rng.randint(1, 3))
            resets += 1
            h.limit = rng.choice([0, 1, 2, 2, 2, 3, 15])
            h.timeout = rng.choice([0, 3, 10, 1024])
            continue
        busy = rng.random() < 0.5
        p = 0.08 if busy else 0.01
        links = [(rng.random() < p / 2, rng.choice(range(0, h.window + 2))) for _ in range(h.link_ports)]
        rep = Reports(
            state=rng.random() < p,
            output=rng.random() < p,
            tcm=rng.random() < p,
            tcm_age=rng.choice([2, 2, 2, rng.randrange(0, 32)]),
            links=links,
            overflow=rng.random() < 0.0005,
        )
        h.idle = rng.random() < 0.1
        seen = await h.cycle(rep)
        rollbacks += seen["o_rollback_valid"]
        escalations += seen["o_escalate_valid"]
    dut._log.info("%d rollbacks, %d escalations, %d resets", rollbacks, escalations, resets)
    assert rollbacks > 50 and escalations > 5


def random_signatures(rng, rep, lead_checkable, check_checkable):
    """Signatures from a small set, so that runs repeat some of them."""
    rep.lead_sig = rng.choice([store_signature(False, 0, 5), store_signature(False, 1, 3),
                               store_signature(False, 8, 0)])
    rep.check_sig = rng.choice([store_signature(True, 2, 9), store_signature(True, 3, 1)])
    rep.cmp_groups = rng.choice([1, 1, 4])
    rep.tcm_addr = rng.choice([0x10, 0x10, 0x7F3])
    rep.lead_repair = rng.random() < 0.3
    rep.check_repair = rng.random() < 0.3
    rep.lead_double = rep.store_fault and rng.random() < 0.5
    rep.check_double = rep.store_fault and not rep.lead_double
    rep.lead_restore = lead_checkable and rng.random() < 0.1
    rep.check_restore = check_checkable and rng.random() < 0.1


async def broadcast_at(h, distance, at=40):
    """Run to cycle at - 1 and give a report that broadcasts distance in cycle at."""
    await h.run_to(at - 1)
    await h.cycle(Reports(tcm=True, tcm_age=distance - 1))
    assert h.model.broadcasts.get(h.now) == distance
    return h.now


@cocotb.test()
async def store_reports(dut):
    """Covered-state reports give C = 2 for the primary and C = 4 for the checker."""
    h = await setup(dut)
    n = h.window
    for name, age in (("pri_store", STORE_AGE), ("chk_store", CHK_STORE_AGE)):
        await h.reset()
        await h.run_to(40)
        await h.cycle(Reports(**{name: True}))
        seen = await h.cycle()
        assert seen["o_rollback_valid"] == 1 and seen["o_rollback_distance"] == age + 1, (name, seen)
        await h.idle_cycles(n + 4)
        dut._log.info("%s report gives C = %d", name, age + 1)

    # The older named cycle sets C when both arrive together
    await h.reset()
    await h.run_to(40)
    await h.cycle(Reports(pri_store=True, chk_store=True, tcm=True, tcm_age=2))
    seen = await h.cycle()
    assert seen["o_rollback_valid"] == 1 and seen["o_rollback_distance"] == CHK_STORE_AGE + 1

    # Drop a report whose named cycle a broadcast discarded
    dropped = kept = 0
    for c in range(1, n + 1):
        for delay in range(0, 6):
            for name, age in (("pri_store", STORE_AGE), ("chk_store", CHK_STORE_AGE)):
                await h.reset(1)
                k = await broadcast_at(h, c)
                await h.idle_cycles(delay)
                named = h.now - age
                await h.cycle(Reports(**{name: True}))
                seen = await h.cycle()
                discard = k - c <= named <= k
                assert seen["o_rollback_valid"] == int(not discard), (c, delay, name, seen)
                if discard:
                    dropped += 1
                else:
                    kept += 1
                    assert seen["o_rollback_distance"] == age + 1
    dut._log.info("%d covered-state reports dropped and %d kept after a broadcast", dropped, kept)


@cocotb.test()
async def store_tag_reports(dut):
    """A tag report about a discarded cycle names the channel's own cycle, C = 1
    for the primary and C = 3 for the checker, and is dropped only when that
    cycle is discarded too."""
    h = await setup(dut)
    n = h.window
    channels = (("pri_store", STORE_AGE), ("chk_store", CHK_STORE_AGE))

    # Every placement after one broadcast, against the rule written out here
    moved = dropped = kept = 0
    for c in range(1, n + 1):
        for delay in range(0, 6):
            for name, age in channels:
                for tag in (False, True):
                    await h.reset(1)
                    k = await broadcast_at(h, c)
                    await h.idle_cycles(delay)
                    named = h.now - age
                    await h.cycle(Reports(**{name: True, name + "_tag": tag}))
                    seen = await h.cycle()

                    def discarded(x):
                        return k - c <= x <= k

                    if not discarded(named):
                        want = age + 1
                        kept += 1
                    elif tag and not discarded(named + 1):
                        want = age
                        moved += 1
                    else:
                        want = None
                        dropped += 1
                    assert seen["o_rollback_valid"] == int(want is not None), (c, delay, name, tag, seen)
                    if want is not None:
                        assert seen["o_rollback_distance"] == want, (c, delay, name, tag, seen)
    dut._log.info("tag and read reports after a broadcast: %d kept, %d moved, %d dropped",
                  kept, moved, dropped)

    # Named cycle k: the primary's report in k + 1 gives C = 1, the checker's in k + 3 gives C = 3
    for name, age, offset, want in (("pri_store", STORE_AGE, 1, 1), ("chk_store", CHK_STORE_AGE, 3, 3),
                                    ("chk_store", CHK_STORE_AGE, 1, None),
                                    ("chk_store", CHK_STORE_AGE, 2, None)):
        await h.reset(1)
        k = await broadcast_at(h, 2)
        await h.run_to(k + offset)
        seen = await h.cycle(Reports(**{name: True, name + "_tag": True}))
        seen = await h.cycle()
        assert seen["o_rollback_valid"] == int(want is not None), (name, offset, seen)
        if want is not None:
            assert seen["o_rollback_distance"] == want
        dut._log.info("%s tag report in k + %d: %s", name, offset,
                      "dropped in the checker's stall" if want is None else f"C = {want}")


@cocotb.test()
async def store_tag_after_restrobe(dut):
    """Tag reports around a re-strobe, whose cycle k + 1 is discarded."""
    h = await setup(dut)
    n = h.window
    cases = [
        # Primary: k + 1 is the re-strobe itself, k + 2 names k + 1 and moves on
        (1, Reports(pri_store=True, pri_store_tag=True, restrobe=True), None),
        (2, Reports(pri_store=True, pri_store_tag=True), 1),
        (2, Reports(pri_store=True), None),
        (3, Reports(pri_store=True, pri_store_tag=True), 2),
        # Checker: k + 3 names k and k + 1, both discarded, k + 4 moves to k + 2
        (3, Reports(chk_store=True, chk_store_tag=True), None),
        (4, Reports(chk_store=True, chk_store_tag=True), 3),
        (4, Reports(chk_store=True), None),
        (5, Reports(chk_store=True, chk_store_tag=True), 4),
    ]
    for c in (1, 2, n):
        for offset, rep, want in cases:
            await h.reset(1)
            k = await broadcast_at(h, c)
            await h.cycle()
            if offset > 1:
                await h.cycle(Reports(restrobe=True))
                await h.run_to(k + offset)
            assert h.now == k + offset
            await h.cycle(rep)
            assert k + 1 in h.model.restrobes
            seen = await h.cycle()
            assert seen["o_rollback_valid"] == int(want is not None), (c, offset, rep, seen)
            if want is not None:
                assert seen["o_rollback_distance"] == want, (c, offset, rep, seen)
        dut._log.info("%d tag reports around a re-strobe after C = %d checked", len(cases), c)


async def prime_retry(h, at):
    """Leave a broadcast two cycles before cycle at, so that a report there is a retry."""
    h.limit = 0
    await h.reset()
    await broadcast_at(h, 1, at - 2)
    await h.run_to(at)


@cocotb.test()
async def store_fault_ranking(dut):
    """A double in covered state escalates with its cause ranked third of seven."""
    h = await setup(dut)
    n = h.window
    early = [
        (Reports(store_fault=True), ESC_STORE),
        (Reports(store_fault=True, pri_store=True, output=True), ESC_STORE),
        (Reports(store_fault=True, overflow=True), ESC_OVERFLOW),
        (Reports(store_fault=True, data_fault=True), ESC_DATA),
        (Reports(overflow=True, data_fault=True, store_fault=True, tcm=True, tcm_age=5), ESC_OVERFLOW),
        (Reports(data_fault=True, store_fault=True, tcm=True, tcm_age=5), ESC_DATA),
        (Reports(store_fault=True, tcm=True, tcm_age=5, links=link_report(h, 0, n)), ESC_STORE),
        (Reports(tcm=True, tcm_age=5, links=link_report(h, 0, n)), ESC_RESET),
    ]
    late = [
        (Reports(store_fault=True, tcm=True, tcm_age=n, links=link_report(h, 0, n), pri_store=True),
         ESC_STORE),
        (Reports(tcm=True, tcm_age=n, links=link_report(h, 0, n), pri_store=True), ESC_DISTANCE),
        (Reports(links=link_report(h, 0, n), pri_store=True), ESC_LINK),
        (Reports(pri_store=True), ESC_RETRY),
        (Reports(store_fault=True, pri_store=True), ESC_STORE),
    ]
    for at, cases in ((4, early), (40, late)):
        for rep, cause in cases:
            await prime_retry(h, at)
            await h.cycle(rep)
            seen = await h.cycle()
            assert seen["o_rollback_valid"] == 0 and seen["o_escalate_valid"] == 1, (at, rep, seen)
            assert seen["o_escalate_cause"] == cause, (at, rep, seen["o_escalate_cause"], cause)
            assert seen["o_safe_state"] == 1
            await h.idle_cycles(3)
    h.limit = DEFAULT_LIMIT

    # Ignored in the safe state, like every other cause
    await h.reset()
    await h.run_to(40)
    await h.cycle(Reports(overflow=True))
    for _ in range(4):
        seen = await h.cycle(Reports(store_fault=True, pri_store=True))
        assert seen["o_escalate_cause"] == ESC_OVERFLOW
    dut._log.info("%d ranking cases checked", len(early) + len(late))


@cocotb.test()
async def restrobe_stall_and_discard(dut):
    """A re-strobe stalls the lead for its cycle and is discarded."""
    h = await setup(dut)
    n = h.window
    for c in range(1, n + 1):
        await h.reset(1)
        k = await broadcast_at(h, c)
        seen = await h.cycle()
        assert seen["o_rollback_valid"] == 1 and seen["o_lead_stall"] == 0
        stalls = []
        for step in range(5):
            seen = await h.cycle(Reports(restrobe=step == 0))
            stalls.append(seen["o_lead_stall"])
        assert stalls == [1, 0, 0, 0, 0], (c, stalls)
        assert h.model.retry_count == 0 and k + 1 in h.model.restrobes
    dut._log.info("re-strobe stalls checked for C = 1 to %d", n)

    # Reports that name the re-strobe cycle k + 1 are dropped, k + 2 is live
    cases = [
        (1, Reports(tcm=True, tcm_age=0, restrobe=True), None),
        (2, Reports(pri_store=True), None),
        (4, Reports(chk_store=True), None),
        (4, Reports(output=True), None),
        (3, Reports(tcm=True, tcm_age=2), None),
        (3, Reports(pri_store=True), 2),
        (5, Reports(chk_store=True), 4),
        (5, Reports(output=True), 4),
    ]
    for c in (2, n):
        for offset, rep, want in cases:
            await h.reset(1)
            k = await broadcast_at(h, c)
            await h.cycle()
            if offset > 1:
                await h.cycle(Reports(restrobe=True))
                await h.run_to(k + offset)
            assert h.now == k + offset
            await h.cycle(rep)
            assert k + 1 in h.model.restrobes
            seen = await h.cycle()
            assert seen["o_rollback_valid"] == int(want is not None), (c, offset, rep, seen)
            if want is not None:
                assert seen["o_rollback_distance"] == want
    dut._log.info("%d reports around a re-strobe checked", 2 * len(cases))

    # The retry window runs from the broadcast, not from the re-strobe
    for gap, count in ((n + 1, 1), (n + 2, 0)):
        await h.reset(1)
        k = await broadcast_at(h, 1)
        await h.cycle()
        await h.cycle(Reports(restrobe=True))
        await h.run_to(k + gap - 1)
        await h.cycle(Reports(pri_store=True))
        seen = await h.cycle()
        assert seen["o_rollback_valid"] == 1 and seen["o_retry_count"] == count, (gap, seen)
    dut._log.info("a re-strobe leaves the retry window and count alone")

    # A re-strobe in the first cycle of the safe state changes nothing
    await h.reset(1)
    await broadcast_at(h, 2)
    seen = await h.cycle(Reports(overflow=True))
    assert seen["o_rollback_valid"] == 1
    seen = await h.cycle(Reports(restrobe=True))
    assert seen["o_safe_state"] == 1 and seen["o_escalate_valid"] == 1 and seen["o_lead_stall"] == 1
    await h.idle_cycles(4)


@cocotb.test()
async def restrobe_state_report(dut):
    """A state report about the re-strobe's state names the cycle before the snapshot's cycle."""
    h = await setup(dut)
    n = h.window
    for c in range(1, min(n, 5) + 1):
        for late in (False, True):
            await h.reset()
            k = await broadcast_at(h, c)
            await h.cycle()
            await h.cycle(Reports(restrobe=True))
            await h.run_to(k + 3 + int(late))
            await h.cycle(Reports(state=True))
            seen = await h.cycle()
            # In k + 3 the report is about the broadcast's state, in k + 4 about the re-strobe's
            want = c + 5 + int(late)
            if want <= n:
                assert seen["o_rollback_valid"] == 1 and seen["o_rollback_distance"] == want
                assert h.model.broadcasts[h.now - 1] == want
            else:
                assert seen["o_escalate_valid"] == 1 and seen["o_escalate_cause"] == ESC_DISTANCE
            dut._log.info("C = %d, state report in k + %d gives %d", c, 3 + int(late), want)
            await h.idle_cycles(n + 4)

    # The snapshot's cycle follows a broadcast cycle: escalate
    await h.reset()
    k1 = await broadcast_at(h, 1)
    await h.cycle()
    await h.cycle(Reports(tcm=True, tcm_age=0))  # names k1 + 1, broadcast k2 = k1 + 2, C = 1
    k2 = h.now
    assert h.model.broadcasts.get(k2) == 1
    await h.cycle()
    await h.cycle(Reports(restrobe=True))
    await h.run_to(k2 + 4)
    await h.cycle(Reports(state=True))
    seen = await h.cycle()
    assert seen["o_rollback_valid"] == 0 and seen["o_escalate_valid"] == 1
    assert seen["o_escalate_cause"] == ESC_DISTANCE
    dut._log.info("retarget onto broadcast cycle %d escalates", k1)

    # The snapshot's cycle follows a re-strobe cycle: escalate
    await h.reset()
    k1 = await broadcast_at(h, 1)
    await h.cycle()
    await h.cycle(Reports(restrobe=True))
    await h.cycle(Reports(tcm=True, tcm_age=0))  # names k1 + 2, broadcast k2 = k1 + 3, C = 1
    k2 = h.now
    assert h.model.broadcasts.get(k2) == 1
    await h.run_to(k2 + 3)
    await h.cycle(Reports(state=True))
    seen = await h.cycle()
    assert seen["o_rollback_valid"] == 0 and seen["o_escalate_valid"] == 1
    assert seen["o_escalate_cause"] == ESC_DISTANCE
    dut._log.info("retarget onto re-strobe cycle %d escalates", k1 + 1)

    # Target undone by a later broadcast: drop
    if n >= 6:
        await h.reset()
        k = await broadcast_at(h, 1)
        await h.cycle()
        await h.cycle(Reports(restrobe=True))
        await h.cycle(Reports(links=link_report(h, 0, 5)))  # names k - 3, broadcast k + 3, C = 6
        assert h.model.broadcasts.get(k + 3) == 6
        await h.run_to(k + 4)
        await h.cycle(Reports(state=True))
        seen = await h.cycle()
        assert seen["o_rollback_valid"] == 0 and seen["o_escalate_valid"] == 0
        dut._log.info("state report about an undone re-strobe is dropped")


@cocotb.test()
async def random_traffic_restrobes(dut):
    """Seeded random reports with re-strobes, covered-state reports and faults, against the model."""
    h = await setup(dut)
    rng = random.Random(SEED + 11 * h.window)
    rollbacks = restrobes = check_restrobes = escalations = 0
    for _ in range(6000):
        if h.model.safe and rng.random() < 0.05:
            await h.reset(rng.randint(1, 3))
            h.limit = rng.choice([1, 2, 2, 3, 15])
            continue
        p = 0.06 if rng.random() < 0.5 else 0.015
        model = h.model
        strobe = (h.now - 1) in model.broadcasts and h.now not in model.broadcasts
        check_strobe = model.broadcasts.get(h.now - 1, 0) >= 3 and model.broadcasts.get(h.now, 0) < 2
        links = [(rng.random() < p / 2, rng.choice(range(0, h.window + 2))) for _ in range(h.link_ports)]
        rep = Reports(
            state=rng.random() < p,
            output=rng.random() < p,
            tcm=rng.random() < p,
            tcm_age=rng.choice([2, 2, rng.randrange(0, 8)]),
            links=links,
            pri_store=rng.random() < p,
            chk_store=rng.random() < p,
            store_fault=rng.random() < 0.0005,
            restrobe=strobe and rng.random() < 0.5,
            check_restrobe=check_strobe and rng.random() < 0.5,
        )
        rep.pri_store_tag = rep.pri_store and rng.random() < 0.5
        rep.chk_store_tag = rep.chk_store and rng.random() < 0.5
        random_signatures(rng, rep, (h.now - 2) in model.restores,
                          (h.now - 2) in model.check_restores)
        seen = await h.cycle(rep)
        rollbacks += seen["o_rollback_valid"]
        restrobes += int(rep.restrobe)
        check_restrobes += int(rep.check_restrobe)
        escalations += seen["o_escalate_valid"]
    dut._log.info("%d rollbacks, %d re-strobes of the lead and %d of the check role, %d escalations",
                  rollbacks, restrobes, check_restrobes, escalations)
    assert rollbacks > 50 and restrobes > 20 and check_restrobes > 5 and escalations > 2


@cocotb.test()
async def restore_check_reports(dut):
    """A restore check, reported in the cycle after the check, names the restore's
    target: C + 3 after a broadcast, C + 4 after a re-strobe."""
    h = await setup(dut)
    n = h.window
    for channel in ("lead", "check"):
        strobe = "restrobe" if channel == "lead" else "check_restrobe"
        for restrobe in (False, True):
            # The check role restores nothing below C = 3
            for c in range(1 if channel == "lead" else 3, n + 1):
                await h.reset()
                k = await broadcast_at(h, c)
                await h.cycle()
                if restrobe:
                    await h.cycle(Reports(**{strobe: True}))
                await h.cycle()
                await h.cycle(Reports(**{f"{channel}_restore": True}))
                seen = await h.cycle()
                want = c + 4 if restrobe else c + 3
                if want <= n:
                    assert seen["o_rollback_valid"] == 1, (channel, restrobe, c)
                    assert seen["o_rollback_distance"] == want, (channel, restrobe, c)
                else:
                    assert seen["o_escalate_valid"] == 1, (channel, restrobe, c)
                    assert seen["o_escalate_cause"] == ESC_DISTANCE, (channel, restrobe, c)
                assert h.now == k + (5 if restrobe else 4)
            dut._log.info("%s restore check, re-strobe %s: distances checked", channel, restrobe)

    # Drop the report when a broadcast in the check or report cycle reaches the target
    for later in (None, 1, 2):
        await h.reset()
        k = await broadcast_at(h, 1)
        await h.cycle(Reports(tcm=True, tcm_age=2) if later == 1 else None)
        seen = await h.cycle(Reports(tcm=True, tcm_age=3) if later == 2 else None)
        assert seen["o_rollback_valid"] == int(later == 1)
        seen = await h.cycle(Reports(lead_restore=True))
        assert seen["o_rollback_valid"] == int(later == 2)
        seen = await h.cycle()
        assert seen["o_rollback_valid"] == int(later is None), later
        assert seen["o_rollback_distance"] == (4 if later is None else 0), later
        assert seen["o_escalate_valid"] == 0
        dut._log.info("restore check, later broadcast in k + %s: kept %s", later, later is None)


@cocotb.test()
async def restore_check_then_short_broadcast(dut):
    """A restore check of a re-strobe that a broadcast of C = 1 follows at once
    names the target of its own channel's broadcast."""
    h = await setup(dut)
    n = h.window
    h.limit = 15
    tag = Reports(pri_store=True, pri_store_tag=True)

    # Each case gives the reports of k + 1 to k + 3. A lead tag report in the
    # first cycle after a broadcast or a re-strobe names its own cycle, C = 1.
    cases = [
        ("lockstep, check role re-strobes alone", 3, [
            Reports(check_restrobe=True, pri_store=True, pri_store_tag=True),
            Reports(),
            Reports(check_restore=True),
        ]),
        ("lockstep, both channels re-strobe", 3, [
            Reports(restrobe=True, check_restrobe=True),
            tag,
            Reports(check_restore=True),
        ]),
        ("checker leading, lead re-strobes", 1, [
            Reports(restrobe=True),
            tag,
            Reports(lead_restore=True),
        ]),
    ]
    for name, lowest, reports in cases:
        for c in range(lowest, n + 1):
            await h.reset()
            k = await broadcast_at(h, c)
            await h.cycle()
            short = None
            for rep in reports:
                seen = await h.cycle(rep)
                if seen["o_rollback_valid"] and h.now - 1 > k:
                    short = (h.now - 1 - k, seen["o_rollback_distance"])
            assert short is not None and short[1] == 1, (name, c, short)

            # Expect the report of r = k + 3 to name the target k - C
            r = k + 3
            want = r + 1 - (k - c)
            seen = await h.cycle()
            if want <= n:
                assert seen["o_rollback_valid"] == 1, (name, c, seen)
                assert seen["o_rollback_distance"] == want, (name, c, seen)
            else:
                assert seen["o_escalate_valid"] == 1, (name, c, seen)
                assert seen["o_escalate_cause"] == ESC_DISTANCE, (name, c, seen)
            dut._log.info("%s, C = %d, C = 1 in k + %d: restore check gives %s", name, c, short[0],
                          f"C = {want}" if want <= n else "an escalation by distance")


async def report_run(h, reports, period=5):
    """Give one report cycle a period and return the record seen after the escalation."""
    h.limit = len(reports) - 2
    await h.reset()
    await h.run_to(40)
    seen = None
    for rep in reports:
        await h.cycle(rep)
        seen = await h.cycle()
        for _ in range(period - 2):
            if seen["o_escalate_valid"]:
                break
            seen = await h.cycle()
    assert seen["o_escalate_valid"] == 1, "run did not escalate"
    assert record_of(seen) == (0, 0, 0, 0), "record in the escalation cycle"
    return await h.cycle()


def record_of(seen):
    return (seen["o_record_cause"], seen["o_escalate_signature"], seen["o_escalate_suspect"],
            seen["o_escalate_permanent"])


@cocotb.test()
async def permanent_runs(dut):
    """Runs of identical signatures are permanent, a differing one or a missing repair is not."""
    h = await setup(dut)
    tag = store_signature(False, 1, 3)
    word = store_signature(False, 0, 7)
    chk_word = store_signature(True, 2, 4)
    cmp = signature(1, 0x04)

    def lead(sig, repair=False):
        return Reports(pri_store=True, lead_sig=sig, lead_repair=repair)

    # Stuck tag: no repair needed
    seen = await report_run(h, [lead(tag)] * 4)
    assert record_of(seen) == (ESC_RETRY, tag, SUSPECT_PRI, 1), record_of(seen)

    # One differing broadcast ends the candidate
    seen = await report_run(h, [lead(tag), lead(tag), lead(store_signature(False, 1, 4)), lead(tag)])
    assert record_of(seen) == (ESC_RETRY, tag, SUSPECT_PRI, 0), record_of(seen)
    dut._log.info("identical and differing runs classified")

    # Stuck word: repaired each time is permanent, an unwritten repair is not
    seen = await report_run(h, [lead(word, repair=True)] * 4)
    assert record_of(seen) == (ESC_RETRY, word, SUSPECT_PRI, 1), record_of(seen)
    seen = await report_run(h, [lead(word, True), lead(word, True), lead(word), lead(word, True)])
    assert record_of(seen) == (ESC_RETRY, word, SUSPECT_PRI, 0), record_of(seen)

    # A repair written after the report cycle counts for the next one
    h.limit = 2
    await h.reset()
    await h.run_to(40)
    for _ in range(4):
        await h.cycle(lead(word))
        seen = await h.cycle(Reports(lead_repair=True))
        if seen["o_escalate_valid"]:
            break
        await h.cycle()
    assert seen["o_escalate_valid"] == 1
    seen = await h.cycle()
    assert record_of(seen) == (ESC_RETRY, word, SUSPECT_PRI, 1), record_of(seen)
    dut._log.info("repaired words classified")

    # Checker covered state beside the comparator: permanent, checker suspect
    both = Reports(chk_store=True, check_sig=chk_word, check_repair=True, output=True, cmp_groups=0x04)
    seen = await report_run(h, [both] * 4)
    assert record_of(seen) == (ESC_RETRY, chk_word, SUSPECT_CHK, 1), record_of(seen)

    # Comparator alone: permanent, channel unknown
    seen = await report_run(h, [Reports(output=True, cmp_groups=0x04)] * 4)
    assert record_of(seen) == (ESC_RETRY, cmp, SUSPECT_UNKNOWN, 1), record_of(seen)

    # A transient TCM report in one broadcast of a stuck-word run
    for at in range(4):
        run = [lead(word, True) for _ in range(4)]
        run[at] = Reports(pri_store=True, lead_sig=word, lead_repair=True, tcm=True, tcm_age=1,
                          tcm_addr=0x55)
        seen = await report_run(h, run)
        assert record_of(seen) == (ESC_RETRY, word, SUSPECT_PRI, 1), (at, record_of(seen))
    dut._log.info("checker, comparator and mixed runs classified")


@cocotb.test()
async def escalation_records(dut):
    """Every escalation cause records the first report of its report cycle."""
    h = await setup(dut)
    n = h.window
    tag = store_signature(False, 1, 3)
    chk_tag = store_signature(True, 3, 2)
    snapshot = store_signature(True, 5, 6)
    cases = [
        ("distance", Reports(tcm=True, tcm_age=n, tcm_addr=0x1234),
         (ESC_DISTANCE, signature(4, 0x1234), SUSPECT_NONE, 0)),
        ("link", Reports(links=link_report(h, h.link_ports - 1, n)),
         (ESC_LINK, signature(5, h.link_ports - 1), SUSPECT_NONE, 0)),
        ("reset", Reports(tcm=True, tcm_age=n - 1, tcm_addr=3),
         (ESC_RESET, signature(4, 3), SUSPECT_NONE, 0)),
        ("overflow", Reports(overflow=True), (ESC_OVERFLOW, 0, SUSPECT_NONE, 0)),
        ("overflow with a report", Reports(overflow=True, output=True, cmp_groups=0x81),
         (ESC_OVERFLOW, signature(1, 0x81), SUSPECT_UNKNOWN, 0)),
        ("held data", Reports(data_fault=True), (ESC_DATA, 0, SUSPECT_NONE, 0)),
        ("checker double", Reports(store_fault=True, check_double=True, check_sig=snapshot),
         (ESC_STORE, snapshot, SUSPECT_CHK, 0)),
        ("order", Reports(pri_store=True, lead_sig=tag, chk_store=True, check_sig=chk_tag,
                          output=True, tcm=True, tcm_age=n, links=link_report(h, 0, 1)),
         (ESC_DISTANCE, tag, SUSPECT_PRI, 0)),
    ]
    for name, rep, want in cases:
        await h.reset()
        await h.run_to(n - 2 if name == "reset" else 40)
        seen = await h.cycle(rep)
        assert record_of(seen) == (0, 0, 0, 0), (name, record_of(seen))
        seen = await h.cycle()
        assert seen["o_escalate_valid"] == 1, name
        assert record_of(seen) == (0, 0, 0, 0), (name, "record in the escalation cycle")
        seen = await h.cycle()
        assert record_of(seen) == want, (name, record_of(seen), want)
        await h.idle_cycles(5)
        seen = await h.cycle()
        assert record_of(seen) == want, (name, "record not held")
        dut._log.info("%s: record %s", name, want)

    # Retry limit without a surviving candidate
    seen = await report_run(h, [Reports(pri_store=True, lead_sig=tag),
                                Reports(chk_store=True, check_sig=chk_tag)])
    assert record_of(seen) == (ESC_RETRY, chk_tag, SUSPECT_CHK, 0), record_of(seen)
    dut._log.info("retry limit with no candidate left: first report of the cycle")
