# Coprocessor link agents

import random

import cocotb
from cocotb.triggers import RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time

from pmltb.core import M64, mix64, read_int

COP_PERIOD_PS = 4000
ALL_ONES = M64
HISTORY = 64


def request_data(seed, port, index):
    return mix64((seed << 24) ^ (port << 20) ^ index ^ 0x0C0C_0000_0000_0000)


def answer(acc, data):
    """Next accumulator and response of the coprocessor for one request."""
    acc = mix64(acc ^ data ^ 0x5151)
    return acc, mix64(acc + (data >> 7)) ^ data


def golden_responses(requests):
    acc = 0
    out = []
    for data in requests:
        acc, rsp = answer(acc, data)
        out.append(rsp)
    return out


def _bit(value, port):
    return None if value is None else (value >> port) & 1


def _field(value, port, width):
    return None if value is None else (value >> (port * width)) & ((1 << width) - 1)


class Vector:
    """Per-port slices of one packed top-level vector, written back as a whole."""

    def __init__(self, handle, width=1):
        self.handle = handle
        self.width = width
        self.value = 0

    def set(self, port, value):
        mask = ((1 << self.width) - 1) << (port * self.width)
        self.value = (self.value & ~mask) | ((value << (port * self.width)) & mask)

    def flush(self):
        self.handle.value = self.value


class Coprocessor:
    """A pipelined, deterministic coprocessor on one port, in the port clock.

    Each response is a function of its request and an accumulator over every
    request taken before. The state is snapshotted at the start of every port
    cycle, so a rollback of D in cycle p restores the start of cycle p - D and
    the handshakes of cycles p - D to p drop out of the committed record.
    """

    def __init__(self, port, seed, latency=3, depth=4, busy=0.0, stall=0.0):
        self.port = port
        self.rng = random.Random(f"cop-{seed}-{port}")
        self.latency = latency
        self.depth = depth
        self.busy = busy
        self.stall = stall
        self.cycle = 0
        self.own_rollbacks = {}
        self.take_log = []
        self.log = []
        self.reset_state()

    def reset_state(self):
        self.state = {"acc": 0, "queue": (), "taken": 0}
        self.snapshots = {}
        self.taken = []
        self.sent = []
        self.commands = []
        self.own = []
        self.drive = {"req_ready": 0, "rsp_valid": 0, "rsp_data": 0, "rb_valid": 0, "rb_distance": 0}
        self.in_reset = True
        self.late_after_reset = 0

    # Test hooks
    def roll_back_at(self, cycle, distance):
        self.own_rollbacks[cycle] = distance

    def committed_taken(self):
        return [data for _, data in self.taken]

    def committed_sent(self):
        return [data for _, data in self.sent]

    def pending(self):
        return len(self.state["queue"])

    # One port cycle, from the values sampled before the edge that ends it
    def end_cycle(self, p, sample):
        self.cycle = p
        if sample["rst_n"] != 1:
            if not self.in_reset:
                self.log.append((p, "reset"))
            self.reset_state()
            self.cycle = p
            self.snapshots[p + 1] = dict(self.state)
            return
        self.in_reset = False
        drove = self.drive
        own = drove["rb_distance"] if drove["rb_valid"] else 0
        command = sample["rb_distance"] if sample["rb_valid"] == 1 else 0
        if sample["rb_valid"] == 1:
            voided = [data for cycle, data in self.taken if cycle >= p - command]
            self.commands.append((p, command, len(voided)))
        if own:
            self.own.append((p, own))
        if own or command:
            target = p - max(own, command)
            self.state = dict(self.snapshots.get(target, self.state))
            self.taken = [t for t in self.taken if t[0] < target]
            self.sent = [s for s in self.sent if s[0] < target]

            # A discarded cycle leaves a hole, so a later rollback into it restores the same target
            for cycle in range(target + 1, p + 1):
                self.snapshots[cycle] = dict(self.state)
        elif sample["rb_valid"] == 1:
            # A command of distance 0 discards the handshakes of this cycle only
            pass
        else:
            state = dict(self.state)
            queue = list(state["queue"])
            if drove["rsp_valid"] and sample["rsp_ready"] == 1:
                queue.pop(0)
                self.sent.append((p, drove["rsp_data"]))
            if drove["req_ready"] and sample["req_valid"] == 1:
                data = sample["req_data"]
                state["acc"], rsp = answer(state["acc"], data)
                due = max([p + self.latency] + [q[0] for q in queue])
                queue.append((due, rsp))
                state["taken"] += 1
                self.taken.append((p, data))
                self.take_log.append((p, data))
            state["queue"] = tuple(queue)
            self.state = state
        self.snapshots[p + 1] = dict(self.state)
        self.snapshots.pop(p + 1 - HISTORY, None)
        self._next(p + 1)

    def _next(self, p):
        queue = self.state["queue"]
        ready = len(queue) < self.depth and not (self.busy and self.rng.random() < self.busy)
        head = queue[0] if queue else None
        presenting = self.drive["rsp_valid"] and head is not None and head[1] == self.drive["rsp_data"]
        valid = head is not None and head[0] <= p and (presenting or not (self.stall and self.rng.random() < self.stall))
        distance = self.own_rollbacks.pop(p, 0)
        self.drive = {"req_ready": int(ready), "rsp_valid": int(valid), "rsp_data": head[1] if valid else 0,
                      "rb_valid": int(distance > 0), "rb_distance": distance}
        if distance:
            self.log.append((p, f"own rollback of {distance}"))


class PortSide:
    """Every coprocessor model and the port resets, on the shared port clock."""

    def __init__(self, dut, ports, seed, **options):
        self.dut = dut
        self.ports = ports
        self.cops = [Coprocessor(p, seed, **options) for p in range(ports)]
        self.cycle = 0
        self.edge_time = {}
        self.rst_mask = (1 << ports) - 1
        self.watchers = []
        self.out = {"req_ready": Vector(dut.i_cop_req_ready), "rsp_valid": Vector(dut.i_cop_rsp_valid),
                    "rsp_data": Vector(dut.i_cop_rsp_data, 64), "rb_valid": Vector(dut.i_cop_rollback_valid),
                    "rb_distance": Vector(dut.i_cop_rollback_distance, 4)}
        self.samples = []

    def start(self):
        cocotb.start_soon(self._run())

    def set_reset(self, port, asserted):
        if asserted:
            self.rst_mask &= ~(1 << port)
        else:
            self.rst_mask |= 1 << port
        self.dut.i_cop_rst_n.value = self.rst_mask

    async def _run(self):
        dut = self.dut
        clk = dut.i_cop_clk
        previous = read_int(clk) or 0
        while True:
            await ValueChange(clk)
            level = read_int(clk) or 0
            rising = level and not previous
            previous = level
            if not rising:
                continue
            self._edge()

    def _edge(self):
        dut = self.dut
        now = get_sim_time(unit="ps")
        p = self.cycle
        self.edge_time[p] = now
        raw = {"rst_n": read_int(dut.i_cop_rst_n), "req_valid": read_int(dut.o_cop_req_valid),
               "req_data": read_int(dut.o_cop_req_data), "rsp_ready": read_int(dut.o_cop_rsp_ready),
               "rb_valid": read_int(dut.o_cop_rollback_valid),
               "rb_distance": read_int(dut.o_cop_rollback_distance)}
        for port, cop in enumerate(self.cops):
            sample = {"rst_n": _bit(raw["rst_n"], port), "req_valid": _bit(raw["req_valid"], port),
                      "req_data": _field(raw["req_data"], port, 64),
                      "rsp_ready": _bit(raw["rsp_ready"], port), "rb_valid": _bit(raw["rb_valid"], port),
                      "rb_distance": _field(raw["rb_distance"], port, 4)}
            for watcher in self.watchers:
                watcher(port, p, now, sample, cop.drive)
            cop.end_cycle(p, sample)
            for name, vector in self.out.items():
                vector.set(port, cop.drive[name])
        for vector in self.out.values():
            vector.flush()
        self.cycle += 1


class HubCore:
    """The primary's use of every coprocessor port, copied to the checker two cycles later.

    The core-side state of each port (requests accepted, responses delivered,
    a request held) is snapshotted every core cycle and restored with the
    primary's state on a broadcast, as a core that keeps it in its state list
    would.
    """

    def __init__(self, dut, env, ports, seed, total=None, rate=0.5, ready=0.7, max_outstanding=None):
        self.dut = dut
        self.env = env
        self.ports = ports
        self.seed = seed
        self.rng = random.Random(f"hub-{seed}")
        self.total = [total] * ports if not isinstance(total, list) else total
        self.rate = rate
        self.ready = ready
        self.enabled = [True] * ports
        self.max_outstanding = max_outstanding
        self.base = [0] * ports
        self.watchers = []
        self.flips = []
        self.on_flip = None
        self.edge = 0
        self.edge_time = {}
        self.cycle_time = {}
        self.history = []
        self.archive = []
        self.accepted = None
        self.reset_state()

    def reset_state(self):
        if self.accepted is not None and any(self.accepted + self.delivered):
            self.archive.append((self.accepted, self.delivered))
        self.state = [{"sent": 0, "got": 0, "hold": 0} for _ in range(self.ports)]
        self.snapshots = {}
        self.accepted = [[] for _ in range(self.ports)]
        self.delivered = [[] for _ in range(self.ports)]
        self.drive = [{"req_valid": 0, "req_data": 0, "rsp_ready": 0} for _ in range(self.ports)]
        self.broadcasts = []

    def request(self, port, index):
        return request_data(self.seed, port, self.base[port] + index)

    def outstanding(self, port):
        return self.state[port]["sent"] - self.state[port]["got"]

    def start(self):
        self._plan(None)
        self._write()
        cocotb.start_soon(self._run())

    async def _run(self):
        clk = self.dut.i_clk
        while True:
            await RisingEdge(clk)
            self._end_cycle()
            await Timer(1, "ps")
            self._write()

    def _end_cycle(self):
        dut = self.dut
        env = self.env
        t = env.cycle
        self.edge_time[self.edge] = get_sim_time(unit="ps")
        self.edge += 1
        if t is not None:
            self.cycle_time[t] = self.edge_time[self.edge - 1]
        lead = getattr(env, "lead", "pri")
        stall = read_int(getattr(dut, f"o_{lead}_stall"))
        rb_valid = read_int(getattr(dut, f"o_{lead}_rollback_valid"))
        rb_distance = read_int(getattr(dut, f"o_{lead}_rollback_distance"))
        if rb_valid == 1 and t is not None and hasattr(env.ref, "lead_distance"):
            rb_distance = env.ref.lead_distance(t, rb_distance)
        raw = {name: read_int(getattr(dut, f"o_{lead}_cop_{name}")) for name in ("req_ready", "rsp_valid", "rsp_data")}
        samples = []
        for port in range(self.ports):
            samples.append({"req_ready": _bit(raw["req_ready"], port), "rsp_valid": _bit(raw["rsp_valid"], port),
                            "rsp_data": _field(raw["rsp_data"], port, 64)})
        for watcher in self.watchers:
            watcher(t, stall, rb_valid, rb_distance, samples, self.drive)
        if read_int(dut.i_rst_n) != 1 or t is None:
            if t is None and stall == 1:
                self.reset_state()
            self.snapshots[0] = [dict(s) for s in self.state]
            self._plan(0)
            return
        self.snapshots.setdefault(t, [dict(s) for s in self.state])
        if rb_valid == 1:
            target = t - rb_distance
            self.broadcasts.append((t, rb_distance))
            self.state = [dict(s) for s in self.snapshots.get(target, self.state)]
            for port in range(self.ports):
                self.accepted[port] = [a for a in self.accepted[port] if a[0] < target]
                self.delivered[port] = [d for d in self.delivered[port] if d[0] < target]
        elif stall != 1:
            for port in range(self.ports):
                drove = self.drive[port]
                sample = samples[port]
                st = self.state[port]
                if drove["req_valid"] and sample["req_ready"] == 1:
                    self.accepted[port].append((t, drove["req_data"]))
                    st["sent"] += 1
                    st["hold"] = 0
                elif drove["req_valid"]:
                    st["hold"] = 1
                if drove["rsp_ready"] and sample["rsp_valid"] == 1:
                    self.delivered[port].append((t, sample["rsp_data"]))
                    st["got"] += 1
        self.snapshots[t + 1] = [dict(s) for s in self.state]
        self.snapshots.pop(t + 1 - HISTORY, None)
        self._plan(t + 1)

    def _plan(self, t):
        for port in range(self.ports):
            st = self.state[port]
            total = self.total[port]
            more = self.enabled[port] and (total is None or st["sent"] < total)
            if self.max_outstanding is not None and not st["hold"]:
                more = more and self.outstanding(port) < self.max_outstanding
            valid = more and (st["hold"] or self.rng.random() < self.rate)
            self.drive[port] = {"req_valid": int(valid), "req_data": self.request(port, st["sent"]) if valid else 0,
                                "rsp_ready": int(self.rng.random() < self.ready)}

    def inject_flip(self, channel, port):
        """Flip one channel's response ready of one port for the next cycle; the record keeps the right value."""
        self.flips.append((channel, port))

    def _write(self):
        valid = data = ready = 0
        for port, d in enumerate(self.drive):
            valid |= d["req_valid"] << port
            data |= d["req_data"] << (64 * port)
            ready |= d["rsp_ready"] << port
        self.history.append((valid, data, ready))
        if len(self.history) > 3:
            self.history.pop(0)

        # Apply the flips of the coming cycle
        flip = {"pri": 0, "mid": 0, "chk": 0}
        cycle = None if self.env.cycle is None else self.env.cycle + 1
        for channel, port in self.flips:
            flip[channel] ^= 1 << port
            if self.on_flip is not None:
                self.on_flip(channel, port, cycle)
        self.flips = []

        dut = self.dut
        lead = getattr(self.env, "lead", "pri")
        getattr(dut, f"i_{lead}_cop_req_valid").value = valid
        getattr(dut, f"i_{lead}_cop_req_data").value = data
        getattr(dut, f"i_{lead}_cop_rsp_ready").value = ready ^ flip["pri"]

        # Give every other running channel the lead's values of its skew earlier; a fenced channel is driven
        # elsewhere
        roles = getattr(self.env, "roles", None)
        trailing = (("chk", "chk", 2),) if roles is None else \
            tuple((role, channel, skew) for role, channel, skew in (("mid", roles.mid, 1), ("chk", roles.check, 2))
                  if channel is not None)
        for role, channel, skew in trailing:
            if len(self.history) >= skew + 1:
                valid, data, ready = self.history[-(skew + 1)]
                getattr(dut, f"i_{channel}_cop_req_valid").value = valid
                getattr(dut, f"i_{channel}_cop_req_data").value = data
                getattr(dut, f"i_{channel}_cop_rsp_ready").value = ready ^ flip[role]


class LinkReports:
    """Link reports that the hub owes the coordinator, for the reference model's link hook.

    A coprocessor rollback that voids a response the primary has consumed makes
    the hub report, and the broadcast that follows restores the start of the
    cycle of the earliest such consumption that no broadcast has discarded.
    """

    def __init__(self, env, hub, port_side, escalations=False):
        self.env = env
        self.port_side = port_side
        self.window = env.params["WINDOW"]
        self.deliveries = []
        self.voids = []
        self.accepted = []
        self.escalations = []
        hub.watchers.append(self._hub)
        port_side.watchers.append(self._port)
        env.ref.link_check = self.check

        # A test that drives a coprocessor past its reach lets the model take the hub's escalation
        self.escalate = escalations
        if escalations:
            env.ref.link_ports = self.ports

    def clear(self):
        """Forget every record, for a core reset that restarts the cycle count."""
        self.deliveries = []
        self.voids = []

    def _hub(self, t, stall, rb_valid, rb_distance, samples, drive):
        if t is None:
            return
        if stall != 1 and rb_valid != 1:
            for port, sample in enumerate(samples):
                if drive[port]["rsp_ready"] and sample["rsp_valid"] == 1:
                    self.deliveries.append((t, port, sample["rsp_data"]))

        # Drop the records that no report can reach any more
        horizon = t - 8 * self.window - 32
        self.deliveries = [d for d in self.deliveries if d[0] >= horizon]
        self.voids = [v for v in self.voids if v[2] >= horizon]

    def _port(self, port, p, now, sample, drive):
        if not drive["rb_valid"] or self.env.cycle is None:
            return

        # Take the responses before the model undoes them at the end of this port cycle
        cop = self.port_side.cops[port]
        voided = {data for cycle, data in cop.sent if cycle >= p - drive["rb_distance"]}
        self.voids.append((port, voided, self.env.cycle))

    def _discarded(self, cycle, before):
        return any(k - c <= cycle <= k for k, c in self.env.broadcasts if k < before)

    def targets(self, t):
        """Restore targets of the link reports that a broadcast in cycle t can carry."""
        out = set()
        reach = 6 * self.window + 24
        for port, voided, cycle in self.voids:
            if not t - reach <= cycle < t:
                continue
            consumed = [d for d, p, data in self.deliveries
                        if p == port and data in voided and cycle - reach <= d < t and not self._discarded(d, t)]
            if consumed:
                out.add(min(consumed))
        return out

    def too_far(self, t):
        """Link escalations that a safe state from cycle t can come from, as (port, consumption, void cycle).

        The hub applies the cut in t - 2 and reports in t - 1. Its distance would be t - x for the
        earliest voided consumption x, and only a distance above N escalates. The cut is taken to be
        applied within ten core cycles of the coprocessor's rollback, which leaves room for the
        synchronizer and a slow port clock.
        """
        found = []
        for port, voided, cycle in self.voids:
            if not 0 <= t - 2 - cycle <= 10:
                continue
            consumed = [d for d, p, data in self.deliveries
                        if p == port and data in voided and d < t - 2 and not self._discarded(d, t)]
            if consumed and t - min(consumed) > self.window:
                found.append((port, min(consumed), cycle))
        return found

    def ports(self, t):
        return sorted({port for port, _, _ in self.too_far(t)})

    def check(self, t, distance):
        if distance is None:
            found = self.too_far(t) if self.escalate else []
            if found:
                if not self.escalations or self.escalations[-1][0] != t:
                    self.escalations.append((t, found))
                return {5}
            return False
        if t - distance not in self.targets(t):
            return False
        self.accepted.append((t, distance))
        return True
