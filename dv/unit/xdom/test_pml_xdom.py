"""Unit tests of one coprocessor link, core and port clocks running apart."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from xdom_model import Coordinator, CoprocessorModel, CoreModel

SEED = 41_017
CORE_PS = 2500
PORT_PS = 4000
COMPLETE_LIMIT = 8


class Harness:
    """Drives both domains a cycle at a time and checks them against the models."""

    def __init__(self, dut, seed, phase=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.window = int(dut.WINDOW.value)
        self.reach = int(dut.REACH.value)
        self.core = CoreModel(random.Random(seed + 1))
        self.cop = CoprocessorModel(random.Random(seed + 2), self.reach)
        self.coord = Coordinator(self.window)
        self.phase = self.rng.randrange(0, PORT_PS, 10) if phase is None else phase
        self.core_cycle = 0
        self.port_cycle = 0
        self.core_reset = False
        self.port_reset = False
        self.hold_rate = 0.0
        self.safe_state = False
        self.running = False
        self.core_clock = None
        self.port_clock = None
        self.completions = []
        self.open_rollback = None
        self.cop_request_first = []
        self.cop_response_first = []
        self.core_first = []

    # Clocks and resets

    async def start(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_port_rst_n.value = 0
        self._idle_inputs()
        self.core_clock = Clock(dut.i_clk, CORE_PS, unit="ps")
        self.core_clock.start()
        await Timer(self.phase + 1, unit="ps")
        self.port_clock = Clock(dut.i_port_clk, PORT_PS, unit="ps")
        self.port_clock.start()
        self.running = True
        cocotb.start_soon(self._core_loop())
        cocotb.start_soon(self._port_loop())
        self.core_reset = True
        self.port_reset = True
        await self.port_cycles(4)
        self.core_reset = False
        self.port_reset = False
        await self.wait_link()
        dut._log.info("link up, window %d, reach %d, port phase %d ps",
                      self.window, self.reach, self.phase)

    async def stop(self):
        self.running = False
        await self.port_cycles(2)
        self.core_clock.stop()
        self.port_clock.stop()

    def _idle_inputs(self):
        dut = self.dut
        for name in ("i_rollback_valid", "i_rollback_distance", "i_hold", "i_safe_state",
                     "i_req_valid", "i_req_data", "i_rsp_ready", "i_cop_req_ready",
                     "i_cop_rsp_valid", "i_cop_rsp_data", "i_cop_rollback_valid",
                     "i_cop_rollback_distance"):
            getattr(dut, name).value = 0

    async def core_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.i_clk)

    async def port_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.i_port_clk)

    def link_up(self):
        return int(self.dut.o_link_up.value) == 1 and int(self.dut.u_port.u_link.o_up.value) == 1

    async def wait_link(self, limit=400):
        for _ in range(limit):
            await RisingEdge(self.dut.i_clk)
            if self.link_up():
                return
        raise AssertionError("link did not come up")

    # Core domain

    async def _core_loop(self):
        dut = self.dut
        while self.running:
            await FallingEdge(dut.i_clk)
            cycle = self.core_cycle
            if self.core_reset:
                dut.i_rst_n.value = 0
                self._idle_core()
                self.core.reset()
                self.core_cycle += 1
                self.first_core = True
                continue
            dut.i_rst_n.value = 1
            valid, word, ready = self.core.begin(cycle)
            rollback, distance = self.coord.command(cycle)
            hold = self.safe_state or ((not rollback) and self.rng.random() < self.hold_rate)
            dut.i_safe_state.value = int(self.safe_state)
            dut.i_req_valid.value = int(valid)
            dut.i_req_data.value = word
            dut.i_rsp_ready.value = int(ready)
            dut.i_rollback_valid.value = int(rollback)
            dut.i_rollback_distance.value = distance
            dut.i_hold.value = int(hold)
            await Timer(100, unit="ps")
            req_ready = int(dut.o_req_ready.value)
            rsp_valid = int(dut.o_rsp_valid.value)
            rsp_word = int(dut.o_rsp_data.value)
            if getattr(self, "first_core", False):
                self.core_first.append((valid, req_ready, rsp_valid))
                self.first_core = False
            if int(dut.o_report_valid.value):
                self.core.note(f"{cycle}: report age {int(dut.o_report_age.value)}")
                self.coord.report(cycle, int(dut.o_report_age.value))
            if rollback:
                self.core.note(f"{cycle}: rollback {distance}")
                self.core.roll_back(cycle, distance)
                self._rollback_started(cycle)
            elif not hold:
                if valid and req_ready:
                    self.core.note(f"{cycle}: request {self.core.next_request}")
                    self.core.request_taken()
                if rsp_valid and ready:
                    self.core.note(f"{cycle}: response {self.core.next_response}")
                    self.core.response_taken(rsp_word)
            self._track_completion()
            self.core_cycle += 1

    def _idle_core(self):
        dut = self.dut
        self.safe_state = False
        for name in ("i_rollback_valid", "i_rollback_distance", "i_hold", "i_req_valid",
                     "i_rsp_ready", "i_safe_state"):
            getattr(dut, name).value = 0

    def _edge_time(self):
        """Time of the rising edge that began the current core cycle."""
        return cocotb.utils.get_sim_time("ps") - CORE_PS // 2 - 100

    def _rollback_started(self, cycle):
        if self.open_rollback is None:
            self.open_rollback = {"start": self._edge_time(), "cycle": cycle, "cut": False}

    def _track_completion(self):
        """Time from a broadcast until the hub holds the answer to its cut."""
        if self.open_rollback is None or self.open_rollback["cycle"] == self.core_cycle:
            return
        end = self.dut.u_hub.u_end
        # An answer that the hub owes the port does not hold the hub's own cut
        asks = int(end.pend_r.value) and int(end.pend_asks_r.value)
        busy = asks or int(end.unanswered_r.value)
        if busy:
            self.open_rollback["cut"] = True
            return
        if self.open_rollback["cut"]:
            took = self._edge_time() - self.open_rollback["start"]
            self.completions.append(took / PORT_PS)
            if took > COMPLETE_LIMIT * PORT_PS:
                self.dut._log.warning("rollback of cycle %d took %.2f port cycles: %s",
                                      self.open_rollback["cycle"], took / PORT_PS,
                                      " | ".join(self.core.trace[-12:]))
        self.open_rollback = None

    # Port domain

    async def _port_loop(self):
        dut = self.dut
        while self.running:
            await FallingEdge(dut.i_port_clk)
            cycle = self.port_cycle
            self.port_cycle += 1
            if self.port_reset:
                dut.i_port_rst_n.value = 0
                dut.i_cop_req_ready.value = self.rng.getrandbits(1)
                dut.i_cop_rsp_valid.value = self.rng.getrandbits(1)
                dut.i_cop_rollback_valid.value = 0
                self.cop.reset()
                self.first_port = 3
                await Timer(100, unit="ps")
                continue
            dut.i_port_rst_n.value = 1
            ready, answer, word, own = self.cop.begin(cycle)
            dut.i_cop_req_ready.value = int(ready)
            dut.i_cop_rsp_valid.value = int(answer)
            dut.i_cop_rsp_data.value = word
            dut.i_cop_rollback_valid.value = int(own > 0)
            dut.i_cop_rollback_distance.value = own
            await Timer(100, unit="ps")
            req_valid = int(dut.o_cop_req_valid.value)
            req_word = int(dut.o_cop_req_data.value)
            rsp_ready = int(dut.o_cop_rsp_ready.value)
            commanded = int(dut.o_cop_rollback_distance.value) if int(
                dut.o_cop_rollback_valid.value) else 0
            if getattr(self, "first_port", 0):
                # The synchronized reset lags the pin, so the first cycles
                # after the pin rises are still reset cycles inside
                self.cop_request_first.append(req_valid)
                self.cop_response_first.append(rsp_ready)
                self.first_port -= 1
            self.cop.step(cycle, ready and req_valid, req_word, answer and rsp_ready, own,
                          commanded)

    # Checks

    async def drain(self, limit=3000):
        """Stop new requests and wait for every answer."""
        self.core.sending = False
        saved = self.cop.rollback_rate
        self.cop.rollback_rate = 0.0
        for _ in range(limit):
            await RisingEdge(self.dut.i_clk)
            if self.core.outstanding == 0 and not self.coord.planned:
                break
        await self.core_cycles(40)
        self.cop.rollback_rate = saved
        assert self.core.outstanding == 0, f"{self.core.outstanding} requests never answered"

    def check_counts(self):
        hub = self.dut.u_hub.u_end
        port = self.dut.u_port.u_end
        counts = {
            "hub sent": int(hub.send_next_r.value),
            "port took": int(port.recv_next_r.value),
            "port sent": int(port.send_next_r.value),
            "hub took": int(hub.recv_next_r.value),
        }
        self.dut._log.info("transaction counts %s", counts)
        assert counts["hub sent"] == counts["port took"], counts
        assert counts["port sent"] == counts["hub took"], counts
        mask = (1 << 6) - 1
        assert counts["hub sent"] == self.core.next_request & mask or self.core.lost, (
            f"hub count {counts['hub sent']} against core {self.core.next_request}")

    def summary(self, name):
        log = self.dut._log
        log.info("%s: %d responses delivered, %d lost, %d broadcasts, %d link reports "
                 "(%d dropped), %d coprocessor rollbacks, %d commanded",
                 name, self.core.delivered, self.core.lost, self.coord.broadcast_count,
                 len(self.coord.reports), self.coord.dropped, len(self.cop.own),
                 len(self.cop.commanded))
        if self.coord.distances:
            log.info("%s: link report distances %s, largest C = %d against N = %d",
                     name, sorted(set(self.coord.distances)), max(self.coord.distances),
                     self.window)
        if self.completions:
            log.info("%s: cross-domain rollback completion %.2f port cycles at most "
                     "(%d measured, limit %d)", name, max(self.completions),
                     len(self.completions), COMPLETE_LIMIT)
        if self.cop.commanded:
            log.info("%s: commanded coprocessor distance %d at most", name,
                     max(self.cop.commanded))
        assert not self.coord.escalations, f"link reports escalated: {self.coord.escalations}"
        assert all(t <= COMPLETE_LIMIT for t in self.completions), (
            f"cross-domain rollback took {max(self.completions):.2f} port cycles")


def seed_of(name):
    return SEED + sum(ord(c) for c in name) + int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


async def setup(dut, name, phase=None):
    h = Harness(dut, seed_of(name), phase)
    await h.start()
    return h


def plan_hub_rollbacks(h, count, start, spacing, distances=None):
    cycle = start
    for _ in range(count):
        cycle += h.rng.randint(spacing, 2 * spacing)
        distance = h.rng.choice(distances or range(1, h.window + 1))
        h.coord.plan(cycle, distance)
    return cycle


@cocotb.test()
async def normal_traffic(dut):
    """Pipelined coprocessor, random readies on both sides, no rollback."""
    h = await setup(dut, "normal_traffic")
    await h.core_cycles(3000)
    await h.drain()
    h.check_counts()
    h.summary("normal_traffic")
    assert h.core.delivered > 300, f"only {h.core.delivered} responses"
    assert not h.coord.reports, "link report without a rollback"
    await h.stop()


@cocotb.test()
async def hub_rollback_in_flight(dut):
    """Hub rollbacks with requests in flight: no second rollback, bounded completion."""
    h = await setup(dut, "hub_rollback_in_flight")
    h.core.max_outstanding = 6
    h.core.ready_rate = 0.9
    h.cop.ready_rate = 0.9
    h.cop.latency = 3
    end = plan_hub_rollbacks(h, 120, h.core_cycle + 20, 12)
    while h.core_cycle < end + 20:
        await h.core_cycles(50)
    await h.drain()
    h.check_counts()
    h.summary("hub_rollback_in_flight")
    assert not h.coord.reports, f"hub rollback caused link reports {h.coord.reports}"
    assert len(h.completions) > 20, f"only {len(h.completions)} rollbacks carried a cut"
    await h.stop()


@cocotb.test()
async def replay_after_broadcast_every_phase(dut):
    """A request voided by a broadcast is replayed in the next cycle, at every clock phase."""
    phases = range(0, PORT_PS, 250)
    for phase in phases:
        h = await setup(dut, f"replay_phase_{phase}", phase)
        h.core.request_rate = 1.0
        h.core.ready_rate = 1.0
        for offset in range(8):
            await h.core_cycles(offset + 6)
            # A broadcast with C = 1 discards the request of the cycle before
            h.coord.plan(h.core_cycle + 2, 1)
            await h.core_cycles(30)
        await h.drain()
        h.check_counts()
        h.summary(f"replay_phase_{phase}")
        assert not h.coord.reports
        await h.stop()
        await Timer(PORT_PS * 3, unit="ps")


@cocotb.test()
async def coprocessor_rollback_full_reach(dut):
    """Coprocessor rollbacks of the full reach just after a response: C never exceeds N."""
    distances = []
    rollbacks = 0
    for phase in range(0, PORT_PS, 500):
        h = await setup(dut, f"full_reach_{phase}", phase)
        h.core.ready_rate = 1.0
        h.core.request_rate = 1.0
        h.core.max_outstanding = 6
        h.cop.latency = 1
        h.cop.valid_rate = 1.0
        h.cop.rollback_after_send = True
        h.cop.rollback_rate = 0.5
        await h.core_cycles(1000)
        await h.drain()
        h.check_counts()
        h.summary(f"full_reach_{phase}")
        distances += h.coord.distances
        rollbacks += len(h.cop.own)
        await h.stop()
        await Timer(PORT_PS * 3, unit="ps")
    dut._log.info("coprocessor_rollback_full_reach: %d coprocessor rollbacks of reach %d, "
                  "%d link reports, largest C = %s against N = %d", rollbacks,
                  int(dut.REACH.value), len(distances), max(distances, default="none"),
                  int(dut.WINDOW.value))
    assert rollbacks > 40, f"only {rollbacks} coprocessor rollbacks"
    assert all(c <= int(dut.WINDOW.value) for c in distances)


@cocotb.test()
async def crossing_rollbacks(dut):
    """Rollbacks from both sides close together, so their cuts cross."""
    h = await setup(dut, "crossing_rollbacks")
    h.core.max_outstanding = 6
    h.cop.rollback_rate = 0.08
    h.hold_rate = 0.05
    end = plan_hub_rollbacks(h, 150, h.core_cycle + 20, 8)
    while h.core_cycle < end + 20:
        await h.core_cycles(50)
    await h.drain()
    h.check_counts()
    h.summary("crossing_rollbacks")
    await h.stop()


async def reset_alone(dut, name, core_side):
    h = await setup(dut, name)
    h.core.max_outstanding = 6
    for round_index in range(4):
        await h.core_cycles(h.rng.randint(100, 300))
        h.core.allow_lost = True
        if core_side:
            h.core_reset = True
            await h.core_cycles(h.rng.randint(3, 12))
            h.core_reset = False

            # Wait for the port to see the hub's ready fall, as it takes old
            # requests until then
            for _ in range(16):
                if not int(dut.u_port.u_link.o_up.value):
                    break
                await h.port_cycles(1)
            assert not int(dut.u_port.u_link.o_up.value), f"{name}: port never saw the reset"
            h.cop.state["expect"] = None
        else:
            h.port_reset = True
            await h.port_cycles(h.rng.randint(3, 12))
            h.port_reset = False
        await h.wait_link()
        await h.core_cycles(60)
        h.core.allow_lost = False
        dut._log.info("%s: round %d done, %d lost responses so far", name, round_index,
                      h.core.lost)
    await h.drain()
    h.check_counts()
    h.summary(name)
    return h


@cocotb.test()
async def reset_core_alone(dut):
    """Core-domain reset in mid-traffic, then a request in the first cycle after it."""
    h = await reset_alone(dut, "reset_core_alone", core_side=True)
    for valid, ready, rsp_valid in h.core_first:
        assert not ready and not rsp_valid, "core side open in the first cycle after reset"
    await h.stop()


@cocotb.test()
async def reset_port_alone(dut):
    """Port-domain reset in mid-traffic, then a response offered in the first cycle after it."""
    h = await reset_alone(dut, "reset_port_alone", core_side=False)
    assert h.core.lost > 0 or h.core.delivered > 0
    assert not any(h.cop_request_first), "port presented a request in or just after reset"
    assert not any(h.cop_response_first), "port accepted a response in or just after reset"
    await h.stop()


@cocotb.test()
async def safe_state_takes_link_down(dut):
    """The safe state takes the link down, the port drains its coprocessor, reset recovers."""
    h = await setup(dut, "safe_state_takes_link_down")
    h.core.max_outstanding = 6
    await h.core_cycles(300)
    h.safe_state = True
    await h.core_cycles(8)
    assert not h.link_up(), "link still up in the safe state"
    await h.core_cycles(200)
    assert int(dut.o_req_ready.value) == 0, "request ready in the safe state"
    assert int(dut.o_cop_req_valid.value) == 0, "port still presents requests"
    assert not h.cop.state["pending"], "port did not drain the coprocessor"
    dut._log.info("safe state: link down, coprocessor drained after %d answers", h.cop.answered)
    h.core_reset = True
    await h.core_cycles(4)
    h.core_reset = False
    h.cop.state["expect"] = None
    await h.wait_link()
    await h.core_cycles(300)
    await h.drain()
    h.check_counts()
    h.summary("safe_state_takes_link_down")
    assert h.core.delivered > 30, "no traffic after the reset"
    await h.stop()


# Directed cases from the link models' counterexamples

from link_cases import (BUILD, WATCHDOG_CYCLES, answer_cycle, arm_late, check_replays,  # noqa: E402
                        hub_waiting, sent_cycle, start_case, wait_for)

CASE_PHASES = range(0, PORT_PS, 500)
GUARD_PHASES = range(0, PORT_PS, 250)


def case_test(build=None):
    return cocotb.test(timeout_time=WATCHDOG_CYCLES * CORE_PS, timeout_unit="ps",
                       skip=build is not None and BUILD not in ("", build))


async def case_start(dut, name, phase, depth=1, latency=1):
    return await start_case(Harness, dut, name, seed_of(name) + phase, phase, depth, latency)


async def case_finish(h, name):
    h.core.taking = True
    h.cop.stall_until = -1
    await wait_for(h, lambda: h.core.next_request >= h.core.limit, 400, f"{name}: replays sent")
    await h.drain()
    h.check_counts()
    h.summary(name)
    check_replays(h, name)
    await h.stop()
    await Timer(PORT_PS * 3, unit="ps")


def no_request_while_waiting(h, first, last, name):
    taken = [row["cycle"] for row in h.probe.core
             if first <= row["cycle"] < last and row["req_valid"] and row["req_ready"]]
    assert not taken, f"{name}: hub accepted a request in c{taken[0]} before its answer in c{last}"


def no_response_while_waiting(h, name):
    offered = [row["cycle"] for row in h.probe.core if row["waiting"] and row["rsp_valid"]]
    assert not offered, f"{name}: hub offered a response in c{offered[0]} while waiting"


@case_test()
async def inband_cut_behind_busy_request(dut):
    """A request cut passes a request that a busy coprocessor cannot take."""
    name = "inband_cut_behind_busy_request"
    depth = int(dut.FIFO_DEPTH.value)
    scenario = 0
    for phase in CASE_PHASES:
        h = await case_start(dut, name, phase)
        r0 = depth - 2
        r2, r3 = r0 + 2, r0 + 3

        # Fill the response FIFO with held responses up to R1
        h.core.taking = False
        h.cop.stall_after = (r2, 20)
        h.core.limit = r2
        await wait_for(h, lambda: len(h.cop.sends) >= r2, 400, f"{name}: responses to R0 and R1")
        await h.core_cycles(8)
        assert int(dut.rsp_space.value) == 0, f"{name}: response FIFO not full"

        # Send R2 and R3, then roll back over both
        h.core.limit = r3 + 1
        await wait_for(h, lambda: sent_cycle(h, r2) is not None, 40, f"{name}: R2 sent")
        broadcast = sent_cycle(h, r2) + 4
        h.coord.plan(broadcast, 4)
        await wait_for(h, lambda: h.core_cycle > broadcast + 1, 10, f"{name}: broadcast")
        assert sent_cycle(h, r3) is not None and sent_cycle(h, r3) < broadcast, (
            f"{name}: R3 not sent inside the rollback")
        await wait_for(h, lambda: not hub_waiting(h), 200, f"{name}: answer to the request cut")
        answered = h.core_cycle
        dut._log.info("%s: broadcast c%d, answer applied by c%d, takes %s, commands %s", name,
                      broadcast, answered, [t[:2] for t in h.cop.takes], h.cop.commands)
        await h.core_cycles(4)
        no_response_while_waiting(h, name)
        await case_finish(h, name)

        # Check the coprocessor's view
        takes = [index for _, index, _ in h.cop.takes]
        early = takes.count(r2) == 2
        scenario += early
        assert takes.count(r3) == 1, f"{name}: R3 taken {takes.count(r3)} times: {takes}"
        if early:
            assert h.cop.commands, f"{name}: no command back over R2"
        assert [index for _, index in h.core.received] == list(range(r3 + 1)), (
            f"{name}: responses {h.core.received}")
    dut._log.info("%s: R2 taken ahead of the cut in %d of %d phases", name, scenario,
                  len(CASE_PHASES))
    assert scenario, f"{name}: the coprocessor never took R2 ahead of the cut"


@case_test()
async def inband_answer_behind_held_responses(dut):
    """Two answers reach the hub while it holds a response to a voided request."""
    name = "inband_answer_behind_held_responses"
    window = int(dut.WINDOW.value)
    scenario = 0
    for phase in CASE_PHASES:
        h = await case_start(dut, name, phase)
        h.core.taking = False

        # Send R0 and R1, roll back over R1, then over both
        c0 = h.core_cycle
        first = c0 + 1 + max(1, window // 4)
        second = c0 + window
        h.core.limit = 2
        h.coord.plan(first, first - c0 - 1)
        h.coord.plan(second, second - c0)
        await wait_for(h, lambda: h.core_cycle > second + 1, 20, f"{name}: broadcasts")
        assert sent_cycle(h, 0) == c0 and sent_cycle(h, 1) == c0 + 1, (
            f"{name}: requests sent in {h.core.sent}, expected c{c0} and c{c0 + 1}")
        await wait_for(h, lambda: not hub_waiting(h), 200, f"{name}: answers with responses held")
        answered = h.core_cycle
        held = [row["rsp_held"] for row in h.probe.core if row["answer_seen"]]
        scenario += bool(held and held[0])
        dut._log.info("%s: broadcasts c%d and c%d, answers applied by c%d, response held "
                      "when the first answer arrived: %s", name, first, second, answered,
                      bool(held and held[0]))
        no_request_while_waiting(h, first + 1, answer_cycle(h, second), name)
        no_response_while_waiting(h, name)

        # Time each cut from its own broadcast to its own answer
        # The harness times both as one span, so its figure is replaced.
        drops = [row["cycle"] for previous, row in zip(h.probe.core, h.probe.core[1:])
                 if row["unanswered"] < previous["unanswered"]]
        assert len(drops) >= 2 or (len(drops) == 1 and h.probe.core_at(drops[0] - 1)[
            "unanswered"] == 2), f"{name}: answers applied in {drops}"
        spans = [(drops[0] - first) * CORE_PS / PORT_PS, (drops[-1] - second) * CORE_PS / PORT_PS]
        dut._log.info("%s: cut completions %s port cycles", name, [f"{t:.2f}" for t in spans])
        assert max(spans) <= COMPLETE_LIMIT, f"{name}: cut completions {spans} port cycles"
        h.completions = []
        await case_finish(h, name)
        assert [index for _, index in h.core.received] == [0, 1], (
            f"{name}: responses {h.core.received}")
    dut._log.info("%s: a response was held behind the first answer in %d of %d phases", name,
                  scenario, len(CASE_PHASES))
    if not scenario:
        dut._log.warning("%s: no answer arrived while a response was held", name)


@case_test()
async def replayed_request_ahead_of_cut(dut):
    """The replay presented just after the broadcast waits for the answer."""
    name = "replayed_request_ahead_of_cut"
    scenario = 0
    for phase in CASE_PHASES:
        h = await case_start(dut, name, phase)
        c0 = h.core_cycle
        h.core.limit = 1
        h.coord.plan(c0 + 1, 1)
        arm_late(h, "request cut")
        await wait_for(h, lambda: h.core_cycle > c0 + 3, 10, f"{name}: broadcast")
        assert sent_cycle(h, 0) == c0, f"{name}: R0 sent in {h.core.sent}, expected c{c0}"
        await wait_for(h, lambda: not hub_waiting(h), 200, f"{name}: answer to the request cut")
        answered = answer_cycle(h, c0 + 1)
        await wait_for(h, lambda: sent_cycle(h, 0, c0) is not None, 40, f"{name}: replay sent")
        replay = sent_cycle(h, 0, c0)
        dut._log.info("%s: R0 in c%d, broadcast c%d, answer c%d, replay c%d", name, c0, c0 + 1,
                      answered, replay)
        no_request_while_waiting(h, c0 + 2, answered, name)
        await case_finish(h, name)

        # Check the coprocessor's view
        takes = [(cycle, index, time) for cycle, index, time in h.cop.takes]
        assert [index for _, index, _ in takes] in ([0], [0, 0]), f"{name}: takes {takes}"
        if len(takes) == 2:
            scenario += 1
            assert h.cop.commands and h.cop.commands[0][0] < takes[1][0], (
                f"{name}: replay in p{takes[1][0]} before the command {h.cop.commands}")
        row = next(row for row in h.probe.port if row["cycle"] == takes[-1][0])
        assert row["recv_next"] == 0, f"{name}: replayed R0 taken as number {row['recv_next']}"
    dut._log.info("%s: R0 reached the coprocessor ahead of the cut in %d of %d phases", name,
                  scenario, len(CASE_PHASES))
    assert scenario, f"{name}: R0 never reached the coprocessor ahead of the cut"


@case_test()
async def cut_applied_before_entry_visible(dut):
    """A cut seen before its request waits for the request and voids it."""
    name = "cut_applied_before_entry_visible"
    scenario = 0
    for phase in CASE_PHASES:
        h = await case_start(dut, name, phase)
        c0 = h.core_cycle
        h.core.limit = 1
        arm_late(h, "request")
        h.coord.plan(c0 + 1, 1)
        await wait_for(h, lambda: h.core_cycle > c0 + 3, 10, f"{name}: broadcast")
        assert sent_cycle(h, 0) == c0, f"{name}: R0 sent in {h.core.sent}, expected c{c0}"
        await wait_for(h, lambda: not hub_waiting(h), 200, f"{name}: answer to the request cut")
        await case_finish(h, name)

        # The case holds where the cut was seen no later than R0
        cut = h.probe.first_port("cut_valid")
        head = h.probe.first_port("head_visible")
        takes = [index for _, index, _ in h.cop.takes]
        if cut["time"] <= head["time"]:
            scenario += 1
            assert takes == [0] and not h.cop.commands, (
                f"{name}: R0 delivered before its cut, takes {takes}, commands {h.cop.commands}")
            assert cut["apply"] or not cut["cut_visible"], f"{name}: cut applied at p{cut['cycle']}"
        dut._log.info("%s: cut seen p%d, R0 seen p%d, takes %s, commands %s", name, cut["cycle"],
                      head["cycle"], takes, h.cop.commands)
    dut._log.info("%s: the cut was seen first in %d of %d phases", name, scenario,
                  len(CASE_PHASES))
    assert scenario, f"{name}: the cut was never seen before R0"


@case_test()
async def open_cuts_unbounded(dut):
    """Repeated rollbacks while a cut waits add no second open cut."""
    name = "open_cuts_unbounded"
    for phase in CASE_PHASES:
        h = await case_start(dut, name, phase)
        h.cop.stall_until = h.port_cycle + 80
        c0 = h.core_cycle
        h.core.limit = 1
        for broadcast, distance in ((c0 + 1, 1), (c0 + 4, 2), (c0 + 7, 2)):
            h.coord.plan(broadcast, distance)
        await wait_for(h, lambda: h.core_cycle > c0 + 8, 20, f"{name}: broadcasts")
        assert sent_cycle(h, 0) == c0, f"{name}: R0 sent in {h.core.sent}, expected c{c0}"
        assert h.coord.broadcast_count == 3, f"{name}: {h.coord.broadcast_count} broadcasts"
        still = h.probe.core_at(c0 + 7)["waiting"]
        await wait_for(h, lambda: not hub_waiting(h), 200, f"{name}: answer to the request cut")
        answered = answer_cycle(h, c0 + 1)
        rows = [row for row in h.probe.core if row["cycle"] > c0]
        cuts = sum(row["cut_push"] for row in rows if row["cycle"] < answered)
        most = max(row["unanswered"] for row in rows)
        dut._log.info("%s: answer c%d, hub waiting at the third broadcast: %s, cuts written %d, "
                      "most open cuts %d", name, answered, bool(still), cuts, most)
        assert still, f"{name}: the answer arrived before the third broadcast"
        assert cuts == 1 and most == 1, f"{name}: {cuts} cuts written, {most} open at once"
        no_request_while_waiting(h, c0 + 2, answered, name)
        await case_finish(h, name)


async def guard_case(dut, name, distance):
    """A response voided by the coprocessor's own rollback, cut resolving late."""
    window = int(dut.WINDOW.value)
    reports = []
    for phase in GUARD_PHASES:
        h = await case_start(dut, name, phase)
        h.cop.own_after_send = distance
        h.core.limit = 1
        arm_late(h, "response cut")
        await wait_for(h, lambda: h.cop.own_cycles, 200, f"{name}: coprocessor rollback")
        send, own = h.cop.sends[0][0], h.cop.own_cycles[0][0]
        assert own == send + distance, f"{name}: response p{send}, own rollback p{own}"
        await wait_for(h, lambda: h.core.outstanding == 0 and not hub_waiting(h), 400,
                       f"{name}: replayed response")
        dut._log.info("%s: response p%d, rollback of %d in p%d, hub distances %s", name, send,
                      distance, own, h.coord.distances)
        reports += h.coord.distances
        await case_finish(h, name)
        assert all(c <= window for c in h.coord.distances), (
            f"{name}: distance {max(h.coord.distances)} above N = {window}")
    dut._log.info("%s: %d link reports, largest distance %s against N = %d", name,
                  len(reports), max(reports, default="none"), window)
    if not reports:
        dut._log.warning("%s: the hub never consumed the response before its cut", name)


@case_test("small")
async def small_guard_too_short(dut):
    """Small: a response voided two port cycles after it was sent."""
    await guard_case(dut, "small_guard_too_short", 2)


@case_test("large")
async def large_guard_zero(dut):
    """Large: a response voided four port cycles after it was sent."""
    await guard_case(dut, "large_guard_zero", 4)


@case_test()
async def answer_after_coprocessor_rollback_too_late(dut):
    """The request cut arrives with a coprocessor rollback, both cut pointers late."""
    name = "answer_after_coprocessor_rollback_too_late"
    scenario = 0
    for phase in CASE_PHASES:
        h = await case_start(dut, name, phase, latency=8)

        def cut_seen(cycle, h=h):
            return int(h.dut.req_cut_valid.value) and int(h.dut.u_port.u_end.cut_visible.value)

        h.cop.own_probe = cut_seen
        c0 = h.core_cycle
        h.core.limit = 1
        h.coord.plan(c0 + 1, 1)
        arm_late(h, "request cut")
        arm_late(h, "response cut")
        await wait_for(h, lambda: h.core_cycle > c0 + 3, 10, f"{name}: broadcast")
        assert sent_cycle(h, 0) == c0, f"{name}: Q sent in {h.core.sent}, expected c{c0}"
        await wait_for(h, lambda: not hub_waiting(h), 200, f"{name}: answer to the request cut")
        took = h.completions[:]
        await case_finish(h, name)

        # The case holds where Q was taken before the rollback's cycles
        own = h.cop.own_cycles[0][0] if h.cop.own_cycles else None
        first_take = h.cop.takes[0][0]
        dut._log.info("%s: Q taken p%d, cut seen with own rollback p%s, commands %s, "
                      "completion %s port cycles", name, first_take, own, h.cop.commands,
                      [f"{t:.2f}" for t in took])
        assert took and max(took) <= COMPLETE_LIMIT, f"{name}: completion {took}"
        if own is not None and first_take <= own - 2:
            scenario += 1
            assert h.cop.commands and h.cop.commands[0][0] == own + 1, (
                f"{name}: coprocessor rollback p{own}, command {h.cop.commands}, "
                f"expected in p{own + 1}")
    dut._log.info("%s: Q taken ahead of the cut in %d of %d phases", name, scenario,
                  len(CASE_PHASES))
    assert scenario, f"{name}: Q never reached the coprocessor ahead of the cut"


@case_test()
async def coprocessor_command_depth(dut):
    """A hub rollback of exactly N over a request the coprocessor took at once."""
    name = "coprocessor_command_depth"
    window = int(dut.WINDOW.value)
    depth = 5 if window == 4 else 8
    commands = []
    for phase in CASE_PHASES:
        h = await case_start(dut, name, phase, latency=8)
        c0 = h.core_cycle
        h.core.limit = 1
        h.coord.plan(c0 + window, window)
        arm_late(h, "request cut")
        await wait_for(h, lambda: h.core_cycle > c0 + window + 2, 20, f"{name}: broadcast")
        assert sent_cycle(h, 0) == c0, f"{name}: Q sent in {h.core.sent}, expected c{c0}"
        await wait_for(h, lambda: not hub_waiting(h), 200, f"{name}: answer to the request cut")
        await case_finish(h, name)
        dut._log.info("%s: Q taken %s, commands %s", name, [t[:2] for t in h.cop.takes],
                      h.cop.commands)
        assert len(h.cop.commands) == 1, f"{name}: commands {h.cop.commands}"
        commands.append(h.cop.commands[0][1])
    dut._log.info("%s: commanded distances %s against a depth of %d", name, sorted(commands),
                  depth)
    assert max(commands) <= depth, (
        f"{name}: command of {max(commands)} port cycles beyond the depth of {depth}")


@case_test()
async def port_answer_behind_command(dut):
    """A hub cut voids a request the port took, both cut pointers late: answer in the cut cycle."""
    name = "port_answer_behind_command"
    scenario = 0
    completions = []
    for phase in GUARD_PHASES:
        h = await case_start(dut, name, phase)
        c0 = h.core_cycle
        h.core.limit = 1
        h.coord.plan(c0 + 1, 1)
        arm_late(h, "request cut")
        arm_late(h, "response cut")
        await wait_for(h, lambda: h.core_cycle > c0 + 3, 10, f"{name}: broadcast")
        assert sent_cycle(h, 0) == c0, f"{name}: Q sent in {h.core.sent}, expected c{c0}"
        await wait_for(h, lambda: not hub_waiting(h), 200, f"{name}: answer to the request cut")
        took = h.completions[:]
        await case_finish(h, name)

        # Check the answer's cycle where the port took Q before the cut
        apply = h.probe.first_port("apply")
        answer = h.probe.first_port("answer_push")
        takes = [index for _, index, _ in h.cop.takes]
        dut._log.info("%s: phase %d, takes %s, cut applied p%d, answer written p%d, commands %s, "
                      "completion %s port cycles", name, phase, takes, apply["cycle"],
                      answer["cycle"], h.cop.commands, [f"{t:.2f}" for t in took])
        assert took and max(took) <= COMPLETE_LIMIT, f"{name}: completion {took}"
        completions += took
        if len(takes) == 2:
            scenario += 1
            assert answer["cycle"] == apply["cycle"], (
                f"{name}: cut applied in p{apply['cycle']}, answer written in p{answer['cycle']}")
    dut._log.info("%s: Q taken ahead of the cut in %d of %d phases, completion %.2f port cycles "
                  "at most", name, scenario, len(GUARD_PHASES), max(completions))
    assert scenario, f"{name}: Q never reached the coprocessor ahead of the cut"


# Check bits on the stored entries

from link_upsets import CoreWatch, PresentWatch, Upsets  # noqa: E402


@cocotb.test()
async def check_bits_single_upsets(dut):
    """One flipped bit in each field class of every store is corrected with no fault."""
    name = "check_bits_single_upsets"
    h = await setup(dut, name)
    h.core.max_outstanding = 6
    h.cop.rollback_rate = 0.08
    h.hold_rate = 0.05
    watch = CoreWatch(h)
    watch.start()
    present = PresentWatch(h)
    present.start()
    upsets = Upsets(h, rate=0.4)
    upsets.start()
    end = plan_hub_rollbacks(h, 150, h.core_cycle + 20, 8)
    while h.core_cycle < end + 20:
        await h.core_cycles(50)
    upsets.active = False
    await h.drain()
    h.check_counts()
    h.summary(name)
    for (store, field), count in sorted(upsets.hits.items()):
        dut._log.info("%s: %d single upsets in %s, %s", name, count, store, field)
    dut._log.info("%s: %d fresh FIFO entries matched the encoder model", name, upsets.encoded)
    dut._log.info("%s: presentations %s, of which corrected %s, %d corrected responses taken", name,
                  present.presented, present.corrected, present.taken_corrected)
    assert present.taken_corrected, f"{name}: no corrected response taken"
    assert not watch.faults(), f"{name}: data fault on a single upset at {watch.faults()[:4]} ps"
    assert not present.bad, f"{name}: uncorrectable payload presented {present.bad[:2]}"
    missing = [(store.name, field) for store in upsets.stores for field in store.fields
               if (store.name, field) not in upsets.hits]
    assert not missing, f"{name}: no upset placed in {missing}"
    await h.stop()


def double_cases():
    names = {
        "request FIFO": ("payload", "payload check", "header", "header check"),
        "response FIFO": ("payload", "payload check", "header", "header check"),
        "request cut FIFO": ("cut", "cut check"),
        "response cut FIFO": ("cut", "cut check"),
        "hub replay log": ("payload", "payload check"),
        "port replay log": ("payload", "payload check"),
    }
    return [(store, field) for store, fields in names.items() for field in fields]


async def double_case(dut, store_name, field, count=2):
    """Uncorrectable flips in one entry: it is never presented, and the fault is raised."""
    name = f"{count} flips in {store_name}, {field}"
    h = await setup(dut, name)
    h.core.max_outstanding = 6
    if "cut" in store_name or store_name == "hub replay log":
        plan_hub_rollbacks(h, 40, h.core_cycle + 20, 10)
    if store_name == "port replay log":
        h.cop.rollback_rate = 0.1
    watch = CoreWatch(h)
    watch.start()
    present = PresentWatch(h)
    present.start()
    upsets = Upsets(h, rate=1.0, count=count, only=store_name, classes=[field],
                    after=h.core_cycle + 20)
    upsets.start()
    for _ in range(3000):
        if upsets.flips:
            break
        await h.core_cycles(1)
    assert upsets.flips, f"{name}: no entry to flip"
    flip = upsets.flips[0]
    store = flip["store"]
    flipped = flip["word"]
    for bit in flip["bits"]:
        flipped ^= 1 << bit
    assert store.status(flipped) == "double", f"{name}: model does not see an uncorrectable entry"
    h.core.allow_lost = True
    h.coord.planned.clear()
    h.cop.rollback_rate = 0.0

    # Wait for the fault, with the bad entry held
    fifo = store.fifo
    written = int(fifo.wr_bin_r.value) if fifo is not None else None
    span = 2 * store.slots
    fault_rise = None
    for _ in range(400):
        await h.core_cycles(1)
        if fifo is not None and h.link_up():
            behind = (written - int(fifo.rd_bin_r.value)) % span
            assert 1 <= behind <= store.slots, f"{name}: entry of slot {flip['slot']} left the FIFO"
        faults = [rise for rise in watch.faults() if rise > flip["time"] - 1300]
        if faults:
            fault_rise = faults[0]
            break
    assert fault_rise is not None, f"{name}: no data fault"

    # Check the latency where the entry was flipped in the cycle before its presentation
    # The flip reaches the presentation register at the next edge, the finding
    # is registered at the edge after that.
    if store.end is not None and store.side == "hub":
        flip_rise = flip["time"] - 50 - CORE_PS // 2
        assert fault_rise == flip_rise + 2 * CORE_PS, (
            f"{name}: flip in the cycle from {flip_rise} ps, fault at {fault_rise} ps")
    if store.end is not None and store.side == "port":
        registered = flip["time"] - 50 + PORT_PS // 2 + PORT_PS
        edges = -(-(fault_rise + 1 - registered) // CORE_PS)
        assert 2 <= edges <= 3, f"{name}: fault {edges} core edges after the port register"

    # Escalate, and check that nothing is presented until the link is down
    h.safe_state = True
    for _ in range(40):
        if not h.link_up():
            break
        if store.side == "hub":
            assert not int(dut.o_rsp_valid.value), f"{name}: response presented after the fault"
        else:
            assert not int(dut.o_cop_req_valid.value), f"{name}: request presented after the fault"
        if fifo is not None:
            behind = (written - int(fifo.rd_bin_r.value)) % span
            assert 1 <= behind <= store.slots, f"{name}: entry of slot {flip['slot']} left the FIFO"
        await h.core_cycles(1)
    assert not h.link_up(), f"{name}: link still up in the safe state"
    held = [row for row in watch.rows if row["rise"] >= fault_rise and row["up"]]
    if store.side == "hub":
        assert not any(row["rsp_valid"] for row in held), (
            f"{name}: response offered after the fault")
    assert not present.bad, f"{name}: uncorrectable payload presented {present.bad[:2]}"
    dut._log.info("%s: flipped bits %s of slot %d in core cycle %d, data fault %.1f core "
                  "cycles later, presentations %s, none uncorrectable", name, flip["bits"],
                  flip["slot"], flip["cycle"], (fault_rise - flip["time"]) / CORE_PS,
                  present.presented)
    await h.stop()
    await Timer(PORT_PS * 3, unit="ps")


@cocotb.test()
async def check_bits_double_upsets(dut):
    """Two flipped bits in each field class of every store stop the link and raise the fault."""
    cases = double_cases()
    for store_name, field in cases:
        await double_case(dut, store_name, field)
    dut._log.info("check_bits_double_upsets: %d cases, every one held and reported", len(cases))


@cocotb.test()
async def check_bits_odd_upsets(dut):
    """Three flipped payload bits that name no position are held and reported like two."""
    stores = ("request FIFO", "port replay log", "response FIFO", "hub replay log")
    for store_name in stores:
        await double_case(dut, store_name, "payload", count=3)
    dut._log.info("check_bits_odd_upsets: %d cases, every one held and reported", len(stores))


async def record_cut_writes(h, fifo, clock, offset, writes):
    """Note each cut written into a cut FIFO, with its edge time and fields."""
    last = int(fifo.wr_bin_r.value)
    while h.running:
        await FallingEdge(clock)
        await Timer(50, unit="ps")
        pointer = int(fifo.wr_bin_r.value)
        if pointer == (last + 1) % 4:
            entry = int(fifo.u_ram.mem_r[(pointer - 1) % 2].value)
            writes.append({"edge": cocotb.utils.get_sim_time("ps") - 50 - offset,
                           "asks": entry & 1, "answers": entry >> 1 & 3})
        last = pointer


@cocotb.test()
async def cut_wait_timing(dut):
    """The cut wait is high from the cycle after a hub cut until the port's answer is applied."""
    name = "cut_wait_timing"
    h = await setup(dut, name)
    h.core.max_outstanding = 6
    h.core.ready_rate = 0.9
    h.cop.ready_rate = 0.9
    h.cop.latency = 3
    watch = CoreWatch(h)
    watch.start()
    hub_cuts, port_cuts = [], []
    cocotb.start_soon(record_cut_writes(h, dut.u_req_cut_fifo, dut.i_clk, CORE_PS // 2, hub_cuts))
    cocotb.start_soon(record_cut_writes(h, dut.u_rsp_cut_fifo, dut.i_port_clk, PORT_PS // 2,
                                        port_cuts))
    await h.core_cycles(2)
    end = plan_hub_rollbacks(h, 120, h.core_cycle + 20, 12)
    while h.core_cycle < end + 20:
        await h.core_cycles(50)
    await h.drain()
    h.check_counts()
    h.summary(name)

    # Take the link down while a cut waits
    h.core.sending = True
    h.core.allow_lost = True
    for _ in range(400):
        if watch.rows[-1]["req_taken"]:
            break
        await h.core_cycles(1)
    h.coord.plan(h.core_cycle + 2, 4)
    await h.core_cycles(4)
    waiting = watch.rows[-1]["wait"]
    h.safe_state = True
    await h.core_cycles(8)
    assert not h.link_up(), f"{name}: link still up in the safe state"
    dut._log.info("%s: safe state entered with the cut wait %s", name, "high" if waiting else "low")
    assert waiting, f"{name}: no cut waiting when the link was taken down"

    # Check that every broadcast that voids a sent request writes an asking cut at its end
    rows = watch.rows
    for index, row in enumerate(rows[:-1]):
        distance = row["rollback"]
        if not distance or index < distance:
            continue
        voids = any(rows[i]["req_taken"] for i in range(index - distance, index))
        cut = [c for c in hub_cuts if c["edge"] == rows[index + 1]["rise"]]
        assert bool(cut) == voids, (
            f"{name}: broadcast at {row['rise']} ps voids {voids}, cuts written {cut}")
        assert all(c["asks"] for c in cut), f"{name}: hub cut that does not ask {cut}"

    # Find each answer's cycle, the one that the second core edge after its write begins
    applied = []
    for cut in port_cuts:
        later = [r["rise"] for r in rows if r["rise"] > cut["edge"]]
        if len(later) >= 2:
            applied.append((later[1], cut["answers"]))

    # Compare the wait with the open cuts of every cycle
    waits = 0
    for row in rows:
        opened = sum(1 for c in hub_cuts if c["edge"] <= row["rise"] and c["asks"])
        closed = sum(count for rise, count in applied if rise < row["rise"])
        expected = int(row["hub_up"] and opened > closed)
        assert row["wait"] == expected, (
            f"{name}: cut wait {row['wait']} at {row['rise']} ps, {opened} cuts and "
            f"{closed} answers before it")
        waits += row["wait"]
    dut._log.info("%s: %d hub cuts, %d port cuts, cut wait high in %d of %d cycles", name,
                  len(hub_cuts), len(port_cuts), waits, len(rows))
    assert len(hub_cuts) > 20, f"{name}: only {len(hub_cuts)} hub cuts"
    await h.stop()


def expected_cut_wait(rows, hub_cuts, port_cuts):
    """The cut wait of every core cycle by the specification's rule.

    A broadcast that voids a request the hub has sent opens the wait from the
    next cycle, whether its asking cut is written at once or queued for room,
    and broadcasts while a cut is queued join that cut. The wait holds up to
    and including the cycle that applies the answer to the last written asking
    cut. An answer written at a port edge is applied in the core cycle that
    the second core edge after it begins. Nothing waits while the hub is down.
    """
    standing = []
    voiding = []
    for index, row in enumerate(rows):
        distance = row["rollback"]
        if distance:
            first = index - distance
            if any(taken >= first for taken in standing):
                voiding.append(row["rise"])
            standing = [taken for taken in standing if taken < first]
        elif row["req_taken"]:
            standing.append(index)
        if not row["hub_up"]:
            standing = []

    applied = []
    for cut in port_cuts:
        later = [r["rise"] for r in rows if r["rise"] > cut["edge"]]
        if len(later) >= 2 and cut["answers"]:
            applied.append((later[1], cut["answers"]))

    asking = [cut["edge"] for cut in hub_cuts if cut["asks"]]
    expected = []
    for row in rows:
        rise = row["rise"]
        opened = sum(1 for edge in asking if edge <= rise)
        closed = sum(count for when, count in applied if when < rise)
        queued = any(not any(when < edge <= rise for edge in asking)
                     for when in voiding if when < rise)
        expected.append(int(row["hub_up"] and (opened > closed or queued)))
    return expected, len(voiding)


@case_test()
async def cut_wait_full_cut_fifo(dut):
    """The cut wait holds while the hub's asking cut waits for room in a full cut FIFO."""
    name = "cut_wait_full_cut_fifo"
    reach = int(dut.REACH.value)
    window = int(dut.WINDOW.value)
    slots = int(dut.CUT_DEPTH.value)

    # Fill the request cut FIFO with answers first, as many as the reach allows
    answers = 2 if reach >= 4 else 1
    asks = slots - answers + 1
    alone = 0
    for phase in CASE_PHASES:
        h = await case_start(dut, name, phase)
        watch = CoreWatch(h)
        watch.start()
        hub_cuts, port_cuts = [], []
        cocotb.start_soon(record_cut_writes(h, dut.u_req_cut_fifo, dut.i_clk, CORE_PS // 2,
                                            hub_cuts))
        cocotb.start_soon(record_cut_writes(h, dut.u_rsp_cut_fifo, dut.i_port_clk, PORT_PS // 2,
                                            port_cuts))

        # Let the coprocessor void its responses to R0 and R1 on its own
        # The first rollback voids the second response, the next one reaches
        # back to the first, so each writes its own asking cut.
        def own_probe(cycle, h=h):
            sends = [c for c, _ in h.cop.sends]
            if len(sends) < 2 or len(h.cop.own_cycles) >= answers:
                return 0
            if not h.cop.own_cycles:
                return 1 if cycle == sends[1] + 1 else 0
            return cycle - sends[0] if cycle == sends[1] + 2 else 0

        h.core.taking = False
        h.core.limit = 2
        h.cop.own_again = True
        h.cop.own_probe = own_probe
        await wait_for(h, lambda: len(h.cop.own_cycles) >= answers, 200,
                       f"{name}: coprocessor rollbacks")
        distances = [d for _, d in h.cop.own_cycles]
        assert max(distances) <= reach, f"{name}: own rollbacks {h.cop.own_cycles}"

        # Stop the port clock once its last cut is written
        await RisingEdge(dut.i_port_clk)
        await Timer(100, unit="ps")
        h.port_clock.stop()
        stopped = h.core_cycle
        await wait_for(h, lambda: sum(1 for c in hub_cuts if c["answers"]) >= answers, 40,
                       f"{name}: answers to the port's cuts")

        # Send requests, then roll back over them one at a time, newest first
        first = h.core.next_request
        h.core.limit = first + asks
        await wait_for(h, lambda: sent_cycle(h, first + asks - 1) is not None, 40,
                       f"{name}: requests sent")
        sent = [sent_cycle(h, index) for index in range(first, first + asks)]
        broadcasts = []
        for step in range(asks):
            cycle = h.core_cycle + 1 + step
            distance = cycle - sent[asks - 1 - step]
            assert distance <= window, f"{name}: requests in {sent}, broadcast c{cycle}"
            h.coord.plan(cycle, distance)
            broadcasts.append((cycle, distance))
        last = broadcasts[-1][0]
        await wait_for(h, lambda: h.core_cycle > last + 1, 10, f"{name}: broadcasts")

        # Note whether the asking cut waits with no other cut open
        end = dut.u_hub.u_end
        queued = int(end.pend_r.value) and int(end.pend_asks_r.value)
        open_cuts = int(end.unanswered_r.value)
        assert queued, f"{name}: the asking cut did not wait for room"
        alone += open_cuts == 0

        # Hold the port a while longer, then let it run again
        await h.core_cycles(20)
        h.port_clock.start(start_high=False)
        await wait_for(h, lambda: not hub_waiting(h), 200, f"{name}: answer to the asking cut")
        resumed = h.core_cycle
        await h.core_cycles(4)

        # Drop the completion time, which counts the cycles with the port stopped
        h.completions = []
        await case_finish(h, name)

        # Compare the wait with the rule in every cycle
        expected, voiding = expected_cut_wait(watch.rows, hub_cuts, port_cuts)
        for row, wait in zip(watch.rows, expected):
            assert row["wait"] == wait, (
                f"{name}: phase {phase}, cut wait {row['wait']} at {row['rise']} ps, "
                f"{wait} expected")
        waits = sum(row["wait"] for row in watch.rows)
        assert voiding == asks, f"{name}: {voiding} voiding broadcasts, {asks} planned"
        dut._log.info("%s: phase %d, own rollbacks %s, port stopped from c%d to c%d, "
                      "broadcasts %s, open cuts while the asking cut waited %d, cut wait high "
                      "in %d of %d cycles", name, phase, h.cop.own_cycles, stopped,
                      resumed, broadcasts, open_cuts, waits, len(watch.rows))
    dut._log.info("%s: the asking cut waited with no other cut open in %d of %d phases", name,
                  alone, len(CASE_PHASES))
    if answers == slots:
        assert alone == len(CASE_PHASES), f"{name}: another cut was open in some phases"


@cocotb.test()
async def port_clock_stopped_in_reset(dut):
    """A port held in reset with its clock stopped raises no data fault from its power-up state."""
    name = "port_clock_stopped_in_reset"
    dut.i_rst_n.value = 0
    dut.i_port_rst_n.value = 0
    dut.i_port_clk.value = 0
    for signal in ("i_rollback_valid", "i_rollback_distance", "i_hold", "i_safe_state",
                   "i_req_valid", "i_req_data", "i_rsp_ready", "i_cop_req_ready",
                   "i_cop_rsp_valid", "i_cop_rsp_data", "i_cop_rollback_valid",
                   "i_cop_rollback_distance"):
        getattr(dut, signal).value = 0

    # Leave the port flops as a bad power-up could, with a fault and a ready
    await Timer(1, unit="ps")
    dut.u_port.u_end.fault_r.value = 1
    dut.u_port.u_link.ready_r.value = 1
    clock = Clock(dut.i_clk, CORE_PS, unit="ps")
    clock.start()
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    seen = []
    for cycle in range(300):
        await FallingEdge(dut.i_clk)
        if int(dut.o_data_fault.value) or int(dut.o_link_up.value):
            seen.append((cycle, int(dut.o_data_fault.value), int(dut.o_link_up.value)))
    dut._log.info("%s: 300 core cycles with the port clock stopped, %d with a fault or the link up",
                  name, len(seen))
    assert not seen, f"{name}: (cycle, fault, up) {seen[:4]}"
    clock.stop()
    await Timer(PORT_PS * 3, unit="ps")


# Cut decoded ahead of its pop

class CutWatch:
    """Checks one side's cut register against the raw head entry of its cut FIFO."""

    def __init__(self, name, clock, end, fifo):
        self.name = name
        self.clock = clock
        self.end = end
        self.fifo = fifo
        self.checked = 0
        self.after_pop = 0
        self.back_to_back = 0
        self.active = True

    async def run(self):
        popped = False
        while self.active:
            await FallingEdge(self.clock)
            end = self.end
            if not int(end.i_up.value):
                popped = False
                continue
            valid = int(end.i_peer_cut_valid.value)
            apply = int(end.apply.value)
            if valid:
                slot = int(self.fifo.rd_bin_r.value) % 2
                raw = int(self.fifo.u_ram.mem_r[slot].value) & ((1 << 15) - 1)
                held = int(end.u_check.o_peer_cut.value)
                assert held == raw, (f"{self.name}: cut register {held:#x}, head entry {raw:#x}")
                self.checked += 1
                ready = int(end.cut_visible.value) and not int(end.stop.value)
                if popped and ready:
                    self.after_pop += 1
                    assert apply, f"{self.name}: cut ready after a pop but not applied"
                if popped and apply:
                    self.back_to_back += 1
            popped = bool(apply)


@cocotb.test()
async def cut_behind_popped_cut(dut):
    """A cut that becomes the head by a pop is applied in its first cycle there."""
    name = "cut_behind_popped_cut"
    h = await setup(dut, name)
    h.core.max_outstanding = 6
    h.cop.rollback_rate = 0.1
    h.cop.rollback_after_send = True
    h.hold_rate = 0.05
    watches = [
        CutWatch("hub", dut.i_clk, dut.u_hub.u_end, dut.u_rsp_cut_fifo),
        CutWatch("port", dut.i_port_clk, dut.u_port.u_end, dut.u_req_cut_fifo),
    ]
    for watch in watches:
        cocotb.start_soon(watch.run())
    end = plan_hub_rollbacks(h, 600, h.core_cycle + 20, 4, distances=range(1, 4))
    while h.core_cycle < end + 20:
        await h.core_cycles(50)
    for watch in watches:
        watch.active = False
    await h.drain()
    h.check_counts()
    h.summary(name)
    for watch in watches:
        dut._log.info("%s: %s side, %d cycles with a cut at the head, %d ready after a pop, "
                      "%d applied the cycle after a pop", name, watch.name, watch.checked,
                      watch.after_pop, watch.back_to_back)
    assert sum(watch.back_to_back for watch in watches), f"{name}: no cut applied right after a pop"
    await h.stop()
