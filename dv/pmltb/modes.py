# Modes and channel roles

CHANNELS = ("pri", "chk", "third")
INDEX = {name: index for index, name in enumerate(CHANNELS)}
CODES = {None: 0, "pri": 1, "chk": 2, "third": 3}
NAMES = {"pri": "primary", "chk": "checker", "third": "third"}
SKEWS = {"lead": 0, "mid": 1, "check": 2}


def build_channels(build):
    return CHANNELS if build == "large" else CHANNELS[:2]


class Mode:
    """A running set and its lead, with the role and skew of every running channel."""

    def __init__(self, running, lead, name=None):
        running = tuple(channel for channel in CHANNELS if channel in running)
        if lead not in running:
            raise ValueError(f"lead {lead} is not among the running channels {running}")
        self.running = running
        self.lead = lead
        self.mid = None
        self.check = None
        if len(running) == 3:
            first = CHANNELS[(INDEX[lead] + 1) % 3]
            second = CHANNELS[(INDEX[lead] + 2) % 3]
            self.mid, self.check = first, second
        elif len(running) == 2:
            self.check = next(channel for channel in running if channel != lead)
        self.name = name or self._name()

    def _name(self):
        if self.voting:
            return "voting" if self.lead == "pri" else f"voting, {NAMES[self.lead]} leading"
        if self.split:
            return {"pri": "primary", "chk": "checker", "third": "third"}[self.lead]
        if self.running == ("pri", "chk") and self.lead == "pri":
            return "lockstep"
        return f"lockstep of {NAMES[self.lead]} and {NAMES[self.check]}, {NAMES[self.lead]} leading"

    def __repr__(self):
        return f"Mode({self.name})"

    def __eq__(self, other):
        return isinstance(other, Mode) and (self.running, self.lead) == (other.running, other.lead)

    def __hash__(self):
        return hash((self.running, self.lead))

    @property
    def voting(self):
        return len(self.running) == 3

    @property
    def lockstep(self):
        return len(self.running) == 2

    @property
    def split(self):
        return len(self.running) == 1

    def role(self, channel):
        for role in ("lead", "mid", "check"):
            if getattr(self, role) == channel:
                return role
        return None

    def skew(self, channel):
        role = self.role(channel)
        return None if role is None else SKEWS[role]

    def fenced(self, build):
        return tuple(channel for channel in build_channels(build) if channel not in self.running)

    def inputs(self):
        """Values of i_mode_run and i_mode_lead."""
        return sum(1 << INDEX[channel] for channel in self.running), INDEX[self.lead]

    def status(self, build):
        """STATUS [22:11]: running channels, lead, mid and check codes, fenced channels."""
        running = sum(1 << INDEX[channel] for channel in self.running)
        fenced = sum(1 << INDEX[channel] for channel in self.fenced(build))
        return (running << 11) | (CODES[self.lead] << 14) | (CODES[self.mid] << 16) | (CODES[self.check] << 18) \
            | (fenced << 20)


DEFAULT = Mode(("pri", "chk"), "pri")
NAMED = {
    "lockstep": DEFAULT,
    "primary": Mode(("pri",), "pri"),
    "checker": Mode(("chk",), "chk"),
    "third": Mode(("third",), "third"),
    "voting": Mode(CHANNELS, "pri"),
}


def mode_of(mode):
    """A Mode from a Mode or one of the named modes."""
    if isinstance(mode, Mode):
        return mode
    if mode in NAMED:
        return NAMED[mode]
    raise ValueError(f"no mode named {mode}")


def sampled(run, lead, build):
    """The mode that the block takes from i_mode_run and i_mode_lead in reset."""
    channels = build_channels(build)
    running = tuple(channel for channel in channels if (run >> INDEX[channel]) & 1)
    if not running or lead >= len(CHANNELS) or CHANNELS[lead] not in running:
        return DEFAULT
    return Mode(running, CHANNELS[lead])


def every_mode(build):
    """Every running set and lead that the build can take."""
    channels = build_channels(build)
    modes = []
    for run in range(1, 1 << len(channels)):
        running = tuple(channel for channel in channels if (run >> INDEX[channel]) & 1)
        for lead in running:
            modes.append(Mode(running, lead))
    return modes


def after_fence(mode, fenced):
    """The lockstep mode left when a degradation fences one channel of a voting mode."""
    left = tuple(channel for channel in mode.running if channel != fenced)
    lead = mode.mid if fenced == mode.lead else mode.lead
    return Mode(left, lead)


def port_names(what, lead, check):
    """A message about the primary and checker roles, with the ports of the channels that hold them."""
    if lead == "pri" and check in ("chk", None):
        return what
    names = {"pri": lead, "chk": check or "chk"}
    for side in ("o_", "i_"):
        what = what.replace(f"{side}pri_", f"{side}@lead_").replace(f"{side}chk_", f"{side}@check_")
        what = what.replace(f"{side}@lead_", f"{side}{names['pri']}_").replace(f"{side}@check_",
                                                                             f"{side}{names['chk']}_")
    return what
