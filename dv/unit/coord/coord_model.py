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

# Signature detectors, suspect channels and the structures that take a repair
SIG_CMP = 1
SIG_PRI_STORE = 2
SIG_CHK_STORE = 3
SIG_TCM = 4
SIG_LINK = 5
SUSPECT_NONE = 0
SUSPECT_PRI = 1
SUSPECT_CHK = 2
SUSPECT_UNKNOWN = 3
REPAIRED_STRUCTURES = (0, 2, 4, 6, 7)


def signature(source, location):
    return (source << 21) | location


def store_signature(checker, structure, word):
    return signature(SIG_CHK_STORE if checker else SIG_PRI_STORE, (structure << 8) | word)


def suspect_of(sig):
    return {SIG_PRI_STORE: SUSPECT_PRI, SIG_CHK_STORE: SUSPECT_CHK,
            SIG_CMP: SUSPECT_UNKNOWN}.get(sig >> 21, SUSPECT_NONE)


def takes_repair(sig):
    return (sig >> 21) in (SIG_PRI_STORE, SIG_CHK_STORE) and ((sig >> 8) & 0xF) in REPAIRED_STRUCTURES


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
    check_restrobe: bool = False
    lead_restore: bool = False
    check_restore: bool = False
    cmp_groups: int = 0
    tcm_addr: int = 0
    lead_sig: int = 0
    check_sig: int = 0
    lead_double: bool = False
    check_double: bool = False
    lead_repair: bool = False
    check_repair: bool = False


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
        self.check_restores = {}  # the same for the check role, which a C below 3 does not restore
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
        self.candidates = {}  # classifier slot -> signature of the retry run
        self.repaired = {"lead": False, "check": False}
        self.record = (0, SUSPECT_NONE, 0)
        self.record_cause = ESC_NONE
        self.record_next = None  # classified in the cycle after the decision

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
            "o_record_cause": self.record_cause,
            "o_escalate_signature": self.record[0],
            "o_escalate_suspect": self.record[1],
            "o_escalate_permanent": self.record[2],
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

    def _restore_target(self, channel):
        """Cycle named by a restore-check report of one channel, or None when dropped.

        The check result is registered, so the report follows a restore of
        its own channel two cycles back, a broadcast or a re-strobe, and names
        that restore's target. A re-strobe restores the snapshot of its
        broadcast, one cycle later. A later broadcast that reaches the target
        drops the report."""
        r = self.cycle
        restores = self.restores if channel == "lead" else self.check_restores
        k = r - 2
        assert k in restores, f"{channel} restore-check report in {r} without a restore in {k}"
        target = k - restores[k]
        for b, c in self.broadcasts.items():
            if k < b <= r and b - c <= target:
                return None
        return target

    @staticmethod
    def _slot_signature(rep, slot):
        if slot == "lead":
            return rep.lead_sig
        if slot == "check":
            return rep.check_sig
        if slot == "cmp":
            return signature(SIG_CMP, rep.cmp_groups)
        if slot == "tcm":
            return signature(SIG_TCM, rep.tcm_addr)
        return signature(SIG_LINK, slot[1])

    def _order(self):
        return ["lead", "check", "cmp", "tcm"] + [("link", p) for p in range(self.link_ports)]

    def step(self, rep, retry_limit, safe_timeout, egress_idle):
        """Advance one cycle with the reports of this cycle."""
        r = self.cycle
        window = self.window
        active = not self.safe
        strobe = rep.restrobe
        if strobe:
            assert (r - 1) in self.broadcasts and r not in self.broadcasts, "re-strobe off its place"
        if rep.check_restrobe:
            assert self.broadcasts.get(r - 1, 0) >= 3 and self.broadcasts.get(r, 0) < 2, \
                "check-role re-strobe off its place"

        # Keep the reports about live work
        kept = []  # (source bit, target, is_link, classifier slot)
        orphan = False
        if active:
            if rep.state:
                res = self._target_of_state_report(strobe)
                if res is not None:
                    kept.append((SRC_CMP_STATE, res[0], False, "cmp"))
                    orphan = orphan or res[1]
            if rep.output and not self._discarded_now(r - CMP_AGE, strobe):
                kept.append((SRC_CMP_OUTPUT, r - CMP_AGE, False, "cmp"))
            if rep.tcm and not self._discarded_now(r - rep.tcm_age, strobe):
                kept.append((SRC_TCM, r - rep.tcm_age, False, "tcm"))
            for valid, tag, age, slot in ((rep.pri_store, rep.pri_store_tag, STORE_AGE, "lead"),
                                          (rep.chk_store, rep.chk_store_tag, CHK_STORE_AGE,
                                           "check")):
                target = self._store_target(r - age, tag, strobe) if valid else None
                if target is not None:
                    kept.append((SRC_STORE, target, False, slot))
            for valid, slot in ((rep.lead_restore, "lead"), (rep.check_restore, "check")):
                target = self._restore_target(slot) if valid else None
                if target is not None:
                    kept.append((SRC_STORE, target, False, slot))
            for port, (valid, age) in enumerate(rep.links):
                if valid and not self._discarded_now(r - age, strobe):
                    kept.append((SRC_LINK, r - age, True, ("link", port)))

        distance = 0
        cause = ESC_NONE
        if kept:
            oldest = min(t for _, t, _, _ in kept)
            distance = min(r + 1 - oldest, DIST_MAX)
            if any(t < 0 for _, t, _, _ in kept):
                cause = ESC_RESET
            elif orphan or any(r + 1 - t > window for _, t, link, _ in kept if not link):
                cause = ESC_DISTANCE
            elif any(r + 1 - t > window for _, t, link, _ in kept if link):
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

        # Classify: match the run's candidates against this report cycle
        self.repaired["lead"] |= rep.lead_repair
        self.repaired["check"] |= rep.check_repair
        slots = {slot: self._slot_signature(rep, slot) for _, _, _, slot in kept}
        survivors = {
            slot: sig for slot, sig in self.candidates.items()
            if slots.get(slot) == sig and (not takes_repair(sig) or self.repaired[slot])
        }
        if rollback:
            self.candidates = survivors if retry else slots
            self.repaired = {"lead": False, "check": False}
        if escalate:
            permanent = cause == ESC_RETRY and bool(survivors)
            reported = dict(slots)
            if rep.lead_double:
                reported["lead"] = rep.lead_sig
            if rep.check_double:
                reported["check"] = rep.check_sig
            pool = survivors if permanent else reported
            first = next((pool[s] for s in self._order() if s in pool), 0)
            record = (cause, (first, suspect_of(first), int(permanent)))
        else:
            record = None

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
        if rep.check_restrobe:
            self.check_restores[r] = self.broadcasts[r - 1] + 1
        if rollback:
            self.broadcasts[r + 1] = r + 1 - oldest
            self.restores[r + 1] = r + 1 - oldest
            if r + 1 - oldest >= 3:
                self.check_restores[r + 1] = r + 1 - oldest
            self.retry_count = self.retry_count + 1 if retry else 0
            self.log.append(("rollback", r + 1, r + 1 - oldest))
        elif not window_open:
            self.retry_count = 0
        if rep.link_wait:
            self.waits.add(r)

        # Show the record from the second cycle of the safe state
        if self.record_next is not None:
            self.record_cause, self.record = self.record_next
        self.record_next = record

        self.escalate_pulse = escalate
        if escalate:
            self.safe = True
            self.escalated_at = r
            self.escalate_cause = cause
            self.log.append(("escalate", r + 1, cause))

        self.cycle = r + 1
