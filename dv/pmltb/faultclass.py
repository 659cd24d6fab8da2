# Restore check, report signatures and permanent faults

from dataclasses import dataclass, field

from pmltb.refmodel_boundary import DATA_MASK, secded_check

SLICE_W = 64

# Detector codes in signature bits [23:21]
COMPARATOR, PRI_COVERED, CHK_COVERED, TCM, LINK, THIRD_COVERED, PARITY = 1, 2, 3, 4, 5, 6, 7
COVERED = {"pri": PRI_COVERED, "chk": CHK_COVERED, "third": THIRD_COVERED}
COVERED_CHANNEL = {code: channel for channel, code in COVERED.items()}

# Covered-state structure codes in signature bits [11:8]
STRUCTURES = {"rf": 0, "ring_tag": 1, "csr": 2, "sparse_tag": 3, "scrub": 4, "snapshot": 5, "ring": 6,
              "sparse": 7, "restore": 8}
REPAIRED = {0, 2, 4, 6, 7}

# STATUS cause codes, and the order in which concurrent causes are given
CAUSES = {"distance": 1, "retry": 2, "overflow": 3, "target": 4, "link": 5, "held": 6, "stored": 7}
CAUSE_ORDER = (3, 6, 7, 4, 1, 5, 2)

# Suspect channel codes, as channel codes with 7 for unknown
SUSPECT_NONE, SUSPECT_PRI, SUSPECT_CHK, SUSPECT_THIRD, SUSPECT_UNKNOWN = 0, 1, 2, 3, 7
SUSPECT = {"pri": SUSPECT_PRI, "chk": SUSPECT_CHK, "third": SUSPECT_THIRD}

# STATUS bits that the roles and the record set: [2] a degradation, [22:11] roles, [25:23] suspect, [26] permanent
STATUS_DEGRADED = 1 << 2
STATUS_ROLES = 0xFFF << 11
STATUS_RECORD = (7 << 23) | (1 << 26)
STATUS_MASK = STATUS_DEGRADED | STATUS_ROLES | STATUS_RECORD

# Slots in the order that picks the record's signature
SLOT_ORDER = ("pri", "chk", "third", "parity", "comparator", "tcm", "link0", "link1")

# Delay-stage parity check points of signature bits [10:8]
CHECK_POINTS = {"tap1": 0, "tap2": 1, "lead": 2, "mid": 3, "check": 4}


def comparator_signature(groups, odd=0):
    return (COMPARATOR << 21) | ((odd & 3) << 8) | (groups & 0xFF)


def parity_signature(point, groups=0):
    return (PARITY << 21) | (CHECK_POINTS.get(point, point) << 8) | (groups & 0xFF)


def covered_signature(channel, structure, word):
    return (COVERED[channel] << 21) | (STRUCTURES[structure] << 8) | (word & 0x7F)


def tcm_signature(address):
    return (TCM << 21) | (address & 0xFFFF)


def link_signature(port):
    return (LINK << 21) | (port & 1)


def detector_of(signature):
    return (signature >> 21) & 7


def structure_of(signature):
    return (signature >> 8) & 0xF


def odd_of(signature):
    """Odd channel code of a comparator signature."""
    return (signature >> 8) & 3 if detector_of(signature) == COMPARATOR else 0


def suspect_of(signature):
    detector = detector_of(signature)
    if detector in COVERED_CHANNEL:
        return SUSPECT[COVERED_CHANNEL[detector]]
    if detector == COMPARATOR:
        return odd_of(signature) or SUSPECT_UNKNOWN
    return SUSPECT_NONE


def first_cause(codes):
    for code in CAUSE_ORDER:
        if code in codes:
            return code
    return 0


def slice_checks(state, width):
    """Check bits of every 64-bit slice of a state list."""
    return tuple(secded_check((state >> (SLICE_W * index)) & DATA_MASK) for index in range(width // SLICE_W))


def describe(signature):
    if signature == 0:
        return "none"
    detector = detector_of(signature)
    if detector == COMPARATOR:
        odd = odd_of(signature)
        return f"comparator groups {signature & 0xFF:08b}" + (f", odd channel {odd}" if odd else "")
    if detector in COVERED_CHANNEL:
        names = {code: name for name, code in STRUCTURES.items()}
        channel = {"pri": "primary", "chk": "checker", "third": "third"}[COVERED_CHANNEL[detector]]
        return f"{channel} {names.get(structure_of(signature), '?')} word {signature & 0x7F}"
    if detector == PARITY:
        points = {code: name for name, code in CHECK_POINTS.items()}
        return f"parity at {points.get((signature >> 8) & 7, '?')}, groups {signature & 0xFF:08b}"
    if detector == TCM:
        return f"TCM word 0x{signature & 0xFFFF:04x}"
    if detector == LINK:
        return f"link port {signature & 1}"
    return f"0x{signature:06x}"


@dataclass
class Record:
    """The escalation record as the outputs, STATUS and the log must give it."""

    cycle: int = 0
    report: int = 0
    cause: int = 0
    causes: frozenset = frozenset()
    signature: int = 0
    suspect: int = 0
    permanent: int = 0
    notes: str = ""

    def outputs(self):
        return (self.cause, self.signature, self.suspect, self.permanent)

    def __str__(self):
        return (f"escalation in {self.cycle} (report {self.report}): cause {self.cause}, signature "
                f"0x{self.signature:06x} ({describe(self.signature)}), suspect {self.suspect}, "
                f"permanent {self.permanent}")


@dataclass
class Run:
    """One retry run: its first broadcast and the candidates still standing."""

    first: int
    candidates: dict = field(default_factory=dict)
    broadcasts: list = field(default_factory=list)


class Classifier:
    """Restore checks, signatures, retry runs and the escalation record, beside the reference model."""

    def __init__(self, ref, finding):
        self.ref = ref
        self.finding = finding
        self.params = ref.params
        self.window = ref.window
        self.ring_slot = None
        self.sparse_index = None
        self.reset()

    def reset(self):
        self.pending = {}
        self.restore_doubles = {}
        self.covered = {}
        self.repairs = {"pri": set(), "chk": set(), "third": set()}
        self.signatures = {}
        self.run = None
        self.runs = []
        self.record = None
        self.records = []
        self.findings = {}

    # Physical channel of a model role
    def physical(self, role):
        if getattr(self.ref, "physical_keys", False):
            return role
        lead = getattr(self.ref, "lead", "pri")
        if role == "pri":
            return lead
        check = getattr(self.ref, "check_channel", None)
        if check is not None:
            return check
        return "chk" if lead == "pri" else "pri"

    # Restore strobes and their checks
    def restore_strobe(self, k, distance, restrobe):
        """Note the checks of a broadcast in k, and of a re-strobe in k + 1 where one is given."""
        ref = self.ref
        targets = {"pri": k - distance}
        if distance >= 3 and not getattr(ref, "split", False):
            targets["chk"] = k - distance + 2
        for name, target in targets.items():
            status, slice_index = self._snapshot_double(name, target)
            if status == "double":
                self.restore_doubles[(k + 1, name)] = slice_index

            # Skip the check of a strobe that a re-strobe replaces in the next cycle
            if name in restrobe:
                self.pending.setdefault(k + 2, []).append((name, target, k - distance, "re-strobe", k))
            else:
                self.pending.setdefault(k + 1, []).append((name, target, k - distance, "broadcast", k))

    def _snapshot_double(self, name, target):
        slices = {}
        for bit in self.ref.stores[name].snapshots.get(target, ()):
            slices[bit // 72] = slices.get(bit // 72, 0) ^ (1 << (bit % 72))
        for index in sorted(slices):
            if bin(slices[index]).count("1") > 1:
                return "double", index
        return None, None

    def restore_checks(self, t, views):
        """Run the restore checks of cycle t on the state lists presented in t; add the findings of t + 1."""
        ref = self.ref
        found = []
        for name, target, named, kind, k in self.pending.pop(t, []):
            view = views.get(name)
            expected = ref.tracks[name].states.get(target)

            # A broadcast in k + 1 replaces the re-strobe of k, and so its check
            if view is None or expected is None or (kind == "re-strobe" and (t - 1) in ref.broadcasts):
                continue

            # Report a difference in the cycle after the check, where the registered result arrives
            width = self.params["STATE_W"]
            if slice_checks(view.state, width) != slice_checks(expected, width):
                finding = self.finding(t + 1, name, "restore_check", "restore", "single", named)
                ref.findings.setdefault(t + 1, []).append(finding)
                found.append(finding)
                if ref.log is not None:
                    ref.log.info("reference model: %s restore check of cycle %d finds the state of %d wrong "
                                 "(%s in %d), report in %d", name, t, target, kind,
                                 k if kind == "broadcast" else k + 1, t + 1)
        for old in [c for c in self.pending if c < t]:
            del self.pending[old]
        return found

    def target_dropped(self, target, r):
        """Whether a broadcast after the one that restored target has discarded it, by cycle r."""
        # The report of cycle r comes from the check of r - 1, which follows the broadcast in r - 2 or
        # the re-strobe of the one in r - 3
        broadcasts = self.ref.broadcasts
        checked = r - 2 if broadcasts.get(r - 2) is not None and r - 2 - broadcasts[r - 2] == target else r - 3
        return any(checked < k <= r and k - distance <= target <= k for k, distance in broadcasts.items())

    # Signatures of the covered-state findings of one report cycle
    def note_findings(self, r, findings):
        self.findings[r] = list(findings)
        by_channel = {}
        for finding in findings:
            by_channel.setdefault(finding.channel, []).append(finding)
        signatures = {}
        for role, items in by_channel.items():
            signature = self._covered_signature(r, role, items)
            if signature is not None:
                signatures[self.physical(role)] = signature

            # The lowest port's read single is repaired at the end of r + 1
            if any(f.kind == "read" and f.status == "single" for f in items):
                self.repairs[self.physical(role)].add(r + 1)
        self.covered[r] = signatures
        for table in (self.covered, self.findings):
            for old in [c for c in table if c < r - 4 * self.window]:
                del table[old]

    def _covered_signature(self, r, role, items):
        channel = self.physical(role)
        doubles = [f for f in items if f.status == "double"]
        if doubles:
            return self._location(r, channel, role, doubles[0])
        reports = [f for f in items if f.status == "single" and f.kind != "restore"]
        order = (("read", "rf"), ("tag", "ring_tag"), ("read", "csr"), ("tag", "sparse_tag"),
                 ("restore_check", "restore"))
        for kind, structure in order:
            chosen = [f for f in reports if f.kind == kind and f.structure == structure]
            if chosen:
                chosen.sort(key=lambda f: self._sort_key(f))
                return self._location(r, channel, role, chosen[0])
        return None

    def _sort_key(self, finding):
        if finding.kind == "read":
            return finding.port
        entry = finding.target
        if entry is None:
            return 0
        return self._entry_index(finding.structure, entry)

    def _entry_index(self, structure, entry):
        # Tests that check entry words set ring_slot and sparse_index from the ring pointers
        if structure.startswith("ring"):
            slot = self.ring_slot(entry.cycle) if self.ring_slot is not None else entry.cycle % self.window
            return slot * self.params["ISSUE"] + entry.port
        if self.sparse_index is not None:
            return self.sparse_index(entry)
        return 0

    def _location(self, r, channel, role, finding):
        """Covered-state signature of one finding: structure and word."""
        store = self.ref.stores[role]
        structure = finding.structure
        if finding.kind == "restore":
            return covered_signature(channel, "snapshot", self.restore_doubles.get((r, role)) or 0)
        if finding.kind == "restore_check":
            return covered_signature(channel, "restore", 0)
        if finding.kind == "scrub":
            # The scrubber's walker index counts the register file first, and the word is the address
            index = finding.port
            return covered_signature(channel, "scrub", index if index < 32 else index - 32)
        if finding.kind == "tag":
            return covered_signature(channel, structure, self._entry_index(structure, finding.target))

        # A read names the buffer entry that it returned, or the file word by address
        name = "ring" if structure == "rf" else "sparse"
        if finding.source is not None:
            return covered_signature(channel, name, self._entry_index(name, finding.source))
        files = store.rf if structure == "rf" else store.csr
        target = finding.target
        for address, word in files.file.items():
            if word is target:
                return covered_signature(channel, structure, address)
        for entry in files.entries:
            if entry.word is target:
                return covered_signature(channel, name, self._entry_index(name, entry))
        return covered_signature(channel, structure, 0)

    # Report slots of one report cycle
    def slots(self, r, reports):
        """Signature of each detector slot with a report among the given (source, named, groups)."""
        ref = self.ref
        slots = {}
        groups = 0
        for source, _, names in ref.reports_now:
            if source == "state":
                groups |= 1
            elif source == "output":
                for name in names:
                    groups |= 1 << GROUP_INDEX[name]
        for source, _, _ in reports:
            if source in ("state", "output"):
                slots["comparator"] = comparator_signature(groups)
            elif source.startswith("tcm_"):
                slots["tcm"] = tcm_signature(self._tcm_address(r))
            elif source.startswith("stored_"):
                channel = self.physical(source[len("stored_"):])
                signature = self.covered.get(r, {}).get(channel)
                if signature is not None:
                    slots[channel] = signature
            elif source.startswith("link"):
                port = int(source[4:] or 0) if source[4:].isdigit() else 0
                slots[f"link{port}"] = link_signature(port)
        return slots

    def _tcm_address(self, r):
        boundary = self.ref.boundary
        if boundary is None:
            return 0
        for report in boundary.tcm_reports:
            if report[0] == r:
                return report[3]
        return 0

    @staticmethod
    def first_signature(slots):
        for name in SLOT_ORDER:
            if name in slots:
                return slots[name]
        return 0

    # Retry runs
    def _survivors(self, r, slots):
        run = self.run
        kept = {}
        for name, (signature, previous) in run.candidates.items():
            if slots.get(name) != signature:
                continue
            if name in COVERED and structure_of(signature) in REPAIRED \
                    and not any(previous < cycle <= r for cycle in self.repairs[name]):
                continue
            kept[name] = (signature, r)
        return kept

    def end_report_cycle(self, r):
        """Follow the coordinator's decision of report cycle r."""
        ref = self.ref
        broadcast = ref.predicted.get(r + 1)
        escalated = ref.safe_from == r + 1 and self.record is None and ref.escalations \
            and ref.escalations[-1][0] == r
        if broadcast is not None:
            rollback = next((rb for rb in reversed(ref.rollbacks) if rb.cycle == r + 1), None)
            kept = rollback.reports if rollback is not None else []
            slots = self.slots(r, kept)
            self.signatures[r] = slots
            options = ref._retry_options(r + 1)
            if options == (False,) or self.run is None:
                self.run = Run(r + 1, {name: (signature, r) for name, signature in slots.items()}, [r + 1])
                self.runs.append(self.run)
            else:
                self.run.candidates = self._survivors(r, slots)
                self.run.broadcasts.append(r + 1)
        elif escalated:
            self.escalate(r)

    def escalate(self, r, cycle=None):
        """Take the record of an escalation decided in report cycle r."""
        ref = self.ref
        if self.record is not None:
            return self.record
        codes = set(ref.safe_codes or ())
        cause = first_cause(codes)
        entry = ref.escalations[-1] if ref.escalations and ref.escalations[-1][0] == r else None
        kept = entry[2] if entry is not None else []
        doubles = [f for f in self.findings.get(r, []) if f.status == "double"]
        if doubles:
            slots = {channel: signature for channel, signature in self.covered.get(r, {}).items()}
        else:
            slots = self.slots(r, kept)
        record = Record(cycle=r + 1 if cycle is None else cycle, report=r, cause=cause,
                        causes=frozenset(codes), notes=ref.safe_cause or "")
        survivors = {}
        if cause == CAUSES["retry"] and self.run is not None:
            survivors = self._survivors(r, slots)
            self.run.candidates = survivors
        if survivors:
            record.permanent = 1
            record.signature = self.first_signature({name: sig for name, (sig, _) in survivors.items()})
        else:
            record.signature = self.first_signature(slots)
        record.suspect = suspect_of(record.signature)
        self.record = record
        self.records.append(record)
        if ref.log is not None:
            ref.log.info("reference model: %s", record)
        return record

    def late_escalation(self, t):
        """Take the record of an escalation that the coordinator did not decide (overflow, held data, link)."""
        if self.record is None and self.ref.safe_from is not None and self.ref.safe_from <= t:
            self.escalate(self.ref.safe_from - 1, cycle=self.ref.safe_from)

    def expected_outputs(self, t):
        """(cause, signature, suspect, permanent) on the outputs in cycle t."""
        # The record is worked out in the first cycle of the safe state and driven from the second
        record = self.record
        if record is None or self.ref.safe_from is None or t < self.ref.safe_from + 1:
            return (0, 0, 0, 0)
        return record.outputs()

    def record_registered(self, s):
        """Whether a register read with its setup phase in cycle s sees the record (STATUS, the signature
        and the escalation's log entry take it a cycle after the outputs)."""
        return self.record is not None and self.ref.safe_from is not None and s >= self.ref.safe_from + 2

    def status_bits(self, build=None):
        """STATUS [26:11] and [2]: roles, suspect channel, the permanent mark and a degradation."""
        ref = self.ref
        roles = ref.mode_roles.status(build or ref.build) if getattr(ref, "mode_roles", None) is not None else 0
        record = self.record
        suspect = record.suspect if record is not None else 0
        permanent = record.permanent if record is not None else 0
        degraded = STATUS_DEGRADED if getattr(ref, "degradation", None) is not None else 0
        return roles | (suspect << 23) | (permanent << 26) | degraded


GROUP_INDEX = {name: index for index, name in enumerate(
    ("state", "rf_write", "csr_write", "axi", "tcm", "irq", "cop", "read_addr"))}
