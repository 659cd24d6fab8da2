"""Unit tests of the rollback coordinator against its cycle model."""

import copy
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from coord_model import (
    CHANNEL_DEFAULTS,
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
    SUSPECT_THIRD,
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
        self.fence_due = None
        self.lockstep()

    def lockstep(self, lead=0, check=None):
        """Run two channels, the primary and the checker unless named."""
        check = 1 - lead if check is None else check
        self.mode = ("lockstep", lead, check)
        self.skew = [SKEW_FENCED] * self.channels
        self.skew[lead] = 0
        self.skew[check] = 2
        self.voting = False

    def vote(self, lead=0):
        """Run all three channels, the mid channel after the lead."""
        self.mode = ("vote", lead, None)
        self.skew = [0] * self.channels
        for step in range(3):
            self.skew[(lead + step) % 3] = step
        self.voting = True

    def _apply_mode(self):
        kind, lead, check = self.mode
        if kind == "vote":
            self.vote(lead)
        else:
            self.lockstep(lead, check)

    def _apply_fence(self, fenced, rep):
        """Take the roles after a fence as the roles unit does, from the cycle after it."""
        was = self.skew[fenced]
        mid = self.skew.index(1)
        self.skew[fenced] = SKEW_FENCED
        if was != 1:
            self.skew[mid] = was
        self.voting = False
        if was == 0 and self.model.broadcasts.get(self.now) is None:
            rep.restrobe = True
            rep.void = True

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
        if self.fence_due is not None and rst_n:
            self._apply_fence(self.fence_due, rep)
        self.fence_due = None

        # Drop the reports of a fenced channel, as the roles unit does
        for c in range(self.channels):
            if self.skew[c] == SKEW_FENCED:
                for field, value in CHANNEL_DEFAULTS.items():
                    getattr(rep, "ch_" + field)[c] = value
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
        if seen["o_fence_valid"]:
            self.fence_due = seen["o_fence_channel"] - 1
        return seen

    def _compare(self, seen, want, cycle=None):
        bad = {k: (seen[k], want[k]) for k in want if seen[k] != want[k]}
        assert not bad, f"cycle {cycle}: (seen, expected) {bad}"

    async def reset(self, cycles=3):
        self._apply_mode()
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
async def restore_check_drops_state_report(dut):
    """A restore check's broadcast redoes its restore, so the state report about that restore is dropped."""
    h = await setup(dut)
    n = h.window
    for channel in ("lead", "check"):
        for c_first in range(1, min(n, 5) + 1):
            if channel == "check" and c_first < 3:
                continue
            await h.reset()
            if c_first == 4:
                await h.run_to(39)
                await h.cycle(Reports(output=True))
                k = h.now
            else:
                k = await broadcast_at(h, c_first)
            await h.cycle()
            await h.cycle()
            seen = await h.cycle(Reports(**{f"{channel}_restore": True}))
            assert h.now == k + 3
            want = c_first + 3
            seen = await h.cycle(Reports(state=True))
            if want <= n:
                # The restore check's broadcast is presented with the state report and reaches k - C'
                assert seen["o_rollback_valid"] == 1 and seen["o_rollback_distance"] == want, (channel, c_first)
                seen = await h.cycle()
                assert seen["o_rollback_valid"] == 0 and seen["o_escalate_valid"] == 0, (channel, c_first, seen)
                dut._log.info("%s restore check of C = %d: rollback of %d, state report dropped",
                              channel, c_first, want)
            else:
                assert seen["o_escalate_valid"] == 1 and seen["o_escalate_cause"] == ESC_DISTANCE
                dut._log.info("%s restore check of C = %d: escalation by distance", channel, c_first)
            await h.idle_cycles(n + 4)

    # A later broadcast that stays after the restore keeps the report
    if n >= 8:
        await h.reset()
        k = await broadcast_at(h, 2)
        await h.idle_cycles(2)
        await h.cycle(Reports(tcm=True, tcm_age=0))  # names k + 2, broadcast k + 3, C = 1
        seen = await h.cycle(Reports(state=True))
        assert seen["o_rollback_valid"] == 1 and seen["o_rollback_distance"] == 1, seen
        seen = await h.cycle()
        assert seen["o_rollback_valid"] == 1 and seen["o_rollback_distance"] == 7, seen
        dut._log.info("state report kept when the later broadcast does not reach the snapshot's cycle")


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
            # In k + 3 the report is about the broadcast's state, which the re-strobe loaded again from
            # the same snapshot, so it is dropped. In k + 4 it is about the re-strobe's state.
            if not late:
                assert seen["o_rollback_valid"] == 0 and seen["o_escalate_valid"] == 0, (c, seen)
                dut._log.info("C = %d, state report in k + 3 dropped by the re-strobe", c)
            else:
                want = c + 6
                if want <= n:
                    assert seen["o_rollback_valid"] == 1 and seen["o_rollback_distance"] == want
                    assert h.model.broadcasts[h.now - 1] == want
                else:
                    assert seen["o_escalate_valid"] == 1 and seen["o_escalate_cause"] == ESC_DISTANCE
                dut._log.info("C = %d, state report in k + 4 gives %d", c, want)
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


# Voting mode and degradation, in the Large build

def voting_test(**kwargs):
    return cocotb.test(skip=BUILD == "small", **kwargs)


def events_of(h, seen, events):
    """Note the broadcasts, fences, escalations and degradations of the cycle just checked."""
    cycle = h.now - 1
    if seen["o_rollback_valid"]:
        events.append(("rollback", cycle, seen["o_rollback_distance"], seen["o_retry_count"]))
    if seen["o_fence_valid"]:
        events.append(("fence", cycle, seen["o_fence_channel"]))
    if seen["o_degrade_valid"]:
        events.append(("degrade", cycle, seen["o_degrade_channel"], seen["o_degrade_cause"],
                       seen["o_degrade_signature"]))
    if seen["o_escalate_valid"]:
        events.append(("escalate", cycle, seen["o_escalate_cause"]))


async def run_reports(h, reports, period=5, follow=None, tail=None):
    """Give each report and period - 1 quiet cycles after it, the first of them
    follow, and return the events."""
    events = []
    for rep in reports:
        for step in range(period):
            now = rep if step == 0 else (follow if step == 1 else None)
            events_of(h, await h.cycle(now), events)
    for _ in range(tail if tail is not None else period):
        events_of(h, await h.cycle(), events)
    return events


def kinds(events, kind):
    return [e for e in events if e[0] == kind]


def channel_report(c, sig, tag=True):
    """A covered-state report of channel c with a signature that takes no repair."""
    store = [False] * 3
    tags = [False] * 3
    sigs = [0] * 3
    store[c] = True
    tags[c] = tag
    sigs[c] = sig
    return Reports(ch_store=store, ch_tag=tags, ch_sig=sigs)


def channel_double(c, where=0, sig=None):
    double = [False] * 3
    wheres = [0] * 3
    sigs = [0] * 3
    double[c] = True
    wheres[c] = where
    sigs[c] = sig if sig is not None else store_signature(c, {1: 1, 3: 3, 4: 4, 5: 5}.get(where, 0), 9)
    return Reports(ch_double=double, ch_where=wheres, ch_sig=sigs)


async def restart(h, lead=0, at=40, limit=DEFAULT_LIMIT, vote=True):
    h.limit = limit
    if vote:
        h.vote(lead)
    else:
        h.lockstep(lead)
    await h.reset()
    await h.run_to(at)


@voting_test()
async def voting_store_ages(dut):
    """Each channel's covered-state reports are aged from its own skew, in every
    voting order and with the checker leading in lockstep."""
    h = await setup(dut)
    n = h.window
    checked = 0
    modes = [("vote", lead) for lead in range(3)] + [("lockstep", 1)]
    for kind, lead in modes:
        for c in range(3):
            await restart(h, lead, vote=kind == "vote")
            s = h.skew[c]
            if s == SKEW_FENCED:
                continue
            for tag in (False, True):
                for c_first in (1, 2, 4, n):
                    for delay in range(0, 5):
                        await h.reset(1)
                        k = await broadcast_at(h, c_first)
                        await h.idle_cycles(delay)
                        r = h.now
                        named, own = r - 1 - s, r - s

                        def discarded(x):
                            return k - c_first <= x <= k

                        await h.cycle(channel_report(c, store_signature(c, 1, 2), tag))
                        seen = await h.cycle()
                        if not discarded(named):
                            want = r + 1 - named
                        elif tag and not discarded(own):
                            want = r + 1 - own
                        else:
                            want = None
                        assert seen["o_rollback_valid"] == int(want is not None), \
                            (kind, lead, c, tag, c_first, delay, seen)
                        if want is not None:
                            assert seen["o_rollback_distance"] == want, (kind, lead, c, tag, seen)
                        checked += 1
        dut._log.info("%s, lead %d: covered-state ages by skew checked", kind, lead)
    dut._log.info("%d placements checked", checked)


async def degrade_by_double(h, c, lead=0):
    """Fence channel c through a double in its register file, and return the fence cycle."""
    await restart(h, lead)
    events = await run_reports(h, [channel_double(c)], period=2, tail=0)
    fence = kinds(events, "fence")
    assert len(fence) == 1 and fence[0][2] == c + 1, events
    return fence[0][1]


@voting_test()
async def skew_change_ages(dut):
    """Across a fence, a read report takes the skew of the cycle it read in, and a
    tag report the skew of its own cycle."""
    h = await setup(dut)
    checked = 0
    for lead, fenced in ((0, 2), (0, 0), (1, 1), (2, 0)):
        for tag in (False, True):
            for offset in range(1, 7):
                for c in range(3):
                    if c == fenced:
                        continue
                    k = await degrade_by_double(h, fenced, lead)
                    c_k = h.model.broadcasts[k]
                    before = list(h.model.skews[k])

                    # Take the new roles as the roles unit does
                    after = list(before)
                    after[fenced] = SKEW_FENCED
                    if before[fenced] != 1:
                        after[before.index(1)] = before[fenced]
                    await h.run_to(k + offset)
                    r = h.now

                    def skew_at(x, channel=c):
                        return before[channel] if x <= k else after[channel]

                    named, own = r - 1 - skew_at(r - 1), r - skew_at(r)
                    gone = set(range(k - c_k, k + 1))
                    if before[fenced] == 0:
                        gone.add(k + 1)  # the lead void
                    if named not in gone:
                        want = r + 1 - named
                    elif tag and own not in gone:
                        want = r + 1 - own
                    else:
                        want = None
                    await h.cycle(channel_report(c, store_signature(c, 1, 2), tag))
                    assert h.skew == after, (h.skew, after)
                    seen = await h.cycle()
                    assert seen["o_rollback_valid"] == int(want is not None), \
                        (lead, fenced, tag, offset, c, seen)
                    if want is not None:
                        assert seen["o_rollback_distance"] == want, (lead, fenced, offset, c, seen)
                    checked += 1
        dut._log.info("lead %d, channel %d fenced: reports after the fence checked", lead, fenced)
    dut._log.info("%d placements checked", checked)


@voting_test()
async def parity_reports(dut):
    """Skew-line parity gives C = 3 at tap 1 and C = 4 at tap 2, operand parity
    follows the comparator report, and each is dropped on discarded work."""
    h = await setup(dut)
    n = h.window
    cases = [
        ("tap 1", Reports(tap1=True), 3),
        ("tap 2", Reports(tap2=True), 4),
        ("lead state", Reports(parity_state=[True, False, False]), 4),
        ("check output", Reports(parity_output=[0, 0, 0x10]), 4),
    ]
    for name, rep, want in cases:
        await restart(h)
        await h.cycle(rep)
        seen = await h.cycle()
        assert seen["o_rollback_valid"] == 1 and seen["o_rollback_distance"] == want, (name, seen)
        dropped = kept = 0
        for c_first in range(1, n + 1):
            for delay in range(0, 4):
                await h.reset(1)
                k = await broadcast_at(h, c_first)
                await h.idle_cycles(delay)
                named = h.now + 1 - want
                await h.cycle(rep)
                seen = await h.cycle()
                live = not (k - c_first <= named <= k)
                if "state" in name and named == k:
                    live = False  # retargeted onto the snapshot, checked below
                    continue
                assert seen["o_rollback_valid"] == int(live), (name, c_first, delay, seen)
                dropped += int(not live)
                kept += int(live)
        dut._log.info("%s: C = %d, %d dropped and %d kept after a broadcast", name, want,
                      dropped, kept)

    # Operand state parity in the first cycle after a restore names the cycle
    # before the snapshot, as the state report does
    for c_first in (1, 3):
        await restart(h)
        k = await broadcast_at(h, c_first)
        await h.run_to(k + 3)
        await h.cycle(Reports(parity_state=[False, True, False]))
        seen = await h.cycle()
        assert seen["o_rollback_valid"] == 1 and seen["o_rollback_distance"] == c_first + 5, seen
    dut._log.info("operand state parity retargeted after a restore")

    # The first check point gives the signature, which comes before the
    # comparator's and the TCM's and names no channel
    cases = [
        (Reports(tcm=True, tcm_age=n, output=True, parity_state=[False, True, False],
                 parity_output=[0, 0x06, 0x80]), ESC_DISTANCE, (3 << 8) | 0x07),
        (Reports(tap2=True, parity_output=[0x10, 0, 0], links=link_report(h, 0, n)), ESC_LINK,
         1 << 8),
        (Reports(tap1=True, tap2=True, tcm=True, tcm_age=n), ESC_DISTANCE, 0),
    ]
    for rep, cause, location in cases:
        await restart(h)
        await h.cycle(rep)
        await h.cycle()
        seen = await h.cycle()
        assert record_of(seen) == (cause, signature(7, location), SUSPECT_NONE, 0), record_of(seen)
    dut._log.info("parity signatures name the first check point and its groups")


def assert_fence(events, k_expected, channel, cause, sig):
    fence = kinds(events, "fence")
    degrade = kinds(events, "degrade")
    assert [e[1:] for e in fence] == [(k_expected, channel)], events
    assert [e[1:] for e in degrade] == [(k_expected + 1, channel, cause, sig)], events
    assert not kinds(events, "escalate"), events


@voting_test()
async def degrade_retry_limit(dut):
    """A retry-limit run whose candidates name one channel fences it: a covered-state
    candidate names its channel and a comparator candidate its odd channel."""
    h = await setup(dut)
    limit = DEFAULT_LIMIT
    for lead in range(3):
        for c in range(3):
            for detector in ("covered state", "comparator"):
                await restart(h, lead)
                if detector == "covered state":
                    sig = store_signature(c, 1, 5)
                    events = await run_reports(h, [channel_report(c, sig)] * (limit + 2))
                else:
                    sig = signature(1, (c + 1) << 8 | 0x02)
                    events = await run_reports(h, [Reports(output=True, cmp_groups=0x02)] * (limit + 2),
                                               follow=Reports(odd=c + 1))
                rollbacks = kinds(events, "rollback")
                assert [e[3] for e in rollbacks] == list(range(limit + 2)), events
                k = rollbacks[-1][1]
                assert_fence(events, k, c + 1, ESC_RETRY, sig)
                seen = await h.cycle()
                assert seen["o_retry_count"] == 0 and seen["o_degraded"] == 1
                assert h.skew[c] == SKEW_FENCED and not h.voting
            dut._log.info("lead %d: retry-limit runs fence channel %d", lead, c)


async def no_verdict(h, reports, follow=None, cause=ESC_RETRY):
    """Run the reports to a deferral without a verdict and return the events and the record."""
    events = await run_reports(h, reports, follow=follow, tail=2)
    escalations = kinds(events, "escalate")
    rollbacks = kinds(events, "rollback")
    assert not kinds(events, "fence"), events
    assert len(escalations) == 1 and escalations[0][2] == cause, events
    k = rollbacks[-1][1]
    assert escalations[0][1] == k + 1, events
    seen = await h.cycle()
    return events, record_of(seen), seen


@voting_test()
async def degrade_without_verdict(dut):
    """A run whose candidates name no channel, or two, or keep a parity candidate,
    escalates in the cycle after its broadcast with the record of its report cycle."""
    h = await setup(dut)
    limit = DEFAULT_LIMIT
    count = limit + 2
    cmp_none = signature(1, 0x02)

    # Comparator naming no channel
    await restart(h)
    events, record, seen = await no_verdict(h, [Reports(output=True, cmp_groups=0x02)] * count)
    assert record == (ESC_RETRY, cmp_none, SUSPECT_UNKNOWN, 1), record
    assert seen["o_retry_count"] == limit + 1 and seen["o_safe_state"] == 1
    dut._log.info("comparator without an odd channel: escalation, retry count %d", limit + 1)

    # Two channels' covered state
    both = Reports(ch_store=[True, False, True], ch_tag=[True, False, True],
                   ch_sig=[store_signature(0, 1, 4), 0, store_signature(2, 3, 1)])
    await restart(h)
    events, record, _ = await no_verdict(h, [both] * count)
    assert record == (ESC_RETRY, store_signature(0, 1, 4), SUSPECT_PRI, 1), record

    # Covered state of one channel, the comparator naming another
    mixed = Reports(output=True, cmp_groups=0x01, ch_store=[False, True], ch_tag=[False, True],
                    ch_sig=[0, store_signature(1, 1, 6)])
    await restart(h)
    events, record, _ = await no_verdict(h, [mixed] * count, follow=Reports(odd=3))
    assert record == (ESC_RETRY, store_signature(1, 1, 6), SUSPECT_CHK, 1), record
    dut._log.info("candidates naming two channels: escalation")

    # A parity candidate left beside a covered-state candidate
    with_parity = channel_report(2, store_signature(2, 1, 7))
    with_parity.tap2 = True
    await restart(h)
    events, record, _ = await no_verdict(h, [with_parity] * count)
    assert record == (ESC_RETRY, store_signature(2, 1, 7), SUSPECT_THIRD, 1), record

    # Parity alone
    await restart(h)
    events, record, _ = await no_verdict(h, [Reports(tap1=True)] * count)
    assert record == (ESC_RETRY, signature(7, 0), SUSPECT_NONE, 1), record
    dut._log.info("parity candidates rule the degradation out")

    # No candidate left: the record takes the first report of the cycle
    run = [channel_report(0, store_signature(0, 1, 1))] * (count - 1) + \
        [channel_report(1, store_signature(1, 1, 2))]
    await restart(h)
    events, record, _ = await no_verdict(h, run)
    assert record == (ESC_RETRY, store_signature(1, 1, 2), SUSPECT_CHK, 0), record

    # A report in the cycle after the deferral gets no broadcast
    await restart(h)
    events = await run_reports(h, [Reports(output=True, cmp_groups=0x02)] * (count - 1), tail=0)
    await h.cycle(Reports(output=True, cmp_groups=0x02))
    seen = await h.cycle(Reports(tcm=True, tcm_age=5))
    assert seen["o_rollback_valid"] == 1
    seen = await h.cycle()
    assert seen["o_rollback_valid"] == 0 and seen["o_escalate_valid"] == 1
    assert seen["o_escalate_cause"] == ESC_RETRY
    dut._log.info("no broadcast beside the deferred escalation")


@voting_test()
async def degrade_stored_state(dut):
    """A double confined to one channel fences it, doubles in two channels escalate,
    and without degradation a double escalates at once."""
    h = await setup(dut)
    n = h.window
    for lead in range(3):
        for c in range(3):
            for where, name in ((0, "read"), (1, "tag"), (4, "scrub")):
                await restart(h, lead)
                rep = channel_double(c, where)
                events = await run_reports(h, [rep], period=2, tail=3)
                rollbacks = kinds(events, "rollback")
                assert len(rollbacks) == 1 and rollbacks[0][2] == 2 + h.model.skews[40][c], events
                assert_fence(events, rollbacks[0][1], c + 1, ESC_STORE, rep.ch_sig[c])
            dut._log.info("lead %d: doubles of channel %d fence it", lead, c)

    # A double in the snapshot restored by a broadcast names its target
    for c_first in (1, 2, n - 2, n - 1):
        await restart(h)
        k = await broadcast_at(h, c_first)
        await h.cycle()
        events = await run_reports(h, [channel_double(0, 5)], period=2, tail=3)
        if c_first + 2 <= n:
            rollbacks = kinds(events, "rollback")
            assert rollbacks[0][1:3] == (k + 2, c_first + 2), events
            assert_fence(events, k + 2, 1, ESC_STORE, store_signature(0, 5, 9))
        else:
            assert [e[1:] for e in kinds(events, "escalate")] == [(k + 2, ESC_STORE)], events
        dut._log.info("snapshot double after C = %d: %s", c_first,
                      "fence" if c_first + 2 <= n else "escalation")

    # Doubles in two channels
    two = Reports(ch_double=[True, True, False], ch_sig=[store_signature(0, 0, 3),
                                                         store_signature(1, 2, 4), 0])
    await restart(h)
    events, record, _ = await no_verdict(h, [two], cause=ESC_STORE)
    assert record == (ESC_STORE, store_signature(0, 0, 3), SUSPECT_PRI, 0), record

    # Degradation disabled, and lockstep: the double escalates in the next cycle
    for enable, vote in ((False, True), (True, False)):
        h.degrade_enable = enable
        await restart(h, vote=vote)
        events = await run_reports(h, [channel_double(1)], period=2, tail=2)
        assert [e[0] for e in events] == ["escalate"] and events[0][2] == ESC_STORE, events
        assert events[0][1] == 41, events
    h.degrade_enable = True
    dut._log.info("two channels, degradation disabled and lockstep escalate")


@voting_test()
async def degrade_cycle_k(dut):
    """The cycle after a deferral: no retry limit, an escalation there wins over the
    verdict, and a broadcast there is the first of a new run."""
    h = await setup(dut)
    n = h.window
    sig = store_signature(0, 1, 5)
    run = [channel_report(0, sig)] * (DEFAULT_LIMIT + 1)

    async def to_deferral():
        await restart(h)
        await run_reports(h, run, tail=0)
        await h.cycle(channel_report(0, sig))
        return h.now

    # A report in k that would pass the limit broadcasts, and is not a retry
    k = await to_deferral()
    seen = await h.cycle(Reports(tcm=True, tcm_age=3, tcm_addr=0x44))
    assert seen["o_fence_valid"] == 1 and seen["o_retry_count"] == DEFAULT_LIMIT + 1
    seen = await h.cycle()
    assert seen["o_rollback_valid"] == 1 and seen["o_rollback_distance"] == 4
    assert seen["o_retry_count"] == 0 and seen["o_degrade_valid"] == 1
    assert h.now - 1 == k + 1
    dut._log.info("a report in k broadcasts in k + 1 with a fresh count")

    # An escalation in k takes precedence, with the record of cycle k
    cases = [
        ("double of another channel", channel_double(1, 0, store_signature(1, 0, 8)),
         (ESC_STORE, store_signature(1, 0, 8), SUSPECT_CHK, 0)),
        ("overflow", Reports(overflow=True), (ESC_OVERFLOW, 0, SUSPECT_NONE, 0)),
        ("distance", Reports(tcm=True, tcm_age=n, tcm_addr=0x21),
         (ESC_DISTANCE, signature(4, 0x21), SUSPECT_NONE, 0)),
        ("held data", Reports(data_fault=True), (ESC_DATA, 0, SUSPECT_NONE, 0)),
    ]
    for name, rep, want in cases:
        await to_deferral()
        seen = await h.cycle(rep)
        assert seen["o_rollback_valid"] == 1 and seen["o_fence_valid"] == 0, (name, seen)
        seen = await h.cycle()
        assert seen["o_escalate_valid"] == 1 and seen["o_degrade_valid"] == 0, (name, seen)
        seen = await h.cycle()
        assert record_of(seen) == want and seen["o_degraded"] == 0, (name, record_of(seen))
        dut._log.info("%s in k: escalation with the record of k", name)


def restore_check(c):
    restore = [False] * 3
    restore[c] = True
    return Reports(ch_restore=restore)


@voting_test()
async def degrade_restore_check(dut):
    """A restore check of one channel alone is a double of that channel: it fences
    the channel with cause 7 and the restore check's signature, or escalates with
    cause 7 when C + 3 passes N. Checks of two channels stay ordinary reports."""
    h = await setup(dut)
    n = h.window
    for lead in range(3):
        for c in range(3):
            # Restore check after a comparator rollback, C = 4 + 3
            await restart(h, lead)
            k = await broadcast_at(h, 4, 44)
            await h.idle_cycles(2)
            events = await run_reports(h, [restore_check(c)], period=2, tail=3)
            rollbacks = kinds(events, "rollback")
            assert [e[1:3] for e in rollbacks] == [(k + 3, 7)], events
            assert_fence(events, k + 3, c + 1, ESC_STORE, store_signature(c, 8, 0))
        dut._log.info("lead %d: a restore check of one channel fences it", lead)

    # A read report of the same channel in the report cycle leaves the signature
    # to the restore check
    await restart(h)
    k = await broadcast_at(h, 4, 44)
    await h.idle_cycles(2)
    rep = channel_report(2, store_signature(2, 0, 6), tag=False)
    rep.ch_restore = [False, False, True]
    events = await run_reports(h, [rep], period=2, tail=3)
    assert_fence(events, k + 3, 3, ESC_STORE, store_signature(2, 8, 0))
    dut._log.info("restore check with a read report of its channel: restore-check signature")

    # Too far to broadcast: cause 7, not cause 1
    await restart(h)
    k = await broadcast_at(h, n - 2, 44)
    await h.idle_cycles(2)
    events = await run_reports(h, [restore_check(1)], period=2, tail=2)
    assert [e[1:] for e in kinds(events, "escalate")] == [(k + 3, ESC_STORE)], events
    assert not kinds(events, "rollback") and not kinds(events, "fence"), events
    seen = await h.cycle()
    assert record_of(seen) == (ESC_STORE, store_signature(1, 8, 0), SUSPECT_CHK, 0), record_of(seen)
    dut._log.info("restore check with C + 3 above N escalates with cause 7")

    # Two channels: an ordinary report, a retry and no deferral
    for pair in ((0, 1), (1, 2), (0, 2)):
        await restart(h)
        k = await broadcast_at(h, 4, 44)
        await h.idle_cycles(2)
        both = Reports(ch_restore=[c in pair for c in range(3)])
        events = await run_reports(h, [both], period=2, tail=3)
        assert [e[1:] for e in kinds(events, "rollback")] == [(k + 3, 7, 1)], events
        assert not kinds(events, "fence") and not kinds(events, "escalate"), events
    dut._log.info("restore checks of two channels stay ordinary reports")

    # Lockstep and degradation disabled: the second restore check passes N
    for enable, vote in ((False, True), (True, False)):
        h.degrade_enable = enable
        await restart(h, vote=vote)
        k = await broadcast_at(h, 4, 44)
        await h.idle_cycles(2)
        events = await run_reports(h, [restore_check(0)], period=2, tail=0)
        assert [e[1:3] for e in kinds(events, "rollback")] == [(k + 3, 7)], events
        await h.idle_cycles(1)
        events = await run_reports(h, [restore_check(0)], period=2, tail=2)
        assert [e[1:] for e in kinds(events, "escalate")] == [(k + 6, ESC_DISTANCE)], events
        assert not kinds(events, "fence"), events
    h.degrade_enable = True
    dut._log.info("lockstep and degradation disabled: restore checks escalate by distance")


@voting_test()
async def degrade_drops_own_double(dut):
    """A double of the channel that the verdict of k fences, found in k, is dropped
    with the fence. One of another channel, or one beside another escalation,
    escalates with the record of cycle k."""
    h = await setup(dut)
    n = h.window
    for lead in range(3):
        for c in range(3):
            # A word read in two consecutive cycles
            await restart(h, lead)
            rep = channel_double(c, 0, store_signature(c, 0, 12))
            events = await run_reports(h, [rep, rep], period=1, tail=4)
            rollbacks = kinds(events, "rollback")
            assert len(rollbacks) == 1, events
            assert_fence(events, rollbacks[0][1], c + 1, ESC_STORE, store_signature(c, 0, 12))

            # A double of the fenced channel in k after a retry-limit deferral
            await restart(h, lead)
            sig = store_signature(c, 1, 5)
            events = await run_reports(h, [channel_report(c, sig)] * (DEFAULT_LIMIT + 1), tail=0)
            events_of(h, await h.cycle(channel_report(c, sig)), events)
            k = h.now
            events += await run_reports(h, [channel_double(c, 0)], period=1, tail=3)
            assert_fence(events, k, c + 1, ESC_RETRY, sig)
            assert len(kinds(events, "rollback")) == DEFAULT_LIMIT + 2, events
        dut._log.info("lead %d: doubles of the fenced channel in k dropped with the fence", lead)

    # Another channel, and the fenced channel beside an escalation by distance
    cases = [
        ("double of another channel", [channel_double(0, 0), channel_double(1, 0, store_signature(1, 0, 3))],
         (ESC_STORE, store_signature(1, 0, 3), SUSPECT_CHK, 0)),
        ("double of the fenced channel and a distance", [
            channel_double(2, 0, store_signature(2, 0, 4)),
            Reports(ch_double=[False, False, True], ch_sig=[0, 0, store_signature(2, 0, 5)], tcm=True,
                    tcm_age=n, tcm_addr=0x12)],
         (ESC_STORE, store_signature(2, 0, 5), SUSPECT_THIRD, 0)),
    ]
    for name, reports, want in cases:
        await restart(h)
        events = await run_reports(h, reports, period=1, tail=2)
        assert len(kinds(events, "rollback")) == 1 and not kinds(events, "fence"), (name, events)
        k = kinds(events, "rollback")[0][1]
        assert [e[1:] for e in kinds(events, "escalate")] == [(k + 1, ESC_STORE)], (name, events)
        seen = await h.cycle()
        assert record_of(seen) == want and seen["o_degraded"] == 0, (name, record_of(seen))
        dut._log.info("%s in k: escalation with the record of k", name)

    # Restore checks in k: the fenced channel's is dropped, another's escalates
    for other in (False, True):
        await restart(h)
        await broadcast_at(h, 3, 44)
        await h.idle_cycles(1)
        tag = channel_double(0, 1, store_signature(0, 1, 2))
        events = await run_reports(h, [tag, restore_check(1 if other else 0)], period=1, tail=3)
        if other:
            assert not kinds(events, "fence") and [e[2] for e in kinds(events, "escalate")] == [ESC_STORE], \
                events
        else:
            assert_fence(events, 46, 1, ESC_STORE, store_signature(0, 1, 2))
            assert [e[1:3] for e in kinds(events, "rollback")] == [(46, 1)], events
        dut._log.info("restore check of %s channel in k: %s", "another" if other else "the fenced",
                      "escalation" if other else "dropped")


@voting_test()
async def fence_then_old_state_report(dut):
    """A state report after a fence that names a cycle before the fence's target:
    within N only after a lead fence with C = 2, an escalation by distance after
    a check fence, and a link report after a check fence broadcasts C = 7."""
    h = await setup(dut)
    n = h.window
    assert n == 8

    # Lead fence at k with C = 2, lead void in k + 1, report of k + 4 names k - 3
    k = await degrade_by_double(h, 0)
    assert h.model.broadcasts[k] == 2
    await h.run_to(k + 4)
    await h.cycle(Reports(state=True, cmp_groups=0x01))
    seen = await h.cycle()
    assert seen["o_rollback_valid"] == 1 and seen["o_rollback_distance"] == 8, seen
    assert seen["o_escalate_valid"] == 0
    dut._log.info("lead fence with C = 2: the state report of k + 4 gives C = 8")

    # Lead fence with C = 4 from a comparator run: C = 10
    await restart(h)
    run = Reports(output=True, cmp_groups=0x02)
    await run_reports(h, [run] * (DEFAULT_LIMIT + 1), follow=Reports(odd=1), tail=0)
    await h.cycle(run)
    k = h.now
    seen = await h.cycle(Reports(odd=1))
    assert seen["o_fence_valid"] == 1 and seen["o_fence_channel"] == 1, seen
    assert h.model.broadcasts[k] == 4
    await h.run_to(k + 4)
    await h.cycle(Reports(state=True, cmp_groups=0x01))
    seen = await h.cycle()
    assert seen["o_escalate_valid"] == 1 and seen["o_escalate_cause"] == ESC_DISTANCE, seen
    dut._log.info("lead fence with C = 4: the state report of k + 4 escalates by distance")

    # Check fence at k with C = 4, report of k + 3 names k - 5, C = 9
    k = await degrade_by_double(h, 2)
    assert h.model.broadcasts[k] == 4
    await h.run_to(k + 3)
    await h.cycle(Reports(state=True, cmp_groups=0x01))
    seen = await h.cycle()
    assert seen["o_escalate_valid"] == 1 and seen["o_escalate_cause"] == ESC_DISTANCE, seen
    dut._log.info("check fence with C = 4: the state report of k + 3 escalates by distance")

    # Check fence at k with C = 4, link report in k + 1 naming k - 5, C = 7
    k = await degrade_by_double(h, 2)
    await h.cycle(Reports(links=link_report(h, 0, 6)))
    seen = await h.cycle()
    assert seen["o_rollback_valid"] == 1 and seen["o_rollback_distance"] == 7, seen
    assert seen["o_escalate_valid"] == 0
    dut._log.info("check fence: a link report in k + 1 naming k - 5 gives C = 7")


@voting_test()
async def degrade_new_run(dut):
    """After a fence the count and window start again: a report within N cycles is
    no retry, and the lockstep left escalates at its own limit with its record."""
    h = await setup(dut)
    n = h.window
    for fenced in range(3):
        for gap in (2, n):
            k = await degrade_by_double(h, fenced)
            await h.run_to(k + gap)
            await h.cycle(Reports(tcm=True, tcm_age=0))
            seen = await h.cycle()
            assert seen["o_rollback_valid"] == 1 and seen["o_retry_count"] == 0, (fenced, gap, seen)
        dut._log.info("channel %d fenced: the next broadcast is no retry", fenced)

    # A second permanent fault escalates as in lockstep
    k = await degrade_by_double(h, 0)
    await h.run_to(k + 5)
    events = await run_reports(h, [Reports(output=True, cmp_groups=0x08)] * (DEFAULT_LIMIT + 2),
                               tail=2)
    escalations = kinds(events, "escalate")
    assert len(escalations) == 1 and escalations[0][2] == ESC_RETRY, events
    assert len(kinds(events, "rollback")) == DEFAULT_LIMIT + 1 and not kinds(events, "fence")
    seen = await h.cycle()
    assert record_of(seen) == (ESC_RETRY, signature(1, 0x08), SUSPECT_UNKNOWN, 1)
    assert (seen["o_degrade_channel"], seen["o_degrade_cause"]) == (1, ESC_STORE)
    dut._log.info("second fault after a degradation escalates with its record")

    # The lead void of a lead fence is discarded, and a report older than the
    # fence sets the distance in the lead's timeline
    k = await degrade_by_double(h, 0)
    seen = await h.cycle(Reports(links=link_report(h, 0, 6)))
    assert seen["o_lead_stall"] == 1
    seen = await h.cycle()
    assert seen["o_rollback_valid"] == 1 and seen["o_rollback_distance"] == 7, seen
    k = await degrade_by_double(h, 0)
    await h.run_to(k + 3)
    await h.cycle(Reports(tcm=True, tcm_age=2))
    seen = await h.cycle()
    assert seen["o_rollback_valid"] == 0, "report about the lead void kept"
    await h.cycle(Reports(tcm=True, tcm_age=2))
    seen = await h.cycle()
    assert seen["o_rollback_valid"] == 1 and seen["o_rollback_distance"] == 3
    dut._log.info("lead void and the report older than the fence checked")


@voting_test()
async def degrade_records(dut):
    """The degradation record holds from the cycle after the fence until reset, and
    a degradation disabled leaves voting mode to escalate as lockstep does."""
    h = await setup(dut)
    sig = store_signature(1, 2, 11)
    await restart(h, 2)
    before = await h.cycle()
    assert (before["o_degrade_channel"], before["o_degrade_cause"], before["o_degrade_signature"],
            before["o_degraded"]) == (0, 0, 0, 0)
    events = await run_reports(h, [channel_double(1, 0, sig)], period=2, tail=12)
    assert_fence(events, 42, 2, ESC_STORE, sig)
    seen = await h.cycle()
    assert (seen["o_degrade_channel"], seen["o_degrade_cause"], seen["o_degrade_signature"],
            seen["o_degraded"], seen["o_degrade_valid"]) == (2, ESC_STORE, sig, 1, 0)
    assert seen["o_safe_state"] == 0 and record_of(seen) == (0, 0, 0, 0)
    await h.reset()
    seen = await h.cycle()
    assert (seen["o_degrade_channel"], seen["o_degraded"]) == (0, 0)
    dut._log.info("degradation record held until reset")

    # Degradation disabled: the retry limit escalates in the cycle after its report
    h.degrade_enable = False
    await restart(h)
    events = await run_reports(h, [channel_report(0, store_signature(0, 1, 3))] * 4, tail=2)
    assert len(kinds(events, "rollback")) == 3 and not kinds(events, "fence"), events
    r = 40 + 15
    assert kinds(events, "escalate") == [("escalate", r + 1, ESC_RETRY)], events
    h.degrade_enable = True
    dut._log.info("degradation disabled: voting mode escalates as lockstep")

    # A deferral at the top limit leaves the count at 15
    await restart(h, limit=15)
    events = await run_reports(h, [Reports(output=True, cmp_groups=0x02)] * 17, tail=2)
    assert [e[2] for e in kinds(events, "escalate")] == [ESC_RETRY], events
    assert [e[3] for e in kinds(events, "rollback")][-2:] == [15, 15], events
    seen = await h.cycle()
    assert seen["o_retry_count"] == 15 and seen["o_safe_state"] == 1
    dut._log.info("retry count stops at 15")


def voting_random_reports(h, rng, p, fault):
    """Random reports of the running channels, and now and then a repeating fault."""
    model = h.model
    r = h.now
    running = [c for c in range(3) if h.skew[c] != SKEW_FENCED]
    links = [(rng.random() < p / 3, rng.choice(range(0, h.window + 2))) for _ in range(h.link_ports)]
    rep = Reports(
        state=rng.random() < p,
        output=rng.random() < p,
        cmp_groups=rng.choice([1, 2, 6]),
        tcm=rng.random() < p,
        tcm_age=rng.choice([2, 2, rng.randrange(0, 9)]),
        tcm_addr=rng.choice([0x10, 0x7F3]),
        links=links,
        tap1=rng.random() < p / 4,
        tap2=rng.random() < p / 4,
        parity_state=[rng.random() < p / 8 for _ in range(3)],
        parity_output=[rng.choice([0x02, 0x40]) if rng.random() < p / 8 else 0 for _ in range(3)],
        data_fault=rng.random() < 0.0003,
    )
    broadcast_before = (r - 1) in model.broadcasts and r not in model.broadcasts
    for c in running:
        rep.ch_store[c] = rng.random() < p
        rep.ch_tag[c] = rep.ch_store[c] and rng.random() < 0.5
        rep.ch_sig[c] = rng.choice([store_signature(c, 0, 5), store_signature(c, 1, 3),
                                    store_signature(c, 8, 0)])
        rep.ch_repair[c] = rng.random() < 0.3
        rep.ch_overflow[c] = rng.random() < 0.0002
        rep.ch_restore[c] = (r - 2) in model.targets[c] and rng.random() < 0.05
        restored = (r - 1) in model.targets[c] and (r - 1) in model.broadcasts
        if rng.random() < 0.002:
            rep.ch_double[c] = True
            rep.ch_where[c] = rng.choice([0, 1, 2, 3, 4] + ([5, 5] if restored else []))
        elif restored and rng.random() < 0.01:
            rep.ch_double[c] = True
            rep.ch_where[c] = 5
        rep.ch_restrobe[c] = broadcast_before and restored and rng.random() < 0.2
    lead = h.lead
    rep.restrobe = lead is not None and rep.ch_restrobe[lead]
    before = model.pending["rep"] if model.pending is not None else None
    cmp_before = before is not None and (before.output or before.state)
    rep.odd = rng.choice([0, 0, 1, 2, 3]) if cmp_before else 0

    # Repeat one fault with the same signature, as a stuck bit does
    if fault is not None and rng.random() < 0.3:
        kind, c = fault
        if kind == "store" and h.skew[c] != SKEW_FENCED:
            rep.ch_store[c] = True
            rep.ch_tag[c] = True
            rep.ch_sig[c] = store_signature(c, 1, 7)
        elif kind == "cmp":
            rep.output = True
            rep.cmp_groups = 4
        elif kind == "parity":
            rep.tap2 = True
        elif kind == "double" and h.skew[c] != SKEW_FENCED and rng.random() < 0.2:
            rep.ch_double[c] = True
            rep.ch_where[c] = 0
        elif kind == "restore" and h.skew[c] != SKEW_FENCED and (r - 2) in model.targets[c]:
            rep.ch_restore[c] = True
    if fault is not None and fault[0] == "cmp" and cmp_before and rng.random() < 0.9:
        rep.odd = fault[1] + 1
    return rep


@voting_test()
async def random_traffic_voting(dut):
    """Seeded random reports in voting mode with repeating faults, degradations and
    resets, against the model."""
    h = await setup(dut)
    rng = random.Random(SEED + 13)
    counts = {"rollbacks": 0, "fences": 0, "deferred escalations": 0, "escalations": 0, "resets": 0}
    fault = None
    restore_fences = 0
    for _ in range(12000):
        if h.model.safe and rng.random() < 0.05 or rng.random() < 0.002:
            h.limit = rng.choice([0, 1, 2, 2, 3])
            h.degrade_enable = rng.random() < 0.9
            h.vote(rng.randrange(3))
            await h.reset(rng.randint(1, 3))
            counts["resets"] += 1
            fault = None
            continue
        if rng.random() < 0.01:
            fault = (rng.choice(["store", "store", "cmp", "parity", "double", "restore"]), rng.randrange(3))
        p = 0.04 if rng.random() < 0.5 else 0.01
        rep = voting_random_reports(h, rng, p, fault)
        deferred = h.model.deferred is not None
        seen = await h.cycle(rep)
        counts["rollbacks"] += seen["o_rollback_valid"]
        counts["fences"] += seen["o_fence_valid"]
        counts["escalations"] += seen["o_escalate_valid"]
        counts["deferred escalations"] += int(deferred and h.model.escalate_pulse)
        restore_fences += int(seen["o_degrade_valid"] and (seen["o_degrade_signature"] >> 8) & 0xF == 8)
    dut._log.info("%s, %d fences by a restore check", ", ".join(f"{v} {k}" for k, v in counts.items()),
                  restore_fences)
    assert counts["rollbacks"] > 200 and counts["fences"] > 5 and counts["deferred escalations"] > 2
    assert restore_fences > 0


@cocotb.test(skip=BUILD != "small")
async def voting_ignored_in_small(dut):
    """The two-channel build never defers: its voting input changes nothing."""
    h = await setup(dut)
    for vote in (False, True):
        await restart(h, vote=False)
        h.voting = vote
        events = await run_reports(h, [channel_double(1)], period=2, tail=2)
        assert [e[:3] for e in events] == [("escalate", 41, ESC_STORE)], events
        await restart(h, vote=False)
        h.voting = vote
        events = await run_reports(h, [channel_report(0, store_signature(0, 1, 3))] * 4, tail=2)
        assert kinds(events, "escalate") == [("escalate", 56, ESC_RETRY)], events
        assert not kinds(events, "fence") and not kinds(events, "degrade"), events
    dut._log.info("voting input ignored in the two-channel build")


@cocotb.test()
async def records_by_channel(dut):
    """The record takes covered-state signatures in the order of the physical
    channels, whichever channel leads."""
    h = await setup(dut)
    pri = store_signature(0, 1, 4)
    chk = store_signature(1, 3, 2)
    both = Reports(ch_store=[True, True], ch_tag=[True, True], ch_sig=[pri, chk])
    for lead in (0, 1):
        h.lockstep(lead)
        seen = await report_run(h, [both] * 4)
        assert record_of(seen) == (ESC_RETRY, pri, SUSPECT_PRI, 1), (lead, record_of(seen))
        h.lockstep(lead)
        seen = await report_run(h, [both] * 3 + [Reports(ch_store=[False, True], ch_sig=[0, chk])])
        assert record_of(seen) == (ESC_RETRY, chk, SUSPECT_CHK, 1), (lead, record_of(seen))
        dut._log.info("lead %d: the primary's candidate comes first, the checker's when alone", lead)
    h.lockstep(0)
