"""Directed link cases from the protocol models' counterexamples."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from xdom_model import CoprocessorModel, CoreModel, request_index, response_index, response_word

# Watchdog of every case in core cycles
WATCHDOG_CYCLES = 60_000
BUILD = os.environ.get("PML_BUILD", "")


class DirectedCore(CoreModel):
    """A core that sends up to a limit and takes responses only when told."""

    def __init__(self, rng):
        super().__init__(rng, max_outstanding=16, request_rate=1.0, ready_rate=1.0)
        self.limit = 0
        self.taking = True
        self.cycle = 0
        self.sent = []
        self.received = []
        self.rollbacks = []

    def begin(self, cycle):
        self.cycle = cycle
        valid, word, _ = super().begin(cycle)
        return valid and self.next_request < self.limit, word, self.taking

    def request_taken(self):
        self.sent.append((self.cycle, self.next_request))
        super().request_taken()

    def response_taken(self, word):
        self.received.append((self.cycle, response_index(word)))
        super().response_taken(word)

    def roll_back(self, cycle, distance):
        self.rollbacks.append((cycle, distance))
        super().roll_back(cycle, distance)


class DirectedCoprocessor(CoprocessorModel):
    """A coprocessor with scripted stalls and one scripted rollback of its own.

    With `own_again` set, the probe is asked in every cycle and can roll the
    coprocessor back more than once. Holding at most `depth` requests means at
    most `depth` at a cycle boundary: a request can be taken in the cycle that
    answers the last one.
    """

    def __init__(self, rng, reach, depth=1, latency=1):
        super().__init__(rng, reach, latency=latency, depth=depth, ready_rate=1.0,
                         valid_rate=1.0)
        self.stall_until = -1
        self.stall_after = None
        self.own_after_send = 0
        self.own_probe = None
        self.own_again = False
        self.own_done = False
        self.cycle = 0
        self.takes = []
        self.sends = []
        self.commands = []
        self.own_cycles = []

    def begin(self, cycle):
        self.cycle = cycle
        self.history[cycle] = {"expect": self.state["expect"],
                               "pending": [list(entry) for entry in self.state["pending"]]}
        self.history.pop(cycle - 64, None)
        pending = self.state["pending"]
        stalled = cycle < self.stall_until
        answer = bool(pending) and pending[0][1] <= 0 and not stalled
        ready = len(pending) - int(answer) < self.depth and not stalled
        word = response_word(pending[0][0]) if pending else 0
        own = 0
        if not self.own_done or self.own_again:
            if self.own_probe is not None:
                own = self.own_probe(cycle)
            elif self.own_after_send and self.last_send is not None:
                if cycle - self.last_send == self.own_after_send:
                    own = self.own_after_send
            if own:
                self.own_done = True
                self.own_cycles.append((cycle, own))
        return ready, answer, word, own

    def step(self, cycle, took_request, request, sent_response, own, commanded):
        if commanded:
            self.commands.append((cycle, commanded))
        if not (own or commanded):
            if took_request:
                index = request_index(request)
                self.takes.append((cycle, index, cocotb.utils.get_sim_time("ps")))
                if self.stall_after and index == self.stall_after[0]:
                    self.stall_until = cycle + 1 + self.stall_after[1]
            if sent_response:
                self.sends.append((cycle, request_index(self.state["pending"][0][0])))
        super().step(cycle, took_request, request, sent_response, own, commanded)


class Probe:
    """Samples both domains once a cycle, after the harness has driven them."""

    def __init__(self, h):
        self.h = h
        self.core = []
        self.port = []

    def start(self):
        cocotb.start_soon(self._core())
        cocotb.start_soon(self._port())

    async def _core(self):
        dut = self.h.dut
        end = dut.u_hub.u_end
        while self.h.running:
            await FallingEdge(dut.i_clk)
            await Timer(200, unit="ps")
            self.core.append({
                "cycle": self.h.core_cycle - 1,
                "time": cocotb.utils.get_sim_time("ps"),
                "req_valid": int(dut.i_req_valid.value),
                "req_ready": int(dut.o_req_ready.value),
                "rsp_valid": int(dut.o_rsp_valid.value),
                "rsp_ready": int(dut.i_rsp_ready.value),
                "rollback": int(dut.i_rollback_distance.value) if int(
                    dut.i_rollback_valid.value) else 0,
                "report": int(dut.o_report_valid.value),
                "waiting": int(end.unanswered_r.value) != 0 or (
                    int(end.pend_r.value) and int(end.pend_asks_r.value)),
                "unanswered": int(end.unanswered_r.value),
                "cut_push": int(dut.req_cut_push.value),
                "rsp_held": int(dut.rsp_wr_ptr_seen.value) != int(dut.rsp_rd_ptr.value),
                "answer_seen": int(dut.rsp_cut_valid.value),
            })

    async def _port(self):
        dut = self.h.dut
        end = dut.u_port.u_end
        while self.h.running:
            await FallingEdge(dut.i_port_clk)
            await Timer(200, unit="ps")
            self.port.append({
                "cycle": self.h.port_cycle - 1,
                "time": cocotb.utils.get_sim_time("ps"),
                "cut_valid": int(dut.req_cut_valid.value),
                "cut_visible": int(end.cut_visible.value),
                "apply": int(end.apply.value),
                "head_visible": int(end.head_visible.value),
                "recv_next": int(end.recv_next_r.value),
                "answer_push": int(dut.rsp_cut_push.value),
                "command": int(dut.o_cop_rollback_distance.value) if int(
                    dut.o_cop_rollback_valid.value) else 0,
            })

    def core_at(self, cycle):
        return next(row for row in self.core if row["cycle"] == cycle)

    def first_port(self, key, after_time=0):
        return next((row for row in self.port if row[key] and row["time"] >= after_time), None)


async def late_once(clock, sync, name, log):
    """Hold back the next change of a synchronizer's first stage by one cycle.

    The first flop is put back to its old value just after the edge that
    captured the change, which is a metastable flop settling the old way.
    """
    before = int(sync.meta_r.value)
    while True:
        await RisingEdge(clock)
        await Timer(1, unit="ps")
        captured = int(sync.meta_r.value)
        if captured != before:
            sync.meta_r.value = before
            log.info("%s resolves a cycle late (%d held at %d)", name, captured, before)
            return
        before = captured


def arm_late(h, which):
    """Start a one-shot late resolution of a named pointer synchronizer."""
    dut = h.dut
    syncs = {
        "request": (dut.i_port_clk, dut.u_req_fifo.u_wr_to_rd),
        "request cut": (dut.i_port_clk, dut.u_req_cut_fifo.u_wr_to_rd),
        "response": (dut.i_clk, dut.u_rsp_fifo.u_wr_to_rd),
        "response cut": (dut.i_clk, dut.u_rsp_cut_fifo.u_wr_to_rd),
    }
    clock, sync = syncs[which]
    cocotb.start_soon(late_once(clock, sync, f"{which} pointer", dut._log))


async def start_case(harness_class, dut, name, seed, phase, depth=1, latency=1):
    """Build the harness with the directed models, bring the link up and probe it."""
    h = harness_class(dut, seed, phase)
    h.core = DirectedCore(random.Random(seed + 1))
    h.cop = DirectedCoprocessor(random.Random(seed + 2), h.reach, depth, latency)
    await h.start()
    h.probe = Probe(h)
    h.probe.start()
    await h.core_cycles(4)
    dut._log.info("%s: phase %d ps, seed %d, core cycle %d, port cycle %d", name, phase, seed,
                  h.core_cycle, h.port_cycle)
    return h


async def wait_for(h, condition, limit, what):
    """Wait on core cycles until a condition holds, failing after a limit."""
    for _ in range(limit):
        if condition():
            return
        await RisingEdge(h.dut.i_clk)
    raise AssertionError(f"{what} within {limit} core cycles, core cycle {h.core_cycle}")


def hub_waiting(h):
    end = h.dut.u_hub.u_end
    return int(end.unanswered_r.value) != 0 or (int(end.pend_r.value)
                                                and int(end.pend_asks_r.value))


def sent_cycle(h, index, after=-1):
    return next((cycle for cycle, sent in h.core.sent if sent == index and cycle > after), None)


def answer_cycle(h, broadcast):
    """First core cycle after a broadcast in which the hub no longer waits."""
    rows = [row for row in h.probe.core if row["cycle"] > broadcast]
    waited = False
    for row in rows:
        if row["waiting"]:
            waited = True
        elif waited:
            return row["cycle"]
    return None


def check_replays(h, name):
    """Every take that repeats an index must follow a command that covers the first."""
    takes = h.cop.takes
    for position, (cycle, index, _) in enumerate(takes):
        earlier = [c for c, i, _ in takes[:position] if i == index]
        if not earlier:
            continue
        first = earlier[-1]
        covered = any(first >= command_cycle - distance and command_cycle < cycle
                      for command_cycle, distance in h.cop.commands + h.cop.own_cycles)
        assert covered, (f"{name}: request {index} taken in p{first} and again in p{cycle} "
                         f"without a rollback over p{first}; commands {h.cop.commands}")
