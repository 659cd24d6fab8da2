# Retry window across a slow link answer

import cocotb

from pmltb.cover import cover
from test_links import Bench
from test_lockstep import CAUSE_RETRY, expect_escalation
from test_regs import STATUS, Registers

# A port clock of 10 MHz makes every cut answer take tens of core cycles
SLOW_HALF_PERIOD_PS = 50_000
NORMAL_HALF_PERIOD_PS = 2_000
RESPONSE = 1
PORT = 0
WAIT_POINT = "Retry after a link wait longer than the retry window"
HELD_POINT = ("Retry window held while a link awaits the answer to a hub cut, to the limit and past it, with a fast "
              "and a slow port clock")


class ReplayFault:
    """A checker fault raised by every delivery of one response, first pass and replays alike.

    Each delivery of the response to the primary in cycle d flips the checker's
    interrupt acknowledge in its cycle d + 2, as a core that computes a wrong value
    from that response would, so the block reports it in d + 3 and broadcasts in
    d + 4. The watcher also times each hub cut wait from the ports: it ends in the
    cycle before any port first offers a response or takes a request again.
    """

    def __init__(self, bench, repeats):
        self.bench = bench
        self.env = bench.env
        self.repeats = repeats
        self.deliveries = []
        self.flips = set()
        self.broadcasts = []
        self.waits = []
        self.open = None
        self.seen_open = set()
        bench.hub.watchers.append(self._hub)
        self.env.at_cycle_end(self._cycle_end)
        self.env.ref.link_wait = self.link_wait

    def _hub(self, t, stall, rb_valid, rb_distance, samples, drive):
        if t is None:
            return
        hub = self.bench.hub

        # Time the wait of every port after a broadcast
        if rb_valid == 1:
            self.broadcasts.append((t, rb_distance))
            self.open = t
            self.seen_open = set()
        elif self.open is not None:
            for port, sample in enumerate(samples):
                if sample["rsp_valid"] == 1 or sample["req_ready"] == 1:
                    self.seen_open.add(port)
            if len(self.seen_open) == self.bench.ports:
                self.waits.append((self.open + 1, t - 1))
                self.open = None

        # Fault every delivery of the response
        if stall == 1 or rb_valid == 1 or not drive[PORT]["rsp_ready"] or samples[PORT]["rsp_valid"] != 1:
            return
        if hub.state[PORT]["got"] != RESPONSE:
            return
        self.deliveries.append(t)
        hub.total[PORT] = max(hub.total[PORT], RESPONSE + 2)
        if len(self.deliveries) <= self.repeats:
            self.flips.add(t + 1)

    def _cycle_end(self, cycle, sample):
        if cycle in self.flips:
            self.flips.discard(cycle)
            self.env.chk.inject_output_flip("irq", 0)

    def link_wait(self, first, last):
        """Waited cycles from first to last, for the reference model's retry window."""
        spans = list(self.waits)
        if self.open is not None:
            spans.append((self.open + 1, last))
        waited = sum(max(0, min(end, last) - max(start, first) + 1) for start, end in spans)
        return waited, waited

    def counted(self, first, last):
        """Cycles from first to last that the retry window counts."""
        return last - first + 1 - self.link_wait(first, last)[0]


async def slow_bench(dut, seed, half_period, repeats):
    bench = await Bench.create(dut, seed, budget=8000, cop={"latency": 2, "depth": 4},
                               hub={"total": [RESPONSE + 1] + [0] * 3, "rate": 1.0, "ready": 1.0})
    env = bench.env
    env.soc.cop_half_period_ps = half_period
    fault = ReplayFault(bench, repeats)
    env.log.info("%s build: port clock period %d ns, response %d of port %d faulted on %d deliveries",
                 env.build, 2 * half_period // 1000, RESPONSE, PORT, repeats)
    return bench, fault


def log_rounds(env, fault):
    n = env.params["WINDOW"]
    longest = 0
    for index, d in enumerate(fault.deliveries):
        before = [k for k, _ in fault.broadcasts if k < d]
        if not before:
            env.log.info("  delivery %d in cycle %d, first pass", index, d)
            continue
        k = before[-1]
        waited = fault.link_wait(k, d - 1)[0]
        longest = max(longest, waited)
        env.log.info("  delivery %d in cycle %d, %d cycles after broadcast %d, link waiting in %d of them "
                     "(window N + 1 = %d)", index, d, d - k, k, waited, n + 1)
    return longest


async def run_to_escalation(bench, fault, half_period):
    env = bench.env
    limit = env.params["RETRY_LIMIT"]
    n = env.params["WINDOW"]

    # Run until the block escalates or rolls back more often than the limit allows
    def settled():
        return env.ref.safe_from is not None or len(fault.broadcasts) > limit + 2 \
            or len(fault.deliveries) > limit + 3
    await env.run_until(settled, env.budget - 200, "an escalation or an endless retry")
    await env.run_until(lambda: len(fault.deliveries) >= limit + 2 or len(fault.broadcasts) > limit + 1, 400,
                        "the last delivery")
    expected = [(d + 4, 4) for d in fault.deliveries[:limit + 1]]
    env.log.info("broadcasts %s, expected %s", fault.broadcasts, expected)
    longest = log_rounds(env, fault)
    assert fault.broadcasts[:limit + 2] == expected, \
        f"expected broadcasts {expected} and then an escalation, seen {fault.broadcasts}"
    escalation = fault.deliveries[limit + 1] + 4
    env.log.info("escalation expected from cycle %d (report in %d), retry limit %d", escalation, escalation - 1,
                 limit)
    cause = await expect_escalation(env, escalation, CAUSE_RETRY,
                                    f"response fault, port clock period {2 * half_period // 1000} ns")
    return cause, longest > n + 1


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_retry_limit_slow_answer(dut):
    """A fault on every replay of a response escalates at the retry limit although each cut answer is slow."""
    bench, fault = await slow_bench(dut, 41, SLOW_HALF_PERIOD_PS, repeats=1000)
    cause, paused = await run_to_escalation(bench, fault, SLOW_HALF_PERIOD_PS)
    cover(bench.log, WAIT_POINT, paused)
    cover(bench.log, HELD_POINT, cause == CAUSE_RETRY)
    assert cause == CAUSE_RETRY
    assert paused, "no replay waited longer than the retry window for its link"
    bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_retry_limit_fast_answer(dut):
    """The same fault with the port clock at 250 MHz escalates at the retry limit too."""
    bench, fault = await slow_bench(dut, 42, NORMAL_HALF_PERIOD_PS, repeats=1000)
    cause, _ = await run_to_escalation(bench, fault, NORMAL_HALF_PERIOD_PS)
    cover(bench.log, HELD_POINT, cause == CAUSE_RETRY)
    assert cause == CAUSE_RETRY
    bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_retry_count_held_by_wait(dut):
    """The retry count holds while a link awaits a slow answer and clears N + 1 counted cycles after it."""
    bench, fault = await slow_bench(dut, 43, SLOW_HALF_PERIOD_PS, repeats=2)
    env = bench.env
    regs = Registers(env)
    n = env.params["WINDOW"]

    # Read the count while the link waits after the retry, and once the clean replay has run
    await env.run_until(lambda: len(fault.deliveries) >= 2, 3000, "the second faulted delivery")
    retry = fault.deliveries[1] + 4
    during = await regs.read_at(retry + 20, STATUS)
    await env.run_until(lambda: len(fault.deliveries) >= 3, 3000, "the clean delivery")
    clean = fault.deliveries[2]
    after = await regs.read_at(clean + 2 * n + 10, STATUS)
    log_rounds(env, fault)

    # Expect the count to clear at the end of a cycle r once N + 1 of the cycles from the retry to r - 1 counted
    for value, setup, what in ((during, retry + 19, "while the link awaits the answer"),
                               (after, clean + 2 * n + 9, "after the answer and the clean replay")):
        counted = fault.counted(retry, setup - 2)
        expected = 1 if counted < n + 1 else 0
        regs.log.info("STATUS 0x%08x read in cycle %d, %d counted cycles after the retry in %d", value, setup,
                      counted, retry)
        regs.check(f"STATUS retry count {what}", expected, (value >> 4) & 0xF, setup)
        regs.check(f"STATUS safe-state bits {what}", 0, value & 3, setup)
    expected = [(d + 4, 4) for d in fault.deliveries[:2]]
    regs.check("broadcasts of the two faulted deliveries", expected, fault.broadcasts)
    wait = fault.link_wait(retry, retry + 19)[0]
    regs.cover("STATUS read while a link awaits the answer after a retry", wait == 19)

    # Drain the port and check both sides' committed traffic
    hub = bench.hub
    hub.total = [hub.state[p]["sent"] for p in range(bench.ports)]
    await bench.drain(limit=4000)
    for port in range(bench.ports):
        bench.check_port(port)
    assert not regs.problems, "; ".join(regs.problems)
    bench.finish()
