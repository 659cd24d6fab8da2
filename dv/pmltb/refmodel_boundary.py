# Boundary reference model

from dataclasses import dataclass, field

from pmltb.modes import port_names

TCM_DATA_W = 64
TCM_CHECK_W = 8
DATA_MASK = (1 << TCM_DATA_W) - 1

AW_FIELDS = ("awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot", "awqos")
AR_FIELDS = ("arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot", "arqos")
W_FIELDS = ("wdata", "wstrb", "wlast")
B_FIELDS = ("bid", "bresp")
R_FIELDS = ("rid", "rdata", "rresp", "rlast")


# (72,64) code
def _secded_columns():
    columns = []
    for weight in (3, 5):
        for pattern in range(1 << TCM_CHECK_W):
            if bin(pattern).count("1") == weight:
                columns.append(pattern)
    return columns[:TCM_DATA_W]


SECDED_COLUMNS = _secded_columns()
SYNDROME_TO_BIT = {column: index for index, column in enumerate(SECDED_COLUMNS)}


def secded_check(data):
    check = 0
    for index in range(TCM_DATA_W):
        if (data >> index) & 1:
            check ^= SECDED_COLUMNS[index]
    return check


def secded_encode(data):
    data &= DATA_MASK
    return data | (secded_check(data) << TCM_DATA_W)


def secded_decode(codeword):
    """Return (status, data) with status "ok", "single" or "double"."""
    data = codeword & DATA_MASK
    syndrome = secded_check(data) ^ (codeword >> TCM_DATA_W)
    if syndrome == 0:
        return "ok", data
    if bin(syndrome).count("1") % 2 == 0:
        return "double", data
    if syndrome in SYNDROME_TO_BIT:
        return "single", data ^ (1 << SYNDROME_TO_BIT[syndrome])
    if bin(syndrome).count("1") == 1:
        return "single", data

    # Odd syndromes outside the code are at least three flipped bits
    return "double", data


def secded_kind(codeword):
    """Return (kind, data) with kind "ok", "data" or "check" for a single in that part, or "double"."""
    status, data = secded_decode(codeword)
    if status == "single":
        return ("check" if data == codeword & DATA_MASK else "data"), data
    return status, data


def poison_vote(copies):
    return int(bin(copies & 7).count("1") >= 2)


def held_delivery(code, copies):
    """Word, poison flag and decode status of a held TCM codeword with its three poison copies."""
    status, data = secded_decode(code)
    return (data, int(poison_vote(copies) or status == "double")), status


def fields(sample, prefix, names):
    return tuple(sample[prefix + name] for name in names)


@dataclass
class Failure:
    cycle: int
    what: str
    expected: object
    seen: object

    def __str__(self):
        return f"cycle {self.cycle}: {self.what}: expected {self.expected}, seen {self.seen}"


@dataclass
class EgressEntry:
    payload: tuple
    cycle: int
    burst: int = -1
    presented: int = -1
    accepted: int = -1
    tainted: bool = False


@dataclass
class LogEntry:
    payload: tuple
    arrival: int
    delivered: int = -1
    deliveries: list = field(default_factory=list)
    tainted: tuple = None


@dataclass
class TcmEntry:
    address: int
    word: int
    poison: bool
    allocated: int
    broadcast: int = -1
    code: int = 0
    copies: int = 0


class EgressQueue:

    def __init__(self, name):
        self.name = name
        self.pending = []
        self.history = []
        self.latencies = []

    def push(self, payload, cycle):
        entry = EgressEntry(payload, cycle)
        self.pending.append(entry)
        self.history.append(entry)
        return entry

    def squash(self, first, last):
        removed = [e for e in self.pending if first <= e.cycle <= last]
        self.pending = [e for e in self.pending if not first <= e.cycle <= last]
        removed_ids = {id(e) for e in removed}
        self.history = [e for e in self.history if id(e) not in removed_ids]
        return removed

    def occupancy(self):
        return len(self.pending)


class ReplayLog:

    def __init__(self, name, window):
        self.name = name
        self.window = window
        self.entries = []
        self.pointer = 0
        self.freed = 0
        self.occupancy_at_ready_low = []
        self.peak_occupancy = 0
        self.ready_seen = False
        self.before_rewind = 0

    def arrive(self, payload, cycle):
        self.entries.append(LogEntry(payload, cycle))

    def occupancy(self):
        return len(self.entries) - self.freed

    def rewind(self, first, last):
        rewound = [i for i in range(self.freed, len(self.entries))
                   if first <= self.entries[i].delivered <= last]
        if rewound:
            self.pointer = min(rewound)
            for index in rewound:
                self.entries[index].delivered = -1
        return len(rewound)

    def free(self, cycle):
        while self.freed < self.pointer:
            entry = self.entries[self.freed]
            if entry.delivered < 0 or entry.delivered + self.window > cycle:
                break
            self.freed += 1


class BoundaryModel:
    """Predicts the egress, replay and TCM behaviour seen at the block's ports."""

    def __init__(self, params, log=None, strict=False):
        self.params = dict(params)
        self.window = self.params["WINDOW"]
        self.safe_timeout = self.params.get("SAFE_TIMEOUT", 1024)
        self.log = log
        self.strict = strict
        self.failures = []

        # Tells whether the primary's stall of a cycle is a re-strobe, where the caller can see it
        self.restrobe_of = None

        # Tells whether a cycle's checker presentations are left unchecked, where the caller gives it
        self.skew_skip = None

        # Gives the broadcast's C from the distance on the lead's port, where the two can differ
        self.distance_of = None

        # The samples name the lead's ports as the primary's; split mode has no skewed checker
        self.lead = "pri"
        self.check = "chk"
        self.split = False
        self.reset()

    # State cleared by a core-domain reset
    def reset(self):
        n = self.window
        self.queues = {"aw": EgressQueue("aw"), "w": EgressQueue("w"), "ar": EgressQueue("ar")}
        self.logs = {"r": ReplayLog("r", n), "b": ReplayLog("b", n), "irq": ReplayLog("irq", n)}
        self.broadcasts = {}
        self.broadcast_list = []
        self.restrobes = {}
        self.last_cycle = -1
        self.previous = None
        self.history = {}
        self.w_bursts = 0
        self.egress_valid = {"aw": None, "w": None, "ar": None}
        self.aw_accepted = []
        self.ar_accepted = []
        self.b_received = 0
        self.r_last_received = 0
        self.w_beats_in_burst = 0
        self.w_bursts_done = 0
        self.safe_start = None
        self.safe_escalation = None
        self.safe_open_bursts = []
        self.safe_idle_cycle = None
        self.safe_request_cycle = None
        self.tcm_requests = {}
        self.tcm_received = {}
        self.tcm_decode = {}
        self.tcm_entries = []
        self.tcm_hits = {}
        self.tcm_held = {}
        self.tcm_check_singles = []
        self.tcm_held_singles = []
        self.held_lengths = {}
        self.held_window = None
        self.held_findings = []
        self.forced = {}
        self.tcm_reports = []
        self.expected_broadcasts = {}
        self.core_ready_low = {"aw": 0, "w": 0, "ar": 0}
        self.egress_transfers = {"aw": [], "w": [], "ar": [], "b": [], "r": []}
        self.deliveries = {"r": [], "b": [], "irq": []}
        self.squashed = {"aw": 0, "w": 0, "ar": 0}
        self.gated = {"aw": 0, "w": 0, "ar": 0}
        self.rewound = {"r": 0, "b": 0, "irq": 0}

    # Failure bookkeeping
    def fail(self, cycle, what, expected, seen):
        what = port_names(what, self.lead, self.check)
        failure = Failure(cycle, what, expected, seen)
        self.failures.append(failure)
        if self.log is not None and len(self.failures) <= 20:
            self.log.error("boundary model: %s", failure)
        if self.strict:
            raise AssertionError(str(failure))

    def check_clean(self, limit=8):
        if self.failures:
            lines = [str(f) for f in self.failures[:limit]]
            more = len(self.failures) - limit
            if more > 0:
                lines.append(f"... and {more} more")
            raise AssertionError("boundary model mismatches:\n  " + "\n  ".join(lines))

    # Cycle classification
    def discarded(self, cycle):
        for k, distance in self.broadcast_list:
            if k - distance <= cycle <= k:
                return True
        return cycle in self.restrobes

    def in_safe_state(self):
        return self.safe_start is not None

    # One cycle of port samples, in cycle order from cycle 0 after each reset
    def step(self, cycle, s):
        self.last_cycle = cycle
        broadcast = bool(s["o_pri_rollback_valid"])
        distance = s["o_pri_rollback_distance"] if broadcast else 0
        if broadcast and self.distance_of is not None:
            distance = self.distance_of(cycle, distance)
        stalled = bool(s["o_pri_stall"])

        # A re-strobe stalls the primary for one cycle after a broadcast
        if stalled and not broadcast and self.safe_start is None and (cycle - 1) in self.broadcasts \
                and self.restrobe_of is not None and self.restrobe_of(cycle):
            self.restrobes[cycle] = self.broadcasts[cycle - 1] + 1

        # Detect escalation
        if stalled and self.safe_start is None and cycle not in self.restrobes:
            self.safe_start = cycle
            self._enter_safe_state(cycle)
        if self.safe_start is not None and broadcast:
            self.fail(cycle, "broadcast in the safe state", "none", f"C = {distance}")

        # Apply the broadcast
        if broadcast:
            self._broadcast(cycle, distance)
        expected = self.expected_broadcasts.pop(cycle, None)
        if expected is not None and self.safe_start is None:
            if not broadcast:
                self.fail(cycle, "broadcast after TCM report", f"C >= {expected}", "no broadcast")
            elif distance < expected:
                self.fail(cycle, "broadcast distance after TCM report", f"C >= {expected}", f"C = {distance}")

        active = not broadcast and not stalled
        self._checker_skew(cycle, s)
        self._egress(cycle, s, active)
        self._replay(cycle, s, active, broadcast)
        self._tcm(cycle, s, broadcast, stalled)
        if self.safe_start is not None:
            self._safe_state_request(cycle, s)

        self.history[cycle] = s
        self.history.pop(cycle - 4 * self.window - 8, None)
        for channel in ("pri", "chk"):
            self.forced.pop((channel, cycle - 4), None)
        self.previous = s

    def _broadcast(self, cycle, distance):
        n = self.window
        if not 1 <= distance <= n:
            self.fail(cycle, "broadcast distance range", f"1..{n}", distance)
        self.broadcasts[cycle] = distance
        self.broadcast_list.append((cycle, distance))
        if len(self.broadcast_list) > 64:
            self.broadcast_list.pop(0)
        first = cycle - distance

        # Squash uncommitted egress entries
        for name, queue in self.queues.items():
            removed = queue.squash(first, cycle - 1)
            self.squashed[name] += len(removed)
            self.gated[name] += sum(1 for entry in removed if entry.cycle + self.window == cycle)
            for entry in removed:
                if entry.presented >= 0:
                    self.fail(cycle, f"egress {name} entry of cycle {entry.cycle} was presented before its rollback",
                              "not presented", f"presented in {entry.presented}")
        self._recount_w_bursts()

        # Rewind the replay logs
        for name, log in self.logs.items():
            log.before_rewind = log.pointer
            self.rewound[name] += log.rewind(first, cycle - 1)

        # Stamp correction entries with the broadcast that followed their report
        for entry in self.tcm_entries:
            if entry.broadcast < 0 and entry.allocated < cycle:
                entry.broadcast = cycle

    def _recount_w_bursts(self):
        history = self.queues["w"].history
        if history:
            last = history[-1]
            self.w_bursts = last.burst + (1 if last.payload[2] else 0)
        else:
            self.w_bursts = self.w_bursts_done

    # Checker inputs are the primary's of two cycles earlier
    SKEWED = ("axi_awready", "axi_wready", "axi_arready", "axi_bvalid", "axi_bid", "axi_bresp",
              "axi_rvalid", "axi_rid", "axi_rdata", "axi_rresp", "axi_rlast", "tcm_data",
              "tcm_poison", "irq_valid", "irq_id")

    def force(self, channel, cycle, port, mask):
        """Note a presentation that a test changes on one side only, as port XOR mask in that cycle."""
        masks = self.forced.setdefault((channel, cycle), {})
        masks[port] = masks.get(port, 0) ^ mask

    def _checker_skew(self, cycle, s):
        earlier = self.history.get(cycle - 2)
        if earlier is None or cycle < 2 or self.split:
            return
        if self.skew_skip is not None and self.skew_skip(cycle):
            return
        primary = self.forced.get(("pri", cycle - 2), {})
        checker = self.forced.get(("chk", cycle), {})
        for name in self.SKEWED:
            expected = earlier["o_pri_" + name] ^ primary.get("o_pri_" + name, 0) ^ checker.get("o_chk_" + name, 0)
            seen = s["o_chk_" + name]
            if expected != seen:
                self.fail(cycle, f"o_chk_{name} against o_pri_{name} of cycle {cycle - 2}",
                          hex(expected), hex(seen))

    # Egress queues
    def _egress(self, cycle, s, active):
        n = self.window
        previous = self.previous

        # Check the core-side readies against the registered occupancy
        if active and previous is not None and self.safe_start is None:
            for name in ("aw", "w", "ar"):
                if not s[f"o_pri_axi_{name}ready"]:
                    self.core_ready_low[name] += 1
                    occupancy = self.queues[name].occupancy()
                    if occupancy < n + 1:
                        self.fail(cycle, f"o_pri_axi_{name}ready low below full occupancy",
                                  f"occupancy >= {n + 1}", f"occupancy {occupancy}")

        # Record core-side handshakes
        if active and self.safe_start is None:
            if s["i_pri_axi_awvalid"] and s["o_pri_axi_awready"]:
                self.queues["aw"].push(fields(s, "i_pri_axi_", AW_FIELDS), cycle)
            if s["i_pri_axi_wvalid"] and s["o_pri_axi_wready"]:
                entry = self.queues["w"].push(fields(s, "i_pri_axi_", W_FIELDS), cycle)
                entry.burst = self.w_bursts
                if entry.payload[2]:
                    self.w_bursts += 1
            if s["i_pri_axi_arvalid"] and s["o_pri_axi_arready"]:
                self.queues["ar"].push(fields(s, "i_pri_axi_", AR_FIELDS), cycle)

        if self.safe_start is not None:
            self._egress_safe(cycle, s)
        else:
            self._egress_channel(cycle, s, "aw", AW_FIELDS)
            self._egress_channel(cycle, s, "ar", AR_FIELDS)
            self._egress_channel(cycle, s, "w", W_FIELDS)

        self._egress_responses(cycle, s)

    def _aw_owing(self):
        # Presented AWs whose bursts have not finished on the egress
        history = self.queues["aw"].history
        return sum(1 for burst, aw in enumerate(history) if aw.presented >= 0 and burst >= self.w_bursts_done)

    def _aw_for_burst(self, burst):
        history = self.queues["aw"].history
        return history[burst] if burst < len(history) else None

    def _egress_channel(self, cycle, s, name, names):
        n = self.window
        queue = self.queues[name]
        valid = s[f"o_m_axi_{name}valid"]
        ready = s[f"i_m_axi_{name}ready"]
        payload = fields(s, "o_m_axi_", names)
        head = queue.pending[0] if queue.pending else None

        # Hold the payload stable until accepted
        held = self.egress_valid[name]
        if held is not None:
            if not valid:
                self.fail(cycle, f"egress {name}valid dropped before acceptance", 1, 0)
            elif payload != held:
                self.fail(cycle, f"egress {name} payload changed before acceptance", held, payload)

        # An uncorrectable AW or AR is found at the head once its window has closed. Whether an
        # entry behind a presented one counts as at the head is left open, so both cycles are taken.
        second = queue.pending[1] if len(queue.pending) > 1 else None
        for entry, certain in ((head, True), (second, False)):
            if entry is None or not entry.tainted or entry.presented >= 0 or cycle < entry.cycle + n:
                continue
            if not certain and head.presented < 0:
                continue
            if self.held_window is None:
                self.held_window = [cycle, None]
            if certain and self.held_window[1] is None:
                self.held_window[1] = cycle

        # Check every presentation against the oldest entry
        if valid and head is not None and head.tainted and head.presented < 0:
            self.fail(cycle, f"egress {name} entry of cycle {head.cycle} with an uncorrectable upset presented",
                      "never presented", payload)
        if valid:
            if head is None:
                self.fail(cycle, f"egress {name} presented with no committed entry", "valid low", payload)
            else:
                if cycle < head.cycle + n:
                    self.fail(cycle, f"egress {name} entry of cycle {head.cycle} presented early",
                              f"no earlier than {head.cycle + n}", cycle)
                if payload != head.payload:
                    self.fail(cycle, f"egress {name} payload of cycle {head.cycle}", head.payload, payload)
                if name == "w":
                    aw = self._aw_for_burst(head.burst)
                    first_beat = self.w_beats_in_burst == 0
                    if first_beat and (aw is None or aw.presented < 0 or aw.presented > cycle):
                        self.fail(cycle, "egress first W beat before its AW", "AW presented", "AW not presented")
                if head.presented < 0:
                    head.presented = cycle

        # Exactly N of added latency with nothing ahead
        if head is not None and cycle == head.cycle + n and not valid:
            blocked = cycle in self.broadcasts or head.tainted
            if name == "w" and self.w_beats_in_burst == 0 and not blocked:
                aw = self._aw_for_burst(head.burst)
                blocked = aw is None or aw.presented < 0
            if name == "aw" and not blocked:
                blocked = self._aw_owing() >= 2 * n
            if not blocked:
                self.fail(cycle, f"egress {name} entry of cycle {head.cycle} at the head",
                          f"presented in {head.cycle + n}", "valid low")

        # Retire on acceptance
        if valid and ready and head is not None:
            queue.pending.pop(0)
            head.accepted = cycle
            queue.latencies.append(cycle - head.cycle)
            self.egress_transfers[name].append((cycle, payload))
            if name == "w":
                self._count_w_beat(head.payload[2])
            elif name == "aw":
                self.aw_accepted.append(head.payload)
            else:
                self.ar_accepted.append(head.payload)
            self.egress_valid[name] = None
        elif valid and ready:
            self.egress_transfers[name].append((cycle, payload))
            self.egress_valid[name] = None
        else:
            self.egress_valid[name] = payload if valid else None

    def _count_w_beat(self, last):
        if last:
            self.w_beats_in_burst = 0
            self.w_bursts_done += 1
        else:
            self.w_beats_in_burst += 1

    def _egress_responses(self, cycle, s):
        if s["i_m_axi_bvalid"] and s["o_m_axi_bready"]:
            self.b_received += 1
            self.egress_transfers["b"].append((cycle, fields(s, "i_m_axi_", B_FIELDS)))
        if s["i_m_axi_rvalid"] and s["o_m_axi_rready"]:
            self.egress_transfers["r"].append((cycle, fields(s, "i_m_axi_", R_FIELDS)))
            if s["i_m_axi_rlast"]:
                self.r_last_received += 1

    # Safe state
    def _enter_safe_state(self, cycle):
        # List the W beats owed to each burst whose AW was presented
        owed = []
        history = self.queues["aw"].history
        w_history = self.queues["w"].history
        for burst, aw in enumerate(history):
            if aw.presented < 0 or burst < self.w_bursts_done:
                continue
            # The zero beats are framed by the held length as read, corrupt or not
            beats = self.held_lengths.get(burst, aw.payload[2]) + 1
            sent = self.w_beats_in_burst if burst == self.w_bursts_done else 0
            presented = [w for w in w_history if w.burst == burst and w.accepted < 0 and w.presented >= 0]
            for index in range(sent, beats):
                last = 1 if index == beats - 1 else 0
                if presented and index == sent:
                    owed.append(presented[0].payload)
                else:
                    owed.append((0, 0, last))
        self.safe_open_bursts = owed
        self.safe_escalation = cycle - 1

    def _egress_safe(self, cycle, s):
        for name, names in (("aw", AW_FIELDS), ("ar", AR_FIELDS)):
            valid = s[f"o_m_axi_{name}valid"]
            ready = s[f"i_m_axi_{name}ready"]
            payload = fields(s, "o_m_axi_", names)
            held = self.egress_valid[name]
            if valid and held is None:
                self.fail(cycle, f"new egress {name} in the safe state", "valid low", payload)
            elif held is not None and (not valid or payload != held):
                self.fail(cycle, f"egress {name} presented before escalation not held", held,
                          payload if valid else "valid low")
            if valid and ready:
                self.egress_valid[name] = None
                self.egress_transfers[name].append((cycle, payload))
                (self.aw_accepted if name == "aw" else self.ar_accepted).append(payload)

        valid = s["o_m_axi_wvalid"]
        ready = s["i_m_axi_wready"]
        payload = fields(s, "o_m_axi_", W_FIELDS)
        held = self.egress_valid["w"]
        if held is not None and (not valid or payload != held):
            self.fail(cycle, "egress W beat presented before escalation not held", held,
                      payload if valid else "valid low")
        if valid:
            if not self.safe_open_bursts:
                self.fail(cycle, "egress W beat in the safe state with no open burst", "valid low", payload)
            elif payload != self.safe_open_bursts[0]:
                self.fail(cycle, "egress W beat completing a burst in the safe state",
                          self.safe_open_bursts[0], payload)
        if valid and ready:
            self.egress_valid["w"] = None
            self.egress_transfers["w"].append((cycle, payload))
            if self.safe_open_bursts:
                self.safe_open_bursts.pop(0)
        else:
            self.egress_valid["w"] = payload if valid else None

    def egress_idle(self):
        return (self.egress_valid["aw"] is None and self.egress_valid["ar"] is None
                and not self.safe_open_bursts
                and self.b_received >= len(self.aw_accepted)
                and self.r_last_received >= len(self.ar_accepted))

    def _safe_state_request(self, cycle, s):
        request = bool(s["o_safe_state_req"])
        if self.safe_idle_cycle is None and self.egress_idle():
            self.safe_idle_cycle = cycle
        timeout = self.safe_escalation + self.safe_timeout
        if request and self.safe_request_cycle is None:
            self.safe_request_cycle = cycle
            if self.safe_idle_cycle is None and cycle < timeout:
                self.fail(cycle, "o_safe_state_req before the egress is idle",
                          f"idle or cycle {timeout}", "egress busy")
        if not request and self.safe_request_cycle is not None:
            self.fail(cycle, "o_safe_state_req dropped before reset", 1, 0)
        if not request and self.safe_request_cycle is None:
            due = timeout + 2
            if self.safe_idle_cycle is not None:
                due = min(due, self.safe_idle_cycle + 2)
            if cycle > due:
                self.fail(cycle, "o_safe_state_req", f"high by cycle {due}", 0)

        # Nothing presented to either channel
        for channel in ("pri", "chk"):
            for name in ("axi_rvalid", "axi_bvalid", "irq_valid"):
                if s[f"o_{channel}_{name}"] and cycle > self.safe_start + 2:
                    self.fail(cycle, f"o_{channel}_{name} in the safe state", 0, 1)

    # Replay logs
    REPLAY = {
        "r": ("o_pri_axi_rvalid", "i_pri_axi_rready", "o_pri_axi_", R_FIELDS),
        "b": ("o_pri_axi_bvalid", "i_pri_axi_bready", "o_pri_axi_", B_FIELDS),
        "irq": ("o_pri_irq_valid", "i_pri_irq_ack", "o_pri_", ("irq_id",)),
    }

    def _replay(self, cycle, s, active, broadcast):
        if self.safe_start is not None:
            return

        forced = self.forced.get(("pri", cycle), {})
        for name, (valid_port, ready_port, prefix, names) in self.REPLAY.items():
            log = self.logs[name]
            valid = s[valid_port]
            payload = tuple(s[prefix + field] ^ forced.get(prefix + field, 0) for field in names)
            entry = log.entries[log.pointer] if log.pointer < len(log.entries) else None
            if entry is not None and entry.arrival >= cycle:
                entry = None

            # An uncorrectable entry is found whenever the log would present it, ready or not. A broadcast
            # cycle still presents from before its own rewind.
            candidates = [entry]
            if broadcast and log.before_rewind != log.pointer:
                earlier = log.entries[log.before_rewind] if log.before_rewind < len(log.entries) else None
                candidates = [earlier if earlier is not None and earlier.arrival < cycle else None]
            tainted = [e for e in candidates if e is not None and e.tainted is not None]
            if tainted:
                certain = len(tainted) == len(candidates)
                self.held_findings.append((cycle, name, log.entries.index(tainted[0]), certain))
                if self.held_window is None:
                    self.held_window = [cycle, None]
                if certain and self.held_window[1] is None:
                    self.held_window[1] = cycle

            # Check what is presented against the delivery pointer
            if not valid and active and entry is not None and entry.tainted is None:
                self.fail(cycle, f"{name} log entry {log.pointer} that arrived in cycle {entry.arrival} presented",
                          f"from cycle {entry.arrival + 1}", "valid low")
            if not valid or not active:
                continue
            if log.pointer >= len(log.entries):
                self.fail(cycle, f"{name} presented with nothing logged", "valid low", payload)
            elif entry is None:
                self.fail(cycle, f"{name} entry presented too early",
                          f"from cycle {log.entries[log.pointer].arrival + 1}", cycle)
            elif entry.tainted is not None:
                self.fail(cycle, f"{name} log entry {log.pointer} with an uncorrectable upset presented",
                          "valid low", payload)
            elif payload != entry.payload:
                self.fail(cycle, f"{name} presentation of log entry {log.pointer}", entry.payload, payload)
            elif s[ready_port]:
                entry.delivered = cycle
                entry.deliveries.append(cycle)
                self.deliveries[name].append((cycle, log.pointer, payload))
                log.pointer += 1

        # Log the arrivals from the SoC
        arrivals = (
            ("r", "i_m_axi_rvalid", "o_m_axi_rready", "i_m_axi_", R_FIELDS),
            ("b", "i_m_axi_bvalid", "o_m_axi_bready", "i_m_axi_", B_FIELDS),
            ("irq", "i_irq_valid", "o_irq_ready", "i_", ("irq_id",)),
        )
        for name, valid_port, ready_port, prefix, names in arrivals:
            log = self.logs[name]
            if s[ready_port] == 1:
                log.ready_seen = True
            elif log.ready_seen:
                log.occupancy_at_ready_low.append((cycle, log.occupancy()))
            if s[valid_port] and s[ready_port]:
                log.arrive(fields(s, prefix, names), cycle)
                log.peak_occupancy = max(log.peak_occupancy, log.occupancy())

        # Free entries whose delivery has left the window
        for log in self.logs.values():
            log.free(cycle)

    # TCM read port
    def _tcm(self, cycle, s, broadcast, stalled):
        request = bool(s["i_pri_tcm_req"])
        address = s["i_pri_tcm_addr"]
        if not stalled:
            if bool(s["o_tcm_req"]) != request:
                self.fail(cycle, "o_tcm_req against i_pri_tcm_req", int(request), s["o_tcm_req"])
            elif request and s["o_tcm_addr"] != address:
                self.fail(cycle, "o_tcm_addr against i_pri_tcm_addr", hex(address), hex(s["o_tcm_addr"]))
        self.tcm_requests[cycle] = (request and not stalled, address)

        # Decode the codeword of last cycle's request
        codeword = s["i_tcm_rdata"]
        previous_request = self.tcm_requests.get(cycle - 1, (False, 0))
        if previous_request[0]:
            kind, corrected = secded_kind(codeword)
            self.tcm_decode[cycle] = (kind, corrected, previous_request[1], codeword)

        # Predict the word presented to the primary, as a list of live or held sources
        forced = self.forced.get(("pri", cycle), {})
        seen = (s["o_pri_tcm_data"] ^ forced.get("o_pri_tcm_data", 0),
                int(s["o_pri_tcm_poison"]) ^ forced.get("o_pri_tcm_poison", 0))
        sources = None
        k = cycle - 1

        # A re-strobe moves the word of the first replayed cycle on by one cycle
        if k in self.restrobes:
            k -= 1
        if cycle in self.restrobes:
            pass
        elif k in self.broadcasts:
            source = k - self.broadcasts[k]
            if self.tcm_requests.get(source - 1, (False, 0))[0] and source in self.tcm_held:
                sources = [("held",) + option for option in self._history_options(source)]
        elif previous_request[0] and not stalled:
            sources = self._tcm_choices(cycle - 1, previous_request[1], codeword)
        if sources is not None:
            self._tcm_delivery(cycle, seen, sources)

        # Report the decode of the request two cycles back
        decoded = self.tcm_decode.get(cycle - 1)
        named = cycle - 2
        if decoded is not None and decoded[0] != "ok":
            kind, corrected, tcm_address, raw = decoded
            quiet = stalled or self.discarded(named) or self.tcm_hits.get(named)
            if kind == "check":
                # Counted with no report, and left open where no report could be made
                self.tcm_check_singles.append((cycle, not quiet))
            elif not quiet:
                # Two entries: a new error replaces the oldest live one
                n = self.window
                live = [e for e in self.tcm_entries if e.broadcast < 0 or e.broadcast + n > cycle]
                if len(live) >= 2:
                    oldest = min(live, key=lambda e: e.allocated)
                    self.tcm_entries = [e for e in self.tcm_entries if e is not oldest]
                if kind == "data":
                    entry = TcmEntry(tcm_address, corrected, False, cycle, code=secded_encode(corrected), copies=0)
                else:
                    entry = TcmEntry(tcm_address, raw & DATA_MASK, True, cycle, code=raw, copies=7)
                self.tcm_entries.append(entry)
                status = "single" if kind == "data" else "double"
                self.tcm_reports.append((cycle, named, status, tcm_address))
                self.expected_broadcasts[cycle + 1] = 3

        # Forget cycles beyond any rollback's reach
        old = cycle - 4 * self.window - 8
        for table in (self.tcm_requests, self.tcm_received, self.tcm_decode, self.tcm_hits, self.tcm_held):
            table.pop(old, None)

    def _history_options(self, source):
        """Codewords and poison copies that the history may hold for the word delivered in cycle source."""
        record = self.tcm_held[source]
        if record["kind"] == "held":
            options = [(record["code"], record["copies"])]
        else:
            # A decoded word is stored as the decoder gives it, and one of a discarded request as delivered
            raw = record["code"]
            decode = self.tcm_decode.get(source)
            options = []
            if decode is not None:
                kind, corrected = decode[0], decode[1]
                if kind in ("data", "check"):
                    options.append((secded_encode(corrected), 0))
                else:
                    options.append((raw, 7 if kind == "double" else 0))
            if decode is None or self.discarded(source - 1):
                options.append((raw, 0))
        code_mask = record["upset"] & ((1 << 72) - 1)
        copies_mask = record["upset"] >> 72
        return [(code ^ code_mask, copies ^ copies_mask) for code, copies in dict.fromkeys(options)]

    def _tcm_delivery(self, cycle, seen, sources):
        """Check the primary's word against its possible sources and note what the history keeps."""
        outcomes = []
        for source in sources:
            if source[0] == "live":
                outcomes.append(((source[1] & DATA_MASK, 0), "live"))
            else:
                outcomes.append(held_delivery(source[1], source[2]))
        matching = [index for index, (word, _) in enumerate(outcomes) if word == seen]
        if not matching:
            self.fail(cycle, f"o_pri_tcm_data/poison for the request of cycle {cycle - 1}",
                      " or ".join(f"({hex(d)}, {p})" for (d, p), _ in outcomes), f"({hex(seen[0])}, {seen[1]})")
            matching = [0]
        chosen = sources[matching[0]]
        certain = len(matching) == len(sources)
        self.tcm_received[cycle] = outcomes[matching[0]][0]
        if chosen[0] == "live":
            self.tcm_held[cycle] = {"kind": "live", "code": chosen[1], "upset": 0}
            return
        self.tcm_held[cycle] = {"kind": "held", "code": chosen[1], "copies": chosen[2], "upset": 0}

        # Count a corrected single, and find a codeword that went bad with its poison voted low
        statuses = {outcomes[index][1] for index in matching}
        if statuses == {"single"}:
            self.tcm_held_singles.append((cycle, certain and not seen[1]))
        elif "single" in statuses:
            self.tcm_held_singles.append((cycle, False))
        bad = [index for index in matching if outcomes[index][1] == "double" and not poison_vote(sources[index][2])]
        if bad:
            sure = certain and len(bad) == len(matching)
            self.held_findings.append((cycle, "tcm", None, sure))
            if self.held_window is None:
                self.held_window = [cycle, None]
            if sure and self.held_window[1] is None:
                self.held_window[1] = cycle

    def _tcm_choices(self, request_cycle, address, codeword):
        n = self.window
        hit = []
        maybe = []
        for entry in self.tcm_entries:
            if entry.address != address or entry.allocated >= request_cycle:
                continue
            if entry.broadcast < 0 or request_cycle < entry.broadcast + n:
                hit.append(entry)
            elif request_cycle == entry.broadcast + n:
                maybe.append(entry)
        self.tcm_entries = [e for e in self.tcm_entries
                            if e.broadcast < 0 or e.broadcast + n + 1 >= request_cycle]

        # A request that hits a live entry gets the entry's codeword and makes no report
        self.tcm_hits[request_cycle] = bool(hit)
        if hit:
            return [("held", hit[-1].code, hit[-1].copies)]
        if maybe:
            return [("held", maybe[-1].code, maybe[-1].copies), ("live", codeword)]
        return [("live", codeword)]

    # Upsets that a test deposits into the TCM checker's storage
    def upset_tcm_history(self, cycle, mask):
        """Mirror a flip of the history slot that holds the word delivered in cycle, [74:72] the poison copies."""
        self.tcm_held[cycle]["upset"] ^= mask

    def upset_tcm_entry(self, entry, code_mask=0, copies_mask=0):
        entry.code ^= code_mask
        entry.copies ^= copies_mask

    def held_single_count(self, first=0):
        """Lowest and highest COUNT[11] steps from TCM held words delivered from cycle first on."""
        counted = [certain for cycle, certain in self.tcm_held_singles if cycle >= first]
        return sum(counted), len(counted)

    def check_single_count(self, first=0):
        """Lowest and highest COUNT[2] steps from check-bit singles of live reads from cycle first on."""
        counted = [certain for cycle, certain in self.tcm_check_singles if cycle >= first]
        return sum(counted), len(counted)

    # End-of-test checks
    def finish(self, drained=True):
        cycle = self.last_cycle
        if drained and self.safe_start is None:
            for name, queue in self.queues.items():
                if queue.pending:
                    entry = queue.pending[0]
                    self.fail(cycle, f"egress {name} entry of cycle {entry.cycle} never left",
                              "accepted", "pending")
            for name, log in self.logs.items():
                if log.pointer < len(log.entries):
                    self.fail(cycle, f"{name} log entry {log.pointer} never delivered",
                              "delivered", f"{len(log.entries) - log.pointer} pending")
        for name, log in self.logs.items():
            peak = log.peak_occupancy
            for ready_cycle, occupancy in log.occupancy_at_ready_low:
                if occupancy < peak:
                    self.fail(ready_cycle, f"SoC-side {name} ready low before the log is full",
                              f"occupancy {peak}", f"occupancy {occupancy}")
                    break
