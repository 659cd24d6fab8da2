# Voting-mode timing rules

from pmltb.modes import CODES, after_fence

# Pairs of the compare trees in voting mode, by role: tree 0, tree 1, tree 2
PAIRS = (("lead", "check"), ("lead", "mid"), ("mid", "check"))


def odd_role(lead_mid, lead_check, mid_check):
    """Role named by one group from the three pair results (True where a pair differs), and a latent fault.

    A pair that was not compared is None, and the group then names no channel.
    """
    results = (lead_mid, lead_check, mid_check)
    if None in results:
        return None, False
    if lead_mid and lead_check and not mid_check:
        return "lead", False
    if lead_mid and mid_check and not lead_check:
        return "mid", False
    if lead_check and mid_check and not lead_mid:
        return "check", False
    return None, sum(results) == 1


def verdict(candidates):
    """Channel that a retry-limit run's candidates name, or None.

    candidates maps a slot to the channel its signature names (None for a TCM, link or
    comparator signature with no odd channel, "parity" for a delay-stage parity one).
    """
    if "parity" in candidates.values():
        return None
    named = {channel for channel in candidates.values() if channel is not None}
    return named.pop() if len(named) == 1 else None


class Timeline:
    """Roles, skews, broadcasts, re-strobes and lead voids of one run, and the rules that follow from them."""

    def __init__(self, mode, window):
        self.window = window
        self.start = mode
        self.changes = [(0, mode)]
        self.broadcasts = {}
        self.restrobes = set()
        self.voids = set()
        self.safe_from = None
        self.fences = {}

    # Roles and skews
    def mode_at(self, cycle):
        mode = self.start
        for first, changed in self.changes:
            if cycle >= first:
                mode = changed
        return mode

    def skew(self, channel, cycle):
        """Skew of a channel in a cycle, the skew at cycle 0 before it, or None where it is fenced."""
        return self.mode_at(max(cycle, 0)).skew(channel)

    def lead_at(self, cycle):
        return self.mode_at(max(cycle, 0)).lead

    def fence(self, k, channel):
        """A degradation in the broadcast of cycle k fences channel from k + 1."""
        before = self.mode_at(k)
        after = after_fence(before, channel)
        self.changes.append((k + 1, after))
        self.fences[k + 1] = channel
        if channel == before.lead and (k + 1) not in self.broadcasts:
            self.voids.add(k + 1)
        return after

    # Events
    def broadcast(self, k, distance):
        self.broadcasts[k] = distance

        # A broadcast takes the place of a lead void in its cycle
        self.voids.discard(k)

    def restrobe(self, cycle):
        self.restrobes.add(cycle)

    def discarded(self, cycle, upto):
        """Whether a broadcast up to cycle upto, a re-strobe or a lead void has discarded the lead's cycle."""
        for k, distance in self.broadcasts.items():
            if k <= upto and k - distance <= cycle <= k:
                return True
        return cycle <= upto and (cycle in self.restrobes or cycle in self.voids)

    def lead_stalled(self, cycle):
        if cycle < 0:
            return True
        if self.safe_from is not None and cycle >= self.safe_from:
            return True
        return cycle in self.restrobes or cycle in self.voids

    def stalled(self, channel, cycle):
        """The stall of a running channel in a cycle, by the one stall rule."""
        skew = self.skew(channel, cycle)
        if skew is None:
            return True
        if self.safe_from is not None and cycle >= self.safe_from:
            return True
        if skew == 0:
            return self.lead_stalled(cycle)
        if any(cycle - skew <= k <= cycle - 1 for k in self.broadcasts):
            return True
        return self.lead_stalled(cycle - skew)

    def own_distance(self, channel, k, distance):
        """The distance of a channel for a broadcast in k, C - s(k - C), or None when it is not rolled back."""
        skew = self.skew(channel, k - distance)
        if skew is None or self.skew(channel, k) is None:
            return None
        own = distance - skew
        return own if own >= 0 else None

    def own_cycle(self, channel, lead_cycle):
        """The channel's own cycle T + s(T) in which it executes the lead's cycle T."""
        skew = self.skew(channel, lead_cycle)
        return None if skew is None else lead_cycle + skew

    def lead_cycle(self, channel, own):
        """The lead's cycle that a channel executes in its own cycle own, or None when it executes none."""
        for lead_cycle in range(own - 2, own + 1):
            if self.own_cycle(channel, lead_cycle) == own:
                return lead_cycle
        return None


def role_codes(mode):
    """Lead, mid and check codes of a mode."""
    return CODES[mode.lead], CODES[mode.mid], CODES[mode.check]
