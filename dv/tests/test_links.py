# Coprocessor links at the top level

import cocotb
from cocotb.triggers import First, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time

from pmltb.cop import ALL_ONES, COP_PERIOD_PS, HubCore, PortSide
from pmltb.core import read_int
from pmltb.cover import cover
from pmltb.env import CLOCK_PS, make_env
from test_lockstep import silent_restore_flip

REACH = {"large": 4, "small": 2}
CROSS_LIMIT = 8

# The port side sees a core reset through its own synchronizer
SYNC_EDGES = 3
TAKEN_POINT = "A hub rollback voids a request that the coprocessor had already taken"
FIRST_POINT = "A request in the first cycle after each reset"


def watch_requests(bench):
    """Record the request valid that the primary drove on every port, cycle by cycle."""
    rows = []
    bench.hub.watchers.append(lambda t, stall, rb_valid, rb_distance, samples, drive:
                              rows.append((t, [d["req_valid"] for d in drive])))
    return rows


class Bench:
    """The environment with the coprocessor ports taken over from the SoC agents."""

    def __init__(self, env, seed, cop=None, hub=None):
        self.env = env
        self.dut = env.dut
        self.ports = env.params["COP_PORTS"]
        self.window = env.params["WINDOW"]
        self.reach = REACH[env.build]
        self.port = PortSide(env.dut, self.ports, seed, **(cop or {}))
        self.hub = HubCore(env.dut, env, self.ports, seed, **(hub or {}))
        self.errors = []
        self.checker_errors = 0
        self.idle_data = 0
        self.hub.watchers.append(self._watch_checker)
        self.pri_history = {}

    @classmethod
    async def create(cls, dut, seed, budget=6000, cop=None, hub=None, **options):
        options.setdefault("profile", "quiet")
        options.setdefault("program_ops", 100000)
        env = await make_env(dut, seed, budget=budget, **options)
        bench = cls(env, seed, cop, hub)
        bench.port.start()
        bench.hub.start()
        env.log.info("%s build, seed %d, %d coprocessor port(s), reach %d port cycles", env.build, seed,
                     bench.ports, bench.reach)
        return bench

    @property
    def log(self):
        return self.env.log

    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= 20:
            self.log.error("%s", text)

    # Check the checker's copy of each response presentation two cycles later
    def _watch_checker(self, t, stall, rb_valid, rb_distance, samples, drive):
        dut = self.dut
        if t is None or read_int(dut.i_rst_n) != 1:
            self.pri_history = {}
            return
        self.pri_history[t] = (read_int(dut.o_pri_cop_rsp_valid), read_int(dut.o_pri_cop_rsp_data),
                               read_int(dut.o_pri_cop_req_ready))
        self.pri_history.pop(t - 8, None)
        earlier = self.pri_history.get(t - 2)
        if earlier is None:
            return
        valid, data, ready = earlier
        seen = (read_int(dut.o_chk_cop_rsp_valid), read_int(dut.o_chk_cop_rsp_data),
                read_int(dut.o_chk_cop_req_ready))
        for port in range(self.ports):
            shift = 64 * port
            want = ((valid >> port) & 1, (ready >> port) & 1)
            got = ((seen[0] >> port) & 1, (seen[2] >> port) & 1)
            mismatch = want != got
            if want[0] and ((data >> shift) & ALL_ONES) != ((seen[1] >> shift) & ALL_ONES):
                mismatch = True
            if mismatch:
                self.checker_errors += 1
                if self.checker_errors <= 4:
                    self.error(f"cycle {t} port {port}: o_chk_cop_rsp/req_ready differ from o_pri of cycle "
                               f"{t - 2}: expected valid,ready {want}, seen {got}")

    # Waiting
    async def run(self, cycles):
        await self.env.run(cycles)

    async def drain(self, limit=1500):
        """Wait until every request sent on every port is answered and the coprocessors are idle."""
        hub = self.hub

        def idle():
            done = all(hub.outstanding(p) == 0 and (hub.total[p] is None or hub.state[p]["sent"] >= hub.total[p])
                       for p in range(self.ports))
            return done and all(c.pending() == 0 for c in self.port.cops)

        await self.env.run_until(idle, limit, "all coprocessor traffic answered")
        await self.env.run(2 * self.window + 8)

    def port_cycles(self, start_ps, end_ps):
        return (end_ps - start_ps) / COP_PERIOD_PS

    # Committed-execution checks of one port
    def check_port(self, port, hub_accepted=None, hub_delivered=None, cop_taken=None, cop_sent=None, first=0):
        hub = self.hub
        cop = self.port.cops[port]
        accepted = [d for _, d in (hub.accepted[port] if hub_accepted is None else hub_accepted)]
        delivered = [d for _, d in (hub.delivered[port] if hub_delivered is None else hub_delivered)]
        taken = cop.committed_taken() if cop_taken is None else cop_taken
        sent = cop.committed_sent() if cop_sent is None else cop_sent
        expected = [hub.request(port, first + i) for i in range(len(accepted))]
        ok = True
        if accepted != expected:
            ok = False
            index = next(i for i, (a, b) in enumerate(zip(accepted + [None], expected + [None])) if a != b)
            self.error(f"port {port}: the primary's committed requests skip or repeat at index {index}")
        if taken != accepted:
            ok = False
            index = next((i for i, (a, b) in enumerate(zip(taken, accepted)) if a != b), min(len(taken), len(accepted)))
            self.error(f"port {port}: the coprocessor took {len(taken)} requests, the hub accepted "
                       f"{len(accepted)}, first difference at index {index}")
        if delivered != sent:
            ok = False
            index = next((i for i, (a, b) in enumerate(zip(delivered, sent)) if a != b), min(len(delivered), len(sent)))
            self.error(f"port {port}: the primary received {len(delivered)} responses, the coprocessor sent "
                       f"{len(sent)}, first difference at index {index}")
        self.log.info("port %d: %d requests and %d responses in the committed execution, %s", port, len(accepted),
                      len(delivered), "in order, each exactly once" if ok else "MISMATCH")
        return ok

    def ref_failures(self, allowed_broadcasts=()):
        """Reference-model failures, less the broadcasts that link reports explain."""
        out = []
        for failure in self.env.ref.all_failures():
            text = str(failure)

            # Response data under a low valid carries nothing, so the check above covers it
            if "o_chk_cop_rsp_data against" in text:
                self.idle_data += 1
                continue
            if "o_pri_rollback_valid" in text and any(f"cycle {k}" in text or f" {k}:" in text or
                                                     getattr(failure, "cycle", None) == k
                                                     for k in allowed_broadcasts):
                continue
            out.append(text)
        return out

    def strict_copy_failures(self):
        return [str(f) for f in self.env.ref.all_failures() if "o_chk_cop_rsp_data against" in str(f)]

    def finish(self, allowed_broadcasts=()):
        failures = self.ref_failures(allowed_broadcasts)
        if self.idle_data:
            self.log.info("o_chk_cop_rsp_data differed from the primary's under a low valid in %d cycle(s)",
                          self.idle_data)
        for text in failures[:10]:
            self.log.error("reference model: %s", text)
        problems = list(self.errors) + failures
        assert not problems, f"{len(problems)} problem(s), first: {problems[0]}"


# Measure a hub rollback on the port side
class CrossWatch:
    """Times each hub broadcast against the port's rollback command and the hub's reopening."""

    def __init__(self, bench):
        self.bench = bench
        self.open = []
        self.rows = []
        bench.hub.watchers.append(self._hub)
        bench.port.watchers.append(self._port)

    def _hub(self, t, stall, rb_valid, rb_distance, samples, drive):
        now = self.bench.hub.edge_time[self.bench.hub.edge - 1] if self.bench.hub.edge else 0
        if t is None:
            return
        if rb_valid == 1:
            voided = {}
            for port in range(self.bench.ports):
                target = t - rb_distance
                voided[port] = [d for c, d in self.bench.hub.accepted[port] if c >= target]
            row = {"k": t, "C": rb_distance, "time": now, "voided": voided, "command": {}, "reopen": {}}
            self.open.append(row)
            self.rows.append(row)
            return
        for row in self.open:
            if t <= row["k"]:
                continue
            for port in range(self.bench.ports):
                if port in row["reopen"]:
                    continue
                if samples[port]["req_ready"] == 1 or samples[port]["rsp_valid"] == 1:
                    row["reopen"][port] = now
        self.open = [r for r in self.open if len(r["reopen"]) < self.bench.ports and t - r["k"] < 64]

    def _port(self, port, p, now, sample, drive):
        if sample["rb_valid"] != 1:
            return

        # Credit the command to the earliest recent rollback whose voided requests the coprocessor took
        # One command can undo the takes of overlapping rollbacks, and it comes after the later broadcast.
        waiting = [row for row in self.rows if row["time"] <= now and port not in row["command"]
                   and now - row["time"] <= 64 * CLOCK_PS]
        if not waiting:
            return
        taken = [row for row in waiting if self.voided_takes(row, port)]
        row = taken[0] if taken else waiting[-1]
        row["command"][port] = (now, sample["rb_distance"])

    def voided_takes(self, row, port):
        """Takes by the coprocessor of a voided request before the primary sent it again."""
        bench = self.bench
        hub = bench.hub
        again = {}
        for cycle, data in hub.accepted[port]:
            if cycle > row["k"] and data in row["voided"][port] and data not in again:
                again[data] = hub.cycle_time.get(cycle, float("inf"))
        edges = bench.port.edge_time
        return [(p, d) for p, d in bench.port.cops[port].take_log
                if d in row["voided"][port] and edges.get(p, 0) < again.get(d, float("inf"))]

    def report(self):
        bench = self.bench
        covered = 0
        for row in self.rows:
            for port in range(bench.ports):
                taken = len(self.voided_takes(row, port))
                covered += taken > 0
                command = row["command"].get(port)
                reopen = row["reopen"].get(port)
                command_text = "none"
                if command is not None:
                    command_text = f"{bench.port_cycles(row['time'], command[0]):.1f} port cycles, D = {command[1]}"
                reopen_cycles = None if reopen is None else bench.port_cycles(row["time"], reopen)
                bench.log.info("  k=%d C=%d port %d: %d voided request(s) already taken, command after %s, "
                               "link open again after %s port cycles", row["k"], row["C"], port, taken, command_text,
                               "never" if reopen_cycles is None else f"{reopen_cycles:.1f}")
                if taken and command is None:
                    bench.error(f"k={row['k']} port {port}: the coprocessor had taken {taken} voided request(s) "
                                f"and was never commanded to roll back")
                if command is not None and bench.port_cycles(row["time"], command[0]) > CROSS_LIMIT:
                    bench.error(f"k={row['k']} port {port}: rollback command after "
                                f"{bench.port_cycles(row['time'], command[0]):.1f} port cycles, limit {CROSS_LIMIT}")
                if reopen_cycles is not None and reopen_cycles > CROSS_LIMIT:
                    bench.error(f"k={row['k']} port {port}: the hub took {reopen_cycles:.1f} port cycles to "
                                f"reopen the link, limit {CROSS_LIMIT}")
        bench.log.info("cover point: %d rollback(s) voided requests that a coprocessor had already taken", covered)
        return covered


def trace_bit(env, index):
    return env.pri.layout.trace_offset + index


async def hub_rollback(bench, index):
    """Flip a trace bit of the primary's state list and wait for the broadcast the specification gives."""
    env = bench.env
    injection = env.inject("pri", "state", bit=trace_bit(env, index))
    env.log.info("state flip in cycle %d, broadcast expected in cycle %d with C = 4", injection.cycle,
                 injection.broadcast)
    await env.expect(injection)
    if not injection.ok:
        bench.error(f"state flip in cycle {injection.cycle}: {injection.row()}")
    return injection


async def resolve_late(sync, period_ps, name, log, limit_ps=200_000):
    """Let the next change through a synchronizer as late as a metastable first flop allows.

    The first flop is held at its old value at every edge up to one
    destination cycle after the write, so the output shows the change three
    destination cycles after it was written when an edge coincides with the
    write. A change that does not come within the limit is not waited for.
    """
    old = read_int(sync.meta_r)
    timeout = Timer(limit_ps, unit="ps")
    if await First(ValueChange(sync.i_async), timeout) is timeout:
        return
    written = get_sim_time(unit="ps")
    while True:
        await RisingEdge(sync.i_clk)
        now = get_sim_time(unit="ps")
        if now > written + period_ps:
            log.info("%s pointer written at %.2f ns resolves late", name, written / 1000)
            return
        await Timer(1, unit="ps")
        if read_int(sync.meta_r) != old:
            sync.meta_r.value = old


def arm_late_cuts(bench):
    """Make the next request cut and the next response cut of every port resolve as late as they can."""
    for port in range(bench.ports):
        link = bench.dut.u_top.g_link[port].u_xdom
        cocotb.start_soon(resolve_late(link.u_req_cut_fifo.u_wr_to_rd, COP_PERIOD_PS, f"port {port} request cut",
                                       bench.log))
        cocotb.start_soon(resolve_late(link.u_rsp_cut_fifo.u_wr_to_rd, CLOCK_PS, f"port {port} response cut",
                                       bench.log))


async def align_port_clock(bench):
    """Shift the port clock so that some of its rising edges coincide with core clock edges."""
    soc = bench.env.soc
    assert soc is not None and hasattr(soc, "cop_half_period_ps"), "the SoC model cannot shift the port clock"
    grid = 500
    offset = (bench.hub.edge_time[bench.hub.edge - 1] - bench.port.edge_time[bench.port.cycle - 1]) % grid
    if offset:
        half = soc.cop_half_period_ps
        soc.cop_half_period_ps = half + offset
        await ValueChange(bench.dut.i_cop_clk)
        soc.cop_half_period_ps = half
    bench.log.info("port clock moved by %d ps, so that port and core edges coincide every 20 ns", offset)


# Traffic
@cocotb.test()
async def test_link_traffic(dut):
    """Requests and responses on every port with random readies on both sides."""
    bench = await Bench.create(dut, seed=31, budget=5000, cop={"latency": 3, "depth": 4, "busy": 0.3, "stall": 0.3},
                               hub={"total": 120, "rate": 0.6, "ready": 0.6})
    await bench.drain(limit=4000)
    for port in range(bench.ports):
        bench.check_port(port)
    bench.log.info("checker copies of the response presentations: %d mismatches", bench.checker_errors)
    assert not bench.env.broadcasts, f"broadcasts without a fault: {bench.env.broadcasts}"
    bench.finish()


@cocotb.test()
async def test_link_checker_inputs(dut):
    """The checker's response data equals the primary's of two cycles earlier, under a low valid too."""
    bench = await Bench.create(dut, seed=31, budget=3000, cop={"latency": 3, "depth": 4, "busy": 0.3, "stall": 0.3},
                               hub={"total": 60, "rate": 0.6, "ready": 0.6})
    await bench.drain(limit=2000)
    strict = bench.strict_copy_failures()
    for text in strict[:4]:
        bench.log.error("%s", text)
    bench.log.info("cycles in which o_chk_cop_rsp_data differs from o_pri_cop_rsp_data two cycles earlier: %d",
                   len(strict))
    assert not strict, strict[0]


# Hub rollback with requests in flight
@cocotb.test()
async def test_link_hub_rollback(dut):
    """A hub rollback with requests taken by a pipelined coprocessor."""
    bench = await Bench.create(dut, seed=32, budget=5000, cop={"latency": 6, "depth": 8},
                               hub={"total": None, "rate": 0.35, "ready": 0.5})
    watch = CrossWatch(bench)
    env = bench.env
    await bench.run(60)
    injections = []
    for round_index in range(6):
        await env.run_until(lambda: all(c.pending() >= 2 for c in bench.port.cops), 200, "requests in flight")
        await bench.run(round_index % 3)
        injections.append(await hub_rollback(bench, round_index))
        await bench.run(40)
        broadcasts = [b for b in env.broadcasts if b[0] > injections[-1].broadcast]
        if broadcasts:
            bench.error(f"second hub rollback after k={injections[-1].broadcast}: {broadcasts}")

    # Reach C = N in Large with a TCM rollback and a bad restore, so that the cut meets taken requests.
    # The restore flip keeps the check bits, so the restore check passes it and the state group names
    # the cycle before the snapshot.
    if bench.window == 8:
        await env.quiet()
        await env.run_until(lambda: all(c.pending() >= 2 for c in bench.port.cops), 200, "requests in flight")
        start = env.cycle
        bits = silent_restore_flip(env.pri, env.rng)
        env.soc.inject_flip(bits=(9,))
        env.log.info("single-bit TCM flip and restore flip of bits %s armed in cycle %d", bits, start)
        await env.run_until(lambda: any(b[0] > start for b in env.broadcasts), 200, "the TCM rollback")
        first = [b for b in env.broadcasts if b[0] > start][0]
        await bench.run(40)
        later = [b for b in env.broadcasts if b[0] > start]
        expected = [(first[0], 3), (first[0] + 4, 8)]
        env.log.info("broadcasts after the TCM flip: %s", later)
        if later != expected:
            bench.error(f"TCM flip and bad restore: expected broadcasts {expected}, seen {later}")

    bench.hub.total = [bench.hub.state[p]["sent"] for p in range(bench.ports)]
    await bench.drain()
    bench.log.info("cross-domain rollbacks (limit %d port cycles):", CROSS_LIMIT)
    cover(bench.log, TAKEN_POINT, watch.report() > 0)
    for port in range(bench.ports):
        bench.check_port(port)
    bench.finish()


# Hub rollback over a taken request, both cut pointers late
@cocotb.test()
async def test_link_port_answer_behind_command(dut):
    """The port answers a hub cut that voids a taken request in time, with both cut pointers late."""
    bench = await Bench.create(dut, seed=38, budget=8000, cop={"latency": 3, "depth": 8},
                               hub={"total": None, "rate": 0.5, "ready": 1.0})
    watch = CrossWatch(bench)
    env = bench.env
    await bench.run(60)
    await align_port_clock(bench)
    await bench.run(4)

    # Place a broadcast in each of the 8 phases of the two clocks, over a request the coprocessor took
    missed = []
    for phase in range(8):
        for attempt in range(6):
            await env.run_until(lambda: env.cycle % 8 == phase, 16, "the clock phase")
            arm_late_cuts(bench)
            injection = await hub_rollback(bench, 48 + (4 * phase + attempt) % 16)
            await bench.run(40)
            rows = [row for row in watch.rows if row["k"] == injection.broadcast]
            taken = sum(len(watch.voided_takes(row, port)) for row in rows for port in range(bench.ports))
            env.log.info("phase %d, broadcast k=%d: %d voided request(s) taken by the coprocessors", phase,
                         injection.broadcast, taken)
            if taken:
                break
        else:
            missed.append(phase)
    if missed:
        bench.error(f"no voided request was taken ahead of the cut in phase(s) {missed}")

    bench.hub.total = [bench.hub.state[p]["sent"] for p in range(bench.ports)]
    await bench.drain()
    cover(bench.log, TAKEN_POINT, watch.report() > 0)
    for port in range(bench.ports):
        bench.check_port(port)
    bench.finish()


# Time each rollback until its side stops holding for the answer
class HoldWatch:
    """Records, per link, the cycles in which each side stops holding for an answer to its own cuts."""

    def __init__(self, bench):
        self.bench = bench
        self.ends = {"u_hub": {p: [] for p in range(bench.ports)}, "u_port": {p: [] for p in range(bench.ports)}}
        self.held = {"u_hub": [0] * bench.ports, "u_port": [0] * bench.ports}
        bench.hub.watchers.append(lambda t, stall, rb_valid, rb_distance, samples, drive: self._sample("u_hub", t))
        bench.port.watchers.append(lambda port, p, now, sample, drive: self._sample("u_port", p, port))

    def _sample(self, side, cycle, port=None):
        if cycle is None:
            return
        for index in range(self.bench.ports) if port is None else (port,):
            end = getattr(self.bench.dut.u_top.g_link[index].u_xdom, side).u_end
            held = read_int(end.held_r) or 0
            if self.held[side][index] and not held:
                self.ends[side][index].append(cycle)
            self.held[side][index] = held

    def completion(self, side, port, start):
        """Port cycles from the start of a broadcast cycle to the end of the cycle that applied the last answer."""
        times = self.bench.hub.cycle_time if side == "u_hub" else self.bench.port.edge_time
        end = next((c for c in self.ends[side][port] if c > start + 1), None)
        if end is None or start - 1 not in times or end - 1 not in times:
            return None
        return self.bench.port_cycles(times[start - 1], times[end - 1])


# Coprocessor rollback crossing a hub rollback, hub cuts back to back
@cocotb.test()
async def test_link_answer_behind_crossing_cut(dut):
    """A coprocessor rollback over a consumed response, crossed by a hub rollback, completes within 8 port cycles."""
    bench = await Bench.create(dut, seed=39, budget=12000, cop={"latency": 2, "depth": 4},
                               hub={"total": None, "rate": 0.9, "ready": 1.0})
    env = bench.env
    holds = HoldWatch(bench)
    reach = bench.reach
    cop = bench.port.cops[0]
    allowed = []
    longest = {"u_hub": 0.0, "u_port": 0.0}
    await bench.run(60)
    await align_port_clock(bench)
    await bench.run(4)

    # Sweep the hub broadcast across the cycle in which the hub applies the port's cut, in each of the 5 port
    # phases against the core clock
    for round_index in range(25):
        delay = round_index % 5
        phase = round_index // 5
        start = len(cop.sent)
        await env.run_until(lambda: len(cop.sent) > start and cop.sent[-1][0] % 5 == phase, 400,
                            "a response on port 0 in the phase")
        handshake, _ = cop.sent[-1]
        cop.roll_back_at(handshake + reach, reach)
        arm_late_cuts(bench)
        await bench.run(delay)
        before = len(env.broadcasts)
        injection = env.inject("pri", "state", bit=trace_bit(env, 48 + round_index % 16))
        await bench.run(4 * bench.window + 24)
        allowed += [k for k, _ in env.broadcasts[before:] if k != injection.broadcast]

        # Time the port's own rollback and the hub's crossing one
        own = [p for p, _ in cop.own if p >= handshake + reach]
        took = {"u_port": holds.completion("u_port", 0, own[0]) if own else None,
                "u_hub": holds.completion("u_hub", 0, injection.broadcast)}
        env.log.info("round %d: response in p%d, own rollback in p%s, hub broadcast k=%d (delay %d), answered after "
                     "%s port cycles at the port and %s at the hub", round_index, handshake,
                     own[0] if own else "-", injection.broadcast, delay,
                     *("-" if took[side] is None else f"{took[side]:.2f}" for side in ("u_port", "u_hub")))
        for side, name in (("u_port", "the port's own rollback"), ("u_hub", "the hub's rollback")):
            if took[side] is not None:
                longest[side] = max(longest[side], took[side])
                if took[side] > CROSS_LIMIT:
                    bench.error(f"round {round_index}: {name} was answered after {took[side]:.2f} port cycles, "
                                f"limit {CROSS_LIMIT}")
        if read_int(dut.o_safe_state_req) == 1:
            bench.error(f"round {round_index}: the block escalated")
            break
        await env.quiet()

    env.log.info("longest rollback until the answer: %.2f port cycles at the port, %.2f at the hub",
                 longest["u_port"], longest["u_hub"])
    if not longest["u_port"]:
        bench.error("no coprocessor rollback voided a response, so no own cut was answered")
    bench.hub.total = [bench.hub.state[p]["sent"] for p in range(bench.ports)]
    await bench.drain()
    for port in range(bench.ports):
        bench.check_port(port)
    bench.finish(allowed)


# Coprocessor rollback at the full reach
@cocotb.test()
async def test_link_cop_rollback_reach(dut):
    """The coprocessor voids a response the primary has consumed, at the full reach."""
    bench = await Bench.create(dut, seed=33, budget=5000, cop={"latency": 2, "depth": 4},
                               hub={"total": None, "rate": 0.9, "ready": 1.0})
    env = bench.env
    watch = CrossWatch(bench)
    n = bench.window
    reach = bench.reach
    link_broadcasts = []
    consumed_rounds = 0
    voided_rounds = 0
    await bench.run(60)
    for round_index in range(4):
        port = round_index % bench.ports
        cop = bench.port.cops[port]
        before = len(env.broadcasts)
        start = len(cop.sent)
        await env.run_until(lambda: len(cop.sent) > start, 200, "a response on the port")
        handshake, data = cop.sent[start]
        cop.roll_back_at(handshake + reach, reach)
        env.log.info("port %d: response 0x%016x sent in port cycle %d, own rollback of %d in port cycle %d",
                     port, data, handshake, reach, handshake + reach)
        await env.run_until(lambda: any(c[0] == handshake + reach for c in cop.own), 100, "the own rollback")
        consumed = [t for t, d in bench.hub.delivered[port] if d == data]
        await bench.run(3 * n + 10)
        new = env.broadcasts[before:]
        env.log.info("  delivered to the primary by the report: %s, hub broadcasts after it: %s",
                     f"yes, in cycle {consumed[0]}" if consumed else "no",
                     ", ".join(f"k={k} C={c}" for k, c in new) or "none")
        consumed_rounds += bool(consumed)
        voided_rounds += bool(consumed and new)
        if consumed and not new:
            bench.error(f"port {port}: a consumed response was voided and the hub did not roll back")
        for k, c in new:
            link_broadcasts.append(k)
            if c > n:
                bench.error(f"port {port}: link rollback of C = {c}, above N = {n}")
            if consumed and k - c > consumed[0]:
                bench.error(f"port {port}: rollback k={k} C={c} keeps the delivery of cycle {consumed[0]}")
        if len(new) > 1:
            bench.error(f"port {port}: {len(new)} hub rollbacks for one coprocessor rollback")
    env.log.info("cover point: %d of 4 coprocessor rollbacks voided a response the primary had consumed",
                 consumed_rounds)
    # Small's guard outlasts its reach, so only Large can consume a voided response
    if bench.window == 8:
        cover(bench.log, "A coprocessor rollback voids a response that the primary has consumed",
              voided_rounds > 0)
    bench.hub.total = [bench.hub.state[p]["sent"] for p in range(bench.ports)]
    await bench.drain()
    cover(bench.log, TAKEN_POINT, watch.report() > 0)
    for port in range(bench.ports):
        bench.check_port(port)
    bench.finish(link_broadcasts)


# Crossing rollbacks
@cocotb.test()
async def test_link_crossing_rollbacks(dut):
    """A hub rollback and a coprocessor rollback within a few cycles of each other."""
    bench = await Bench.create(dut, seed=34, budget=6000, cop={"latency": 3, "depth": 4},
                               hub={"total": None, "rate": 0.8, "ready": 0.9})
    env = bench.env
    watch = CrossWatch(bench)
    allowed = []
    gaps = []
    await bench.run(60)
    offsets = (-3, -2, -1, 0, 1, 2, 3)
    for round_index, offset in enumerate(offsets):
        port = round_index % bench.ports
        cop = bench.port.cops[port]
        await env.run_until(lambda: cop.pending() >= 1 and len(cop.sent) > 2, 200, "traffic on the port")
        before = len(env.broadcasts)
        injection = env.inject("pri", "state", bit=trace_bit(env, 40 + round_index))

        # Place the coprocessor's rollback near the broadcast, in port cycles
        hub_edge = bench.hub.edge
        broadcast_ps = bench.hub.edge_time[hub_edge - 1] + (injection.broadcast - env.cycle) * 2500
        now_port = bench.port.cycle
        now_ps = bench.port.edge_time.get(now_port - 1, 0)
        target = now_port + max(1, round((broadcast_ps - now_ps) / COP_PERIOD_PS)) + offset
        distance = 1 + round_index % bench.reach
        own_before = len(cop.own)
        cop.roll_back_at(max(target, now_port + 1), distance)
        env.log.info("round %d: hub broadcast expected in cycle %d, port %d own rollback of %d in port cycle %d "
                     "(offset %+d)", round_index, injection.broadcast, port, distance, target, offset)
        await bench.run(4 * bench.window + 20)
        new = env.broadcasts[before:]
        env.log.info("  hub broadcasts: %s", ", ".join(f"k={k} C={c}" for k, c in new) or "none")
        if not any(k == injection.broadcast for k, _ in new):
            bench.error(f"round {round_index}: expected broadcast k={injection.broadcast} C=4, seen {new}")
        allowed += [k for k, _ in new if k != injection.broadcast]

        # Measure the hub broadcast against the coprocessor's own rollback, in port cycles
        rows = [row for row in watch.rows if row["k"] == injection.broadcast]
        own = cop.own[own_before:]
        if rows and own:
            gap = bench.port_cycles(rows[-1]["time"], bench.port.edge_time.get(own[0][0], 0))
            gaps.append(gap)
            env.log.info("  own rollback %+.1f port cycles from the hub broadcast", gap)
        if read_int(dut.o_safe_state_req) == 1 or read_int(dut.o_pri_stall) == 1:
            bench.error(f"round {round_index}: the block escalated")
            break
    cover(bench.log, "A hub rollback and a coprocessor rollback within 3 port cycles",
          any(abs(gap) <= 3 for gap in gaps))
    bench.hub.total = [bench.hub.state[p]["sent"] for p in range(bench.ports)]
    await bench.drain()
    watch.report()
    for port in range(bench.ports):
        bench.check_port(port)
    bench.finish(allowed)


# Resets of one side alone
class LinkDownWatch:
    """Records what each side of a link presents while the other side is in reset."""

    def __init__(self, bench):
        self.bench = bench
        self.port_rows = []
        bench.port.watchers.append(self._port)

    def _port(self, port, p, now, sample, drive):
        core = read_int(self.bench.dut.i_rst_n)
        self.port_rows.append((port, p, now, sample["req_valid"], sample["rsp_ready"], core))


@cocotb.test()
async def test_link_port_reset(dut):
    """A reset of one coprocessor port alone, in mid-traffic."""
    bench = await Bench.create(dut, seed=35, budget=5000, cop={"latency": 8, "depth": 6},
                               hub={"total": None, "rate": 0.8, "ready": 0.7})
    env = bench.env
    port = 0
    hub = bench.hub
    cop = bench.port.cops[port]
    requests = watch_requests(bench)
    await bench.run(80)
    await env.run_until(lambda: hub.outstanding(port) >= 3, 200, "requests outstanding")
    outstanding = hub.outstanding(port)
    accepted_before = len(hub.accepted[port])
    delivered_before = len(hub.delivered[port])
    other = [len(hub.delivered[p]) for p in range(bench.ports)]
    cop_taken = list(cop.committed_taken())
    cop_sent = list(cop.committed_sent())
    env.log.info("port %d reset asserted in cycle %d with %d request(s) outstanding", port, env.cycle, outstanding)
    bench.port.set_reset(port, True)
    readies = []
    for _ in range(30):
        await RisingEdge(dut.i_clk)
        readies.append((read_int(dut.o_pri_cop_req_ready) >> port) & 1)
    down = readies[6:]
    env.log.info("o_pri_cop_req_ready of the port while it is in reset (from the 7th cycle): %s", down)
    if any(down):
        bench.error("the hub accepts requests while the port is in reset")

    # Release, with a request presented by the primary throughout
    release_cycle = env.cycle
    bench.port.set_reset(port, False)
    env.log.info("port %d reset released in cycle %d", port, release_cycle)
    await env.run_until(lambda: len(hub.accepted[port]) > accepted_before
                        and hub.accepted[port][-1][0] > release_cycle, 400, "the link back up")
    first = next(a for a in hub.accepted[port] if a[0] > release_cycle)
    env.log.info("first request after the port reset accepted in cycle %d, %d cycles after the release",
                 first[0], first[0] - release_cycle)
    presented = [valids[port] for t, valids in requests if t == release_cycle + 1]
    cover(bench.log, FIRST_POINT, presented[-1:] == [1])

    # Check the answers of the outstanding requests
    hub.total = [hub.state[p]["sent"] for p in range(bench.ports)]
    await bench.drain()
    delivered = [d for _, d in hub.delivered[port]]
    accepted = [d for _, d in hub.accepted[port]]
    if len(delivered) != len(accepted):
        bench.error(f"port {port}: {len(accepted)} requests accepted, {len(delivered)} responses delivered")
    if delivered[:delivered_before] != cop_sent[:delivered_before]:
        bench.error(f"port {port}: responses before the reset differ from the coprocessor's")
    late = 0
    while delivered_before + late < len(delivered) and delivered_before + late < len(cop_sent) \
            and delivered[delivered_before + late] == cop_sent[delivered_before + late]:
        late += 1
    ones = 0
    while delivered_before + late + ones < len(delivered) and delivered[delivered_before + late + ones] == ALL_ONES:
        ones += 1
    answered = delivered_before + late + ones
    env.log.info("port %d: %d response(s) before the reset, then %d late real and %d all-ones response(s)",
                 port, delivered_before, late, ones)
    lost = [d for d in accepted[:answered] if d not in cop_taken]
    if answered < accepted_before:
        bench.error(f"port {port}: only {answered} of the {accepted_before} requests accepted before the reset "
                    f"were answered before the new ones")
    if ones + late < outstanding:
        bench.error(f"port {port}: {outstanding} request(s) outstanding at the reset, {late} answered and "
                    f"{ones} given the all-ones response")
    env.log.info("port %d: %d of the answered requests never reached the coprocessor", port, len(lost))
    cover(bench.log, "Outstanding requests answered with all ones", ones > 0)

    # After the reset the coprocessor starts from a clear state
    bench.check_port(port, hub_accepted=hub.accepted[port][answered:], hub_delivered=hub.delivered[port][answered:],
                     first=answered)
    for p in range(bench.ports):
        if p != port:
            bench.check_port(p)
            if len(hub.delivered[p]) <= other[p]:
                bench.error(f"port {p} stopped while port {port} was in reset")
    bench.finish()


@cocotb.test()
async def test_link_core_reset(dut):
    """A core-domain reset alone, in mid-traffic, with an access in cycle 0."""
    bench = await Bench.create(dut, seed=36, budget=5000, cop={"latency": 8, "depth": 6},
                               hub={"total": None, "rate": 0.8, "ready": 0.7})
    env = bench.env
    hub = bench.hub
    watch = LinkDownWatch(bench)
    requests = watch_requests(bench)
    await bench.run(80)
    await env.run_until(lambda: all(c.pending() >= 2 for c in bench.port.cops), 200, "responses pending")
    pending = [c.pending() for c in bench.port.cops]
    taken_before = [len(c.taken) for c in bench.port.cops]
    env.log.info("core reset in cycle %d with %s response(s) pending in the coprocessors", env.cycle, pending)
    hub.enabled = [True] * bench.ports
    for p in range(bench.ports):
        hub.base[p] += 1 << 16
    start_ps = bench.port.edge_time[bench.port.cycle - 1]
    before_reset = len(requests)
    await env.reset(cycles=16)
    release_ps = bench.port.edge_time[bench.port.cycle - 1]
    env.log.info("cycle 0 reached, presenting a request on every port")

    # The port side during the reset, past its synchronizer: no request, late responses taken
    for p in range(bench.ports):
        mine = [r for r in watch.port_rows if r[0] == p and r[2] >= start_ps]
        low = [i for i, r in enumerate(mine) if r[5] == 0]
        first = mine[low[0]][2]
        mine = [r for r in mine[low[0] + SYNC_EDGES:] if r[2] <= release_ps]
        high = [(r[2] - first) / COP_PERIOD_PS for r in mine if r[3] == 1]
        seen = [r[3] for r in watch.port_rows if r[0] == p and r[2] >= start_ps][:low[0] + 6]
        env.log.info("port %d: o_cop_req_valid at the port edges from the reset on: %s", p, seen[low[0]:])
        if high:
            bench.error(f"port {p}: o_cop_req_valid high while the core domain is in reset, "
                        f"{', '.join(f'{x:.1f}' for x in high)} port cycles after the assertion")
        drained = bench.port.cops[p].pending()
        env.log.info("port %d: %d response(s) still pending in the coprocessor at cycle 0", p, drained)

    # The access of cycle 0 and the traffic after it
    await env.run_until(lambda: all(len(hub.accepted[p]) > 0 for p in range(bench.ports)), 400,
                        "the first request after the reset")
    for p in range(bench.ports):
        env.log.info("port %d: first request after the reset accepted in cycle %d", p, hub.accepted[p][0][0])
    cycle0 = [valids for t, valids in requests[before_reset:] if t == 0]
    cover(bench.log, FIRST_POINT, bool(cycle0) and all(cycle0[0]))
    await bench.run(200)
    hub.total = [hub.state[p]["sent"] for p in range(bench.ports)]
    await bench.drain()
    for p in range(bench.ports):
        cop = bench.port.cops[p]
        first = hub.request(p, 0)
        split = next((i for i, d in enumerate(cop.committed_taken()) if d == first), None)
        if split is None or split < taken_before[p]:
            bench.error(f"port {p}: the coprocessor never took the first request after the reset")
            continue
        new_take = cop.taken[split][0]
        answered = len([x for x in cop.sent if x[0] < new_take])
        env.log.info("port %d: %d of the %d requests taken before the reset were answered and dropped before "
                     "the first new request", p, answered, split)
        if answered != split:
            bench.error(f"port {p}: {split} requests taken before the reset, {answered} answered before the first "
                        f"new request")
        bench.check_port(p, cop_taken=cop.committed_taken()[split:], cop_sent=cop.committed_sent()[split:])
    bench.finish()
