"""Cycle model of the rollback coordinator, kept in absolute cycle numbers."""

CMP_AGE = 3
STORE_AGE = 1
CHK_STORE_AGE = STORE_AGE + 2
TAP1_AGE = 2
TAP2_AGE = 3
DIST_MAX = 15
RETRY_MAX = 15
CHANNELS_MAX = 3
SKEW_FENCED = 3

# Escalation causes
ESC_NONE = 0
ESC_DISTANCE = 1
ESC_RETRY = 2
ESC_OVERFLOW = 3
ESC_RESET = 4
ESC_LINK = 5
ESC_DATA = 6
ESC_STORE = 7

# Structures that a double names
STORE_RF_WORD = 0
STORE_RF_TAG = 1
STORE_CSR_WORD = 2
STORE_CSR_TAG = 3
STORE_SCRUB = 4
STORE_SNAPSHOT = 5
STRUCTURE_RESTORE = 8

# Signature detectors, suspect channels and the structures that take a repair
SIG_CMP = 1
SIG_PRI_STORE = 2
SIG_CHK_STORE = 3
SIG_TCM = 4
SIG_LINK = 5
SIG_THIRD_STORE = 6
SIG_PARITY = 7
CHANNEL_SOURCES = (SIG_PRI_STORE, SIG_CHK_STORE, SIG_THIRD_STORE)
SUSPECT_NONE = 0
SUSPECT_PRI = 1
SUSPECT_CHK = 2
SUSPECT_THIRD = 3
SUSPECT_UNKNOWN = 7
REPAIRED_STRUCTURES = (0, 2, 4, 6, 7)

# Parity check points
POINT_TAP1 = 0
POINT_TAP2 = 1
POINT_LEAD = 2


def signature(source, location):
    return (source << 21) | location


def store_signature(channel, structure, word):
    """Covered-state signature of a physical channel (False and True name 0 and 1)."""
    return signature(CHANNEL_SOURCES[int(channel)], (structure << 8) | word)


def cmp_signature(groups, odd=0):
    return signature(SIG_CMP, (odd << 8) | groups)


def parity_signature(point, groups=0):
    return signature(SIG_PARITY, (point << 8) | groups)


def suspect_of(sig):
    source = sig >> 21
    if source in CHANNEL_SOURCES:
        return CHANNEL_SOURCES.index(source) + 1
    if source == SIG_CMP:
        odd = (sig >> 8) & 3
        return odd if odd else SUSPECT_UNKNOWN
    return SUSPECT_NONE


def takes_repair(sig):
    return (sig >> 21) in CHANNEL_SOURCES and ((sig >> 8) & 0xF) in REPAIRED_STRUCTURES


# Per-channel report fields with their idle values
CHANNEL_DEFAULTS = {
    "store": False,
    "tag": False,
    "double": False,
    "where": STORE_RF_WORD,
    "sig": 0,
    "repair": False,
    "restore": False,
    "restrobe": False,
    "overflow": False,
}

# Names of the lockstep tests, for the primary (0) and the checker (1)
ALIASES = {
    "pri_store": ("store", 0),
    "pri_store_tag": ("tag", 0),
    "chk_store": ("store", 1),
    "chk_store_tag": ("tag", 1),
    "lead_sig": ("sig", 0),
    "check_sig": ("sig", 1),
    "lead_double": ("double", 0),
    "check_double": ("double", 1),
    "lead_repair": ("repair", 0),
    "check_repair": ("repair", 1),
    "lead_restore": ("restore", 0),
    "check_restore": ("restore", 1),
    "check_restrobe": ("restrobe", 1),
    "overflow": ("overflow", 0),
}

SCALARS = {
    "state": False,
    "output": False,
    "tcm": False,
    "tcm_age": 0,
    "links": None,
    "data_fault": False,
    "store_fault": False,
    "link_wait": False,
    "restrobe": False,  # the lead's re-strobe, its channel's own re-strobe included
    "void": False,  # the lead's re-strobe input without a re-strobe of its channel
    "cmp_groups": 0,
    "tcm_addr": 0,
    "odd": 0,  # odd channel of the comparator reports of the cycle before
    "tap1": False,
    "tap2": False,
    "parity_state": None,  # lead, mid and check operands
    "parity_output": None,  # output groups a mask, bit 0 unused
}


class Reports:
    """Inputs of one cycle. Channel fields are lists by physical channel (ch_store,
    ch_sig, ...), and the lockstep names stand for channels 0 and 1."""

    def __init__(self, **kwargs):
        for name, value in SCALARS.items():
            object.__setattr__(self, name, value)
        object.__setattr__(self, "links", [])
        object.__setattr__(self, "parity_state", [False] * 3)
        object.__setattr__(self, "parity_output", [0] * 3)
        for name, value in CHANNEL_DEFAULTS.items():
            object.__setattr__(self, "ch_" + name, [value] * CHANNELS_MAX)
        for name, value in kwargs.items():
            if name.startswith("ch_") and name[3:] in CHANNEL_DEFAULTS:
                value = list(value) + [CHANNEL_DEFAULTS[name[3:]]] * (CHANNELS_MAX - len(value))
            elif name not in SCALARS and name not in ALIASES:
                raise TypeError(f"unknown report field {name}")
            setattr(self, name, value)

    def __setattr__(self, name, value):
        if name in ALIASES:
            field, channel = ALIASES[name]
            getattr(self, "ch_" + field)[channel] = value
        else:
            object.__setattr__(self, name, value)

    def __getattr__(self, name):
        if name in ALIASES:
            field, channel = ALIASES[name]
            return self.__dict__["ch_" + field][channel]
        raise AttributeError(name)

    def normalize(self, lead):
        """Give a stored-state fault a double in the lead, and the lead's re-strobe
        to its channel."""
        if self.store_fault and not any(self.ch_double):
            self.ch_double[lead] = True
        self.store_fault = any(self.ch_double)
        if self.restrobe and not self.void and lead is not None:
            self.ch_restrobe[lead] = True
        return self


class CoordModel:
    def __init__(self, window, link_ports, channels=2):
        self.window = window
        self.link_ports = link_ports
        self.channels = channels
        self.map_depth = window + 4
        self.reset()

    def reset(self, skew=None):
        self.cycle = 0
        self.reset_skew = tuple(skew) if skew is not None else (0, 2, 3)[: self.channels]
        self.skews = {}  # cycle -> skew of each channel
        self.broadcasts = {}  # cycle -> C
        self.restores = {}  # lead restores: cycle -> distance, of broadcasts, re-strobes and voids
        self.targets = [{} for _ in range(self.channels)]  # restore strobe cycle -> target
        self.restrobes = set()
        self.discarded = set()
        self.waits = set()  # cycles in which a link awaited a cut's answer
        self.last_broadcast = None  # start of the retry window, cleared by a fence
        self.retry_count = 0
        self.safe = False
        self.escalated_at = None
        self.safe_request = False
        self.escalate_pulse = False
        self.escalate_cause = ESC_NONE
        self.log = []
        self.candidates = {}  # detector -> signature of the retry run
        self.repaired = [False] * self.channels
        self.record = (0, SUSPECT_NONE, 0)
        self.record_cause = ESC_NONE
        self.pending = None  # report cycle that the classifier takes in the next cycle
        self.deferred = None  # cause of a deferral decided in the cycle before
        self.deferred_record = None
        self.degrade_valid = False
        self.degrade = (0, ESC_NONE, 0)  # channel code, cause, signature
        self.degraded = False
        self.fences = []

    @property
    def check_restores(self):
        """Restore strobes of the checker, for the lockstep tests."""
        return self.targets[1]

    # Registered outputs of the current cycle
    def outputs(self):
        r = self.cycle
        c = self.broadcasts.get(r)
        return {
            "o_rollback_valid": int(c is not None),
            "o_rollback_distance": c or 0,
            "o_safe_state": int(self.safe),
            "o_safe_request": int(self.safe_request),
            "o_escalate_valid": int(self.escalate_pulse),
            "o_escalate_cause": self.escalate_cause,
            "o_retry_count": self.retry_count,
            "o_record_cause": self.record_cause,
            "o_escalate_signature": self.record[0],
            "o_escalate_suspect": self.record[1],
            "o_escalate_permanent": self.record[2],
            "o_degrade_valid": int(self.degrade_valid),
            "o_degrade_channel": self.degrade[0],
            "o_degrade_cause": self.degrade[1],
            "o_degrade_signature": self.degrade[2],
            "o_degraded": int(self.degraded),
        }

    # Outputs that follow the inputs of the same cycle
    COMBINATIONAL = ("o_lead_stall", "o_fence_valid", "o_fence_channel")

    def _counted(self, first, last):
        """Cycles first .. last without a link wait, stopping at N + 1."""
        count = 0
        c = first
        while c <= last and count <= self.window:
            if c not in self.waits:
                count += 1
            c += 1
        return count

    def _skew(self, cycle):
        return self.skews.get(cycle, self.reset_skew)

    def _discarded_now(self, x, restrobe=False):
        """Discarded as far as the map reaches, current broadcast and re-strobe included."""
        r = self.cycle
        if r - x > self.map_depth:
            return False
        if x in self.discarded or (restrobe and x == r):
            return True
        c = self.broadcasts.get(r)
        return c is not None and r - c <= x <= r

    def _target_of_state_report(self, restrobe=False):
        """Return (target, orphan) or None when the report is dropped."""
        r = self.cycle
        x = r - CMP_AGE
        restores = dict(self.restores)
        if restrobe:
            restores[r] = self.broadcasts[r - 1] + 1
        if x in restores:
            # A re-strobe restores the snapshot of its broadcast, one cycle later
            target = x - restores[x] - 1
            for k, c in restores.items():
                if x < k <= r and k - c <= target + 1:
                    return None
            return target, target in restores
        if self._discarded_now(x):
            return None
        return x, False

    def _store_target(self, named, own, tag, restrobe=False):
        """Cycle named by a covered-state report, or None when dropped.

        A tag report about a discarded cycle moves to the channel's own cycle,
        whose reads used the flipped tag as well. For a tag report a cycle
        before cycle 0 counts as discarded, while a read report about one is
        kept and escalates."""

        def gone(cycle):
            return self._discarded_now(cycle, restrobe) or (tag and cycle < 0)

        if not gone(named):
            return named
        if tag and not gone(own):
            return own
        return None

    def _undone_later(self, restore, target):
        """A broadcast after the restore and up to this cycle discarded the target."""
        return any(restore < b <= self.cycle and b - c <= target for b, c in self.broadcasts.items())

    def _restore_target(self, channel):
        """Cycle named by a restore-check report of one channel, or None when dropped.

        The check result is registered, so the report follows a restore of
        its own channel two cycles back, a broadcast or a re-strobe, and names
        that restore's target."""
        k = self.cycle - 2
        assert k in self.targets[channel], \
            f"channel {channel} restore-check report in {self.cycle} without a restore in {k}"
        target = self.targets[channel][k]
        return None if self._undone_later(k, target) else target

    def _snapshot_target(self, channel):
        """Cycle named by a double in the snapshot restored in the cycle before."""
        k = self.cycle - 1
        assert k in self.broadcasts and k in self.targets[channel], \
            f"channel {channel} snapshot double in {self.cycle} without a restore in {k}"
        target = self.targets[channel][k]
        return None if self._undone_later(k, target) else target

    def _order(self):
        return list(range(self.channels)) + ["parity", "cmp", "tcm"] + \
            [("link", p) for p in range(self.link_ports)]

    def _parity_signature(self, rep):
        if rep.tap1:
            return parity_signature(POINT_TAP1)
        if rep.tap2:
            return parity_signature(POINT_TAP2)
        for operand in range(3):
            groups = (rep.parity_output[operand] & 0xFE) | int(rep.parity_state[operand])
            if groups:
                return parity_signature(POINT_LEAD + operand, groups)
        return parity_signature(0)

    def _classify(self, pending, odd):
        """Work on the report cycle of the cycle before, with the odd channel of now."""
        rep = pending["rep"]
        sigs = {c: rep.ch_sig[c] for c in range(self.channels)}
        for c in pending["restore_doubles"]:
            if not rep.ch_double[c]:
                sigs[c] = store_signature(c, STRUCTURE_RESTORE, 0)
        sigs["parity"] = self._parity_signature(rep)
        sigs["cmp"] = cmp_signature(rep.cmp_groups, odd)
        sigs["tcm"] = signature(SIG_TCM, rep.tcm_addr)
        for p in range(self.link_ports):
            sigs[("link", p)] = signature(SIG_LINK, p)
        slots = {d: sigs[d] for d in pending["detectors"]}

        for c in range(self.channels):
            self.repaired[c] |= bool(rep.ch_repair[c])
        survivors = {
            d: sig for d, sig in self.candidates.items()
            if slots.get(d) == sig and (not takes_repair(sig) or self.repaired[d])
        }
        cause = pending["cause"]
        permanent = cause == ESC_RETRY and bool(survivors)
        reported = dict(slots)
        for c in pending["doubles"]:
            reported[c] = sigs[c]
        pool = survivors if permanent else reported
        first = next((pool[d] for d in self._order() if d in pool), 0)
        record = (first, suspect_of(first), int(permanent))

        verdict = None
        if pending["defer"]:
            if cause == ESC_RETRY:
                named = {d for d in survivors if isinstance(d, int)}
                if "cmp" in survivors and (survivors["cmp"] >> 8) & 3:
                    named.add(((survivors["cmp"] >> 8) & 3) - 1)
                if "parity" not in survivors and len(named) == 1:
                    verdict = (named.pop() + 1, first)
            elif cause == ESC_STORE:
                doubles = sorted(pending["doubles"])
                if len(doubles) == 1:
                    verdict = (doubles[0] + 1, sigs[doubles[0]])
        return slots, survivors, record, verdict

    def step(self, rep, retry_limit, safe_timeout, egress_idle, skew=None, voting=False,
             degrade_enable=True):
        """Advance one cycle with the reports of this cycle, and return the outputs
        that follow this cycle's inputs."""
        r = self.cycle
        window = self.window
        active = not self.safe
        skew_now = tuple(skew) if skew is not None else self.reset_skew
        skew_prev = self._skew(r - 1)
        self.skews[r] = skew_now
        strobe = rep.restrobe
        if strobe:
            assert (r - 1) in self.broadcasts and r not in self.broadcasts, "re-strobe off its place"
        for c in range(self.channels):
            if rep.ch_restrobe[c]:
                assert (r - 1) in self.broadcasts and r not in self.broadcasts, \
                    f"channel {c} re-strobe off its place"
            if skew_now[c] == SKEW_FENCED:
                assert not (rep.ch_store[c] or rep.ch_double[c] or rep.ch_restore[c]
                            or rep.ch_restrobe[c] or rep.ch_overflow[c]), f"report of fenced channel {c}"
        doubles_report = self.channels == CHANNELS_MAX and voting and degrade_enable
        in_k = self.deferred is not None
        degrade_on = doubles_report and not in_k

        # Classify the report cycle before, and give the verdict on a deferral
        classified = None
        if self.pending is not None:
            classified = self._classify(self.pending, rep.odd)
        verdict = classified[3] if classified is not None and in_k else None

        # Keep the reports about live work
        kept = []  # (target, is_link, detector)
        orphan = False
        restore_doubles = set()
        if active:
            state = self._target_of_state_report(strobe) \
                if rep.state or any(rep.parity_state) else None
            if state is not None:
                if rep.state:
                    kept.append((state[0], False, "cmp"))
                if any(rep.parity_state):
                    kept.append((state[0], False, "parity"))
                orphan = state[1]
            if not self._discarded_now(r - CMP_AGE, strobe):
                if rep.output:
                    kept.append((r - CMP_AGE, False, "cmp"))
                if any(m & 0xFE for m in rep.parity_output):
                    kept.append((r - CMP_AGE, False, "parity"))
            for valid, age in ((rep.tap1, TAP1_AGE), (rep.tap2, TAP2_AGE)):
                if valid and not self._discarded_now(r - age, strobe):
                    kept.append((r - age, False, "parity"))
            if rep.tcm and not self._discarded_now(r - rep.tcm_age, strobe):
                kept.append((r - rep.tcm_age, False, "tcm"))
            # A restore check of one channel alone counts as a double of it, and
            # no double is a report in the cycle after a deferral
            restore_targets = {}
            for c in range(self.channels):
                if rep.ch_restore[c]:
                    target = self._restore_target(c)
                    if target is not None:
                        restore_targets[c] = target
            if doubles_report and len(restore_targets) == 1:
                restore_doubles = set(restore_targets)
            for c in range(self.channels):
                double = degrade_on and rep.ch_double[c]
                where = rep.ch_where[c]
                tag_double = double and where in (STORE_RF_TAG, STORE_CSR_TAG)
                snapshot_double = double and where == STORE_SNAPSHOT
                other_double = double and not tag_double and not snapshot_double
                tagged = bool(rep.ch_tag[c]) or tag_double
                if rep.ch_store[c] or tag_double or other_double:
                    target = self._store_target(r - 1 - skew_prev[c], r - skew_now[c], tagged, strobe)
                    if target is not None:
                        kept.append((target, False, c))
                if c in restore_targets and not (in_k and c in restore_doubles):
                    kept.append((restore_targets[c], False, c))
                if snapshot_double:
                    target = self._snapshot_target(c)
                    if target is not None:
                        kept.append((target, False, c))
            for port, (valid, age) in enumerate(rep.links):
                if valid and not self._discarded_now(r - age, strobe):
                    kept.append((r - age, True, ("link", port)))

        # Find every cause of escalation
        oldest = min((t for t, _, _ in kept), default=None)
        before_reset = bool(kept) and oldest < 0
        too_far = orphan or any(r + 1 - t > window for t, link, _ in kept if not link)
        link_too_far = any(r + 1 - t > window for t, link, _ in kept if link)
        overflow = active and any(rep.ch_overflow[: self.channels])
        data = active and rep.data_fault
        # A double of the channel that the verdict fences is dropped with the fence
        doubles = {c for c in range(self.channels) if rep.ch_double[c]} | restore_doubles
        fenced = {verdict[0] - 1} if verdict is not None else set()
        store_any = active and bool(doubles)
        store_fault = active and bool(doubles - fenced)
        window_open = self.last_broadcast is not None and \
            self._counted(self.last_broadcast, r - 1) < window + 1
        retry_exhausted = bool(kept) and window_open and self.retry_count + 1 > retry_limit \
            and not in_k
        hard = overflow or data or (bool(kept) and (before_reset or too_far or link_too_far))
        soft = store_fault or retry_exhausted

        causes = [(overflow, ESC_OVERFLOW), (data, ESC_DATA), (store_any, ESC_STORE),
                  (before_reset, ESC_RESET), (too_far, ESC_DISTANCE),
                  (link_too_far, ESC_LINK), (retry_exhausted, ESC_RETRY)]
        cause = next((code for flag, code in causes if flag), ESC_NONE)

        # Defer a retry-limit or stored-state escalation in voting mode
        defer = active and degrade_on and bool(kept) and soft and not hard
        fence = active and in_k and verdict is not None and not hard and not store_fault
        deferred_fail = active and in_k and verdict is None
        if cause == ESC_NONE and deferred_fail:
            cause = self.deferred
        escalate = active and (hard or (soft and not defer) or deferred_fail)
        rollback = bool(kept) and not escalate
        retry = window_open and not fence

        # Safe-state request, from the state of this cycle
        if self.safe and (egress_idle or r - self.escalated_at >= safe_timeout):
            self.safe_request = True

        # Register the decision
        if self.broadcasts.get(r) is not None:
            c = self.broadcasts[r]
            self.discarded.update(range(r - c, r + 1))
        if strobe:
            self.restrobes.add(r)
            self.discarded.add(r)
            self.restores[r] = self.broadcasts[r - 1] + 1
        for c in range(self.channels):
            if rep.ch_restrobe[c]:
                self.targets[c][r] = (r - 1) - self.broadcasts[r - 1]
        if rollback:
            distance = r + 1 - oldest
            self.broadcasts[r + 1] = distance
            self.restores[r + 1] = distance
            for c in range(self.channels):
                if distance > self._skew(oldest)[c]:
                    self.targets[c][r + 1] = oldest
            self.retry_count = min(self.retry_count + 1, RETRY_MAX) if retry else 0
            self.last_broadcast = r + 1
            self.log.append(("rollback", r + 1, distance))
        elif fence or not window_open:
            self.retry_count = 0
        if fence and not rollback:
            self.last_broadcast = None
        if rep.link_wait:
            self.waits.add(r)

        # Update the run and the records from the classified cycle
        record_next = None
        if classified is not None:
            slots, survivors, record, _ = classified
            pending = self.pending
            if fence:
                self.candidates = {}
                self.repaired = [False] * self.channels
            elif pending["broadcast"]:
                self.candidates = survivors if pending["retry"] else slots
                self.repaired = [False] * self.channels
            if pending["defer"]:
                self.deferred_record = record
            if pending["escalate"]:
                if pending["deferred_escalate"]:
                    record_next = (pending["cause"], self.deferred_record)
                else:
                    record_next = (pending["cause"], record)
        self.degrade_valid = fence
        if fence:
            self.degrade = (verdict[0], self.deferred, verdict[1])
            self.degraded = True
            self.fences.append((r, verdict[0]))
            self.log.append(("fence", r + 1, verdict[0]))
        if record_next is not None:
            self.record_cause, self.record = record_next
        self.pending = {
            "rep": rep,
            "detectors": {d for _, _, d in kept},
            "broadcast": rollback,
            "retry": retry,
            "escalate": escalate,
            "cause": cause,
            "defer": defer,
            "deferred_escalate": deferred_fail and not hard and not store_fault,
            "doubles": doubles,
            "restore_doubles": restore_doubles,
        }
        self.deferred = cause if defer else None

        self.escalate_pulse = escalate
        if escalate:
            self.safe = True
            self.escalated_at = r
            self.escalate_cause = cause
            self.log.append(("escalate", r + 1, cause))

        self.cycle = r + 1
        return {
            "o_lead_stall": int(not active or strobe),
            "o_fence_valid": int(fence),
            "o_fence_channel": verdict[0] if fence else 0,
        }
