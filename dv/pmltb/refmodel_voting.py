# Voting-mode reference model

from pmltb.core import SKEWED_NAMES
from pmltb.faultclass import (CAUSES, COMPARATOR, COVERED_CHANNEL, GROUP_INDEX, PARITY, Classifier, Record,
                              comparator_signature, covered_signature, detector_of, first_cause, odd_of,
                              parity_signature, suspect_of)
from pmltb.modes import CHANNELS, CODES, Mode
from pmltb.refmodel import (DEGRADE_PORTS, GROUP_ORDER, ChannelStore, Finding, RefModel, Rollback, Track,
                            _ones)
from pmltb.voting import PAIRS, Timeline, odd_role, verdict

# Skew-line parity check points and the age of their reports
TAP_AGE = {"tap1": 2, "tap2": 3}


class Degradation:
    """The record of one degradation: from cycle, fenced channel, replaced cause and signature."""

    def __init__(self, cycle, channel, cause, signature, report):
        self.cycle = cycle
        self.channel = channel
        self.cause = cause
        self.signature = signature
        self.report = report

    def outputs(self):
        return (CODES[self.channel], self.cause, self.signature)

    def register(self):
        """DEGRADATION: [23:0] signature, [25:24] fenced channel, [28:26] cause."""
        return self.signature | (CODES[self.channel] << 24) | (self.cause << 26)

    def __str__(self):
        return (f"degradation from cycle {self.cycle} (report {self.report}): {self.channel} fenced, cause "
                f"{self.cause}, signature 0x{self.signature:06x}")


class VotingClassifier(Classifier):
    """Signatures, retry runs and records with physical channels, the odd channel and delay-stage parity."""

    def reset(self):
        super().reset()
        self.repairs = {channel: set() for channel in CHANNELS}
        self.odd = {}

    def restore_strobe(self, k, distance, restrobe):
        ref = self.ref
        for channel in ref.timeline.mode_at(k).running:
            own = ref.timeline.own_distance(channel, k, distance)
            if not own:
                continue
            target = k - own
            status, slice_index = self._snapshot_double(channel, target)
            if status == "double":
                self.restore_doubles[(k + 1, channel)] = slice_index
            if channel in restrobe:
                self.pending.setdefault(k + 2, []).append((channel, target, k - distance, "re-strobe", k))
            else:
                self.pending.setdefault(k + 1, []).append((channel, target, k - distance, "broadcast", k))

    def slots(self, r, reports):
        ref = self.ref
        slots = {}
        groups = 0
        for source, _, names in ref.reports_now:
            if source == "state":
                groups |= 1
            elif source == "output":
                for name in names:
                    groups |= 1 << GROUP_INDEX[name]
        odd = ref.odd_code(r)
        parity = ref.parity_signature(r)
        if parity is not None:
            slots["parity"] = parity
        for source, _, _ in reports:
            if source in ("state", "output"):
                slots["comparator"] = comparator_signature(groups, odd)
            elif source.startswith("tcm_"):
                slots["tcm"] = self._tcm_signature(r)
            elif source.startswith("stored_"):
                channel = source[len("stored_"):]
                signature = self.covered.get(r, {}).get(channel)
                if signature is not None:
                    slots[channel] = signature
            elif source.startswith("link"):
                port = int(source[4:]) if source[4:].isdigit() else 0
                slots[f"link{port}"] = (5 << 21) | (port & 1)
        return slots

    def _tcm_signature(self, r):
        return (4 << 21) | (self._tcm_address(r) & 0xFFFF)

    def fence(self):
        """The fence ends the retry run and its candidates."""
        self.run = None

    def would_escalate(self, r, codes, kept, doubles):
        """The record that report cycle r would give, without taking it."""
        cause = first_cause(codes)
        if doubles:
            slots = dict(self.covered.get(r, {}))
        else:
            slots = self.slots(r, kept)
        record = Record(cycle=r + 1, report=r, cause=cause, causes=frozenset(codes))
        survivors = {}
        if cause == CAUSES["retry"] and self.run is not None:
            survivors = self._survivors(r, slots)
        if survivors:
            record.permanent = 1
            record.signature = self.first_signature({name: sig for name, (sig, _) in survivors.items()})
        else:
            record.signature = self.first_signature(slots)
        record.suspect = suspect_of(record.signature)
        return record, survivors


def channel_of(signature):
    """The channel that a signature names, "parity" for a delay-stage parity one, or None."""
    detector = detector_of(signature)
    if detector in COVERED_CHANNEL:
        return COVERED_CHANNEL[detector]
    if detector == PARITY:
        return "parity"
    if detector == COMPARATOR:
        return {1: "pri", 2: "chk", 3: "third"}.get(odd_of(signature))
    return None


class VotingModel(RefModel):
    """Three channels at skews 0, 1 and 2, the voter, delay-stage parity and degradation."""

    physical_keys = True

    def __init__(self, params, log=None, core_options=None, seed=1, strict=False, build="large", boundary=None):
        self.shared_boundary = boundary
        super().__init__(params, log=log, core_options=core_options, seed=seed, strict=strict, build=build)
        if boundary is not None:
            self.boundary = boundary
        self.classifier = VotingClassifier(self, Finding)
        self.degrade_enabled = True
        self.selftest_period = 0
        self.roles_start = Mode(CHANNELS, "pri")
        self.reset()

    # Everything a core-domain reset clears, CONTROL [4] and SELFTEST_PERIOD included
    def reset(self):
        super().reset()
        self.degrade_enabled = True
        self.selftest_period = 0
        self.tracks = {channel: Track(channel) for channel in CHANNELS}
        self.stores = {channel: ChannelStore(self.params) for channel in CHANNELS}
        self.store_active = {channel: False for channel in CHANNELS}
        self.single_cycles = {channel: set() for channel in CHANNELS}
        self.throttle = {channel: 0 for channel in CHANNELS}
        self.csr_writes = {channel: 0 for channel in CHANNELS}
        self.stall_cycles = {channel: 0 for channel in CHANNELS}
        self.timeline = Timeline(getattr(self, "roles_start", Mode(CHANNELS, "pri")), self.window)
        self.mode_roles = self.timeline.start
        self.pair_results = {}
        self.latent_cycles = set()
        self.odd_cycles = {}
        self.odd_options = {}
        self.parity_reports = {}
        self.parity_found = {}
        self.operand_flips = {}
        self.presented_flips = {}
        self.deferrals = {}
        self.degradation = None
        self.degradations = []
        self.fences = {}
        self.would = {}
        self.restore_as_double = {}
        self.log_entries = []
        self.restrobe_channels = {}
        if hasattr(self, "classifier") and isinstance(self.classifier, VotingClassifier):
            self.classifier.reset()
        if self.boundary is not None:
            self.boundary.restrobe_of = self._lead_void_or_restrobe
            self.boundary.skew_skip = self._check_stalled
            self.boundary.distance_of = self.lead_distance

    def _check_stalled(self, t):
        # What a trailing channel is shown in a stalled cycle is left open, so only its working cycles are checked
        check = self.timeline.mode_at(t).check
        return check is None or self.timeline.stalled(check, t)

    def set_mode(self, roles):
        self.roles_start = roles
        self.mode_roles = roles
        self.mode = roles.name
        self.lead = roles.lead
        self.check_channel = roles.check
        self.split = False
        self.timeline = Timeline(roles, self.window)
        if self.boundary is not None:
            self.boundary.lead = roles.lead
            self.boundary.check = roles.check
            self.boundary.split = False
            self.boundary.restrobe_of = self._lead_void_or_restrobe
            self.boundary.skew_skip = self._check_stalled
            self.boundary.distance_of = self.lead_distance

    def set_degradation(self, enabled):
        """Follow CONTROL [4], which enables degradation."""
        self.degrade_enabled = bool(enabled)

    def set_selftest(self, period):
        """Follow SELFTEST_PERIOD, which makes the odd channel of a report uncertain while self-tests run."""
        self.selftest_period = period

    def fail(self, cycle, what, expected, seen):
        # Messages name physical ports already
        kind = what.split(" of cycle")[0].split(" for x")[0]
        self.kinds[kind] = self.kinds.get(kind, 0) + 1
        if self.kinds[kind] > 4:
            return
        from pmltb.refmodel import Failure
        failure = Failure(cycle, what, expected, seen)
        self.failures.append(failure)
        if self.log is not None and len(self.failures) <= 25:
            self.log.error("reference model: %s", failure)
        if self.strict:
            raise AssertionError(str(failure))

    # Hooks for the tests
    def fence_for(self, cycle):
        """The channel that a degradation fences from the given cycle, for the environment."""
        return self.fences.get(cycle)

    def parity_fault(self, point, cycle, groups=0):
        """A delay-stage parity error found at a check point in a cycle.

        For a skew-line tap, cycle is the cycle in which the stage's output holds the error, and the model
        reports it only if the tap's channel runs unstalled then. For an operand (lead, mid or check) it is
        the compare cycle and groups the groups with the error.
        """
        self.parity_found.setdefault(cycle, []).append((point, groups))

    def operand_flip(self, role, cycle, groups):
        """A comparator operand of one role that differs in the given groups in a compare cycle."""
        flips = self.operand_flips.setdefault((role, cycle), set())
        flips.update(groups)

    def presented_flip(self, channel, cycle, port, mask):
        """A presentation that a test changes for one channel in one of its cycles, as port XOR mask."""
        masks = self.presented_flips.setdefault((channel, cycle), {})
        masks[port] = masks.get(port, 0) ^ mask

    def roles_at(self, cycle):
        return self.timeline.mode_at(cycle)

    def lead_distance(self, t, own):
        """The broadcast's C in the lead's timeline from the distance on the lead's port, C - s(k - C)."""
        lead = self.timeline.lead_at(t)
        predicted = self.predicted.get(t)
        if predicted is not None and self.timeline.own_distance(lead, t, predicted) == own:
            return predicted
        for distance in range(own, own + 3):
            if self.timeline.own_distance(lead, t, distance) == own:
                return distance
        return own

    def _lead_void_or_restrobe(self, t):
        if t in self.timeline.voids:
            return True
        lead = self.timeline.lead_at(t)
        view = self.pending.get(t, {}).get(lead)
        return view is not None and bool(view.restore_valid) and bool(view.stall) and not view.rollback_valid

    def discarded(self, cycle, upto):
        return self.timeline.discarded(cycle, upto)

    # One cycle, once every running channel and the SoC side of it are known
    def end_cycle(self, t, sample=None):
        views = self.pending.pop(t, {})
        timeline = self.timeline
        mode = timeline.mode_at(t)
        if any(channel not in views for channel in mode.running):
            return
        n = self.window
        self.cycles += 1
        for channel, view in views.items():
            track = self.tracks[channel]
            track.views[t] = view
            track.states[t] = view.state
        self.reports_now = []
        lead = views[mode.lead]

        # Enter the safe state where it was decided, or find an escalation that the model cannot decide
        if self.safe_from is None and t >= 2 and all(views[c].stall for c in mode.running) \
                and t not in timeline.restrobes and t not in timeline.voids and t not in self.predicted:
            held = self.boundary.held_window if self.boundary is not None else None
            if held is not None and t >= held[0] + 2:
                self._enter_safe(t, "held data", {6})
            elif self.link_check is not None and self.link_check(t, None):
                allowed = self.link_check(t, None)
                self._enter_safe(t, "link report", set(allowed) if isinstance(allowed, (set, frozenset)) else {2, 5})
                self.link_escalations.append(t)
            else:
                self.fail(t, f"o_{mode.lead}_stall and every running stall high with no escalation predicted", 0, 1)
                self._enter_safe(t, "unpredicted", set())
        if self.safe_from is not None and self.safe_slack and t == self.safe_from and not lead.stall:
            self.safe_from += 1
            self.safe_slack = 0
        timeline.safe_from = self.safe_from
        safe = self.in_safe_state(t)

        for view in views.values():
            if view.unknown:
                self.fail(t, f"unknown value on {view.channel} inputs", "0 or 1", ", ".join(view.unknown[:6]))

        # Check the broadcast of this cycle
        # The lead's port gives its own distance, which differs from C only for a target before a lead fence
        seen = self.lead_distance(t, lead.rollback_distance) if lead.rollback_valid else None
        predicted = self.predicted.pop(t, None)
        if seen is not None and seen != predicted and self.link_check is not None \
                and (predicted is None or seen > predicted) and self.link_check(t, seen):
            self.link_broadcasts.append((t, seen))
            predicted = seen
            for rollback in self.rollbacks:
                if rollback.cycle == t:
                    rollback.distance = seen
                    rollback.reports.append(("link", t - seen, ()))
        if predicted is not None and seen is None:
            self.fail(t, f"o_{mode.lead}_rollback_valid", f"broadcast with C = {predicted}", "no broadcast")
        elif predicted is None and seen is not None:
            self.fail(t, f"o_{mode.lead}_rollback_valid", "no broadcast", f"broadcast with C = {seen}")
        elif predicted is not None and seen != predicted:
            self.fail(t, f"o_{mode.lead}_rollback_distance", timeline.own_distance(mode.lead, t, predicted),
                      lead.rollback_distance)
        if seen is not None:
            self.broadcasts[t] = seen
            timeline.broadcast(t, seen)
            self._check_restore(t, seen, views)
            self._count_retry(t)
            self._restore_checks(t, seen)
            self.classifier.restore_strobe(t, seen, self.restrobes.get(t + 1, {}))
        else:
            restrobe = self.restrobes.get(t, {})
            for channel, view in views.items():
                if view.restore_valid and channel not in restrobe:
                    self.fail(t, f"o_{channel}_restore_valid without a broadcast", 0, 1)
                if view.rollback_valid and channel != mode.lead:
                    self.fail(t, f"o_{channel}_rollback_valid without a broadcast", 0, 1)
            if restrobe:
                self._check_restrobe(t, restrobe, views)
        self.restrobes.pop(t, None)
        for channel, target in self.restrobe_loaded.pop(t, {}).items():
            view = views.get(channel)
            expected = self.tracks[channel].states.get(target)
            if view is not None and expected is not None and view.state != expected:
                self.fail(t, f"i_{channel}_state after the re-strobe against its cycle {target}", "the snapshot",
                          "a different state")

        # Check every running channel's stall by the one stall rule
        for channel in mode.running:
            view = views[channel]
            expected = safe or timeline.stalled(channel, t)
            if bool(view.stall) != bool(expected):
                self.fail(t, f"o_{channel}_stall ({mode.role(channel)} channel)", int(bool(expected)), view.stall)
            if view.stall:
                self.stall_cycles[channel] += 1

        # Check read data against the covered state at the start of the cycle
        if not safe:
            for channel in mode.running:
                self._check_reads(t, channel, views[channel], self.tracks[channel])

        # Check the lead's control-register ready and the presentations of the channels that trail it
        if not safe:
            track = self.tracks[mode.lead]
            accepted = [c for c in track.accepted if t - n + 1 <= c <= t - 1]
            ready = 1 if len(accepted) < self.slots and not lead.stall else 0
            if lead.csr_wr_ready != ready:
                self.fail(t, f"o_{mode.lead}_csr_wr_ready", ready, lead.csr_wr_ready)
            self._check_presented(t, mode, views)
        for channel, view in views.items():
            if view.csr_write[0] and not view.stall:
                if view.csr_wr_ready:
                    self.csr_writes[channel] += 1
                else:
                    self.throttle[channel] += 1

        # Run the comparator, the stored-state checks and the coordinator
        if not safe:
            self.classifier.restore_checks(t, views)
            self._store_checks(t, views)
            self._compare(t)
            self._coordinate(t)
            self._decide_deferral(t)
            self.classifier.end_report_cycle(t)
        else:
            # Pairs whose cycles were worked before the safe state are still compared, and their reports count
            self._compare(t)

        # Every comparator report counts by its odd channel, also one that the coordinator drops
        if any(source in ("state", "output") for source, _, _ in self.reports_now):
            self.odd_code(t)
        self.classifier.late_escalation(t)
        self._safe_request(t, sample)
        self._check_degrade_outputs(t, sample)

        # Apply the writes of this cycle, then the rollback at its end
        self._apply(t, views)
        if sample is not None:
            self._record_soc(t, sample)
        keep = 8 * n + 16
        for track in self.tracks.values():
            track.trim(t, keep)
        for table in (self.external_groups, self.state_flips, self.presented_flips):
            for key in [key for key in table if key[1] < t - keep]:
                del table[key]
        self.pair_results.pop(t - 4 * n, None)

    def _enter_safe(self, t, cause, codes):
        self.predicted.pop(t, None)
        self.safe_from = t
        self.safe_cause = cause
        self.safe_codes = codes
        self.escalations.append((t - 1, cause, []))
        self.timeline.safe_from = t

    def _count_retry(self, t):
        counts = set()
        for count in self.retry_counts:
            for retry in self._retry_options(t):
                if not retry:
                    counts.add(0)
                elif count + 1 <= self.retry_limit or t in self.deferrals:
                    counts.add(count + 1)
        self.retry_counts = counts or {0}
        self.retry_count = max(self.retry_counts)
        self.retry_history[t] = frozenset(self.retry_counts)
        self.last_broadcast = t

    # Restores of every running channel, each by its own distance C - s(k - C)
    def _check_restore(self, t, distance, views):
        timeline = self.timeline
        mode = timeline.mode_at(t)
        if not 1 <= distance <= self.window:
            self.fail(t, f"o_{mode.lead}_rollback_distance range", f"1..{self.window}", distance)
        for channel in mode.running:
            view = views[channel]
            own = timeline.own_distance(channel, t, distance)
            track = self.tracks[channel]
            if own is None:
                if view.rollback_valid or view.restore_valid:
                    self.fail(t, f"o_{channel} rollback for C = {distance} below its skew", "none",
                              "rollback or restore")
                continue
            if not view.rollback_valid or view.rollback_distance != own:
                self.fail(t, f"o_{channel}_rollback_valid/distance for C = {distance}", f"1, {own}",
                          f"{view.rollback_valid}, {view.rollback_distance}")
            if not view.restore_valid:
                self.fail(t, f"o_{channel}_restore_valid in the broadcast cycle", 1, 0)
                continue
            target = t - own
            expected = track.states.get(target)
            if expected is None:
                continue
            if own:
                expected ^= self._snapshot_mask(channel, target)
            expected ^= self.restore_forced.get((channel, t), 0)
            if view.restore_state != expected:
                self.fail(t, f"o_{channel}_restore_state against i_{channel}_state of its cycle {target} "
                             f"(distance {own})", hex(track.states[target])[:24] + "...",
                          hex(view.restore_state)[:24] + "...")

    def _restore_checks(self, k, distance):
        restrobe = {}
        for channel in self.timeline.mode_at(k).running:
            own = self.timeline.own_distance(channel, k, distance)
            if not own:
                continue
            target = k - own
            status = self._snapshot_status(channel, target)
            if status is None:
                continue
            self.findings.setdefault(k + 1, []).append(
                Finding(k + 1, channel, "restore", "snapshot", status, k - distance))
            if status != "check":
                restrobe[channel] = (status, target)
        if restrobe:
            self.restrobes[k + 1] = restrobe
            lead = self.timeline.lead_at(k)
            if lead in restrobe:
                self.timeline.restrobe(k + 1)
                self.restrobe_cycles[k + 1] = distance + 1

    def _check_restrobe(self, t, restrobe, views):
        for channel, (status, target) in restrobe.items():
            view = views.get(channel)
            if view is None:
                continue
            if not view.restore_valid:
                self.fail(t, f"o_{channel}_restore_valid for the re-strobe of its cycle {target}", 1, 0)
                continue
            expected = self.tracks[channel].states.get(target)
            if status == "single" and expected is not None and view.restore_state != expected:
                self.fail(t, f"o_{channel}_restore_state of the re-strobe against its cycle {target}",
                          hex(expected)[:24] + "...", hex(view.restore_state)[:24] + "...")
            if status == "single":
                self.restrobe_loaded.setdefault(t + 1, {})[channel] = target

    def _check_presented(self, t, mode, views):
        for channel in (mode.mid, mode.check):
            if channel is None or views[channel].stall:
                continue
            skew = self.timeline.skew(channel, t)
            source = self.timeline.lead_at(t - skew)
            earlier = self.tracks[source].views.get(t - skew)
            if earlier is None:
                continue

            # The boundary model checks the check channel's first fields against the lead's samples
            first = SKEWED_NAMES.index("csr_wr_ready") if channel == mode.check and self.boundary is not None else 0
            forced = self.boundary.forced if self.boundary is not None else {}
            for index in range(first, len(SKEWED_NAMES)):
                name = SKEWED_NAMES[index]
                expected = earlier.skewed[index] \
                    ^ forced.get(("pri", t - skew), {}).get("o_pri_" + name, 0) \
                    ^ self.presented_flips.get((channel, t), {}).get(name, 0)
                if views[channel].skewed[index] != expected:
                    self.fail(t, f"o_{channel}_{name} against o_{source} of cycle {t - skew}", hex(expected),
                              hex(views[channel].skewed[index]))

    # The voter: every pair compared at the one compare point, in cycle t for the lead's cycle t - 2
    def _operand(self, role, t):
        """(channel, view) of a role's operand at the compare point of cycle t."""
        timeline = self.timeline
        delay = {"lead": 2, "mid": 1, "check": 0}[role]
        channel = getattr(timeline.mode_at(t - delay), role)
        if channel is None or channel not in timeline.mode_at(t).running:
            return None, None
        return channel, self.tracks[channel].views.get(t - delay)

    def _parity(self, t, results):
        """Parity errors found in cycle t: taps report in t + 1, operands with the compare of their group.

        An operand is checked for a group only in a cycle in which it takes part in a compare of that group.
        """
        for point, groups in self.parity_found.pop(t, []):
            if point not in ("lead", "mid", "check"):
                # A tap is checked only while its channel takes the tap's presentations
                mode = self.timeline.mode_at(t)
                channel = mode.mid if point == "tap1" else mode.check
                if mode.voting and not self.timeline.stalled(channel, t):
                    self.parity_reports.setdefault(t + 1, []).append((point, 0, t + 1 - TAP_AGE[point], "tap"))
                continue
            compared = {group for pair, differ in results.items() if point in pair for group in differ}
            names = set(groups) & compared
            if "state" in names:
                self.parity_reports.setdefault(t, []).append((point, 1, t - 3, "state"))
            rest = names - {"state"}
            if rest:
                mask = sum(1 << GROUP_INDEX[g] for g in rest)
                self.parity_reports.setdefault(t + 1, []).append((point, mask, t - 2, "output"))

    def _compare(self, t):
        if t < 2:
            self._parity(t, {})
            return
        mode = self.timeline.mode_at(t)
        roles = ("lead", "mid", "check") if mode.voting else ("lead", "check")
        operands = {role: self._operand(role, t) for role in roles}
        lead_channel, lead_view = operands["lead"]
        if lead_view is None or lead_view.stall:
            self.pair_results[t] = {}
            self._parity(t, {})
            return
        output_ok = not self.discarded(t - 2, t)
        pairs = PAIRS if mode.voting else (("lead", "check"),)
        results = {}
        for first, second in pairs:
            a_channel, a_view = operands[first]
            b_channel, b_view = operands[second]
            if a_view is None or b_view is None or a_view.stall or b_view.stall:
                continue
            differ = {"state": self._differs(t, first, a_channel, a_view, second, b_channel, b_view, "state")}
            if output_ok:
                for group in GROUP_ORDER[1:]:
                    differ[group] = self._differs(t, first, a_channel, a_view, second, b_channel, b_view, group)
            results[(first, second)] = differ
        self.pair_results[t] = results
        self._parity(t, results)

        # Report the state group in the cycle it is compared and register the output groups once
        if any(differ["state"] for differ in results.values()):
            self._report(t, "state", t - 3)
        groups = sorted({g for differ in results.values() for g, d in differ.items() if d and g != "state"},
                        key=GROUP_ORDER.index)
        if groups:
            self.output_reports.setdefault(t + 1, []).append((t - 2, groups))

        # A group in which one pair alone differs is a latent comparator fault
        if mode.voting:
            for group in GROUP_ORDER:
                lead_mid = results.get(("lead", "mid"), {}).get(group)
                lead_check = results.get(("lead", "check"), {}).get(group)
                mid_check = results.get(("mid", "check"), {}).get(group)
                _, latent = odd_role(lead_mid, lead_check, mid_check)
                if latent:
                    self.latent_cycles.add(t)


    def _differs(self, t, first, a_channel, a_view, second, b_channel, b_view, group):
        if group == "state":
            a = a_view.state
            b = b_view.state
        else:
            a = a_view.groups[group]
            b = b_view.groups[group]
        differ = a != b

        # Flips applied outside the channel models: a channel's own output flips and operand flips
        a_extra = self.external_groups.get((a_channel, a_view.cycle), {}).get(group, 0)
        b_extra = self.external_groups.get((b_channel, b_view.cycle), {}).get(group, 0)
        a_flip = group in self.operand_flips.get((first, t), ())
        b_flip = group in self.operand_flips.get((second, t), ())
        if not differ:
            differ = a_extra != b_extra or a_flip != b_flip
        elif a_flip != b_flip:
            differ = True
        return differ

    # Odd channel and parity of one report cycle
    def odd_code(self, r):
        """Odd channel code of the comparator reports of cycle r, as the signature takes it."""
        if r in self.odd_cycles:
            return self.odd_cycles[r]
        mode = self.timeline.mode_at(r)
        code = 0
        if mode.voting and r not in self.parity_reports:
            named = set()
            for compare, groups in ((r, ("state",)), (r - 1, GROUP_ORDER[1:])):
                results = self.pair_results.get(compare, {})
                for group in groups:
                    if not any(differ.get(group) for differ in results.values()):
                        continue
                    if compare == r - 1 and r - 1 not in self.pair_results:
                        continue
                    role, _ = odd_role(results.get(("lead", "mid"), {}).get(group),
                                       results.get(("lead", "check"), {}).get(group),
                                       results.get(("mid", "check"), {}).get(group))
                    if role is None:
                        named.add(None)
                    else:
                        channel, _ = self._operand(role, compare)
                        named.add(channel)
            if len(named) == 1 and None not in named:
                code = CODES[named.pop()]
        self.odd_cycles[r] = code

        # A group compared while one of its trees was under self-test names no channel
        self.odd_options[r] = {code, 0} if self.selftest_period else {code}
        return code

    def parity_signature(self, r):
        reports = self.parity_reports.get(r)
        if not reports:
            return None
        order = ("tap1", "tap2", "lead", "mid", "check")
        point, groups, _, _ = min(reports, key=lambda report: order.index(report[0]))
        mask = 0
        for other, other_groups, _, _ in reports:
            if other == point:
                mask |= other_groups
        return parity_signature(point, mask)

    # Covered-state checks of every running channel, aged by its skew
    def _store_checks(self, t, views):
        timeline = self.timeline
        for channel, view in views.items():
            store = self.stores[channel]
            now = self.findings.setdefault(t, [])
            skew_before = timeline.skew(channel, t - 1)
            named = (t - 1) - (skew_before if skew_before is not None else 0)
            for structure, reads in self.read_checks.pop((channel, t - 1), []):
                files = store.rf if structure == "rf" else store.csr
                repair = None
                for port, target, data_errors, check_errors, from_file in reads:
                    if from_file and not files.live(target):
                        continue
                    if check_errors is None:
                        check_errors = _ones(target.check_err)
                    errors = 2 if data_errors is None else data_errors + check_errors
                    if errors == 1:
                        status = "single" if data_errors else "check"
                        now.append(Finding(t, channel, "read", structure, status, named, target, port))
                        repair = repair or target
                    elif errors:
                        now.append(Finding(t, channel, "read", structure, "double", named, target, port))
                if repair is not None:
                    store.repairs.setdefault(t + 1, []).append(repair)
            for files, structure in ((store.rf, "ring"), (store.csr, "sparse")):
                for entry in files.entries:
                    errors = entry.tag_errors()
                    if errors == 1:
                        status = "check" if entry.tag_check_err else "single"
                        now.append(Finding(t, channel, "tag", structure + "_tag", status, named, entry))
                        store.corrections.setdefault(t, []).append(entry)
                    elif errors:
                        now.append(Finding(t, channel, "tag", structure + "_tag", "double", named, entry))
            noted = []
            for files, structure, addresses in ((store.rf, "rf", view.rf_rd_addr),
                                                (store.csr, "csr", [view.csr_rd_addr])):
                reads = []
                for port, address in enumerate(addresses):
                    target = files.lookup(address, t)
                    from_file = not hasattr(target, "tag_errors")
                    if not from_file:
                        if target.tag_errors():
                            continue
                        target = target.word
                    if target is None:
                        continue
                    if target.ref is None:
                        reads.append((port, target, None, 0, from_file))
                    elif structure == "csr":
                        reads.append((port, target, _ones(target.raw ^ target.ref), _ones(target.check_err),
                                      from_file))
                    else:
                        reads.append((port, target, _ones(target.raw ^ target.ref), None, from_file))
                noted.append((structure, reads))
            self.read_checks[(channel, t)] = noted
            self.read_checks.pop((channel, t - 2), None)

    def _stored_findings(self, r):
        findings = self.findings.pop(r, [])
        self.classifier.note_findings(r, findings)
        reporters = set()
        doubles = []
        for finding in findings:
            self.stored_findings.append(("finding", r, finding.channel, finding.kind, finding.structure,
                                         finding.status, finding.named))
            if finding.status in ("single", "check") and finding.kind != "restore_check":
                self.single_cycles[finding.channel].add(r)
            if finding.status == "double":
                doubles.append(finding)
            elif finding.status == "single" and finding.kind != "restore":
                reporters.add(finding.channel)
                groups = {"tag": ("tag",), "restore_check": ("restore",)}.get(finding.kind, ())
                self._report(r, "stored_" + finding.channel, finding.named, groups)
        doubles.sort(key=lambda f: CHANNELS.index(f.channel))
        if reporters or doubles:
            self.covered_log[r] = (reporters, doubles[0] if doubles else None)
        return doubles

    def covered_log_bits(self, r):
        """Bits [18:12], [7] and [6] of the log entry whose report cycle is r."""
        reporters, double = self.covered_log.get(r, (set(), None))
        bits = (int("pri" in reporters) << 18) | (int("chk" in reporters) << 17) | (int("third" in reporters) << 7)
        if double is not None:
            bits |= (1 << 16) | (int(double.channel == "chk") << 15) | (int(double.channel == "third") << 6) \
                | (self.DOUBLE_CODES.get(double.structure, 0) << 12)
        return bits

    # The coordinator, with the deferral of causes 2 and 7
    def _degrading(self, r):
        return self.degrade_enabled and self.timeline.mode_at(r).voting

    def _coordinate(self, r):
        n = self.window
        timeline = self.timeline
        for named, groups in self.output_reports.pop(r, []):
            self._report(r, "output", named, groups)
        if self.boundary is not None:
            for report in self.boundary.tcm_reports:
                if report[0] == r:
                    self._report(r, "tcm_" + report[2], report[1])
        for point, groups, named, kind in self.parity_reports.get(r, []):
            self._report(r, "parity_" + point, named, ("parity_" + kind,))

        held = self.boundary.held_window if self.boundary is not None else None
        if held is not None and held[1] is not None and r == held[1] + 1:
            self._escalate(r, "held data", {6}, [])
            return

        doubles = self._stored_findings(r)
        in_deferral = r in self.deferrals
        degrading = self._degrading(r)
        restore_doubles = self._restore_check_doubles(r) if degrading else []
        doubles += restore_doubles

        # A double of the channel that this cycle's verdict fences goes with the fence
        if in_deferral:
            fenced = self._verdict(r)[0]
            doubles = [double for double in doubles if double.channel != fenced]

        # Escalate on a double naming a discarded cycle, which sets no distance and is never deferred
        stale = [double for double in doubles if degrading and self._double_discarded(double, r)]
        if doubles and (not degrading or in_deferral or stale):
            double = (stale or doubles)[0]
            self._escalate(r, f"double error in the {double.channel} {double.structure}", {7}, [])
            return

        kept = []
        escalate = None
        for source, named, groups in self.reports_now:
            kind = groups[0] if groups else ""
            if source in ("state",) or kind == "parity_state":
                restores = self._restores(r)
                restored = restores.get(named)
                if restored is not None:
                    snapshot = named - restored
                    if self._retarget_dropped(named, snapshot, r):
                        continue
                    if snapshot - 1 in restores:
                        escalate = escalate or "state after a restore names a restore cycle"
                    kept.append((source, snapshot - 1, groups))
                elif not self.discarded(named, r):
                    kept.append((source, named, groups))
            elif source.startswith("stored_") and groups == ("tag",):
                channel = source[len("stored_"):]
                if named < 0 or self.discarded(named, r):
                    skew = timeline.skew(channel, r)
                    alternative = r - (skew or 0)
                    if alternative >= 0 and not self.discarded(alternative, r):
                        kept.append((source, alternative, groups))
                else:
                    kept.append((source, named, groups))
            elif groups == ("restore",):
                if source[len("stored_"):] in self.restore_as_double.get(r, ()):
                    continue
                if not self.classifier.target_dropped(named, r):
                    kept.append((source, named, groups))
            elif not self.discarded(named, r):
                kept.append((source, named, groups))

        # A double while degradation is enabled is a report of its channel
        if doubles:
            for double in doubles:
                kept.append(("double_" + double.channel, double.named if double.named is not None else r, ()))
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
        if doubles:
            codes.add(7)
            escalate = escalate or "a double error"

        # The retry limit does not apply in the cycle of a deferral's broadcast
        over = [count + 1 for count in self.retry_counts for retry in self._retry_options(k)
                if retry and count + 1 > self.retry_limit]
        under = [1 for count in self.retry_counts for retry in self._retry_options(k)
                 if not retry or count + 1 <= self.retry_limit]
        if over and not in_deferral:
            codes.add(2)
            if escalate is None and not under:
                escalate = f"retry {max(over)} above the limit"
            elif escalate is None:
                self.maybe_safe[k] = (f"retry {max(over)} above the limit in some link-wait branch", {2})

        # Causes 2 and 7 alone become a broadcast while degradation is enabled in voting mode
        if escalate is not None and degrading and not in_deferral and codes <= {2, 7} \
                and distance <= n and oldest >= 0:
            record, survivors = self.classifier.would_escalate(r, codes, kept, doubles)
            self.deferrals[k] = (r, codes, record, survivors, list(doubles))
            self.maybe_safe.pop(k, None)
            if self.log is not None:
                self.log.info("reference model: %s in report cycle %d deferred to a broadcast in %d with C = %d",
                              escalate, r, k, distance)
            escalate = None
        if escalate is not None:
            self._escalate(r, escalate, codes, kept)
            return
        self.predicted[k] = distance
        self.rollbacks.append(Rollback(k, distance, kept))

    def _restore_check_doubles(self, r):
        """A kept restore-check report of exactly one channel, taken as a double in that channel's state."""
        reports = [(source[len("stored_"):], named) for source, named, groups in self.reports_now
                   if groups == ("restore",)]
        if len({channel for channel, _ in reports}) != 1:
            return []
        channel, named = reports[0]
        if self.classifier.target_dropped(named, r):
            return []
        self.restore_as_double[r] = {channel}
        double = Finding(r, channel, "restore_check", "restore", "double", named)
        self.classifier.findings.setdefault(r, []).append(double)

        # The restore check's signature stands for the channel, as a double's would
        covered = self.classifier.covered.setdefault(r, {})
        if not any(f.status == "double" and f.channel == channel for f in self.classifier.findings[r][:-1]):
            covered[channel] = covered_signature(channel, "restore", 0)
        return [double]

    def _double_discarded(self, double, r):
        """Whether an earlier broadcast has discarded the cycle that a double of report cycle r names."""
        named = double.named
        if named is None or double.kind == "restore_check":
            return False

        # A snapshot double names its restore's target, which only a later broadcast can discard
        if double.kind == "restore":
            distance = self.broadcasts.get(r)
            return distance is not None and r - distance <= named

        # A tag double moves to the channel's own cycle as a tag single does
        if double.kind == "tag" and (named < 0 or self.discarded(named, r)):
            named = r - (self.timeline.skew(double.channel, r) or 0)
            return named < 0 or self.discarded(named, r)
        return self.discarded(named, r)

    def _restores(self, upto):
        """Restore cycles up to a cycle with their C: broadcasts, and lead re-strobes and lead voids at C + 1."""
        restores = {cycle: distance for cycle, distance in self.restrobe_cycles.items() if cycle <= upto}
        restores.update((cycle, distance) for cycle, distance in self.broadcasts.items() if cycle <= upto)
        return restores

    def _retarget_dropped(self, restore, snapshot, r):
        """Whether a restore after the one in cycle restore, up to cycle r, went back to its snapshot or earlier."""
        return any(restore < cycle and cycle - distance <= snapshot
                   for cycle, distance in self._restores(r).items())

    def _escalate(self, r, cause, codes, kept):
        self.predicted.pop(r + 1, None)
        self.safe_from = r + 1
        self.safe_cause = cause
        self.safe_codes = codes
        self.escalations.append((r, cause, kept))
        if self.log is not None:
            self.log.info("reference model: escalation predicted in cycle %d (%s)", r, cause)

    def _verdict(self, k):
        """(channel, cause, signature) of the verdict on the report cycle deferred to the broadcast in k."""
        r, codes, record, survivors, doubles = self.deferrals[k]
        cause = first_cause(codes)
        if cause == CAUSES["stored"]:
            channels = {double.channel for double in doubles}
            channel = channels.pop() if len(channels) == 1 else None
            signature = self.classifier.covered.get(r, {}).get(channel, 0) if channel else 0
            return channel, cause, signature
        named = {slot: channel_of(signature) for slot, (signature, _) in survivors.items()}
        channel = verdict(named) if record.permanent else None
        return channel, cause, record.signature

    def _decide_deferral(self, k):
        """Take the verdict of the report cycle deferred to the broadcast in k, in cycle k."""
        deferral = self.deferrals.get(k)
        if deferral is None or k not in self.broadcasts:
            return
        r, codes, record, survivors, doubles = deferral
        classifier = self.classifier

        # An escalation decided in k takes precedence over the verdict
        if self.safe_from == k + 1:
            return
        channel, cause, signature = self._verdict(k)
        if channel is None:
            self.predicted.pop(k + 1, None)
            self.rollbacks = [rb for rb in self.rollbacks if rb.cycle != k + 1]
            self.safe_from = k + 1
            self.safe_cause = f"deferred escalation of report cycle {r}, no verdict"
            self.safe_codes = set(codes)
            self.escalations.append((r, self.safe_cause, []))
            record.cycle = k + 1
            classifier.record = record
            classifier.records.append(record)
            if self.log is not None:
                self.log.info("reference model: no verdict for report cycle %d, %s", r, record)
            return
        self.degradation = Degradation(k + 1, channel, cause, signature, r)
        self.degradations.append(self.degradation)
        self.fences[k + 1] = channel
        mode = self.timeline.mode_at(k)
        after = self.timeline.fence(k, channel)
        if (k + 1) in self.predicted:
            self.timeline.voids.discard(k + 1)
        self.mode_roles = after
        self.lead = after.lead
        self.check_channel = after.check
        if self.boundary is not None:
            self.boundary.lead = after.lead
            self.boundary.check = after.check

        # A re-strobe of the fenced channel is void, and the new lead's falls in the lead void
        restrobe = self.restrobes.get(k + 1, {})
        restrobe.pop(channel, None)
        if channel == mode.lead:
            self.timeline.restrobes.discard(k + 1)
            self.restrobe_cycles.pop(k + 1, None)
            if k + 1 in self.timeline.voids:
                self.restrobe_cycles[k + 1] = self.broadcasts[k] + 1
        self.classifier.pending[k + 2] = [p for p in self.classifier.pending.get(k + 2, []) if p[0] != channel]
        self.classifier.pending[k + 1] = [p for p in self.classifier.pending.get(k + 1, []) if p[0] != channel]

        # The fence ends the retry run, its count and its window
        self.retry_counts = {0}
        self.retry_count = 0
        self.last_broadcast = None
        classifier.fence()
        if self.log is not None:
            self.log.info("reference model: %s, %s mode from then on", self.degradation, after.name)

    def _check_degrade_outputs(self, t, sample):
        if sample is None or "o_degrade_channel" not in sample:
            return
        seen = tuple(sample.get(name, 0) for name in DEGRADE_PORTS)
        record = self.degradation
        expected = record.outputs() if record is not None and t >= record.cycle else (0, 0, 0)
        if seen != expected:
            self.fail(t, "o_degrade_channel, o_degrade_cause, o_degrade_signature", expected, seen)

    def _safe_request(self, t, sample):
        if sample is None or "o_safe_state_req" not in sample:
            return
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

    # Writes of the cycle, then the restore at its end, in every channel's own cycles
    def _apply(self, t, views):
        timeline = self.timeline
        distance = self.broadcasts.get(t)
        safe = self.in_safe_state(t)
        n = self.window
        owns = {}
        for channel, view in views.items():
            track = self.tracks[channel]
            own = timeline.own_distance(channel, t, distance) if distance is not None else None
            owns[channel] = own
            ignored = view.stall or safe or own is not None
            self._store_end(t, channel, view, ignored, own)
            if not ignored:
                for valid, addr, data in view.rf_writes:
                    if valid:
                        track.rf[addr] = data
                        self._touched(channel, ("rf", addr))
                valid, addr, data = view.csr_write
                if valid and view.csr_wr_ready:
                    track.csr[addr] = data
                    track.accepted.append(t)
                    self._touched(channel, ("csr", addr))
                    held = [c for c in track.accepted if t - n + 1 <= c <= t]
                    if len(held) > self.slots and self.safe_from is None:
                        self.safe_from = t + 1
                        self.safe_slack = 1
                        self.safe_cause = f"{channel} sparse-buffer overflow"
                        self.safe_codes = {3}
                        self.escalations.append((t, self.safe_cause, []))

        if distance is not None:
            for channel, own in owns.items():
                if own is None:
                    continue
                track = self.tracks[channel]
                target = t - own
                if target in track.start:
                    rf, csr = track.start[target]
                    track.rf = list(rf)
                    track.csr = list(csr)
                track.accepted = [c for c in track.accepted if c < target]
            rollback = next((rb for rb in self.rollbacks if rb.cycle == t), None)
            if rollback is None:
                rollback = Rollback(t, distance, [])
                self.rollbacks.append(rollback)
            rollback.owns = dict(owns)
            self.open_rollbacks = [rollback]

        # Check that each channel loaded its restore
        for rollback in self.open_rollbacks:
            if rollback.cycle != t - 1 or rollback.state_ok is not None:
                continue
            rollback.state_ok = True
            for channel, own in getattr(rollback, "owns", {}).items():
                view = views.get(channel)
                if own is None or view is None:
                    continue
                expected = self.tracks[channel].states.get(t - 1 - own)
                if expected is None:
                    continue
                flips = (getattr(self.tracks[channel].views.get(t - 1), "restore_flip", 0) or 0) \
                    ^ self.restore_forced.get((channel, t - 1), 0) ^ self.state_flips.get((channel, t), 0)
                expected ^= flips
                if own > 0:
                    expected ^= self._snapshot_mask(channel, t - 1 - own)
                if view.state != expected:
                    rollback.state_ok = False
                    self.fail(t, f"i_{channel}_state after the restore against its cycle {t - 1 - own}",
                              "the snapshot", "a different state")

        for channel in CHANNELS:
            track = self.tracks[channel]
            track.start[t + 1] = (tuple(track.rf), tuple(track.csr))

    def _touched(self, name, key):
        for rollback in self.open_rollbacks:
            rollback.touched.setdefault(name, set()).add(key)

    def _verified(self, name, key):
        for rollback in self.open_rollbacks:
            if key not in rollback.touched.setdefault(name, set()):
                rollback.verified.setdefault(name, set()).add(key)

    # Expectations for the registers
    def status_roles(self):
        return self.mode_roles.status(self.build)

    def counter_voting(self, first=0):
        """Lowest and highest COUNT[13] to COUNT[18] for the events from cycle first on."""
        third = len([c for c in self.single_cycles["third"] if c >= first])
        parity = len([r for r in self.parity_reports if r >= first and self.parity_reports[r]])
        degradations = len([d for d in self.degradations if d.cycle - 1 >= first])
        ranges = [(third, third), (parity, parity), (degradations, degradations)]
        for code in (1, 2, 3):
            cycles = [r for r, value in self.odd_cycles.items() if r >= first and value == code
                      and any(source in ("state", "output") for cycle, source, _, _ in self.reports if cycle == r)]
            maybe = [r for r in cycles if 0 in self.odd_options.get(r, {code})]
            ranges.append((len(cycles) - len(maybe), len(cycles)))
        return ranges

    # The end of the program, every running channel against the golden run
    def check_final(self, cores):
        last = max((max(track.views, default=0) for track in self.tracks.values()), default=0)
        lead = cores[self.mode_roles.lead]
        poison = [flag for cycle, _, flag in getattr(lead, "tcm_consumed", ()) if not self.discarded(cycle, last)]
        golden = self.golden(poison=poison if hasattr(lead, "tcm_consumed") else None)
        for failure in golden.failures:
            self.fail(last, "golden run: " + failure[0], failure[1], failure[2])
        if not golden.finished:
            self.fail(last, "golden run", "reaches the end of the program", "stopped early")
            return golden
        layout = lead.layout
        from pmltb.refmodel import CSR_COUNT, REG_COUNT
        for name, core in cores.items():
            if core.state != golden.state:
                diff = golden.state ^ core.state
                fields = sorted({layout.field_of(b) for b in range(layout.state_w) if (diff >> b) & 1})
                self.fail(last, f"{name} final state list against the golden run", "equal",
                          "differs in " + ", ".join(fields))
            for addr in range(REG_COUNT):
                seen = core.dump_rf.get(addr)
                if seen != golden.rf[addr]:
                    self.fail(last, f"{name} final x{addr} against the golden run", hex(golden.rf[addr]),
                              "not read" if seen is None else hex(seen))
            for addr in range(CSR_COUNT):
                seen = core.dump_csr.get(addr)
                if seen != golden.csr[addr]:
                    self.fail(last, f"{name} final control register {addr} against the golden run",
                              hex(golden.csr[addr]), "not read" if seen is None else hex(seen))
        return golden
