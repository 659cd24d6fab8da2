# Cross-domain rollback time over clock phases

import os

import cocotb
from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time

from pmltb.cop import LinkReports
from pmltb.core import read_int
from pmltb.env import CLOCK_PS, Injection
from pmltb.modes import mode_of
from pmltb.store import TAG_WIDTH, Store, codeword_bit
from test_links import CROSS_LIMIT, Bench, CrossWatch, HoldWatch, hub_rollback, resolve_late, trace_bit

# Sweep finer phases when PML_LINK_PHASES=full, at about twice the run time
FULL = os.environ.get("PML_LINK_PHASES") == "full"
HUB_PHASES = 32 if FULL else 16
PORT_PHASES = 40 if FULL else 16
DELAYS = tuple(range(9))
PHASE_SLACK_PS = 10

# Inject this many core cycles after the port clock is moved, so that its delayed edge comes first
HUB_LEAD = 12
SEEDS = {"hub": 40, "crossing": 41}

# Keep the worst figure of each kind per build and port clock for the summary table
WORST = {}

# A state flip in lockstep is broadcast 4 cycles after the current one, a lead tag flip in split mode 2
BROADCAST_AFTER = {"lockstep": 4, "split": 2}

# Send requests below the coprocessor's one take per port cycle (0.5 x 400 MHz against 250 MHz). A faster
# stream backs up in the request FIFO, and the voided requests of a C = 2 rollback then wait behind older
# ones until the cut arrives, so none is ever taken.
HUB_RATE = 0.5


class PhaseBench(Bench):
    """The link bench with the port clocks at a chosen period."""

    period_ps = 4000

    @classmethod
    async def at_period(cls, dut, seed, period_ps, **options):
        bench = await cls.create(dut, seed, **options)
        assert bench.env.soc is not None, "the SoC model is needed to set the port clock"
        bench.period_ps = period_ps
        bench.env.soc.set_cop_period(period_ps)
        bench.log.info("port clock period %d ps (%.2f MHz), core clock period %d ps", period_ps,
                       1e6 / period_ps, CLOCK_PS)
        return bench

    @property
    def mhz(self):
        return round(1e6 / self.period_ps)

    @property
    def lead_text(self):
        if self.env.voting:
            return f"{self.env.mode}, "
        return "" if not self.env.split else f"{self.env.mode} leading, "

    def _watch_checker(self, *args):
        # In split mode the fence checks the other channel's presentations instead, and in voting mode and
        # after a degradation the reference model checks those of the channels that trail the lead
        if not self.env.split and self.env.ref is not self.env.voting_ref:
            super()._watch_checker(*args)

    def finish(self, allowed_broadcasts=()):
        for text in self.env.fence.failures[:10]:
            self.error(f"fenced channel: {text}")
        super().finish(allowed_broadcasts)

    def port_cycles(self, start_ps, end_ps):
        return (end_ps - start_ps) / self.period_ps

    def late_cuts(self):
        for port in range(self.ports):
            link = self.dut.u_top.g_link[port].u_xdom
            for fifo, period, name in ((link.u_req_cut_fifo, self.period_ps, "request"),
                                       (link.u_rsp_cut_fifo, CLOCK_PS, "response")):
                cocotb.start_soon(resolve_late(fifo.u_wr_to_rd, period, f"port {port} {name} cut", self.log))

    def next_port_edge(self, after_ps):
        """Time of the first port rising edge at or after after_ps, from the edges seen."""
        cycle = self.port.cycle - 1
        while cycle > 0 and self.port.edge_time.get(cycle - 1, -1) >= after_ps:
            cycle -= 1
        return self.port.edge_time[cycle]

    def core_phase(self, port_edge_ps):
        """Time from a port rising edge to the next core rising edge."""
        return (self.hub.edge_time[self.hub.edge - 1] - port_edge_ps) % CLOCK_PS


def next_edge(edge_ps, period_ps, after_ps):
    return after_ps + (edge_ps - after_ps) % period_ps


def circular_gap(a, b, period):
    gap = (a - b) % period
    return min(gap, period - gap)


async def delay_port_clock(bench, delay_ps):
    """Delay every later port edge, and return once the delayed edge has passed."""
    soc = bench.env.soc
    soc.delay_cop_clock(delay_ps)
    await bench.env.run_until(lambda: soc.cop_delay_ps == 0, 16, "the port clock delay")
    cycle = bench.port.cycle
    await bench.env.run_until(lambda: bench.port.cycle > cycle + 1, 16, "the delayed port edge")


def case_text(bench, kind, phase, cycle, seen):
    return (f"{bench.env.build}, {bench.mhz} MHz, {bench.lead_text}{kind} phase {phase}, seed {bench.env.seed} "
            f"(make SEED {os.environ.get('COCOTB_RANDOM_SEED', '?')}), cycle {cycle}: expected at most "
            f"{CROSS_LIMIT} port cycles, seen {seen:.2f}")


def print_summary(log):
    log.info("worst cross-domain rollback, in port cycles (limit %d):", CROSS_LIMIT)
    log.info("  %-6s %-8s %-45s %-8s %s", "build", "port", "figure", "worst", "at")
    for (build, mhz, name), (value, where) in sorted(WORST.items()):
        log.info("  %-6s %-8s %-45s %-8s %s", build, f"{mhz} MHz", name, f"{value:.2f}", where)


def record_worst(bench, name, value, where):
    key = (bench.env.build, bench.mhz, bench.lead_text + name)
    if value is not None and (key not in WORST or value > WORST[key][0]):
        WORST[key] = (value, where)


async def tag_rollback(bench, store, index, tries=1):
    """Flip a tag bit of a held ring entry of the lead at the start of the coming cycle.

    The cycle must not itself be a broadcast, which would drop the tag report. Returns None
    when no cycle of the tries qualifies.
    """
    env = bench.env
    rollback_valid = getattr(bench.dut, f"o_{env.lead}_rollback_valid")
    for attempt in range(tries):
        if attempt:
            await RisingEdge(bench.dut.i_clk)
        await Timer(1, "ps")
        cycle = env.cycle + 1
        if read_int(rollback_valid) == 1:
            env.log.info("  tag flip moved past the broadcast of cycle %d", cycle)
            continue
        entries = [e for e in env.ref.held_entries("pri", "rf")
                   if e.valid and cycle - bench.window < e.cycle <= cycle - 2]
        if not entries:
            continue
        entry = entries[index % len(entries)]
        bit = codeword_bit("ring_tag", env.params, "tag", index % TAG_WIDTH["rf"])
        store.deposit("pri", "ring_tag", (entry.cycle, entry.port), [bit])

        # A tag report names its own cycle when the cycle before is discarded, so C = 1
        discarded = any(k - c <= cycle - 1 <= k for k, c in env.broadcasts)
        return Injection("pri", "tag", "ring_tag", bit, cycle, cycle + 1, 1 if discarded else 2)
    return None


# Hub rollback over requests that the coprocessor took, one broadcast per port phase
async def hub_sweep(dut, period_ps, mode="lockstep", step=1, prepare=None, **options):
    split = mode_of(mode).split
    bench = await PhaseBench.at_period(dut, SEEDS["hub"], period_ps, budget=12000, cop={"latency": 3, "depth": 8},
                                       hub={"total": None, "rate": HUB_RATE, "ready": 1.0}, mode=mode, **options)
    env = bench.env
    store = Store(env)
    flip_after = BROADCAST_AFTER["split" if split else "lockstep"]
    watch = CrossWatch(bench)
    missed = []
    rows = []
    await bench.run(60)
    if prepare is not None:
        await prepare(bench)
    env.log.info("hub rollback%s: phase is the time from the start of the broadcast cycle to the next port edge",
                 f" with the {mode} leading" if split else "")
    env.log.info("  %-5s %-9s %-6s %-6s %-9s %s", "phase", "at ps", "k", "taken", "command", "reopened")
    for phase in range(0, HUB_PHASES, step):
        target = round(phase * period_ps / HUB_PHASES)
        for attempt in range(6):
            # Move the port clock so that the coming broadcast meets the phase
            start = env.cycle
            now = get_sim_time(unit="ps")
            broadcast = start + HUB_LEAD + 4
            begin = now + (broadcast - 1 - start) * CLOCK_PS
            edge = next_edge(bench.port.edge_time[bench.port.cycle - 1], period_ps, begin)
            await delay_port_clock(bench, (target - (edge - begin)) % period_ps)
            assert env.cycle < start + HUB_LEAD, "the port clock delay took longer than the injection lead"
            await env.run_until(lambda: env.cycle >= start + HUB_LEAD, HUB_LEAD, "the injection cycle")

            # Inject with both cut pointers resolving late
            await env.run(4 - flip_after)
            bench.late_cuts()
            if split:
                injection = await tag_rollback(bench, store, 4 * phase + attempt)
                if injection is None:
                    env.log.info("  phase %d: no ring entry of the lead to flip in cycle %d", phase, env.cycle + 1)
                    await bench.run(40)
                    continue
                env.log.info("ring tag flip in cycle %d, broadcast expected in cycle %d with C = %d",
                             injection.cycle, injection.broadcast, injection.distance)
                await env.expect(injection)
                if not injection.ok:
                    bench.error(f"phase {phase}: {injection.row()}")
            else:
                injection = await hub_rollback(bench, 48 + (4 * phase + attempt) % 16)
            await bench.run(40)
            begin = bench.hub.cycle_time[injection.broadcast - 1]
            seen = bench.next_port_edge(begin) - begin
            if abs(seen - target) > 0.5:
                bench.error(f"phase {phase}: the port edge came {seen} ps after the broadcast cycle began, "
                            f"{target} ps planned")
            row = next((r for r in watch.rows if r["k"] == injection.broadcast), None)
            if row is None:
                bench.error(f"phase {phase}: no broadcast in cycle {injection.broadcast}")
                break
            taken = sum(len(watch.voided_takes(row, port)) for port in range(bench.ports))
            command = [bench.port_cycles(row["time"], c[0]) for c in row["command"].values()]
            reopen = [bench.port_cycles(row["time"], t) for t in row["reopen"].values()]
            env.log.info("  %-5d %-9d %-6d %-6d %-9s %s", phase, seen, injection.broadcast, taken,
                         f"{max(command):.2f}" if command else "-", f"{max(reopen):.2f}" if reopen else "never")
            rows.append((phase, seen, injection.broadcast, max(reopen) if reopen else None))
            if taken:
                break
        else:
            missed.append(phase)
    if missed:
        bench.error(f"no voided request was taken ahead of the cut in phase(s) {missed}")

    # Check the committed traffic and the limit
    bench.hub.total = [bench.hub.state[p]["sent"] for p in range(bench.ports)]
    await bench.drain()
    watch.report()
    for phase, seen, broadcast, reopen in rows:
        record_worst(bench, "hub rollback, reopened", reopen, f"phase {phase} ({seen:.0f} ps), k={broadcast}")
        if reopen is None:
            bench.error(case_text(bench, "hub", phase, broadcast, float("inf")) + " (never reopened)")
        elif reopen > CROSS_LIMIT:
            bench.error(case_text(bench, "hub", phase, broadcast, reopen))
    print_summary(env.log)
    for port in range(bench.ports):
        bench.check_port(port)
    bench.finish()


# Coprocessor rollback over a consumed response, crossed by a hub rollback
async def crossing_sweep(dut, period_ps, mode="lockstep", step=1):
    split = mode_of(mode).split
    bench = await PhaseBench.at_period(dut, SEEDS["crossing"], period_ps, budget=30000,
                                       cop={"latency": 2, "depth": 4}, hub={"total": None, "rate": 0.9, "ready": 1.0},
                                       mode=mode)
    env = bench.env
    store = Store(env)
    holds = HoldWatch(bench)
    reports = LinkReports(env, bench.hub, bench.port)
    hub_end = dut.u_top.g_link[0].u_xdom.u_hub.u_end
    hub_held = {}
    bench.hub.watchers.append(lambda t, *_: hub_held.__setitem__(t, read_int(hub_end.held_r)))
    cop = bench.port.cops[0]
    reach = bench.reach
    worst = {}
    escalated = False
    await bench.run(60)
    env.log.info("crossing%s: phase is the time from the port edge of the own rollback to the next core edge, "
                 "delay is the hub injection in core cycles after the response", f" with the {mode} leading" if split else "")
    env.log.info("  %-5s %-7s %-5s %-7s %-7s %-6s %-7s %s", "phase", "at ps", "delay", "p", "k", "C", "port",
                 "hub")
    for phase in range(0, PORT_PHASES, step):
        if escalated:
            break
        target = round(phase * CLOCK_PS / PORT_PHASES)
        for delay in DELAYS:
            handshake = None
            for _ in range(4):
                # Move the port clock so that an own rollback a reach after a response meets the phase
                now = get_sim_time(unit="ps")
                edge = next_edge(bench.port.edge_time[bench.port.cycle - 1], period_ps, now + 3 * period_ps)
                await delay_port_clock(bench, (now - target - edge - (reach - 1) * period_ps) % CLOCK_PS)

                # Wait for a response whose rollback edge falls in the phase
                start = len(cop.sent)
                for _ in range(60):
                    await bench.run(1)
                    if len(cop.sent) > start:
                        cycle = cop.sent[-1][0]
                        anchor = bench.port.edge_time[cycle] + (reach - 1) * period_ps
                        if circular_gap(bench.core_phase(anchor), target, CLOCK_PS) <= PHASE_SLACK_PS:
                            handshake = cycle
                            break
                        start = len(cop.sent)
                if handshake is not None:
                    break
            if handshake is None:
                bench.error(f"phase {phase}: no response came in the phase")
                continue

            # Roll the coprocessor back at its reach and place the hub rollback after the delay
            cop.roll_back_at(handshake + reach, reach)
            bench.late_cuts()
            await bench.run(delay)

            # Keep the flip out of the first cycle after a restore, where its report escalates
            if not split and env.broadcasts and env.broadcasts[-1][0] == env.cycle:
                env.log.info("  flip moved past the first cycle after the broadcast of cycle %d", env.cycle)
                await bench.run(1)
            before = len(env.broadcasts)
            accepted = len(reports.accepted)
            if split:
                # Flip later by the shorter report path, so the broadcast falls where the lockstep's does
                await bench.run(BROADCAST_AFTER["lockstep"] - BROADCAST_AFTER["split"])
                injection = await tag_rollback(bench, store, phase + delay, tries=8)
                if injection is None:
                    bench.error(f"phase {phase} delay {delay}: no ring entry of the lead to flip")
                    await env.quiet()
                    continue
            else:
                bit = trace_bit(env, 48 + (phase + delay) % 16)
                injection = env.inject("pri", "state", bit=bit)
                env.ref.state_flips[("pri", injection.cycle)] = 1 << bit
            await bench.run(bench.window + 8)
            await env.quiet()
            new = env.broadcasts[before:]
            links = reports.accepted[accepted:]
            others = ", ".join(f"{c}" for k, c in new if k != injection.broadcast) or "-"

            # Expect the injected broadcast, merged with a link report in the same cycle if one comes
            # A link rollback decided by the report cycle that covers the flip's named cycle restores the state
            # from before the flip, so the flip's report is dropped and the flip leaves no trace.
            named = injection.cycle - 1
            erased = [(k, c) for k, c in links if k < injection.broadcast and k - c <= named <= k and not split]
            if erased:
                env.log.info("  the link rollback k=%d C=%d discards the flipped cycle %d", *erased[0],
                             injection.cycle)
            elif not any(k == injection.broadcast and c >= injection.distance for k, c in new):
                bench.error(f"phase {phase} delay {delay}: expected a broadcast in cycle {injection.broadcast} "
                            f"with C of at least {injection.distance}, seen {new}")

            # Time the port's own rollback and the hub's crossing one
            own = [p for p, _ in cop.own if p >= handshake + reach]
            seen = bench.core_phase(bench.port.edge_time[own[0] - 1]) if own else None
            at = "-" if seen is None else f"{seen:.0f}"
            # Time every hub rollback of the round whose cut asked, the link ones included
            took = {"port": holds.completion("u_port", 0, own[0]) if own else None, "hub": None}
            cycles = {"port": own[0] if own else None, "hub": injection.broadcast}
            for k, _ in new:
                if not hub_held.get(k + 1):
                    continue
                value = holds.completion("u_hub", 0, k)
                if value is None:
                    bench.error(f"phase {phase} delay {delay}: the hub's cut of cycle {k} was never answered")
                elif took["hub"] is None or value > took["hub"]:
                    took["hub"], cycles["hub"] = value, k
            env.log.info("  %-5d %-7s %-5d %-7s %-7d %-6s %-7s %s", phase, at, delay,
                         own[0] if own else "-", injection.broadcast, others,
                         *("-" if took[side] is None else f"{took[side]:.2f}" for side in ("port", "hub")))
            if not own:
                bench.error(f"phase {phase} delay {delay}: the coprocessor did not roll back")
            elif circular_gap(seen, target, CLOCK_PS) > PHASE_SLACK_PS:
                bench.error(f"phase {phase} delay {delay}: own rollback {seen} ps before a core edge, "
                            f"{target} ps planned")
            if took["port"] is None and own:
                bench.error(f"phase {phase} delay {delay}: the port's own cut was never answered")
            for side, cycle in cycles.items():
                value = took[side]
                if value is None:
                    continue
                where = f"phase {phase} ({at} ps), delay {delay}, {side} cycle {cycle}"
                record_worst(bench, f"crossing, {side} rollback", value, where)
                worst.setdefault(phase, {}).setdefault(side, 0.0)
                worst[phase][side] = max(worst[phase][side], value)
                if value > CROSS_LIMIT:
                    bench.error(case_text(bench, f"crossing {side}", f"{phase} ({at} ps) delay {delay}",
                                          cycle, value))
            if read_int(dut.o_safe_state_req) == 1:
                bench.error(f"phase {phase} delay {delay}: the block escalated")
                escalated = True
                break
            await env.quiet()

    # Print the worst per phase, then check the committed traffic
    env.log.info("worst per phase, in port cycles:")
    for phase in sorted(worst):
        env.log.info("  phase %2d (%4d ps): port %.2f, hub %s", phase, round(phase * CLOCK_PS / PORT_PHASES),
                     worst[phase].get("port", 0.0),
                     f"{worst[phase]['hub']:.2f}" if "hub" in worst[phase] else "-")
    print_summary(env.log)
    bench.hub.total = [bench.hub.state[p]["sent"] for p in range(bench.ports)]
    await bench.drain()
    for port in range(bench.ports):
        bench.check_port(port)
    env.log.info("link rollbacks that the reference model took from the hub's reports: %s",
                 ", ".join(f"k={k} C={c}" for k, c in reports.accepted) or "none")
    bench.finish()


@cocotb.test()
async def test_link_hub_phases_250(dut):
    """A hub rollback over taken requests completes within 8 port cycles at every swept phase, 250 MHz."""
    await hub_sweep(dut, 4000)


@cocotb.test()
async def test_link_hub_phases_240(dut):
    """As above with a 240 MHz port clock."""
    await hub_sweep(dut, 4167)


@cocotb.test()
async def test_link_hub_phases_260(dut):
    """As above with a 260 MHz port clock."""
    await hub_sweep(dut, 3846)


@cocotb.test()
async def test_link_hub_phases_checker_250(dut):
    """A hub rollback with the checker leading in split mode completes within 8 port cycles, 250 MHz."""
    await hub_sweep(dut, 4000, mode="checker")


@cocotb.test()
async def test_link_crossing_phases_250(dut):
    """A port rollback crossed by a hub rollback completes within 8 port cycles at every swept phase, 250 MHz."""
    await crossing_sweep(dut, 4000)


@cocotb.test()
async def test_link_crossing_phases_240(dut):
    """As above with a 240 MHz port clock."""
    await crossing_sweep(dut, 4167)


@cocotb.test()
async def test_link_crossing_phases_260(dut):
    """As above with a 260 MHz port clock."""
    await crossing_sweep(dut, 3846)


@cocotb.test()
async def test_link_crossing_phases_checker_250(dut):
    """A port rollback crossed by a hub rollback with the checker leading completes within 8 port cycles, 250 MHz.

    Every second phase is run to keep the run time down.
    """
    await crossing_sweep(dut, 4000, mode="checker", step=2)
