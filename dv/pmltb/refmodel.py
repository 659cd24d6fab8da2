# Transaction-level reference model

from collections import deque
from dataclasses import dataclass

from pmltb.core import CSR_COUNT, MODE_DONE, REG_COUNT, SKEWED_NAMES, CoreModel, Inputs
from pmltb.faultclass import Classifier
from pmltb.modes import DEFAULT, port_names

try:
    from pmltb.refmodel_boundary import BoundaryModel, secded_decode
except ImportError:
    BoundaryModel = None
    secded_decode = None

GROUP_ORDER = ("state", "rf_write", "csr_write", "axi", "tcm", "irq", "cop", "read_addr")

# Scrubber walk: register-file words, then control-file words
SCRUB_WORDS = REG_COUNT + CSR_COUNT

# SoC-side ports that the golden run replays
AW_NAMES = ("awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot", "awqos")
AR_NAMES = ("arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot", "arqos")
DEGRADE_PORTS = ("o_degrade_channel", "o_degrade_cause", "o_degrade_signature")
SOC_PORTS = (
    ["o_m_axi_awvalid", "i_m_axi_awready", "o_m_axi_wvalid", "i_m_axi_wready", "o_m_axi_arvalid",
     "i_m_axi_arready", "i_m_axi_bvalid", "o_m_axi_bready", "i_m_axi_rvalid", "o_m_axi_rready",
     "i_irq_valid", "o_irq_ready", "i_irq_id", "o_tcm_req", "o_tcm_addr", "i_tcm_rdata",
     "o_m_axi_wdata", "o_m_axi_wstrb", "o_m_axi_wlast", "i_m_axi_bid", "i_m_axi_bresp",
     "i_m_axi_rid", "i_m_axi_rdata", "i_m_axi_rresp", "i_m_axi_rlast", "o_safe_state_req"]
    + list(DEGRADE_PORTS)
    + ["o_m_axi_" + name for name in AW_NAMES + AR_NAMES]
)


@dataclass
class Failure:
    cycle: int
    what: str
    expected: object
    seen: object

    def __str__(self):
        return f"cycle {self.cycle}: {self.what}: expected {self.expected}, seen {self.seen}"


class Track:
    """Covered state of one channel as the block must hold it."""

    def __init__(self, name):
        self.name = name
        self.rf = [0] * REG_COUNT
        self.csr = [0] * CSR_COUNT
        self.start = {0: (tuple(self.rf), tuple(self.csr))}
        self.states = {}
        self.views = {}
        self.accepted = []

    def trim(self, cycle, keep):
        for table in (self.start, self.states, self.views):
            for old in [c for c in table if c < cycle - keep]:
                del table[old]
        self.accepted = [c for c in self.accepted if c >= cycle - keep]


def _ones(value):
    return bin(value).count("1")


class Word:
    """One stored data codeword: the raw data a read returns, the data its check bits encode, and flipped check bits."""

    __slots__ = ("raw", "ref", "check_err", "live")

    def __init__(self, data):
        self.raw = data
        self.ref = data
        self.check_err = 0
        self.live = True

    def errors(self):
        # Check bits that were never written make the word unusable
        if self.ref is None:
            return 2
        return _ones(self.raw ^ self.ref) + _ones(self.check_err)

    def repair(self):
        self.raw = self.ref
        self.check_err = 0


class Entry:
    """A delayed-write or sparse-buffer entry: raw valid and tag, what their check bits encode, and the data word."""

    __slots__ = ("cycle", "port", "valid", "tag", "ref_valid", "ref_tag", "tag_check_err", "word", "written")

    def __init__(self, cycle, port, valid, tag, data):
        self.cycle = cycle
        self.port = port
        self.valid = valid
        self.tag = tag
        self.ref_valid = valid
        self.ref_tag = tag
        self.tag_check_err = 0
        self.word = Word(data) if valid else None
        self.written = False

    def tag_errors(self):
        return _ones(self.tag ^ self.ref_tag) + (self.valid ^ self.ref_valid) + _ones(self.tag_check_err)

    def correct_tag(self):
        self.valid = self.ref_valid
        self.tag = self.ref_tag
        self.tag_check_err = 0


class Finding:
    """A covered-state check result of one channel in one cycle."""

    __slots__ = ("cycle", "channel", "kind", "structure", "status", "named", "target", "port", "source")

    def __init__(self, cycle, channel, kind, structure, status, named, target=None, port=0, source=None):
        self.cycle = cycle
        self.channel = channel
        self.kind = kind
        self.structure = structure
        self.status = status
        self.named = named
        self.target = target
        self.port = port

        # The buffer entry that a read returned, which it names even once the entry has retired
        self.source = source

    def __repr__(self):
        return f"{self.channel} {self.kind} {self.structure} {self.status} in {self.cycle} naming {self.named}"


class FileStore:
    """A delayed-write buffer (or sparse buffer) with its file, as stored words with their upsets."""

    def __init__(self, name, window, ports, tag_width, fifo, slots=None):
        self.name = name
        self.window = window
        self.ports = ports
        self.tag_width = tag_width
        self.fifo = fifo
        self.slots = slots
        self.entries = []
        self.file = {}

    def held(self, cycle):
        """Entries that a read in the given cycle can return, oldest first."""
        return [e for e in self.entries if e.cycle < cycle]

    def lookup(self, address, cycle):
        """The entry or file word that a read of address in cycle returns, by the raw tags."""
        best = None
        for entry in self.held(cycle):
            if entry.valid and entry.tag == address:
                if best is None or (entry.cycle, entry.port) > (best.cycle, best.port):
                    best = entry
        if best is not None:
            return best
        return self.file.get(address)

    def value(self, address, cycle):
        """Raw read data, or None where the stored data is unknown."""
        target = self.lookup(address, cycle)
        if target is None:
            return 0
        if isinstance(target, Entry):
            return None if target.word is None else target.word.raw
        return target.raw

    def write(self, cycle, writes):
        """Store the writes of one cycle, encoded from the write ports in the same cycle."""
        for port, (valid, address, data) in enumerate(writes):
            if self.fifo and not valid:
                continue
            self.entries.append(Entry(cycle, port, valid, address if valid else 0, data if valid else 0))

    def clear(self, first):
        """Drop every entry written in cycle first or later."""
        kept = []
        for entry in self.entries:
            if entry.cycle >= first:
                if entry.word is not None:
                    entry.word.live = False
                if not self.fifo:
                    kept.append(Entry(entry.cycle, entry.port, 0, 0, 0))
            else:
                kept.append(entry)
        self.entries = kept

    def retire(self, cycle):
        """Move the entries written N cycles before cycle into the file, by the corrected tag."""
        oldest = cycle - self.window
        for entry in sorted([e for e in self.entries if e.cycle <= oldest], key=lambda e: (e.cycle, e.port)):
            if entry.ref_valid and entry.word is not None:
                old = self.file.get(entry.ref_tag)
                if old is not None and old is not entry.word:
                    old.live = False
                self.file[entry.ref_tag] = entry.word
        self.entries = [e for e in self.entries if e.cycle > oldest]

    def live(self, word):
        if word is None or not word.live:
            return False
        return any(e.word is word for e in self.entries) or any(w is word for w in self.file.values())


class ChannelStore:
    """Stored covered state of one channel: both files with their buffers, and the snapshot upsets."""

    def __init__(self, params):
        self.params = params
        self.window = params["WINDOW"]
        self.xlen = params["XLEN"]
        self.rf = FileStore("rf", self.window, params["ISSUE"], 5, fifo=False)
        self.csr = FileStore("csr", self.window, 1, 6, fifo=True, slots=params["CSR_SLOTS"])
        self.snapshots = {}
        self.upsets = 0
        self.repairs = {}
        self.corrections = {}


class Rollback:
    """One broadcast as measured, with its invariant bookkeeping."""

    def __init__(self, cycle, distance, reports):
        self.cycle = cycle
        self.distance = distance
        self.reports = reports
        self.verified = {"pri": set(), "chk": set()}
        self.touched = {"pri": set(), "chk": set()}
        self.state_ok = None

    def __repr__(self):
        return f"Rollback(k={self.cycle}, C={self.distance})"


class RefModel:
    """Covered state, lockstep skew and rollback decisions of the block."""

    def __init__(self, params, log=None, core_options=None, seed=1, strict=False, build=None):
        self.params = dict(params)
        self.build = build or ("large" if params["XLEN"] == 64 else "small")
        self.window = params["WINDOW"]
        self.slots = params["CSR_SLOTS"]
        self.retry_limit = params.get("RETRY_LIMIT", 2)
        self.safe_timeout = params.get("SAFE_TIMEOUT", 1024)
        self.log = log
        self.strict = strict
        self.seed = seed
        self.core_options = dict(core_options or {})
        self.boundary = BoundaryModel(self.params, log) if BoundaryModel is not None else None
        self.failures = []
        self.kinds = {}
        self.epoch = 0

        # Test hooks for link reports and link waits, which the model cannot time itself. link_ports(t)
        # names the ports whose report is in the report cycle of a link escalation in t.
        self.link_check = None
        self.link_wait = None
        self.link_ports = None

        # Compare the stored-state model with the covered registers even before any upset
        self.store_strict = False

        # The lead takes the primary role, and split mode has no check role
        self.mode_roles = DEFAULT
        self.mode = "lockstep"
        self.lead = "pri"
        self.check_channel = "chk"
        self.split = False
        if self.boundary is not None:
            self.boundary.restrobe_of = self._pri_restrobe_seen
        self.classifier = Classifier(self, Finding)
        self.reset()

    # Everything a core-domain reset clears
    def reset(self):
        self.tracks = {"pri": Track("pri"), "chk": Track("chk")}
        self.pending = {}
        self.broadcasts = {}
        self.predicted = {}
        self.rollbacks = []
        self.output_reports = {}
        self.retry_count = 0
        self.retry_counts = {0}
        self.retry_history = {}
        self.last_broadcast = None
        self.safe_from = None
        self.safe_cause = None
        self.safe_codes = set()
        self.maybe_safe = {}
        self.external_groups = {}
        self.state_flips = {}
        self.link_broadcasts = []
        self.link_escalations = []
        self.safe_slack = 0
        self.safe_request_cycle = None
        self.escalations = []
        self.reports = []
        self.throttle = {"pri": 0, "chk": 0}
        self.csr_writes = {"pri": 0, "chk": 0}
        self.stall_cycles = {"pri": 0, "chk": 0}
        self.cycles = 0
        self.soc = {"aw": [], "w": [], "ar": [], "b": [], "r": [], "irq": []}
        self.tcm_reads = {}
        self.tcm_double = set()
        self.last_tcm = None
        self.open_rollbacks = []
        self.reports_now = []
        self.stores = {"pri": ChannelStore(self.params), "chk": ChannelStore(self.params)}
        self.store_active = {"pri": False, "chk": False}
        self.findings = {}
        self.read_checks = {}
        self.restrobes = {}
        self.restrobe_cycles = {}
        self.restrobe_loaded = {}
        self.chk_extra_stall = set()
        self.single_cycles = {"pri": set(), "chk": set()}
        self.covered_log = {}
        self.stored_findings = []
        self.restore_forced = {}
        self.monitor_upsets = {"pri": set(), "chk": set()}
        self.scrub = None
        self.classifier.reset()
        self.epoch += 1

    def set_mode(self, roles):
        """Take the mode of the next run: lockstep or split mode, with any channel leading."""
        self.mode_roles = roles
        self.mode = roles.name
        self.lead = roles.lead
        self.check_channel = roles.check
        self.split = roles.split
        if self.boundary is not None:
            self.boundary.lead = roles.lead
            self.boundary.check = roles.check
            self.boundary.split = roles.split
            self.boundary.restrobe_of = self._pri_restrobe_seen
            self.boundary.skew_skip = None
            self.boundary.distance_of = None

    def roles(self, pri, chk):
        return [(name, view) for name, view in (("pri", pri), ("chk", chk)) if view is not None]

    def fail(self, cycle, what, expected, seen):
        # Name the physical ports of the lead and the check channel, which hold the primary and checker roles
        what = port_names(what, self.lead, self.check_channel)
        # Keep the first few of each kind so one divergence does not bury the rest
        kind = what.split(" of cycle")[0].split(" for x")[0]
        self.kinds[kind] = self.kinds.get(kind, 0) + 1
        if self.kinds[kind] > 4:
            return
        failure = Failure(cycle, what, expected, seen)
        self.failures.append(failure)
        if self.log is not None and len(self.failures) <= 25:
            self.log.error("reference model: %s", failure)
        if self.strict:
            raise AssertionError(str(failure))

    def all_failures(self):
        failures = list(self.failures)
        if self.boundary is not None:
            failures += list(self.boundary.failures)
        return failures

    def check_clean(self, limit=10):
        failures = self.all_failures()
        if failures:
            lines = [str(f) for f in failures[:limit]]
            if len(failures) > limit:
                lines.append(f"... and {len(failures) - limit} more")
            raise AssertionError("reference model mismatches:\n  " + "\n  ".join(lines))

    # Hooks from the environment
    def observe_core_cycle(self, cycle, channel, outputs):
        self.pending.setdefault(cycle, {})[channel] = outputs

    def lead_distance(self, t, own):
        """The broadcast's C from the distance on the lead's port, which are equal in lockstep and split mode."""
        return own

    def observe_broadcast(self, cycle, distance):
        self.broadcasts[cycle] = distance

    def discarded(self, cycle, upto):
        for k, distance in self.broadcasts.items():
            if k <= upto and k - distance <= cycle <= k:
                return True
        return cycle in self.restrobe_cycles and cycle <= upto

    def in_safe_state(self, cycle):
        return self.safe_from is not None and cycle >= self.safe_from

    # Check one cycle once both channels and the SoC side of it are known
    def end_cycle(self, t, sample=None):
        views = self.pending.pop(t, {})
        pri = views.get("pri")
        chk = views.get("chk")
        if pri is None or (chk is None and not self.split):
            return
        n = self.window
        self.cycles += 1
        tp = self.tracks["pri"]
        tc = self.tracks["chk"]
        tp.views[t] = pri
        tp.states[t] = pri.state
        if chk is not None:
            tc.views[t] = chk
            tc.states[t] = chk.state
        self.reports_now = []
        maybe = self.maybe_safe.pop(t, None)
        restrobing = pri.restore_valid and not pri.rollback_valid and (t - 1) in self.broadcasts
        if pri.stall and (chk is None or chk.stall) and self.safe_from is None and t >= 2 and not restrobing:
            if maybe is not None:
                # Either outcome of a retry window that a link wait leaves open
                self.predicted.pop(t, None)
                self.safe_from = t
                self.safe_cause, self.safe_codes = maybe
                self.escalations.append((t - 1, self.safe_cause, []))
            elif self.boundary is not None and self.boundary.held_window is not None \
                    and t >= self.boundary.held_window[0] + 2:
                # An escalation takes the place of a broadcast decided in the same cycle
                self.predicted.pop(t, None)
                self.safe_from = t
                self.safe_cause = "held data"
                self.safe_codes = {6}
                self.escalations.append((t - 1, self.safe_cause, []))
            elif self.link_check is not None and self.link_check(t, None):
                # A hook may name the causes it allows as a set
                allowed = self.link_check(t, None)
                self.predicted.pop(t, None)
                self.safe_from = t
                self.safe_cause = "link report"
                self.safe_codes = set(allowed) if isinstance(allowed, (set, frozenset)) else {2, 5}
                self.link_escalations.append(t)
                ports = self.link_ports(t) if self.link_ports is not None else ()
                self.escalations.append((t - 1, self.safe_cause, [(f"link{port}", t - 1, ()) for port in ports]))
            else:
                self.fail(t, "o_pri_stall and o_chk_stall high with no escalation predicted", 0, 1)
                self.safe_from = t
                self.safe_cause = "unpredicted"
        safe = self.in_safe_state(t)

        for _, view in self.roles(pri, chk):
            if view.unknown:
                self.fail(t, f"unknown value on {view.channel} inputs", "0 or 1", ", ".join(view.unknown[:6]))

        # Check the broadcast of this cycle
        predicted = self.predicted.pop(t, None)
        seen = pri.rollback_distance if pri.rollback_valid else None
        if seen is not None:
            self.broadcasts[t] = seen
            if seen != predicted and self.link_check is not None and (predicted is None or seen > predicted) \
                    and self.link_check(t, seen):
                self.link_broadcasts.append((t, seen))
                predicted = seen
                for rollback in self.rollbacks:
                    if rollback.cycle == t:
                        rollback.distance = seen
                        rollback.reports.append(("link", t - seen, ()))
        if predicted is not None and seen is None:
            self.fail(t, "o_pri_rollback_valid", f"broadcast with C = {predicted}", "no broadcast")
        elif predicted is None and seen is not None:
            self.fail(t, "o_pri_rollback_valid", "no broadcast", f"broadcast with C = {seen}")
        elif predicted is not None and seen != predicted:
            self.fail(t, "o_pri_rollback_distance", predicted, seen)
        if seen is not None:
            self._check_restore(t, seen, pri, chk)
            counts = set()
            for count in self.retry_counts:
                for retry in self._retry_options(t):
                    if not retry:
                        counts.add(0)
                    elif count + 1 <= self.retry_limit:
                        counts.add(count + 1)
            self.retry_counts = counts or {0}
            self.retry_count = max(self.retry_counts)
            self.retry_history[t] = frozenset(self.retry_counts)
            self.last_broadcast = t
            self._restore_checks(t, seen)
            self.classifier.restore_strobe(t, seen, self.restrobes.get(t + 1, {}))
        else:
            restrobe = self.restrobes.get(t, {})
            for name, view in self.roles(pri, chk):
                if view.restore_valid and name not in restrobe:
                    self.fail(t, f"o_{name}_restore_valid without a broadcast", 0, 1)
            if chk is not None and chk.rollback_valid:
                self.fail(t, "o_chk_rollback_valid without a broadcast", 0, 1)
            if restrobe:
                self._check_restrobe(t, restrobe, pri, chk)

        # Drop the re-strobe that a broadcast in k + 1 replaces. Its singles still count and a double
        # still escalates.
        self.restrobes.pop(t, None)
        for name, target in self.restrobe_loaded.pop(t, {}).items():
            view = pri if name == "pri" else chk
            if view is None:
                continue
            # A restore flip injected as stimulus at the re-strobe is part of what the core loads
            expected = self.tracks[name].states.get(target)
            loaded = self.tracks[name].views.get(t - 1)
            if expected is not None:
                expected ^= self.restore_forced.get((name, t - 1), 0) ^ (getattr(loaded, "restore_flip", 0) or 0)
            if expected is not None and view.state != expected:
                self.fail(t, f"i_{name}_state after the re-strobe against cycle {target}", "the snapshot",
                          "a different state")

        # Check the stalls of the checker's skew and of the safe state
        if safe and self.safe_slack and t == self.safe_from and not pri.stall:
            self.safe_from += 1
            self.safe_slack = 0
            safe = False
            if self.classifier.record is not None:
                self.classifier.record.cycle = self.safe_from
        chk_stall = safe or t < 2 or (t - 1) in self.broadcasts or (t - 2) in self.broadcasts \
            or t in self.chk_extra_stall
        pri_stall = safe or t in self.restrobe_cycles
        if bool(pri.stall) != pri_stall:
            self.fail(t, "o_pri_stall", int(pri_stall), pri.stall)
        if chk is not None and bool(chk.stall) != chk_stall:
            self.fail(t, "o_chk_stall", int(chk_stall), chk.stall)
        for name, view in self.roles(pri, chk):
            if view.stall:
                self.stall_cycles[name] += 1

        # Check read data against the covered state at the start of the cycle
        if not safe:
            for name, view in self.roles(pri, chk):
                self._check_reads(t, name, view, self.tracks[name])

        # Check the control-register ready and the checker's delayed inputs
        if not safe:
            accepted = [c for c in tp.accepted if t - n + 1 <= c <= t - 1]
            # Every ready to the primary is low in a stalled cycle. A monitor upset that shows more than
            # M writes leaves the ready open, because no value is defined for it.
            ready = 1 if len(accepted) < self.slots and not pri_stall else 0
            upset = len(accepted) > self.slots and self.monitor_upsets["pri"] & set(accepted)
            if pri.csr_wr_ready != ready and not upset:
                self.fail(t, "o_pri_csr_wr_ready", ready, pri.csr_wr_ready)
            earlier = tp.views.get(t - 2)
            if earlier is not None and t >= 2 and chk is not None:
                first = 0 if self.boundary is None else SKEWED_NAMES.index("csr_wr_ready")
                forced = {} if self.boundary is None else self.boundary.forced
                for index in range(first, len(SKEWED_NAMES)):
                    # A presentation that a test forces on one side differs by the forced bits
                    name = SKEWED_NAMES[index]
                    expected = earlier.skewed[index] ^ forced.get(("pri", t - 2), {}).get("o_pri_" + name, 0) \
                        ^ forced.get(("chk", t), {}).get("o_chk_" + name, 0)
                    if chk.skewed[index] != expected:
                        self.fail(t, f"o_chk_{name} against o_pri of cycle {t - 2}", hex(expected),
                                  hex(chk.skewed[index]))
        for name, view in self.roles(pri, chk):
            if view.csr_write[0] and not view.stall:
                if view.csr_wr_ready:
                    self.csr_writes[name] += 1
                else:
                    self.throttle[name] += 1

        # Run the comparator, the stored-state checks and the coordinator
        if not safe:
            self.classifier.restore_checks(t, dict(self.roles(pri, chk)))
            self._store_checks(t, pri, chk, seen)
            self._compare(t)
            self._coordinate(t)
            self.classifier.end_report_cycle(t)
        self.classifier.late_escalation(t)
        self._safe_request(t, sample)

        # Apply the writes of this cycle, then the rollback at its end
        self._apply(t, pri, chk)
        if sample is not None:
            self._record_soc(t, sample)
        keep = 8 * n + 16
        tp.trim(t, keep)
        tc.trim(t, keep)
        for table in (self.external_groups, self.state_flips):
            for key in [key for key in table if key[1] < t - keep]:
                del table[key]

    def _check_restore(self, t, distance, pri, chk):
        n = self.window
        tp = self.tracks["pri"]
        tc = self.tracks["chk"]
        if not 1 <= distance <= n:
            self.fail(t, "o_pri_rollback_distance range", f"1..{n}", distance)
        if not pri.restore_valid:
            self.fail(t, "o_pri_restore_valid in the broadcast cycle", 1, 0)
        elif (t - distance) in tp.states \
                and pri.restore_state != tp.states[t - distance] ^ self._snapshot_mask("pri", t - distance) \
                ^ self.restore_forced.get(("pri", t), 0):
            self.fail(t, f"o_pri_restore_state against i_pri_state of cycle {t - distance}",
                      hex(tp.states[t - distance])[:24] + "...", hex(pri.restore_state)[:24] + "...")
        if chk is None:
            pass
        elif distance >= 2:
            own = distance - 2
            if not chk.rollback_valid or chk.rollback_distance != own:
                self.fail(t, "o_chk_rollback_valid/distance", f"1, {own}",
                          f"{chk.rollback_valid}, {chk.rollback_distance}")
            if not chk.restore_valid:
                self.fail(t, "o_chk_restore_valid in the broadcast cycle", 1, 0)
            elif (t - own) in tc.states and chk.restore_state != tc.states[t - own] ^ (
                    self._snapshot_mask("chk", t - own) if own else 0) ^ self.restore_forced.get(("chk", t), 0):
                self.fail(t, f"o_chk_restore_state against i_chk_state of cycle {t - own}",
                          hex(tc.states[t - own])[:24] + "...", hex(chk.restore_state)[:24] + "...")
        else:
            if chk.rollback_valid or chk.restore_valid:
                self.fail(t, "checker rollback for C = 1", "none", "rollback or restore")

    def _expected_read(self, t, name, files, value, addr):
        # Once a test has flipped stored bits, a read returns the raw stored word
        if not (self.store_active[name] or self.store_strict):
            return value
        raw = files.value(addr, t)
        if self.store_active[name]:
            return raw
        if raw != value:
            self.fail(t, f"stored-state model of {name} {files.name} word {addr}", hex(value), raw)
        return value

    def _check_reads(self, t, name, view, track):
        store = self.stores[name]
        for port, (addr, data) in enumerate(zip(view.rf_rd_addr, view.rf_rd_data)):
            expected = self._expected_read(t, name, store.rf, track.rf[addr], addr)
            if expected is None:
                continue
            if data != expected:
                self.fail(t, f"o_{name}_rf_rd_data[{port}] for x{addr}", hex(expected), hex(data))
            else:
                self._verified(name, ("rf", addr))
        addr = view.csr_rd_addr
        expected = self._expected_read(t, name, store.csr, track.csr[addr], addr)
        if expected is None:
            pass
        elif view.csr_rd_data != expected:
            self.fail(t, f"o_{name}_csr_rd_data for control register {addr}", hex(expected),
                      hex(view.csr_rd_data))
        else:
            self._verified(name, ("csr", addr))

    def _verified(self, name, key):
        for rollback in self.open_rollbacks:
            if key not in rollback.touched[name]:
                rollback.verified[name].add(key)

    # Pair the primary's cycle t - 2 with the checker's cycle t
    def _compare(self, t):
        if t < 2:
            return
        a = self.tracks["pri"].views.get(t - 2)
        b = self.tracks["chk"].views.get(t)
        if a is None or b is None or a.stall or b.stall:
            return

        # Report the state group in the cycle it is compared
        if a.state != b.state:
            self._report(t, "state", t - 3)

        # Register the output groups once
        if not self.discarded(t - 2, t):
            groups = [g for g in GROUP_ORDER[1:] if a.groups[g] != b.groups[g]]
            # Flips applied outside the channel model, as a mask per group; equal flips cancel
            pri_extra = self.external_groups.get(("pri", t - 2), {})
            chk_extra = self.external_groups.get(("chk", t), {})
            for group in set(pri_extra) | set(chk_extra):
                if pri_extra.get(group, 0) != chk_extra.get(group, 0) and group not in groups:
                    groups.append(group)
            groups.sort(key=GROUP_ORDER.index)
            if groups:
                self.output_reports.setdefault(t + 1, []).append((t - 2, groups))

    def _report(self, r, source, named, groups=()):
        self.reports.append((r, source, named, tuple(groups)))
        self.reports_now.append((source, named, tuple(groups)))

    def _coordinate(self, r):
        n = self.window
        for named, groups in self.output_reports.pop(r, []):
            self._report(r, "output", named, groups)
        if self.boundary is not None:
            for report in self.boundary.tcm_reports:
                if report[0] == r:
                    self._report(r, "tcm_" + report[2], report[1])

        # An uncorrectable held entry found in r - 1 escalates at the end of r
        held = self.boundary.held_window if self.boundary is not None else None
        if held is not None and held[1] is not None and r == held[1] + 1:
            self.predicted.pop(r + 1, None)
            self.safe_from = r + 1
            self.safe_cause = "held data"
            self.safe_codes = {6}
            self.escalations.append((r, self.safe_cause, []))
            return

        # Reports and doubles of the covered-state checks
        doubles = self._stored_findings(r)
        if doubles:
            double = doubles[0]
            self.predicted.pop(r + 1, None)
            self.safe_from = r + 1

            # The first scrub read after an interval leaves 0 may come interval cycles after the write or one
            # cycle later, so a scrub double takes both
            if double.kind == "scrub":
                self.safe_slack = 1
            self.safe_cause = f"double error in the {double.channel} {double.structure}"
            self.safe_codes = {7}
            self.escalations.append((r, self.safe_cause, []))
            if self.log is not None:
                self.log.info("reference model: escalation predicted in cycle %d (%s)", r, self.safe_cause)
            return

        kept = []
        escalate = None
        for source, named, groups in self.reports_now:
            restored = self._restore_distance(named) if source == "state" else None
            if restored is not None:
                # Drop the report once a later restore has reached the snapshot and replaced the state, before
                # its new target can escalate
                snapshot = named - restored
                if self._restored_since(named, snapshot, r):
                    continue
                earlier = snapshot - 1
                if self._restore_distance(earlier) is not None:
                    escalate = escalate or "state after a restore names a restore cycle"
                kept.append((source, earlier, groups))
            elif source.startswith("stored_") and groups == ("tag",) and (named < 0 or self.discarded(named, r)):
                # The reads of the next cycle used the flipped tag too. A tag report counts a cycle
                # before cycle 0 as discarded, so a checker that has not started drops it.
                if named + 1 >= 0 and not self.discarded(named + 1, r):
                    kept.append((source, named + 1, groups))
            elif self.discarded(named, r) and (groups != ("restore",) or self.classifier.target_dropped(named, r)):
                # A restore check names the restore target, which only a later broadcast drops
                continue
            else:
                kept.append((source, named, groups))
        if not kept and escalate is None:
            return

        oldest = min(named for _, named, _ in kept) if kept else r
        distance = r + 1 - oldest
        k = r + 1
        codes = set()
        if escalate is not None:
            codes = {1, 4}
        if distance > n:
            codes.add(1)
            escalate = escalate or f"distance {distance} above N"
        if kept and oldest < 0:
            codes.add(4)
            escalate = escalate or f"target cycle {oldest} before cycle 0"

        # A retry escalates in every branch that the link waits leave open, or in some
        over = [count + 1 for count in self.retry_counts for retry in self._retry_options(k)
                if retry and count + 1 > self.retry_limit]
        under = [1 for count in self.retry_counts for retry in self._retry_options(k)
                 if not retry or count + 1 <= self.retry_limit]
        if over:
            codes.add(2)
        if escalate is None and over and not under:
            escalate = f"retry {max(over)} above the limit"
        elif escalate is None and over:
            self.maybe_safe[k] = (f"retry {max(over)} above the limit in some link-wait branch", {2})
        if escalate is not None:
            self.safe_from = k
            self.safe_cause = escalate
            self.safe_codes = codes
            self.escalations.append((r, escalate, kept))
            if self.log is not None:
                self.log.info("reference model: escalation predicted in cycle %d (%s)", r, escalate)
            return
        self.predicted[k] = distance
        self.rollbacks.append(Rollback(k, distance, kept))

    def _restore_distance(self, cycle):
        """C' of the lead's restore in cycle, one above the broadcast's for a re-strobe, or None."""
        if cycle in self.broadcasts:
            return self.broadcasts[cycle]
        return self.restrobe_cycles.get(cycle)

    def _restored_since(self, cycle, snapshot, r):
        """Whether a restore after cycle, up to the broadcast of r, went back to snapshot or earlier."""
        restores = list(self.broadcasts.items()) + list(self.restrobe_cycles.items())
        return any(cycle < k <= r and k - distance <= snapshot for k, distance in restores)

    def _retry_options(self, k):
        """Whether a broadcast in cycle k can be a retry: True, False or both."""
        if self.last_broadcast is None:
            return (False,)
        first, last = self.last_broadcast, k - 2
        spread = k - self.last_broadcast - 1
        low = high = 0
        if self.link_wait is not None and last >= first:
            low, high = self.link_wait(first, last)
        options = {spread - high < self.window + 1, spread - low < self.window + 1}
        return tuple(sorted(options))

    def retry_count_options(self, s):
        """Retry counts that a STATUS read with its setup phase in cycle s may return."""
        options = set()

        # The count of broadcast k may be registered at the end of cycle k - 1 or of cycle k
        for delay in (0, 1):
            before = [k for k in self.retry_history if k + delay <= s]
            if not before:
                options.add(0)
                continue
            k = max(before)

            # The count clears at the end of cycle s - 1 once N + 1 of the cycles k to s - 2 were counted
            total = s - 1 - k
            low = high = 0
            if self.link_wait is not None and total > 0:
                low, high = self.link_wait(k, s - 2)
            if total - low >= self.window + 1:
                options.add(0)
            if total - high < self.window + 1:
                options |= self.retry_history[k]
        return options

    def counter_ranges(self, first):
        """Lowest and highest COUNT[0] to COUNT[6] for the events from cycle first on.

        Every detector report counts, also one the coordinator drops, in its report cycle.
        An output report registered in the cycle before an escalation is presented in the
        safe state, where the model stops, so it may or may not be counted. The model sees
        a link report only when it moves a broadcast or escalates, so it gives the lowest
        link count alone.
        """
        index = {"state": 0, "output": 1, "tcm_single": 2, "tcm_double": 3}
        low = [0] * 7
        for r, source, _, _ in self.reports:
            if r >= first and source in index:
                low[index[source]] += 1
        high = list(low)

        # Add the check-bit singles of live TCM reads, which count with no report
        if self.boundary is not None:
            quiet, every = self.boundary.check_single_count(first)
            low[2] += quiet
            high[2] += every
        if self.safe_from is not None:
            for r, reports in self.output_reports.items():
                if r >= max(first, self.safe_from):
                    high[1] += len(reports)
        links = [t for t, _ in self.link_broadcasts if t - 1 >= first]
        if self.safe_codes != {6}:
            links += [t for t in self.link_escalations if t - 1 >= first]
        low[4] = len(links)
        high[4] = None
        low[5] = high[5] = len([k for k in self.broadcasts if k >= first])
        low[6] = high[6] = int(self.safe_from is not None and self.safe_from >= first)
        return list(zip(low, high))

    def _safe_request(self, t, sample):
        if sample is None or "o_safe_state_req" not in sample:
            return

        # Only voting mode degrades, so the record stays zero in lockstep and split mode
        degraded = tuple(sample.get(name, 0) for name in DEGRADE_PORTS)
        if any(degraded):
            self.fail(t, "o_degrade_channel, o_degrade_cause, o_degrade_signature", (0, 0, 0), degraded)
        request = sample["o_safe_state_req"]
        if self.safe_from is None or t < self.safe_from:
            if request == 1:
                self.fail(t, "o_safe_state_req without escalation", 0, 1)
            return
        if request == 1 and self.safe_request_cycle is None:
            self.safe_request_cycle = t
        elif request != 1 and self.safe_request_cycle is not None:
            self.fail(t, "o_safe_state_req dropped before reset", 1, request)
        elif request != 1 and t > self.safe_from + self.safe_timeout:
            self.fail(t, "o_safe_state_req", f"high by cycle {self.safe_from - 1 + self.safe_timeout}", 0)

    def _apply(self, t, pri, chk):
        distance = self.broadcasts.get(t)
        safe = self.in_safe_state(t)
        n = self.window
        for name, view in self.roles(pri, chk):
            track = self.tracks[name]
            ignored = view.stall or safe
            if distance is not None and (name == "pri" or distance >= 2):
                ignored = True
            back = None
            if distance is not None:
                back = distance if name == "pri" else (distance - 2 if distance >= 2 else None)
            self._store_end(t, name, view, ignored, back)
            if not ignored:
                for valid, addr, data in view.rf_writes:
                    if valid:
                        track.rf[addr] = data
                        self._touched(name, ("rf", addr))
                valid, addr, data = view.csr_write
                if valid and view.csr_wr_ready:
                    track.csr[addr] = data
                    track.accepted.append(t)
                    self._touched(name, ("csr", addr))
                    held = [c for c in track.accepted if t - n + 1 <= c <= t]
                    if len(held) > self.slots:
                        self._overflow(t, f"{name} sparse-buffer overflow")

        # Restore every covered register to its value at the start of k - C
        if distance is not None:
            back = {"pri": distance, "chk": distance - 2}
            for name, _ in self.roles(pri, chk):
                if back[name] < 0:
                    continue
                track = self.tracks[name]
                target = t - back[name]

                # The monitor names the writes to drop. More of them than the buffer holds is an overflow.
                dropped = [c for c in track.accepted if target <= c <= t - 1]
                held = [c for c in track.accepted if t - n <= c <= t - 1 and c not in self.monitor_upsets[name]]
                if len(dropped) > len(held):
                    self._overflow(t, f"{name} rollback of C = {back[name]} drops {len(dropped)} writes, "
                                      f"{len(held)} held")
                if target in track.start:
                    rf, csr = track.start[target]
                    track.rf = list(rf)
                    track.csr = list(csr)
                track.accepted = [c for c in track.accepted if c < target]
            for rollback in self.rollbacks:
                if rollback.cycle == t:
                    self.open_rollbacks = [rollback]
                    break
            else:
                rollback = Rollback(t, distance, [])
                self.rollbacks.append(rollback)
                self.open_rollbacks = [rollback]

        # Check that each core loaded its restore
        for rollback in self.open_rollbacks:
            if rollback.cycle == t - 1 and rollback.state_ok is None:
                # A restore flip injected as stimulus is part of what the core loads
                flips = {name: (getattr(self.tracks[name].views.get(t - 1), "restore_flip", 0) or 0)
                         ^ self.restore_forced.get((name, t - 1), 0) for name in ("pri", "chk")}
                expected = self.tracks["pri"].states.get(t - 1 - rollback.distance)
                if expected is not None:
                    expected ^= flips["pri"] ^ self.state_flips.get(("pri", t), 0)
                    expected ^= self._snapshot_mask("pri", t - 1 - rollback.distance)
                rollback.state_ok = expected is not None and pri.state == expected
                if expected is not None and pri.state != expected:
                    self.fail(t, f"i_pri_state after the restore against cycle {t - 1 - rollback.distance}",
                              "the snapshot", "a different state")
                own = rollback.distance - 2
                if chk is None:
                    continue
                expected = self.tracks["chk"].states.get(t - 1 - own)
                if expected is not None:
                    expected ^= flips["chk"] ^ self.state_flips.get(("chk", t), 0)
                    if own > 0:
                        expected ^= self._snapshot_mask("chk", t - 1 - own)
                if own >= 0 and expected is not None and chk.state != expected:
                    self.fail(t, f"i_chk_state after the restore against cycle {t - 1 - own}",
                              "the snapshot", "a different state")

        for name in ("pri", "chk"):
            track = self.tracks[name]
            track.start[t + 1] = (tuple(track.rf), tuple(track.csr))

    def _overflow(self, t, cause):
        # The overflow is registered, so the escalation is decided in t + 1, but either of the next two
        # cycles is taken as its first cycle of the safe state
        if self.safe_from is not None:
            return
        self.safe_from = t + 1
        self.safe_slack = 1
        self.safe_cause = cause
        self.safe_codes = {3}
        self.escalations.append((t, self.safe_cause, []))
        if self.log is not None:
            self.log.info("reference model: escalation predicted from cycle %d or %d (%s)", t + 1, t + 2, cause)

    def monitor_upset(self, cycle, channel, written):
        """Note a write-monitor bit set from outside in cycle, as a write accepted in cycle written."""
        track = self.tracks[channel]
        if written in track.accepted:
            self.fail(cycle, f"{channel} write-monitor upset", f"no write accepted in cycle {written}", "one")
            return
        track.accepted = sorted(track.accepted + [written])
        self.monitor_upsets[channel].add(written)
        self.stored_findings.append(("monitor", cycle, channel, written))

    def scrub_start(self, cycle, interval, word):
        """Follow the scrubbers from an interval written in cycle, with word the next one to read.

        The first read comes interval cycles after the write, and every interval cycles after that.
        """
        self.scrub = (cycle, interval, word)

    def scrub_word(self, t):
        """Walker index of the word that the scrubbers read in cycle t, or None."""
        if self.scrub is None:
            return None
        cycle, interval, word = self.scrub
        if interval <= 0 or t <= cycle or (t - cycle) % interval:
            return None
        return (word + (t - cycle) // interval - 1) % SCRUB_WORDS

    def _touched(self, name, key):
        for rollback in self.open_rollbacks:
            rollback.touched[name].add(key)

    # Covered-state upsets that a test deposits into the stored state
    def upset(self, cycle, channel, structure, location, bits):
        """Note flipped stored bits, present from the start of the given cycle.

        structure and location: "snapshot" and the snapshot's cycle; "ring" or "ring_tag" and
        (write cycle, port); "sparse" or "sparse_tag" and the write cycle; "rf_word" or
        "csr_word" and the address. Data bits come first, then check bits. A tag codeword is
        {check, valid, tag} from bit 0 up.
        """
        store = self.stores[channel]
        store.upsets += 1
        self.store_active[channel] = True
        xlen = self.params["XLEN"]
        self.stored_findings.append(("upset", cycle, channel, structure, location, tuple(bits)))
        if structure == "snapshot":
            store.snapshots.setdefault(location, []).extend(bits)
            return True
        files = store.rf if structure.startswith(("ring", "rf")) else store.csr
        if structure in ("rf_word", "csr_word"):
            word = files.file.get(location)
            target = None
        else:
            write, port = location if isinstance(location, tuple) else (location, 0)
            target = next((e for e in files.entries if e.cycle == write and e.port == port), None)
            if target is None:
                self.fail(cycle, f"{channel} {structure} upset", f"an entry written in cycle {write}", "none held")
                return False
            word = target.word
        if structure.endswith("_tag"):
            width = files.tag_width
            for bit in bits:
                if bit < width:
                    target.tag ^= 1 << bit
                elif bit == width:
                    target.valid ^= 1
                else:
                    target.tag_check_err ^= 1 << (bit - width - 1)
            return True
        if word is None:
            return False
        for bit in bits:
            if bit < xlen:
                word.raw ^= 1 << bit
            else:
                word.check_err ^= 1 << (bit - xlen)
        return True

    def store_location(self, channel, kind, address, cycle):
        """Where a read of address in cycle finds its word: (structure, location) or None."""
        files = self.stores[channel].rf if kind == "rf" else self.stores[channel].csr
        target = files.lookup(address, cycle)
        if target is None:
            return None
        if isinstance(target, Entry):
            return ("ring" if kind == "rf" else "sparse"), ((target.cycle, target.port) if kind == "rf" else target.cycle)
        return f"{kind}_word", address

    def held_entries(self, channel, kind):
        """Entries of the delayed-write ring or the sparse buffer, oldest first."""
        files = self.stores[channel].rf if kind == "rf" else self.stores[channel].csr
        return list(files.entries)

    def _pri_restrobe_seen(self, t):
        view = self.pending.get(t, {}).get("pri")
        return view is not None and bool(view.restore_valid) and bool(view.stall) and not view.rollback_valid

    def _snapshot_mask(self, name, cycle):
        mask = 0
        for bit in self.stores[name].snapshots.get(cycle, ()):
            if bit % 72 < 64:
                mask ^= 1 << (64 * (bit // 72) + bit % 72)
        return mask

    def _snapshot_status(self, name, cycle):
        slices = {}
        for bit in self.stores[name].snapshots.get(cycle, ()):
            slices[bit // 72] = slices.get(bit // 72, 0) ^ (1 << (bit % 72))
        counts = [_ones(value) for value in slices.values() if value]
        if not counts:
            return None
        if max(counts) > 1:
            return "double"

        # Singles in check bits alone leave the loaded state right
        if all(value >> 64 for value in slices.values() if value):
            return "check"
        return "single"

    def _restore_checks(self, k, distance):
        # Syndromes of the restored snapshots, acted on in k + 1
        restrobe = {}
        targets = {"pri": k - distance}
        if distance >= 3:
            targets["chk"] = k - distance + 2
        for name, target in targets.items():
            status = self._snapshot_status(name, target)
            if status is None:
                continue
            self.findings.setdefault(k + 1, []).append(Finding(k + 1, name, "restore", "snapshot", status, None))
            if status != "check":
                restrobe[name] = (status, target)
        if restrobe:
            self.restrobes[k + 1] = restrobe

    def _check_restrobe(self, t, restrobe, pri, chk):
        for name, view in self.roles(pri, chk):
            if name not in restrobe:
                continue
            status, target = restrobe[name]
            if not view.restore_valid:
                self.fail(t, f"o_{name}_restore_valid for the re-strobe of cycle {target}", 1, 0)
                continue
            expected = self.tracks[name].states.get(target)
            if expected is not None:
                expected ^= self.restore_forced.get((name, t), 0)
            if status == "single" and expected is not None and view.restore_state != expected:
                self.fail(t, f"o_{name}_restore_state of the re-strobe against cycle {target}",
                          hex(expected)[:24] + "...", hex(view.restore_state)[:24] + "...")
            if status == "single":
                self.restrobe_loaded.setdefault(t + 1, {})[name] = target
        if "pri" in restrobe:
            self.restrobe_cycles[t] = self.broadcasts[t - 1] + 1
            if chk is not None:
                self.chk_extra_stall.add(t + 2)

    def _store_checks(self, t, pri, chk, broadcast):
        """Tag checks of cycle t, and the read checks of t - 1 decoded in t."""
        for name, view in self.roles(pri, chk):
            store = self.stores[name]
            age = 1 if name == "pri" else 3
            now = self.findings.setdefault(t, [])

            # Decode last cycle's reads. A register read port fetches the check bits in this cycle, so an
            # upset check bit deposited at its start counts; the control read port registered its whole
            # codeword. The lowest port's single of each structure is repaired, check-bit singles included.
            for structure, reads in self.read_checks.pop((name, t - 1), []):
                files = store.rf if structure == "rf" else store.csr
                repair = None
                for port, target, data_errors, check_errors, from_file, source in reads:
                    if from_file and not files.live(target):
                        continue
                    if check_errors is None:
                        check_errors = _ones(target.check_err)
                    errors = 2 if data_errors is None else data_errors + check_errors
                    if errors == 1:
                        status = "single" if data_errors else "check"
                        now.append(Finding(t, name, "read", structure, status, t - age, target, port, source))
                        repair = repair or target
                    elif errors:
                        now.append(Finding(t, name, "read", structure, "double", t - age, target, port, source))
                if repair is not None:
                    store.repairs.setdefault(t + 1, []).append(repair)

            # Decode last cycle's scrub read. A single is counted with no report and repaired when the
            # file's repair port is free.
            index = self.scrub_word(t - 1)
            if index is not None:
                files = store.rf if index < REG_COUNT else store.csr
                word = files.file.get(index if index < REG_COUNT else index - REG_COUNT)
                errors = word.errors() if word is not None and files.live(word) else 0
                if errors == 1:
                    now.append(Finding(t, name, "scrub", "scrub", "check", None, word, index))
                    repairs = store.repairs.setdefault(t + 1, [])
                    if not any(files.live(other) for other in repairs):
                        repairs.append(word)
                elif errors:
                    now.append(Finding(t, name, "scrub", "scrub", "double", None, word, index))

            # Check every tag codeword, the entries written last cycle included
            for files, structure in ((store.rf, "ring"), (store.csr, "sparse")):
                for entry in files.entries:
                    errors = entry.tag_errors()
                    if errors == 1:
                        status = "check" if entry.tag_check_err else "single"
                        now.append(Finding(t, name, "tag", structure + "_tag", status, t - age, entry))
                        store.corrections.setdefault(t, []).append(entry)
                    elif errors:
                        now.append(Finding(t, name, "tag", structure + "_tag", "double", t - age, entry))

            # Note this cycle's reads with the errors known now, to decode in the next one. A read of an
            # entry whose tag codeword is in error is left to the tag check.
            noted = []
            for files, structure, addresses in ((store.rf, "rf", view.rf_rd_addr),
                                                (store.csr, "csr", [view.csr_rd_addr])):
                reads = []
                for port, address in enumerate(addresses):
                    target = files.lookup(address, t)
                    from_file = not isinstance(target, Entry)
                    source = None
                    if not from_file:
                        if target.tag_errors():
                            continue
                        source = target
                        target = target.word
                    if target is None:
                        continue
                    if target.ref is None:
                        reads.append((port, target, None, 0, from_file, source))
                    elif structure == "csr":
                        reads.append((port, target, _ones(target.raw ^ target.ref), _ones(target.check_err),
                                      from_file, source))
                    else:
                        reads.append((port, target, _ones(target.raw ^ target.ref), None, from_file, source))
                noted.append((structure, reads))
            self.read_checks[(name, t)] = noted
            self.read_checks.pop((name, t - 2), None)

    # Structure codes of the log entry
    DOUBLE_CODES = {"rf": 0, "ring_tag": 1, "csr": 2, "sparse_tag": 3, "scrub": 4, "snapshot": 5}

    def _stored_findings(self, r):
        findings = self.findings.pop(r, [])
        self.classifier.note_findings(r, findings)
        reporters = set()
        doubles = []
        for finding in findings:
            self.stored_findings.append(("finding", r, finding.channel, finding.kind, finding.structure,
                                         finding.status, finding.named))
            # A check-bit single is counted and repaired with no report
            if finding.status in ("single", "check") and finding.kind != "restore_check":
                self.single_cycles[finding.channel].add(r)
            if finding.status == "double":
                doubles.append(finding)
            elif finding.status == "single" and finding.kind != "restore":
                reporters.add(finding.channel)
                groups = {"tag": ("tag",), "restore_check": ("restore",)}.get(finding.kind, ())
                self._report(r, "stored_" + finding.channel, finding.named, groups)
        doubles.sort(key=lambda f: f.channel != "pri")
        if reporters or doubles:
            self.covered_log[r] = (reporters, doubles[0] if doubles else None)
        return doubles

    def covered_log_bits(self, r):
        """Bits [18:12] of the log entry whose report cycle is r."""
        reporters, double = self.covered_log.get(r, (set(), None))
        bits = (int("pri" in reporters) << 6) | (int("chk" in reporters) << 5)
        if double is not None:
            bits |= (1 << 4) | (int(double.channel == "chk") << 3) | self.DOUBLE_CODES[double.structure]
        return bits

    def stored_reports(self, first=0):
        """Covered-state reports from cycle first on, as (cycle, source, named)."""
        return [(r, source, named) for r, source, named, _ in self.reports
                if r >= first and source.startswith("stored_")]

    def _store_end(self, t, name, view, ignored, back):
        store = self.stores[name]
        for word in store.repairs.pop(t, []):
            if store.rf.live(word) or store.csr.live(word):
                word.repair()
        for entry in store.corrections.pop(t, []):
            entry.correct_tag()

        # Clear what a rollback drops before the oldest entries retire
        if back is not None:
            store.rf.clear(t - back)
            store.csr.clear(t - back)
        store.rf.retire(t)
        store.csr.retire(t)
        writes = [(1, addr, data) if valid and not ignored else (0, 0, 0) for valid, addr, data in view.rf_writes]
        store.rf.write(t, writes)
        valid, addr, data = view.csr_write
        write = (1, addr, data) if valid and view.csr_wr_ready and not ignored else (0, 0, 0)
        store.csr.write(t, [write])
        for old in [c for c in store.snapshots if c < t - 3 * self.window]:
            del store.snapshots[old]

    # Record the SoC-side transfers for the golden run
    def _record_soc(self, t, s):
        soc = self.soc
        if self.in_safe_state(t):
            return
        if s.get("o_m_axi_awvalid") == 1 and s.get("i_m_axi_awready") == 1:
            soc["aw"].append(tuple(s["o_m_axi_" + name] for name in AW_NAMES))
        if s.get("o_m_axi_wvalid") == 1 and s.get("i_m_axi_wready") == 1:
            soc["w"].append((s["o_m_axi_wdata"], s["o_m_axi_wstrb"], s["o_m_axi_wlast"]))
        if s.get("o_m_axi_arvalid") == 1 and s.get("i_m_axi_arready") == 1:
            soc["ar"].append(tuple(s["o_m_axi_" + name] for name in AR_NAMES))
        if s.get("i_m_axi_bvalid") == 1 and s.get("o_m_axi_bready") == 1:
            soc["b"].append((s["i_m_axi_bid"], s["i_m_axi_bresp"]))
        if s.get("i_m_axi_rvalid") == 1 and s.get("o_m_axi_rready") == 1:
            soc["r"].append((s["i_m_axi_rid"], s["i_m_axi_rdata"], s["i_m_axi_rresp"], s["i_m_axi_rlast"]))
        if s.get("i_irq_valid") == 1 and s.get("o_irq_ready") == 1:
            soc["irq"].append(s["i_irq_id"])
        if self.last_tcm is not None and secded_decode is not None:
            status, data = secded_decode(s["i_tcm_rdata"])
            if status == "double":
                self.tcm_double.add(self.last_tcm)
            else:
                self.tcm_reads[self.last_tcm] = data
        self.last_tcm = s["o_tcm_addr"] if s.get("o_tcm_req") == 1 else None

    # Summaries for the tests
    def invariant_summary(self):
        lines = []
        for rollback in self.rollbacks:
            if rollback.cycle not in self.broadcasts:
                continue
            lines.append(f"k={rollback.cycle} C={rollback.distance} restored state "
                         f"{'loaded' if rollback.state_ok else 'not checked' if rollback.state_ok is None else 'WRONG'}, "
                         f"registers read back before rewrite: pri {len(rollback.verified['pri'])}, "
                         f"chk {len(rollback.verified['chk'])}")
        return lines

    def throttle_figure(self, name="pri"):
        return self.throttle[name] / max(self.cycles, 1)

    # Run the same program fault-free, fed by the SoC side's transfers
    def golden(self, limit=200000, poison=None):
        model = CoreModel(self.params, self.seed, **self.core_options)
        return Golden(model, self.soc, self.tcm_reads, self.tcm_double, poison).run(limit)

    def check_final(self, pri, chk):
        """Compare both channels at their quiet point with the golden run."""
        # Take the poison flag of each committed TCM read from the run, which the boundary
        # model checked, because a poison entry serves only the reads of its lifetime.
        last = max(self.tracks["pri"].views, default=0)
        poison = [flag for cycle, _, flag in getattr(pri, "tcm_consumed", ()) if not self.discarded(cycle, last)]
        golden = self.golden(poison=poison if hasattr(pri, "tcm_consumed") else None)
        cycle = max(self.tracks["pri"].views, default=0)
        for failure in golden.failures:
            self.fail(cycle, "golden run: " + failure[0], failure[1], failure[2])
        if not golden.finished:
            self.fail(cycle, "golden run", "reaches the end of the program", "stopped early")
            return golden
        layout = pri.layout
        for name, core in self.roles(pri, chk):
            if core.state != golden.state:
                diff = golden.state ^ core.state
                fields = sorted({layout.field_of(b) for b in range(layout.state_w) if (diff >> b) & 1})
                self.fail(cycle, f"{name} final state list against the golden run", "equal",
                          "differs in " + ", ".join(fields))
            for addr in range(REG_COUNT):
                seen = core.dump_rf.get(addr)
                if seen != golden.rf[addr]:
                    self.fail(cycle, f"{name} final x{addr} against the golden run", hex(golden.rf[addr]),
                              "not read" if seen is None else hex(seen))
            for addr in range(CSR_COUNT):
                seen = core.dump_csr.get(addr)
                if seen != golden.csr[addr]:
                    self.fail(cycle, f"{name} final control register {addr} against the golden run",
                              hex(golden.csr[addr]), "not read" if seen is None else hex(seen))
            track = self.tracks[name]
            if track.rf != golden.rf or track.csr != golden.csr:
                self.fail(cycle, f"{name} tracked covered state against the golden run", "equal", "differs")
        return golden


class Golden:
    """The channel program run against an ideal block, with no faults and no waits."""

    def __init__(self, model, soc, tcm_reads, tcm_double, poison=None):
        self.model = model
        self.soc = soc
        self.tcm_reads = tcm_reads
        self.tcm_double = tcm_double
        self.poison = None if poison is None else deque(poison)
        self.failures = []
        self.finished = False
        self.state = None
        self.rf = [0] * REG_COUNT
        self.csr = [0] * CSR_COUNT
        self.cycles = 0

    def _bind_responses(self, requests, responses, beats_of):
        """Give each response to the oldest open request with its ID, as AXI4 orders them."""
        bound = [[] for _ in requests]
        open_by_id = {}
        for index, request in enumerate(requests):
            open_by_id.setdefault(request[0], deque()).append(index)
        for response in responses:
            queue = open_by_id.get(response[0])
            if not queue:
                self.failures.append(("response with no open request", "a request", response[:1]))
                continue
            index = queue[0]
            bound[index].append(response)
            if len(bound[index]) >= beats_of(requests[index]):
                queue.popleft()
        return bound

    def run(self, limit):
        m = self.model
        lay = m.layout
        soc = self.soc
        r_beats = self._bind_responses(soc["ar"], soc["r"], lambda ar: ar[2] + 1)
        b_resps = self._bind_responses(soc["aw"], soc["b"], lambda aw: 1)
        issued_ar = issued_aw = issued_w = 0
        deliver_r = deque()
        deliver_b = deque()
        irqs = deque(soc["irq"])
        tcm_next = None
        state = m.initial()
        rf = self.rf
        csr = self.csr
        mismatch = set()

        for cycle in range(limit):
            s = lay.unpack(state)
            addrs, csr_addr = m.read_addresses(s)
            inp = Inputs(m.read_ports)
            inp.awready = inp.wready = inp.arready = 1
            inp.csr_wr_ready = 1
            if deliver_r:
                inp.rvalid = 1
                inp.rid, inp.rdata, inp.rresp, inp.rlast = deliver_r[0]
            if deliver_b:
                inp.bvalid = 1
                inp.bid, inp.bresp = deliver_b[0]
            if irqs:
                inp.irq_valid = 1
                inp.irq_id = irqs[0]
            if tcm_next is not None:
                flag = None
                if self.poison is not None:
                    flag = self.poison.popleft() if self.poison else 0
                if flag == 1 or (flag is None and tcm_next in self.tcm_double):
                    inp.tcm_poison = 1
                elif tcm_next in self.tcm_reads:
                    inp.tcm_data = self.tcm_reads[tcm_next]
                else:
                    self.failures.append((f"TCM word {tcm_next} never read on the SoC side", "a read", "none"))
            reads = [rf[a] for a in addrs]
            out, nxt = m.step(state, inp, reads, csr[csr_addr])

            # Compare the requests with the committed egress traffic in order
            if out.awvalid:
                if issued_aw >= len(soc["aw"]):
                    self.failures.append((f"AW {issued_aw} on the egress", out.aw, "missing"))
                    return self
                if soc["aw"][issued_aw] != out.aw and "aw" not in mismatch:
                    mismatch.add("aw")
                    self.failures.append((f"egress AW {issued_aw}", out.aw, soc["aw"][issued_aw]))
                deliver_b.extend(b_resps[issued_aw])
                issued_aw += 1
            if out.wvalid:
                beat = (out.wdata, out.wstrb, out.wlast)
                if issued_w >= len(soc["w"]):
                    self.failures.append((f"W beat {issued_w} on the egress", "a beat", "missing"))
                    return self
                if soc["w"][issued_w] != beat and "w" not in mismatch:
                    mismatch.add("w")
                    self.failures.append((f"egress W beat {issued_w}", beat, soc["w"][issued_w]))
                issued_w += 1
            if out.arvalid:
                if issued_ar >= len(soc["ar"]):
                    self.failures.append((f"AR {issued_ar} on the egress", out.ar, "missing"))
                    return self
                if soc["ar"][issued_ar] != out.ar and "ar" not in mismatch:
                    mismatch.add("ar")
                    self.failures.append((f"egress AR {issued_ar}", out.ar, soc["ar"][issued_ar]))
                deliver_r.extend(r_beats[issued_ar])
                issued_ar += 1
            if inp.rvalid and out.rready:
                deliver_r.popleft()
            if inp.bvalid and out.bready:
                deliver_b.popleft()
            if inp.irq_valid and out.irq_ack:
                irqs.popleft()
            tcm_next = out.tcm_addr if out.tcm_req else None

            # Write the ideal register and control files
            for valid, addr, data in out.rf_wr:
                if valid:
                    rf[addr] = data
            if out.csr_wr_valid:
                csr[out.csr_wr_addr] = out.csr_wr_data
            state = nxt
            self.cycles = cycle + 1
            if lay.unpack(state)["mode"] == MODE_DONE and not irqs and not deliver_r and not deliver_b:
                self.finished = True
                break

        for name, used in (("aw", issued_aw), ("w", issued_w), ("ar", issued_ar)):
            if self.finished and used != len(soc[name]):
                self.failures.append((f"egress {name.upper()} count", used, len(soc[name])))
        self.state = state
        return self
