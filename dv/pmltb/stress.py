# Random error stress bench

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadWrite, RisingEdge, Timer

from pmltb.cop import ALL_ONES, COP_PERIOD_PS, HubCore, PortSide
from pmltb.core import mix_profile, read_int
from pmltb.env import Env, WatchdogError
from pmltb.faultclass import STATUS_ROLES
from pmltb.held import STORAGE, as_read, flip, handle_at

try:
    from pmltb.store import Store
except ImportError:
    Store = None

# Link storage below g_link[p].u_xdom, with slots and stored entry width
LINK_STORAGE = {"u_req_fifo.u_ram.mem_r": (8, 85), "u_rsp_fifo.u_ram.mem_r": (8, 85),
                "u_req_cut_fifo.u_ram.mem_r": (2, 21), "u_rsp_cut_fifo.u_ram.mem_r": (2, 21),
                "u_hub.u_end.u_log.mem_r": (None, 72), "u_port.u_end.u_log.mem_r": (8, 72)}

# Stored entry width of each boundary structure, check bits included
HELD_WIDTH = {"aw": {"large": 69, "small": 69}, "ar": {"large": 69, "small": 69},
              "w": {"large": 167, "small": 86}, "burst": {"large": 13, "small": 13},
              "r": {"large": 156, "small": 84}, "b": {"large": 11, "small": 11}, "irq": {"large": 13, "small": 13}}

REACH = {"large": 4, "small": 2}
SPLIT_KINDS = ("tcm1", "tcm2", "cop", "held1", "held2", "link1", "link2", "store1")
OUTPUT_GROUPS = ("rf_write", "csr_write", "axi", "tcm", "irq", "cop", "read_addr")
STATUS = 0x014
SELFTEST_PERIOD = 0x010
SCRUB_INTERVAL = 0x080
COUNT_BASE = 0x040
COUNT_SELFTEST = COUNT_BASE + 4 * 8
COUNT_CLEAR = 0x070
CLEAR_ALL = 0xFFFFF
SINGLE_COUNT_BASE = 0x090
SINGLE_COUNTERS = ("primary covered-state singles", "checker covered-state singles", "held-data singles",
                   "link response singles")
COUNTERS = ("comparator state reports", "comparator output reports", "TCM single errors", "TCM double errors",
            "link reports", "rollbacks", "escalations", "latent faults")

# Escalation causes of the STATUS register
CAUSES = {1: "distance", 2: "retry limit", 3: "overflow", 4: "target before reset", 5: "link", 6: "held data",
          7: "stored state"}

# Cover points of the stress test, with the builds that can reach them
COVER = (
    ("two injections in one cycle", ("large", "small")),
    ("an error reported during the replay of a rollback", ("large", "small")),
    ("an error in a broadcast cycle", ("large", "small")),
    ("a rollback after a TCM single error", ("large", "small")),
    ("a rollback after a TCM double error", ("large", "small")),
    ("a rollback of exactly N", ("large", "small")),
    ("a retry that does not escalate", ("large", "small")),
    ("escalation by distance", ("large", "small")),
    ("escalation by the retry limit", ("large", "small")),
    ("escalation by a target before reset", ("large", "small")),
    ("a coprocessor rollback voiding a consumed response", ("large",)),
    ("a hub broadcast and a coprocessor rollback within 3 port cycles", ("large", "small")),
    ("a core reset with uncommitted writes in the egress", ("large", "small")),
    ("a core reset within 3 cycles of a broadcast", ("large", "small")),
    ("a port reset with requests outstanding", ("large", "small")),
    ("a control-register write refused in a broadcast cycle", ("large", "small")),
    ("a single upset in a held entry, corrected", ("large", "small")),
    ("a single upset in a link entry, corrected", ("large", "small")),
    ("a single upset in covered state", ("large", "small")),
    ("a check-bit upset in covered state", ("large", "small")),
    ("escalation by an uncorrectable held entry", ("large", "small")),
    ("escalation by an uncorrectable link entry", ("large", "small")),
    ("counters cleared in mid-traffic", ("large", "small")),
    ("a retry count above 0 read in STATUS", ("large", "small")),
    ("a program run to its end and checked against the golden run", ("large", "small")),
)


class Cover:
    """Counts of each cover point, kept across the tests of one module."""

    def __init__(self):
        self.counts = {name: 0 for name, _ in COVER}

    def hit(self, name, count=1):
        self.counts[name] += count

    def lines(self, build):
        out = []
        for name, builds in COVER:
            if build in builds:
                out.append((name, self.counts[name]))
        return out


class LinkWatch:
    """Hub deliveries, coprocessor voids and request readies, for the reference model's link hooks."""

    def __init__(self, bench):
        self.bench = bench
        self.env = bench.env
        self.window = bench.window
        self.trace_rows = {}
        self.clear()
        bench.hub.watchers.append(self._hub)
        bench.port.watchers.append(self._port)

    def clear(self):
        self.deliveries = {}
        self.voids = []
        self.ready = {}
        self.unsure = {}
        self.up = {}
        self.spans = {}
        self.own = []

    def _hub(self, t, stall, rb_valid, rb_distance, samples, drive):
        if t is None:
            return
        mask = 0
        for port, sample in enumerate(samples):
            mask |= (sample["req_ready"] or 0) << port
            if sample["req_ready"] == 1 and port not in self.up:
                self.up[port] = t
                self.spans.setdefault(port, []).append([t, None])
            if stall != 1 and rb_valid != 1 and drive[port]["rsp_ready"] and sample["rsp_valid"] == 1:
                self.deliveries.setdefault(t, []).append((port, sample["rsp_data"]))
        self.ready[t] = mask

    def _port(self, port, p, now, sample, drive):
        cycle = self.env.cycle
        if self.bench.trace:
            cop = self.bench.port.cops[port]
            row = (sample["rst_n"], sample["req_valid"], sample["rsp_ready"], sample["rb_valid"], drive["req_ready"],
                   drive["rsp_valid"], drive["rb_valid"], cop.pending())
            if row != self.trace_rows.get(port):
                self.trace_rows[port] = row
                self.env.log.info("trace: port %d cycle %d (core %s) rst req_valid rsp_ready rb_valid | req_ready "
                                  "rsp_valid rb_valid pending %s", port, p, cycle, row)
        if sample["rst_n"] != 1 and cycle is not None:
            self.unsure[port] = cycle
            if self.up.pop(port, None) is not None:
                self.spans[port][-1][1] = cycle
        if not drive["rb_valid"] or cycle is None:
            return
        cop = self.bench.port.cops[port]
        distance = drive["rb_distance"]
        voided = {data for c, data in cop.sent if c >= p - distance}
        if drive["rsp_valid"] and sample["rsp_ready"] == 1:
            voided.add(drive["rsp_data"])
        self.voids.append((port, voided, cycle))
        self.own.append((port, now, cycle))
        for k in self.env.ref.broadcasts:
            edge = self.bench.hub.cycle_time.get(k)
            if edge is not None and abs(now - edge) <= 3 * COP_PERIOD_PS:
                self.bench.cover.hit("a hub broadcast and a coprocessor rollback within 3 port cycles")
                break

    def _ready(self, t, port):
        mask = self.ready.get(t)
        if mask is None and t == self.env.cycle:
            mask = read_int(self.env.dut.o_pri_cop_req_ready) or 0
        return None if mask is None else (mask >> port) & 1

    # Link report: the target is the cycle of a delivery that a coprocessor rollback voided
    def check(self, t, distance):
        reach = 6 * self.window + 24
        if distance is None and self.bench.link_double is not None and t > self.bench.link_double >= 0:
            return {6}
        if distance is None:
            for port, voided, cycle in self.voids:
                if t - reach <= cycle <= t:
                    for x, rows in self.deliveries.items():
                        if cycle - reach <= x <= t and any(p == port and d in voided for p, d in rows):
                            return True
            return False
        x = t - distance
        for port, data in self.deliveries.get(x, []):
            for vport, voided, cycle in self.voids:
                if vport == port and data in voided and abs(cycle - x) <= reach:
                    return True
        return False

    # Find whether a link was up in cycle k, or went down at most 8 cycles before it
    def _up_at(self, port, k):
        return any(start <= k and (end is None or end >= k - 8) for start, end in self.spans.get(port, ()))

    # Cycles of first to last in which a link awaits the answer to a hub cut, at least and at most
    def wait(self, first, last):
        definite = set()
        maybe = set()
        now = self.env.cycle
        for k in [k for k in self.env.ref.broadcasts if first - 64 <= k <= last]:
            for port in range(self.bench.ports):
                # Skip a link that was not up in cycle k, because it carries no cut. A port reset
                # after k does not cancel the cut, and the link awaits the answer until it goes down.
                if not self._up_at(port, k):
                    continue
                c = k + 1
                while c <= now and self._ready(c, port) == 0:
                    c += 1
                if c > now:
                    c = now + 1

                # The answer applies in c - 1, give or take one cycle of registering
                if port in self.unsure and self.unsure[port] >= k - 64:
                    maybe.update(range(k + 1, c + 1))
                else:
                    definite.update(range(k + 1, c - 1))
                    maybe.update(range(max(k + 1, c - 2), c + 1))
        span = set(range(first, last + 1))
        return len(definite & span), len((definite | maybe) & span)


class StressBench:
    """The environment, the coprocessor ports and the random injector of one stress run."""

    def __init__(self, dut, build, seed, cycles, cover, log_every=1000, mode="lockstep"):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(f"stress-{seed}")
        self.status_rng = random.Random(f"status-{seed}")
        self.target = cycles
        self.cover = cover
        self.log_every = log_every
        self.trace = bool(os.environ.get("STRESS_TRACE"))
        self.trace_ready = None
        self.env = Env(dut, build, seed, budget=10 ** 9, program_ops=600, profile=mix_profile(20.0), mode=mode)
        env = self.env
        self.split = env.split
        self.build = build
        self.params = env.params
        self.window = env.params["WINDOW"]
        self.ports = env.params["COP_PORTS"]
        self.reach = REACH[build]
        self.log = env.log
        self.port = PortSide(dut, self.ports, seed, latency=3, depth=4, busy=0.2, stall=0.2)
        self.hub = HubCore(dut, env, self.ports, seed, total=None, rate=0.4, ready=0.7, max_outstanding=2)
        self.hub.on_flip = self._hub_flip
        self.links = LinkWatch(self)
        self.store = Store(env) if Store is not None and hasattr(env.ref, "upset") else None
        self.store_deposits = []
        self.store_flipped = set()
        self.check_bit_share = 0.4
        env.ref.link_check = self.links.check
        env.ref.link_wait = self.links.wait
        self.errors = []
        self.edges = 0
        self.injections = 0
        self.kinds = {}
        self.segments = 0
        self.finished = 0
        self.escalations = []
        self.resets = {"core": 0, "port": 0}
        self.next_injection = None
        self.injecting = False
        self.mode = "calm"
        self.port_reset_in_segment = set()
        self.broadcasts = 0
        self.link_broadcasts = 0
        self.held_flips = {}
        self.single_deposits = {"held": 0, "link": 0}
        self.deposits = []
        self.early = False
        self.selftest_period = 0
        self.selftests = 0
        self.count_from = 0
        self.deposit_failures = 0
        self.link_double = None
        self.output_flips = {}
        self.last_log = 0
        self.status_at = None
        self.status_reads = 0
        self.retry_reads = {}
        self.counter_checks = 0
        self.counter_totals = [0] * len(COUNTERS)
        self.tcm_mark = 0

    @property
    def roles(self):
        return ("pri",) if self.split else ("pri", "chk")

    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= 20:
            self.log.error("%s", text)

    def _hub_flip(self, channel, port, cycle):
        if cycle is not None:
            flips = self.env.ref.external_groups.setdefault((channel, cycle), {})
            flips["cop"] = flips.get("cop", 0) ^ (1 << port)

    # Start-up
    async def start(self):
        await self.env.start()
        self.port.start()
        self.hub.start()
        self.env.at_cycle_end(self._cycle_end)
        cocotb.start_soon(self._deposit())
        if self.store is not None:
            cocotb.start_soon(self._store_deposit())
        self.log.info("stress: %s build, seed %d, %d cycles, %d coprocessor port(s), reach %d", self.build,
                      self.seed, self.target, self.ports, self.reach)

    # Per-cycle injector and bookkeeping
    def _cycle_end(self, cycle, sample):
        env = self.env
        if cycle is None or env.ref.safe_from is not None:
            return
        if self.trace:
            self._trace_cycle(cycle, sample)
        if sample.get("o_pri_rollback_valid", 0) == 1 or cycle in env.ref.broadcasts:
            self._on_broadcast(cycle)
        if not self.injecting or self.next_injection is None:
            return

        # A checker state flip in its first unstalled cycle names the cycle before cycle 0
        if self.early and cycle == 1 and not self.split:
            self.early = False
            bit = self.rng.randrange(self.params["STATE_W"])
            env.chk.inject_state_flip(bit)
            key = ("chk", 2)
            env.ref.state_flips[key] = env.ref.state_flips.get(key, 0) ^ (1 << bit)
            self.injections += 1
            self.kinds["early"] = self.kinds.get("early", 0) + 1
        # Aim some comparator faults at the broadcast cycle itself
        if (cycle + 1) in env.ref.predicted and self.rng.random() < 0.25 and not self.split:
            self._inject(cycle, self.rng.choice(("state", "output")))
        while self.injecting and self.next_injection is not None and cycle >= self.next_injection:
            self._inject(cycle)
            gap = self._gap()
            if gap == 0:
                self.cover.hit("two injections in one cycle")
            self.next_injection = cycle + gap

    # With STRESS_TRACE set, log the link readies and the TCM traffic around rollbacks
    def _trace_cycle(self, cycle, sample):
        env = self.env
        mask = read_int(env.dut.o_pri_cop_req_ready)
        if mask != self.trace_ready:
            self.log.info("trace: cycle %d o_pri_cop_req_ready %s", cycle, mask)
            self.trace_ready = mask
        if sample.get("i_pri_tcm_req") == 1 or sample.get("o_pri_tcm_poison") == 1 or \
                sample.get("o_pri_rollback_valid") == 1 or (cycle - 1) in env.ref.broadcasts:
            self.log.info("trace: cycle %d TCM request %s addr %s, o_pri_tcm_data %#x poison %s, i_tcm_rdata %#x",
                          cycle, sample.get("i_pri_tcm_req"), sample.get("i_pri_tcm_addr"),
                          sample.get("o_pri_tcm_data", 0), sample.get("o_pri_tcm_poison"),
                          sample.get("i_tcm_rdata", 0) & ((1 << 64) - 1))
        for report in env.ref.boundary.tcm_reports if env.ref.boundary else []:
            if report[0] == cycle:
                self.log.info("trace: TCM report %s, requests %s", report,
                              [(c, env.ref.boundary.tcm_requests.get(c)) for c in range(cycle - 4, cycle + 1)])

    def _on_broadcast(self, k):
        env = self.env
        distance = env.ref.broadcasts.get(k)
        if distance == self.window:
            self.cover.hit("a rollback of exactly N")
        self.broadcasts += 1
        if self.status_rng.random() < 0.4:
            soon = k + self.status_rng.randint(0, self.window + 3)
            self.status_at = soon if self.status_at is None else min(self.status_at, soon)
        if self.trace:
            rollback = next((r for r in env.ref.rollbacks if r.cycle == k), None)
            self.log.info("trace: broadcast k=%d C=%d, reports %s, retry counts %s, link wait %s", k, distance,
                          rollback.reports if rollback else None, sorted(env.ref.retry_counts),
                          self.links.wait(k - 2 * self.window - 8, k))
        previous = [b for b in env.ref.broadcasts if b < k]
        if previous and k - max(previous) <= self.window + 1:
            self.cover.hit("a retry that does not escalate")
        if previous:
            last = max(previous)
            if last < k - distance <= last + env.ref.broadcasts[last] + 1:
                self.cover.hit("an error reported during the replay of a rollback")
        if (k, distance) in env.ref.link_broadcasts:
            self.link_broadcasts += 1
            self.cover.hit("a coprocessor rollback voiding a consumed response")
        for rollback in env.ref.rollbacks:
            if rollback.cycle == k:
                sources = {source for source, _, _ in rollback.reports}
                if "tcm_single" in sources:
                    self.cover.hit("a rollback after a TCM single error")
                if "tcm_double" in sources:
                    self.cover.hit("a rollback after a TCM double error")
        view = env.ref.tracks["pri"].views.get(k)
        if view is not None and view.csr_write[0]:
            self.cover.hit("a control-register write refused in a broadcast cycle")

        # Time the broadcast against the coprocessors' own rollbacks
        edge_ps = self.hub.cycle_time.get(k)
        if edge_ps is not None:
            for port, now, cycle in self.links.own:
                if abs(now - edge_ps) <= 3 * COP_PERIOD_PS:
                    self.cover.hit("a hub broadcast and a coprocessor rollback within 3 port cycles")
                    break

    def _gap(self):
        n = self.window
        roll = self.rng.random()
        if self.mode == "storm":
            if roll < 0.2:
                return 0
            return self.rng.randint(1, 2 * n)
        if roll < 0.04:
            return 0
        if roll < 0.15:
            return self.rng.randint(1, n + 2)
        if roll < 0.55:
            return self.rng.randint(n + 3, 60)
        return self.rng.randint(60, 260)

    def _pick(self):
        table = [("state", 3.0), ("output", 7.0), ("tcm1", 1.5), ("tcm2", 0.8), ("cop", 1.5),
                 ("restore", 0.25), ("persistent", 0.15), ("held1", 1.5), ("held2", 0.6), ("link1", 1.0), ("link2", 0.3),
                 ("cross", 0.5)]
        if self.store is not None:
            table.append(("store1", 1.2))

        # Without a comparator a fault in the lead's state or outputs is never found, so split mode
        # takes only the faults that its own checks find
        if self.split:
            table = [(kind, weight) for kind, weight in table if kind in SPLIT_KINDS]
        total = sum(w for _, w in table)
        roll = self.rng.random() * total
        for kind, weight in table:
            roll -= weight
            if roll < 0:
                return kind
        return "state"

    def _inject(self, cycle, kind=None):
        env = self.env
        kind = kind or self._pick()
        channel = self.rng.choice(self.roles)
        core = env.pri if channel == "pri" else env.chk
        text = kind
        if kind == "state":
            bit = self.rng.randrange(self.params["STATE_W"])
            core.inject_state_flip(bit)
            key = (channel, cycle + 1)
            env.ref.state_flips[key] = env.ref.state_flips.get(key, 0) ^ (1 << bit)
            text = f"{channel} state bit {bit}"
        elif kind == "output":
            # Keep flips of one group apart: a primary flip and the same checker flip two cycles
            # later would cancel in the comparator, which no real core can do while keeping its state
            group = self.rng.choice(OUTPUT_GROUPS)
            if cycle - self.output_flips.get(group, -100) <= 6:
                return
            self.output_flips[group] = cycle
            if group == "cop":
                self.hub.inject_flip(channel, self.rng.randrange(self.ports))
            else:
                core.inject_output_flip(group, self.rng.randrange(1 << 12))
            text = f"{channel} output {group}"
            kind = f"output {group}"
        elif kind in ("tcm1", "tcm2"):
            if len(env.soc.tcm.flips) >= 2:
                return
            bits = tuple(self.rng.sample(range(72), 1 if kind == "tcm1" else 2))
            env.soc.inject_flip(bits=bits)
            text = f"TCM flip of bits {bits} on the next read"
        elif kind == "cop":
            port = self.rng.randrange(self.ports)
            cop = self.port.cops[port]
            distance = self.rng.randint(1, self.reach)
            at = self.port.cycle + self.rng.randint(1, 3)
            cop.roll_back_at(at, distance)
            text = f"coprocessor {port} own rollback of {distance} in port cycle {at}"
        elif kind in ("held1", "held2", "link1", "link2"):
            # Deposit in mid-cycle, away from the edge at which the block writes its storage
            self.deposits.append((kind, cycle + 1))
            text = f"{kind} deposit in cycle {cycle + 1}"
        elif kind == "store1":
            self.store_deposits.append(cycle + 1)
            text = f"covered-state single in cycle {cycle + 1}"
        elif kind == "cross":
            # Place an own rollback near the broadcast of a state flip, about 2.5 port cycles ahead
            bit = env.pri.layout.trace_offset + self.rng.randrange(64)
            env.pri.inject_state_flip(bit)
            key = ("pri", cycle + 1)
            env.ref.state_flips[key] = env.ref.state_flips.get(key, 0) ^ (1 << bit)
            port = self.rng.randrange(self.ports)
            at = self.port.cycle + self.rng.randint(1, 5)
            self.port.cops[port].roll_back_at(at, self.rng.randint(1, self.reach))
            text = f"primary state flip and coprocessor {port} own rollback in port cycle {at}"
        elif kind == "restore":
            core.inject_restore_flip(self.rng.randrange(self.params["STATE_W"]))
            text = f"{channel} restore flip"
        elif kind == "persistent":
            pc = core.pc + self.rng.randint(2, 6)
            core.inject_persistent(pc, self.rng.randrange(64))
            text = f"{channel} wrong value at pc {pc} on every pass"
        if cycle + 1 in env.ref.predicted:
            self.cover.hit("an error in a broadcast cycle")
        self.injections += 1
        self.kinds[kind] = self.kinds.get(kind, 0) + 1
        if self.trace:
            self.log.info("trace: inject in cycle %d: %s", cycle, text)

    async def _deposit(self):
        while True:
            await FallingEdge(self.dut.i_clk)
            env = self.env
            pending, self.deposits = self.deposits, []
            if env.cycle is None or env.ref.safe_from is not None or not self.injecting:
                continue
            for kind, cycle in pending:
                method = {"held1": self._held_single, "held2": self._held_double, "link1": self._link_single,
                          "link2": self._link_double}[kind]
                text = method(env.cycle)

                # Wait up to 100 cycles for an entry to corrupt
                if text is None and kind in ("held2", "link2") and env.cycle - cycle < 100:
                    self.deposits.append((kind, cycle))
                if self.trace and text is not None:
                    self.log.info("trace: deposit in cycle %d: %s", env.cycle, text)

    # Single upsets of covered state, at the start of a cycle as the reference model takes them
    async def _store_deposit(self):
        env = self.env
        while True:
            await RisingEdge(self.dut.i_clk)
            await ReadWrite()
            if not self.store_deposits:
                continue
            due = env.cycle is not None and env.cycle + 1 >= self.store_deposits[0]
            if env.cycle is None or env.ref.safe_from is not None or not self.injecting:
                self.store_deposits = []
                continue
            if due:
                self.store_deposits.pop(0)
                text = self._store_single(env.cycle + 1)
                if self.trace and text is not None:
                    self.log.info("trace: covered-state deposit: %s", text)

    def _store_single(self, cycle):
        env = self.env
        ref = env.ref
        rng = self.rng
        p = self.params
        n = self.window
        xlen = p["XLEN"]
        checks = 8 if xlen == 64 else 7
        channel = rng.choice(self.roles)
        structure = rng.choice(("rf_word", "csr_word", "ring", "ring_tag", "sparse", "sparse_tag", "snapshot"))

        # Pick the data and check-bit ranges of the codeword, as (first, count) pairs
        if structure in ("rf_word", "csr_word"):
            location = rng.randrange(1, 32 if structure == "rf_word" else 64)
            fields = ((0, xlen), (xlen, checks))
        elif structure in ("ring", "ring_tag", "sparse", "sparse_tag"):
            kind = "rf" if structure.startswith("ring") else "csr"
            held = [e for e in ref.held_entries(channel, kind) if cycle - n < e.cycle < cycle]
            if not held:
                return None
            entry = rng.choice(held)
            location = (entry.cycle, entry.port) if kind == "rf" else entry.cycle
            tag = 5 if kind == "rf" else 6
            fields = ((0, xlen), (xlen, checks)) if structure in ("ring", "sparse") else ((0, tag + 1), (tag + 1, 5))
        else:
            # Keep clear of a restore that has just read the ring, because the model takes every flip of a
            # snapshot as part of what the core loads from it
            if any(cycle - 2 <= k <= cycle for k in ref.broadcasts):
                return None
            location = cycle - rng.randint(1, n)
            slices = p["STATE_W"] // 64
            part = rng.randrange(slices) * 72
            fields = ((part, 64), (part + 64, 8))

        # One upset a codeword in each program, so that no two singles make a double
        key = (channel, structure, location)
        if key in self.store_flipped:
            return None
        first, count = fields[1] if rng.random() < self.check_bit_share else fields[0]
        bit = first + rng.randrange(count)
        try:
            self.store.deposit(channel, structure, location, (bit,))
        except Exception as failure:
            self._deposit_failed(failure)
            return None
        self.store_flipped.add(key)
        self.cover.hit("a single upset in covered state")
        if first != fields[0][0]:
            self.cover.hit("a check-bit upset in covered state")
        return f"{channel} {structure} {location} bit {bit}"

    def _deposit_failed(self, failure):
        # A store that holds X bits or cannot be reached takes no upset; the cover points show it
        self.deposit_failures += 1
        if self.deposit_failures == 1:
            self.log.info("stress: a stored-bit upset could not be applied (%s)", failure)

    # Upsets of held boundary entries
    def _held_slot_free(self, structure, slot, cycle):
        return self.held_flips.get((structure, slot), -10 ** 6) < cycle - 400

    def _held_single(self, cycle):
        structure = self.rng.choice(sorted(STORAGE))
        memory, _, slots = STORAGE[structure]
        slot = self.rng.randrange(slots[self.build])
        if not self._held_slot_free(structure, slot, cycle):
            return None
        bit = self.rng.randrange(HELD_WIDTH[structure][self.build])
        try:
            flip(self.dut, f"{memory}[{slot}]", (bit,))
        except Exception as failure:
            self._deposit_failed(failure)
            return None
        self.held_flips[(structure, slot)] = cycle
        self.single_deposits["held"] += 1
        self.cover.hit("a single upset in a held entry, corrected")
        return f"held {structure} slot {slot} bit {bit}"

    def _link_single(self, cycle):
        port = self.rng.randrange(self.ports)
        memory = self.rng.choice(sorted(LINK_STORAGE))
        slots, width = LINK_STORAGE[memory]
        slot = self.rng.randrange(slots or self.window)
        key = (f"link {port} {memory}", slot)
        if self.held_flips.get(key, -10 ** 6) >= cycle - 400:
            return None
        bit = self.rng.randrange(width)
        try:
            flip(self.dut, f"g_link[{port}].u_xdom.{memory}[{slot}]", (bit,))
        except Exception as failure:
            self._deposit_failed(failure)
            return None
        self.held_flips[key] = cycle
        self.single_deposits["link"] += 1
        self.cover.hit("a single upset in a link entry, corrected")
        return f"link {port} {memory}[{slot}] bit {bit}"

    def _link_double(self, cycle):
        # Corrupt the entry behind the head of a stream FIFO, so that it is surely checked at the head
        if self.link_double is not None or self.env.ref.boundary.held_window is not None:
            return None
        port = self.rng.randrange(self.ports)
        fifo = self.rng.choice(("u_req_fifo", "u_rsp_fifo"))
        base = f"g_link[{port}].u_xdom.{fifo}"
        try:
            counter = handle_at(self.dut, f"{base}.wr_bin_r")
            written = read_int(counter)
            read = read_int(handle_at(self.dut, f"{base}.rd_bin_r"))
            span = 1 << len(counter)
        except Exception as failure:
            self._deposit_failed(failure)
            return None
        if written is None or read is None or (written - read) % span < 2 or port in self.port_reset_in_segment:
            return None
        slot = (read + 1) % 8

        # Leave an entry that a single upset reached recently, so that no third bit turns the pair into a miscorrection
        key = (f"link {port} {fifo}.u_ram.mem_r", slot)
        if self.held_flips.get(key, -10 ** 6) >= cycle - 400:
            return None
        bits = tuple(self.rng.sample(range(64), 2))
        try:
            flip(self.dut, f"{base}.u_ram.mem_r[{slot}]", bits)
        except Exception as failure:
            self._deposit_failed(failure)
            return None
        self.held_flips[key] = cycle
        self.link_double = cycle
        return f"link {port} {fifo} slot {slot}, payload bits {bits}"

    def _held_double(self, cycle):
        name = self.rng.choice(("aw", "ar", "r", "b", "irq"))
        if name in ("r", "b", "irq"):
            return self._log_double(name, cycle)
        boundary = self.env.ref.boundary
        queue = boundary.queues[name]
        # Skip the head and the entry behind it once their codewords may already be on the way to the
        # egress register, two cycles before their window closes
        choices = [e for index, e in enumerate(queue.pending) if e.presented < 0 and not e.tainted
                   and (index > 1 or self.env.cycle - e.cycle <= self.window - 4)]
        if not choices or boundary.held_window is not None:
            return None
        entry = self.rng.choice(choices)
        memory, _, slots = STORAGE[name]
        slot = queue.history.index(entry) % slots[self.build]
        if not self._held_slot_free(name, slot, cycle):
            return None
        bits = tuple(self.rng.sample(range(HELD_WIDTH[name][self.build]), 2))
        try:
            flip(self.dut, f"{memory}[{slot}]", bits)
        except Exception as failure:
            self._deposit_failed(failure)
            return None
        entry.tainted = True
        self.held_flips[(name, slot)] = cycle
        return f"held {name} entry of cycle {entry.cycle} in slot {slot}, bits {bits}"

    def _log_double(self, name, cycle):
        boundary = self.env.ref.boundary
        log = boundary.logs[name]
        if boundary.held_window is not None or log.pointer >= len(log.entries):
            return None
        index = self.rng.randrange(log.pointer, len(log.entries))
        entry = log.entries[index]
        memory, _, slots = STORAGE[name]
        slot = index % slots[self.build]
        if entry.tainted is not None or not self._held_slot_free(name, slot, cycle):
            return None

        # Two bits of one codeword: the first data lane of R, the whole entry of B and interrupts
        width = 64 if name == "r" else HELD_WIDTH[name][self.build]
        bits = tuple(self.rng.sample(range(width), 2))
        try:
            flip(self.dut, f"{memory}[{slot}]", bits)
        except Exception as failure:
            self._deposit_failed(failure)
            return None
        entry.tainted = as_read(name, self.build, entry.payload, bits)
        self.held_flips[(name, slot)] = cycle
        return f"held {name} log entry {index} in slot {slot}, bits {bits}"

    # Run the whole stress
    async def run(self):
        while self.edges < self.target:
            await self._segment(last=False)
        await self._report()

    async def _tick(self):
        await RisingEdge(self.dut.i_clk)
        self.edges += 1
        if self.env._error:
            raise self.env._error
        if self.edges > 3 * self.target + 20000:
            raise WatchdogError(f"stress watchdog: {self.edges} cycles")
        if self.edges - self.last_log >= self.log_every:
            self.last_log = self.edges
            self.log.info("stress: %d cycles, %d injections, %d broadcasts, %d escalations, %d segments, "
                          "%d resets", self.edges, self.injections, self.broadcasts,
                          len(self.escalations), self.segments, sum(self.resets.values()))

    async def _wait(self, predicate, limit, what):
        for _ in range(limit):
            if predicate():
                return True
            await self._tick()
        self.error(f"{what} not reached within {limit} cycles (segment {self.segments}, cycle {self.env.cycle})")
        return False

    # One program from a core reset to its end, an escalation or a reset
    async def _segment(self, last):
        env = self.env
        rng = self.rng
        self.segments += 1
        await self._core_reset(first=self.segments == 1)
        self.mode = "storm" if rng.random() < 0.3 else "calm"
        self.injecting = True
        self.next_injection = rng.randint(0, 2) if rng.random() < 0.15 else rng.randint(5, 60)
        self.early = rng.random() < 0.12

        # Plan a reset in mid-traffic, and a port reset
        plan = None
        if rng.random() < 0.3:
            plan = (rng.choice(("any", "write", "replay")), rng.randint(40, 900))
        port_plan = None
        if rng.random() < 0.35:
            port_plan = (rng.randrange(self.ports), rng.randint(30, 700), rng.randint(4, 40))
        clear_at = rng.randint(20, 400) if rng.random() < 0.5 else None
        self.count_from = 0
        self.status_at = self.status_rng.randint(10, 150)
        self.log.info("stress: segment %d from cycle %d of the run, %s injections, program seed %d%s%s",
                      self.segments, self.edges, self.mode, self.program_seed,
                      f", core reset planned ({plan[0]}) near cycle {plan[1]}" if plan else "",
                      f", port {port_plan[0]} reset near cycle {port_plan[1]}" if port_plan else "")

        while True:
            await self._tick()
            cycle = env.cycle
            if cycle is None:
                continue
            if env.ref.safe_from is not None and cycle >= env.ref.safe_from:
                await self._escalation()
                return
            if self.edges >= self.target:
                self.injecting = False
            if self.link_double is not None and cycle > self.link_double + 80 >= 80:
                self.error(f"segment {self.segments}: no escalation within 80 cycles of the uncorrectable link "
                           f"entry deposited in cycle {self.link_double}")
                self.link_double = -1
            if port_plan is not None and cycle >= port_plan[1]:
                await self._port_reset(*port_plan)
                port_plan = None
                continue
            if clear_at is not None and cycle >= clear_at:
                clear_at = None
                await self._clear_counts()
                continue
            if self.status_at is not None and cycle >= self.status_at:
                self.status_at = cycle + self.status_rng.randint(15, 200)
                await self._check_status()
                continue
            if plan is not None and cycle >= plan[1] and self._reset_due(plan[0]):
                await self._mid_reset(plan[0])
                return
            if all(core.done for core in env.running):
                await self._finish()
                return

    def _reset_due(self, flavour):
        env = self.env
        s = env.soc.sample or {}
        if flavour == "write":
            return s.get("i_pri_axi_awvalid") == 1 and s.get("o_pri_axi_awready") == 1 or env.cycle > 3000
        if flavour == "replay":
            recent = [k for k in env.ref.broadcasts if env.cycle - k <= 3]
            return bool(recent) or env.cycle > 3000
        return True

    async def _core_reset(self, first=False):
        env = self.env
        rng = self.rng
        self.program_seed = rng.randrange(1, 1 << 20)
        ops = rng.randint(350, 800)
        profile = mix_profile(rng.choice((1.0, 20.0, 20.0)))
        for model in (core.model for core in env.cores.values()):
            model.seed = self.program_seed
            model.program_ops = ops
            model.set_profile(profile)
        env.ref.seed = self.program_seed
        env.ref.core_options["program_ops"] = ops
        env.ref.core_options["profile"] = profile
        env.soc.set_backpressure(aw=rng.choice((0.0, 0.1, 0.3)), w=rng.choice((0.0, 0.1, 0.3)),
                                 ar=rng.choice((0.0, 0.1, 0.3)), b=rng.choice((0.0, 0.2)),
                                 r=rng.choice((0.0, 0.2)))
        env.soc.irq_rate = rng.choice((0.0, 0.01, 0.03))
        for cop in self.port.cops:
            cop.busy = rng.choice((0.0, 0.2, 0.5))
            cop.stall = rng.choice((0.0, 0.2, 0.5))
        self.hub.ready = rng.choice((0.5, 0.8, 1.0))
        for port in range(self.ports):
            self.hub.base[port] += 1 << 16
        self.injecting = False
        self.next_injection = None
        self.port_reset_in_segment = set()
        self.held_flips = {}
        self.single_deposits = {"held": 0, "link": 0}
        self.deposits = []
        self.store_deposits = []
        self.store_flipped = set()
        self.link_double = None
        self.output_flips = {}
        if not first:
            self.resets["core"] += 1
        self.tcm_mark = len(env.soc.tcm.reads)
        cycles = rng.randint(3, 8)

        # Run the latent-fault self-tests in some programs; they must never cause a rollback
        self.selftest_period = rng.choice((0, 0, 5, 37, 200))
        writes = cocotb.start_soon(self._program_registers()) if self.store is not None else None
        await env.reset(cycles=cycles)
        self.links.clear()
        if self.selftest_period and writes is None:
            writes = cocotb.start_soon(env.soc.apb_write(SELFTEST_PERIOD, self.selftest_period))
        self.register_writes = writes

    async def _program_registers(self):
        # Stop the scrubber, which the reference model does not follow, with a write presented through the
        # reset and taken in cycle 0, then start the self-tests
        await self.env.soc.apb_write(SCRUB_INTERVAL, 0)
        if self.selftest_period:
            await self.env.soc.apb_write(SELFTEST_PERIOD, self.selftest_period)

    async def _mid_reset(self, flavour):
        env = self.env
        s = env.soc.sample or {}
        pending = sum(len(q.pending) for q in env.ref.boundary.queues.values()) if env.ref.boundary else 0
        recent = [k for k in env.ref.broadcasts if env.cycle - k <= 3]
        self.log.info("stress: core reset in cycle %d (%s), %d uncommitted egress entries, broadcasts %s",
                      env.cycle, flavour, pending, recent)
        if pending and any(e.presented < 0 for q in env.ref.boundary.queues.values() for e in q.pending):
            self.cover.hit("a core reset with uncommitted writes in the egress")
        if recent:
            self.cover.hit("a core reset within 3 cycles of a broadcast")

    async def _port_reset(self, port, at, length):
        env = self.env
        outstanding = self.hub.outstanding(port)
        self.log.info("stress: port %d reset in cycle %d for %d cycles, %d request(s) outstanding", port,
                      env.cycle, length, outstanding)
        if outstanding:
            self.cover.hit("a port reset with requests outstanding")
        self.resets["port"] += 1
        self.port_reset_in_segment.add(port)

        # The link goes down and empties its FIFOs, so a corrupt entry there is never checked. A finding
        # made before the reset reaches the link still escalates, so keep the entry for a few cycles.
        pending = self.link_double is not None
        self.port.set_reset(port, True)
        for tick in range(length):
            await self._tick()
            if pending and tick == 5:
                self.link_double = -1
        if pending:
            self.link_double = -1
        self.port.set_reset(port, False)

    async def _escalation(self):
        env = self.env
        ref = env.ref
        self.injecting = False
        cause = ref.safe_cause
        codes = set(ref.safe_codes)
        self.escalations.append(cause)
        self.log.info("stress: escalation in cycle %d (%s)", ref.safe_from, cause)
        await self._tick()
        if read_int(env.dut.o_pri_stall) != 1:
            self.error(f"segment {self.segments}: escalation predicted in cycle {ref.safe_from} ({cause}), "
                       f"the block did not stall")
            return
        if "distance" in cause:
            self.cover.hit("escalation by distance")
        if "retry" in cause:
            self.cover.hit("escalation by the retry limit")
        if "before cycle 0" in cause:
            self.cover.hit("escalation by a target before reset")
        if "held" in cause:
            self.cover.hit("escalation by an uncorrectable held entry")
        if self.link_double is not None and self.link_double >= 0 and 6 in codes:
            self.cover.hit("escalation by an uncorrectable link entry")
        timeout = ref.safe_timeout + 16
        await self._wait(lambda: (env.soc.sample or {}).get("o_safe_state_req") == 1, timeout,
                         "o_safe_state_req after the escalation")
        data, error = await env.apb_read(STATUS)
        if data is None or error:
            self.error(f"STATUS read after the escalation of cycle {ref.safe_from}: data {data}, error {error}")
        else:
            got = (data >> 8) & 7
            if data & 3 != 3:
                self.error(f"STATUS after the escalation of cycle {ref.safe_from}: bits [1:0] {data & 3:#x}, "
                           f"expected 0x3")
            # An uncorrectable entry can be found in the decision cycle of another escalation, and the
            # specification ranks no cause above another, so held data is then accepted as well
            allowed = set(codes)
            held = env.ref.boundary is not None and env.ref.boundary.held_window is not None
            if codes and (held or self.link_double is not None and self.link_double >= 0):
                allowed.add(6)
            if codes and got not in allowed:
                self.error(f"STATUS cause after the escalation of cycle {ref.safe_from} ({cause}): "
                           f"{got} ({CAUSES.get(got, 'none')}), expected one of {sorted(allowed)}")
        await self._settle(8)
        await self._check_counts(escalated=True)
        if env.ref.boundary is not None:
            env.ref.boundary.finish(drained=False)

    async def _settle(self, cycles):
        for _ in range(cycles):
            await self._tick()

    async def _finish(self):
        env = self.env
        self.injecting = False

        # Stop the interrupts so that the golden run and the channels see the same ones
        env.soc.irq_rate = 0.0
        await self._settle(2 * self.window + 8)

        # An upset found after the last injection still escalates
        if env.ref.safe_from is not None:
            await self._escalation()
            return
        golden = env.ref.check_final(env.pri, env.chk)
        if env.ref.boundary is not None:
            env.ref.boundary.finish()
        self._check_deliveries()
        await self._check_counts(escalated=False)
        await self._drain_links()
        self.finished += 1
        self.cover.hit("a program run to its end and checked against the golden run")
        self.log.info("stress: segment %d ended its program in cycle %d, golden run %d cycles, %d broadcasts",
                      self.segments, env.cycle, golden.cycles, len(env.ref.broadcasts))

    # Rollback and escalation counters against the broadcasts since reset
    async def _clear_counts(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_apb_paddr.value = COUNT_CLEAR
        dut.i_apb_pwdata.value = CLEAR_ALL
        dut.i_apb_pstrb.value = 0xF
        dut.i_apb_pwrite.value = 1
        dut.i_apb_psel.value = 1
        dut.i_apb_penable.value = 0
        await FallingEdge(dut.i_clk)
        dut.i_apb_penable.value = 1
        await RisingEdge(dut.i_clk)
        ready, error, access = read_int(dut.o_apb_pready), read_int(dut.o_apb_pslverr), self.env.cycle
        await FallingEdge(dut.i_clk)
        dut.i_apb_psel.value = 0
        dut.i_apb_penable.value = 0
        dut.i_apb_pwrite.value = 0
        if ready != 1 or error:
            self.error(f"segment {self.segments}: COUNT_CLEAR write in cycle {access}: ready {ready}, error {error}")
            return

        # A clear whose access phase ends in cycle w keeps the events of cycle w - 1 on
        self.count_from = access - 1
        if self.trace:
            self.log.info("trace: COUNT_CLEAR access phase in cycle %d", access)
        self.cover.hit("counters cleared in mid-traffic")

    async def _check_counts(self, escalated):
        env = self.env
        ranges = env.ref.counter_ranges(self.count_from)

        # Each own rollback of a coprocessor sends one cut, which makes at most one link report
        reach = 6 * self.window + 24
        own = len([c for _, _, c in self.links.own if c >= self.count_from - reach])
        ranges[4] = (ranges[4][0], max(own, ranges[4][0]))
        ranges.append((0, self._latent_limit()))

        # A TCM read whose report falls in the safe state, where the model stops, may be counted
        if escalated:
            first = max(self.count_from, env.ref.safe_from) - 2
            for cycle, _, kind, mask in env.soc.tcm.reads[self.tcm_mark:]:
                if kind == "flipped" and cycle >= first and bin(mask).count("1") in (1, 2):
                    index = 1 + bin(mask).count("1")
                    ranges[index] = (ranges[index][0], ranges[index][1] + 1)
        seen = []
        for index, name in enumerate(COUNTERS):
            low, high = ranges[index]
            data, error = await env.apb_read(COUNT_BASE + 4 * index)
            seen.append(data)
            if error or data is None or not low <= data <= high:
                expected = low if low == high else f"{low} to {high}"
                self.error(f"segment {self.segments}: COUNT[{index}] of {name} read {data} (error {error}) in "
                           f"cycle {env.cycle}, expected {expected} for the events from cycle {self.count_from}")
            elif data:
                self.counter_totals[index] += data
        await self._check_single_counts()
        self.counter_checks += 1
        if self.trace:
            self.log.info("trace: counters in cycle %d from cycle %d: %s, allowed %s", env.cycle, self.count_from,
                          seen, ranges)
        if self.selftest_period:
            data, _ = await env.apb_read(COUNT_SELFTEST)
            self.selftests += data or 0
        if not escalated:
            await self._check_status()

    async def _check_single_counts(self):
        # A corrected held or link entry counts each time it leaves, and a rollback can deliver it again,
        # so its count is bounded by the upsets and the broadcasts
        env = self.env
        again = 1 + len(env.ref.broadcasts)
        singles = getattr(env.ref, "single_cycles", {"pri": (), "chk": ()})

        # The model keys singles by role, and COUNT[9] and COUNT[10] count by physical channel
        physical = {"pri": getattr(env, "lead", "pri")}
        physical["chk"] = "pri" if physical["pri"] == "chk" else "chk"
        by_channel = {physical[role]: cycles for role, cycles in singles.items()}
        ranges = [(len([c for c in by_channel.get(name, ()) if c >= self.count_from]),) * 2 for name in ("pri", "chk")]

        # The covered-state checks go on in the safe state, which the model does not follow
        if env.ref.safe_from is not None:
            ranges = [(low, 10 ** 9) for low, _ in ranges]
        ranges += [(0, self.single_deposits["held"] * again), (0, self.single_deposits["link"] * again)]
        for index, (name, (low, high)) in enumerate(zip(SINGLE_COUNTERS, ranges)):
            data, error = await env.apb_read(SINGLE_COUNT_BASE + 4 * index)
            if error or data is None or not low <= data <= high:
                expected = low if low == high else f"{low} to {high}"
                self.error(f"segment {self.segments}: COUNT[{9 + index}] of {name} read {data} (error {error}) in "
                           f"cycle {env.cycle}, expected {expected} for the events from cycle {self.count_from}")

    def _latent_limit(self):
        # Without self-tests the compare trees always agree. A self-test whose flipped bit meets a
        # real mismatch or a bad TCM codeword misses its flip, so each such cycle may count one.
        if not self.selftest_period or self.split:
            return 0
        env = self.env
        first = self.count_from - 4
        cycles = {r for r, _, _, _ in env.ref.reports if r >= first}
        cycles |= {c for c, _, kind, _ in env.soc.tcm.reads[self.tcm_mark:] if kind == "flipped" and c >= first}
        return len(cycles)

    # STATUS read with a known setup cycle, against the retry count the model allows there
    async def _check_status(self):
        env = self.env
        dut = self.dut

        # Leave the bus to the register writes that follow a reset, which run beside the cycle loop
        writes = getattr(self, "register_writes", None)
        if writes is not None and not writes.done():
            return

        # Count the cycles of the read as stress cycles, because the injector keeps running
        await FallingEdge(dut.i_clk)
        dut.i_apb_paddr.value = STATUS
        dut.i_apb_pwrite.value = 0
        dut.i_apb_psel.value = 1
        dut.i_apb_penable.value = 0
        await self._tick()
        await FallingEdge(dut.i_clk)
        dut.i_apb_penable.value = 1
        await Timer(1, "ps")
        ready, error, data = read_int(dut.o_apb_pready), read_int(dut.o_apb_pslverr), read_int(dut.o_apb_prdata)
        await self._tick()
        access = env.cycle
        await FallingEdge(dut.i_clk)
        dut.i_apb_psel.value = 0
        dut.i_apb_penable.value = 0
        ref = env.ref
        if access is None or ready != 1 or error or data is None:
            self.error(f"segment {self.segments}: STATUS read with access phase in cycle {access}: ready {ready}, "
                       f"error {error}, data {data}")
            return
        setup = access - 1
        if ref.safe_from is not None and ref.safe_from <= access:
            return
        self.status_reads += 1
        count = (data >> 4) & 0xF
        allowed = ref.retry_count_options(setup)
        self.retry_reads[count] = self.retry_reads.get(count, 0) + 1
        if count:
            self.cover.hit("a retry count above 0 read in STATUS")
        if data & ~(0xF0 | STATUS_ROLES) or data & STATUS_ROLES != env.status_mode or count not in allowed:
            broadcasts = sorted(k for k in ref.broadcasts if k >= setup - 3 * self.window - 8)
            self.error(f"segment {self.segments}: STATUS read with setup in cycle {setup}: {data:#x} (retry count "
                       f"{count}, safe bits {data & 3}, cause {(data >> 8) & 7}), expected retry count "
                       f"{sorted(allowed)}, roles {env.status_mode:#x} and 0 elsewhere, broadcasts since {setup - 3 * self.window - 8}: "
                       f"{[(k, ref.broadcasts[k], sorted(ref.retry_history.get(k, ()))) for k in broadcasts]}")
        if self.trace:
            self.log.info("trace: STATUS setup in cycle %d: %#x, retry counts allowed %s", setup, data,
                          sorted(allowed))

    # Every R beat, B response and interrupt delivered exactly once in the committed execution
    def _check_deliveries(self):
        env = self.env
        boundary = env.ref.boundary
        if boundary is None:
            return
        broadcasts = env.ref.broadcasts
        for name, log in boundary.logs.items():
            committed = [index for cycle, index, _ in boundary.deliveries[name]
                         if not any(k - c <= cycle <= k for k, c in broadcasts.items())]
            if committed != list(range(len(log.entries))):
                first = next((i for i, (a, b) in enumerate(zip(committed, range(len(log.entries)))) if a != b),
                             min(len(committed), len(log.entries)))
                self.error(f"segment {self.segments}: {name} deliveries in the committed execution are not each "
                           f"entry once in order ({len(committed)} deliveries of {len(log.entries)} entries, "
                           f"first difference at {first})")

    # Transaction counts on both sides of each link
    async def _drain_links(self):
        hub = self.hub
        env = self.env
        hub.total = [hub.state[p]["sent"] for p in range(self.ports)]

        # A request planned before the total was set may still be taken in the next cycle
        await self._settle(3)

        def idle():
            return all(hub.outstanding(p) == 0 for p in range(self.ports)) and \
                all(c.pending() == 0 for c in self.port.cops)

        await self._wait(idle, 3000, "every coprocessor request answered")
        await self._settle(2 * self.window + 8)
        for port in range(self.ports):
            self._check_port(port)
        hub.total = [None] * self.ports
        env.log.debug("links drained")

    def _check_port(self, port):
        hub = self.hub
        cop = self.port.cops[port]
        accepted = [d for _, d in hub.accepted[port]]
        delivered = [d for _, d in hub.delivered[port]]
        taken = cop.committed_taken()
        sent = cop.committed_sent()
        expected = [hub.request(port, i) for i in range(len(accepted))]
        problems = []
        if accepted != expected:
            problems.append("the primary's committed requests skip or repeat")
        if len(delivered) != len(accepted):
            problems.append(f"{len(accepted)} requests accepted, {len(delivered)} responses delivered")
        if port in self.port_reset_in_segment:
            split = accepted.index(taken[0]) if taken and taken[0] in accepted else len(accepted)
            if taken != accepted[split:]:
                problems.append(f"the coprocessor took {len(taken)} requests since its reset, the hub accepted "
                                f"{len(accepted) - split}")
            if delivered[split:] != sent:
                problems.append(f"the coprocessor sent {len(sent)} responses since its reset, the primary "
                                f"received {len(delivered) - split}")
            ones = sum(1 for d in delivered[:split] if d == ALL_ONES)
            self.log.info("stress: port %d after its reset: %d request(s) answered before the link came back, "
                          "%d with all ones", port, split, ones)
        else:
            first = hub.request(port, 0)
            split = taken.index(first) if first in taken else len(taken)
            if taken[split:] != accepted:
                problems.append(f"the coprocessor took {len(taken) - split} requests, the hub accepted "
                                f"{len(accepted)}")
            if sent[split:] != delivered:
                problems.append(f"the coprocessor sent {len(sent) - split} responses, the primary received "
                                f"{len(delivered)}")
        if not accepted and self.env.cycle > 300:
            problems.append(f"no request accepted in the {self.env.cycle} cycles of the segment, "
                            f"o_pri_cop_req_ready first high in cycle {self.links.up.get(port)}")
        for problem in problems:
            self.error(f"segment {self.segments} port {port}: {problem}")
        if problems:
            wanted = sent[split:] if port not in self.port_reset_in_segment else sent
            have = delivered if port not in self.port_reset_in_segment else delivered[split:]
            index = next((i for i, (a, b) in enumerate(zip(have, wanted)) if a != b), min(len(have), len(wanted)))
            cycles = [c for c, _ in hub.delivered[port]]
            self.log.info("stress: port %d: first difference at response %d, hub counts sent %d got %d, delivery "
                          "cycles around it %s", port, index, hub.state[port]["sent"], hub.state[port]["got"],
                          cycles[max(0, index - 2):index + 3])
            where = {i: taken.index(d) if d in taken else None for i, d in enumerate(accepted[:3])}
            self.log.info("stress: port %d: %d taken, %d sent, accepted %s found at %s in the taken list, "
                          "%d pending", port, len(taken), len(sent), [hex(d) for d in accepted[:3]], where,
                          cop.pending())

    async def _report(self):
        env = self.env
        self.log.info("stress: %d cycles, %d injections, %d segments, %d programs checked at their end, "
                      "%d escalations, %d core resets, %d port resets", self.edges, self.injections, self.segments,
                      self.finished, len(self.escalations), self.resets["core"], self.resets["port"])
        self.log.info("stress: injections by kind: %s", ", ".join(f"{k} {v}" for k, v in sorted(self.kinds.items())))
        self.log.info("stress: %d broadcasts, %d of them from link reports, %d self-tests counted", self.broadcasts,
                      self.link_broadcasts, self.selftests)
        self.log.info("stress: %d counter checks, counts read: %s", self.counter_checks,
                      ", ".join(f"{name} {count}" for name, count in zip(COUNTERS, self.counter_totals)))
        self.log.info("stress: %d STATUS reads checked, by retry count: %s", self.status_reads,
                      ", ".join(f"{k}: {v}" for k, v in sorted(self.retry_reads.items())))

    def failures(self):
        out = list(self.errors)
        out += [str(f) for f in self.env.ref.all_failures()]
        return out
