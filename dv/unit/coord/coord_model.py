"""Cycle model of the rollback coordinator, kept in absolute cycle numbers."""

from dataclasses import dataclass, field

CMP_AGE = 3
STORE_AGE = 1
CHK_STORE_AGE = STORE_AGE + 2
DIST_MAX = 15

# Escalation causes
ESC_NONE = 0
ESC_DISTANCE = 1
ESC_RETRY = 2
ESC_OVERFLOW = 3
ESC_RESET = 4
ESC_LINK = 5
ESC_DATA = 6
ESC_STORE = 7

# Decision source bits
SRC_CMP_STATE = 0
SRC_CMP_OUTPUT = 1
SRC_TCM = 2
SRC_STORE = 3
SRC_LINK = 4
SRC_OVERFLOW = 5


@dataclass
class Reports:
    state: bool = False
    output: bool = False
    tcm: bool = False
    tcm_age: int = 0
    links: list = field(default_factory=list)  # (valid, age) a port
    pri_store: bool = False
    pri_store_tag: bool = False
    chk_store: bool = False
    chk_store_tag: bool = False
    overflow: bool = False
    data_fault: bool = False
    store_fault: bool = False
    link_wait: bool = False
    restrobe: bool = False


class CoordModel:
    def __init__(self, window, link_ports):
        self.window = window
        self.link_ports = link_ports
        self.map_depth = window + 4
        self.reset()

    def reset(self):
        self.cycle = 0
        self.broadcasts = {}  # cycle -> C
        self.restores = {}  # cycle -> restore distance, of broadcasts and re-strobes
        self.restrobes = set()
        self.discarded = set()
        self.waits = set()  # cycles in which a link awaited a cut's answer
        self.retry_count = 0
        self.safe = False
        self.escalated_at = None
        self.safe_request = False
        self.escalate_pulse = False
        self.escalate_cause = ESC_NONE
        self.log = []

    # Outputs presented in the current cycle, given this cycle's re-strobe input
    def outputs(self, restrobe=False):
        r = self.cycle
        c = self.broadcasts.get(r)
        chk = c is not None and c >= 2
        held = r < 2 or (r - 1) in self.broadcasts or (r - 2) in self.broadcasts
        held = held or (r - 2) in self.restrobes
        return {
            "o_rollback_valid": int(c is not None),
            "o_rollback_distance": c or 0,
            "o_chk_rollback_valid": int(chk),
            "o_chk_rollback_distance": c - 2 if chk else 0,
            "o_pri_stall": int(self.safe or restrobe),
            "o_chk_stall": int(self.safe or held),
            "o_safe_state": int(self.safe),
            "o_safe_request": int(self.safe_request),
            "o_escalate_valid": int(self.escalate_pulse),
            "o_escalate_cause": self.escalate_cause,
            "o_retry_count": self.retry_count,
        }

    def _counted(self, first, last):
        """Cycles first .. last without a link wait, stopping at N + 1."""
        count = 0
        c = first
        while c <= last and count <= self.window:
            if c not in self.waits:
                count += 1
            c += 1
        return count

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
                if x < k <= r and k - c <= target:
                    return None
            return target, target in restores
        if self._discarded_now(x):
            return None
        return x, False

    def _store_target(self, x, tag, restrobe=False):
        """Cycle named by a covered-state report about cycle x, or None when dropped.

        A tag report about a discarded cycle moves to the channel's own cycle,
        x + 1, whose reads used the flipped tag as well. For a tag report a
        cycle before cycle 0 counts as discarded, while a read report about
        one is kept and escalates."""

        def gone(cycle):
            return self._discarded_now(cycle, restrobe) or (tag and cycle < 0)

        if not gone(x):
            return x
        if tag and not gone(x + 1):
            return x + 1
        return None

    def step(self, rep, retry_limit, safe_timeout, egress_idle):
        """Advance one cycle with the reports of this cycle."""
        r = self.cycle
        window = self.window
        active = not self.safe
        strobe = rep.restrobe
        if strobe:
            assert (r - 1) in self.broadcasts and r not in self.broadcasts, "re-strobe off its place"

        # Keep the reports about live work
        kept = []  # (source bit, target, is_link)
        orphan = False
        if active:
            if rep.state:
                res = self._target_of_state_report(strobe)
                if res is not None:
                    kept.append((SRC_CMP_STATE, res[0], False))
                    orphan = orphan or res[1]
            if rep.output and not self._discarded_now(r - CMP_AGE, strobe):
                kept.append((SRC_CMP_OUTPUT, r - CMP_AGE, False))
            if rep.tcm and not self._discarded_now(r - rep.tcm_age, strobe):
                kept.append((SRC_TCM, r - rep.tcm_age, False))
            for valid, tag, age in ((rep.pri_store, rep.pri_store_tag, STORE_AGE),
                                    (rep.chk_store, rep.chk_store_tag, CHK_STORE_AGE)):
                target = self._store_target(r - age, tag, strobe) if valid else None
                if target is not None:
                    kept.append((SRC_STORE, target, False))
            for valid, age in rep.links:
                if valid and not self._discarded_now(r - age, strobe):
                    kept.append((SRC_LINK, r - age, True))

        distance = 0
        cause = ESC_NONE
        if kept:
            oldest = min(t for _, t, _ in kept)
            distance = min(r + 1 - oldest, DIST_MAX)
            if any(t < 0 for _, t, _ in kept):
                cause = ESC_RESET
            elif orphan or any(r + 1 - t > window for _, t, link in kept if not link):
                cause = ESC_DISTANCE
            elif any(r + 1 - t > window for _, t, link in kept if link):
                cause = ESC_LINK
        if active and rep.store_fault:
            cause = ESC_STORE
        if active and rep.data_fault:
            cause = ESC_DATA
        if active and rep.overflow:
            cause = ESC_OVERFLOW

        last = max(self.broadcasts) if self.broadcasts else None
        window_open = last is not None and self._counted(last, r - 1) < window + 1
        retry = window_open
        if kept and cause == ESC_NONE and retry and self.retry_count + 1 > retry_limit:
            cause = ESC_RETRY

        rollback = bool(kept) and cause == ESC_NONE
        escalate = active and cause != ESC_NONE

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
        if rollback:
            self.broadcasts[r + 1] = r + 1 - oldest
            self.restores[r + 1] = r + 1 - oldest
            self.retry_count = self.retry_count + 1 if retry else 0
            self.log.append(("rollback", r + 1, r + 1 - oldest))
        elif not window_open:
            self.retry_count = 0
        if rep.link_wait:
            self.waits.add(r)

        self.escalate_pulse = escalate
        if escalate:
            self.safe = True
            self.escalated_at = r
            self.escalate_cause = cause
            self.log.append(("escalate", r + 1, cause))

        self.cycle = r + 1
