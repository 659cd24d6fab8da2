"""Cycle model of the error management unit."""

from dataclasses import dataclass

GROUP_COUNT = 8
TREE_COUNT = 2
VOTING_TREE_COUNT = 3
CHANNELS_MAX = 3
CODE_W = 72
COUNT_W = 32
COUNT_MAX = (1 << COUNT_W) - 1
LOG_DEPTH = 8
SELFTEST_MIN = 4
LOG_W = 96

# Counter indices, in the order of the COUNT registers, and the lost-entry
# count after them. The unit's clear input has one bit per index in this
# order; the register block moves the LOG_LOST bit of COUNT_CLEAR here.
(CMP_STATE, CMP_OUTPUT, TCM_SINGLE, TCM_DOUBLE, LINK, ROLLBACK, ESCALATE, LATENT, SELFTEST,
 PRI_STORE, CHK_STORE, HELD, LINK_SINGLE, THIRD_STORE, PARITY, DEGRADE, ODD_PRI, ODD_CHK,
 ODD_THIRD, LOST) = range(20)
COUNT_NAMES = ["cmp state", "cmp output", "tcm single", "tcm double", "link", "rollback",
               "escalate", "latent", "selftest", "pri store single", "chk store single",
               "held single", "link single", "third store single", "parity", "degradation",
               "odd pri", "odd chk", "odd third"]
CLEAR_NAMES = COUNT_NAMES + ["log lost"]

# Counters that only voting mode can step, and that stay 0 with two channels
VOTING_COUNTS = [THIRD_STORE, PARITY, DEGRADE, ODD_PRI, ODD_CHK, ODD_THIRD]

# Channel codes, index plus one
CHAN_NONE, CHAN_PRI, CHAN_CHK, CHAN_THIRD = range(4)
LOCKSTEP = 0b011
VOTING = 0b111
SUSPECT_CODES = [0, 1, 2, 3, 7]

# Structures of a covered-state double
STORE_NAMES = ["rf word", "rf tag", "csr word", "csr tag", "scrub", "snapshot"]

# Log entry fields as (low bit, width)
STAMP = (64, 32)
TCM_ADDR = (48, 16)
SYNDROME = (40, 8)
GROUPS = (32, 8)
CAUSE = (29, 3)
ESCALATION = (28, 1)
DISTANCE = (24, 4)
REPORT_LINK = (23, 1)
REPORT_DOUBLE = (22, 1)
REPORT_TCM = (21, 1)
REPORT_OUTPUT = (20, 1)
REPORT_STATE = (19, 1)
STORE_PRI = (18, 1)
STORE_CHK = (17, 1)
STORE_DOUBLE = (16, 1)
STORE_DOUBLE_CHK = (15, 1)
STORE_WHERE = (12, 3)
PERMANENT = (11, 1)
SUSPECT = (8, 3)
STORE_THIRD = (7, 1)
STORE_DOUBLE_THIRD = (6, 1)
REPORT_PARITY = (5, 1)
ODD_CHANNEL = (3, 2)
FENCE = (2, 1)

# LOG_DATA3 and DEGRADATION fields
RECORD_SIGNATURE = (0, 24)
RECORD_CHANNEL = (24, 2)
RECORD_CAUSE = (26, 3)


def field(value, place):
    low, width = place
    return (value & ((1 << width) - 1)) << low


def field_mask(place):
    return field(-1, place)


def record_value(signature=0, channel=0, cause=0):
    return field(signature, RECORD_SIGNATURE) | field(channel, RECORD_CHANNEL) | field(cause, RECORD_CAUSE)


def bits(mask):
    return [index for index in range(CHANNELS_MAX) if (mask >> index) & 1]


@dataclass
class Inputs:
    """Every input of one cycle. Fields that carry no meaning are driven zero."""

    rollback: bool = False
    distance: int = 0
    escalate: bool = False
    cause: int = 0
    safe: bool = False
    cmp_state: bool = False
    cmp_output: bool = False
    groups: int = 0
    tcm: bool = False
    double: bool = False
    tcm_addr: int = 0
    syndrome: int = 0
    check_single: bool = False
    link: bool = False
    parity: bool = False
    tree_fault: bool = False
    odd_valid: bool = False
    odd_channel: int = 0
    store_report: int = 0
    store_double: int = 0
    store_where: tuple = (0, 0, 0)
    store_corrected: int = 0
    held_corrected: bool = False
    link_corrected: bool = False
    period: int = 0
    cmp_done: bool = False
    cmp_pass: bool = False
    tcm_done: bool = False
    tcm_pass: bool = False
    clear: int = 0
    log_index: int = 0
    log_read: bool = False
    running: int = None
    signature: int = 0
    suspect: int = 0
    permanent: bool = False
    degrade: bool = False
    degrade_channel: int = 0
    degrade_cause: int = 0
    degrade_signature: int = 0


@dataclass
class Selftest:
    """The self-test started in one cycle."""

    kind: str
    tree: int = 0
    group: int = 0
    flip: int = 0


class EmuModel:
    def __init__(self, channels=2):
        self.channels = channels
        self.voting_build = channels == CHANNELS_MAX
        self.reset()

    def reset(self):
        self.cycle = 0
        self.counts = [0] * len(CLEAR_NAMES)
        self.pending = [0] * len(CLEAR_NAMES)
        self.ring = [None] * LOG_DEPTH
        self.records = [None] * LOG_DEPTH
        self.unread = [False] * LOG_DEPTH
        self.head = 0
        self.fill = 0
        self.evidence = Inputs()
        self.record_row = None

        # Scheduler: cycles since the last test, next kind, walk positions
        self.waited = 0
        self.next_tcm = False
        self.tree = 0
        self.group = 0
        self.was_voting = False
        self.flip_position = 0
        self.flip_double = False

    # Running channels of the build, lockstep of the primary and the checker
    # when the test leaves them open
    def running(self, inputs):
        running = LOCKSTEP if inputs.running is None else inputs.running
        return running & ((1 << self.channels) - 1)

    def split(self, inputs):
        return len(bits(self.running(inputs))) == 1

    def voting(self, inputs):
        return self.voting_build and self.running(inputs) == 0b111

    def walk(self, inputs):
        """Tree and group of the next comparator self-test. The first cycle
        after voting mode ends starts the lockstep order again."""
        if self.was_voting and not self.voting(inputs):
            return 0, 0
        return self.tree, self.group

    # Self-test of the current cycle. Periods under four cycles act as four,
    # so that a self-test never starts before the last one has ended.
    def selftest(self, inputs):
        period = inputs.period
        if period == 0 or inputs.safe or self.waited < max(period, SELFTEST_MIN) - 1:
            return None
        if self.next_tcm or self.split(inputs):
            flip = 1 << self.flip_position
            if self.flip_double:
                flip |= 1 << (self.flip_position + 1)
            return Selftest("tcm", flip=flip)
        tree, group = self.walk(inputs)
        return Selftest("cmp", tree=tree, group=group)

    # A comparator self-test that ends in the safe state counts no latent fault,
    # and split mode counts no comparator fault at all
    def cmp_latent(self, inputs):
        cmp_fail = inputs.cmp_done and not inputs.cmp_pass and not inputs.safe
        return (inputs.tree_fault or cmp_fail) and not self.split(inputs)

    # Voting-mode events, which a two-channel unit never takes
    def parity(self, inputs):
        return self.voting_build and inputs.parity

    def degrade(self, inputs):
        return self.voting_build and inputs.degrade

    def odd_channel(self, inputs):
        return inputs.odd_channel if self.voting_build and inputs.odd_valid else CHAN_NONE

    def channel_mask(self, mask):
        return mask & ((1 << self.channels) - 1)

    def latent(self, inputs):
        return self.cmp_latent(inputs) or (inputs.tcm_done and not inputs.tcm_pass)

    def entry(self, inputs):
        report = self.evidence
        tcm = report.tcm
        stores = self.channel_mask(report.store_report)
        doubles = self.channel_mask(report.store_double)
        first_double = bits(doubles)[0] if doubles else None
        value = field(self.cycle, STAMP)
        value |= field(report.tcm_addr if tcm else 0, TCM_ADDR)
        value |= field(report.syndrome if tcm else 0, SYNDROME)
        value |= field(report.groups, GROUPS)
        value |= field(inputs.cause if inputs.escalate else 0, CAUSE)
        value |= field(int(inputs.escalate), ESCALATION)
        value |= field(inputs.distance if inputs.rollback else 0, DISTANCE)
        value |= field(int(report.link), REPORT_LINK)
        value |= field(int(tcm and report.double), REPORT_DOUBLE)
        value |= field(int(tcm), REPORT_TCM)
        value |= field(int(report.cmp_output), REPORT_OUTPUT)
        value |= field(int(report.cmp_state), REPORT_STATE)
        value |= field(stores & 1, STORE_PRI)
        value |= field((stores >> 1) & 1, STORE_CHK)
        value |= field((stores >> 2) & 1, STORE_THIRD)
        value |= field(int(first_double is not None), STORE_DOUBLE)
        value |= field(int(first_double == 1), STORE_DOUBLE_CHK)
        value |= field(int(first_double == 2), STORE_DOUBLE_THIRD)
        value |= field(report.store_where[first_double] if first_double is not None else 0, STORE_WHERE)
        value |= field(int(self.parity(report)), REPORT_PARITY)
        value |= field(self.odd_channel(inputs), ODD_CHANNEL)
        value |= field(int(self.degrade(inputs)), FENCE)
        return value

    @staticmethod
    def entry_mask(value):
        """Bits of an entry that the test compares."""
        mask = (1 << LOG_W) - 1
        if not (value >> REPORT_TCM[0]) & 1:
            mask &= ~(field_mask(TCM_ADDR) | field_mask(SYNDROME))
        return mask

    def steps(self, inputs):
        """Counter steps of one cycle. A cycle can end two self-tests or hold
        two latent faults, and each counts."""
        tcm_fail = inputs.tcm_done and not inputs.tcm_pass
        step = [0] * len(CLEAR_NAMES)
        step[CMP_STATE] = int(inputs.cmp_state)
        step[CMP_OUTPUT] = int(inputs.cmp_output)
        step[TCM_SINGLE] = int(inputs.tcm and not inputs.double) + int(inputs.check_single)
        step[TCM_DOUBLE] = int(inputs.tcm and inputs.double)
        step[LINK] = int(inputs.link)
        step[ROLLBACK] = int(inputs.rollback)
        step[ESCALATE] = int(inputs.escalate)
        step[LATENT] = int(self.cmp_latent(inputs)) + int(tcm_fail)
        step[SELFTEST] = int(inputs.cmp_done) + int(inputs.tcm_done)
        corrected = self.channel_mask(inputs.store_corrected)
        step[PRI_STORE] = corrected & 1
        step[CHK_STORE] = (corrected >> 1) & 1
        step[HELD] = int(inputs.held_corrected)
        step[LINK_SINGLE] = int(inputs.link_corrected)
        step[THIRD_STORE] = (corrected >> 2) & 1
        step[PARITY] = int(self.parity(inputs))
        step[DEGRADE] = int(self.degrade(inputs))
        odd = self.odd_channel(inputs)
        step[ODD_PRI] = int(odd == CHAN_PRI)
        step[ODD_CHK] = int(odd == CHAN_CHK)
        step[ODD_THIRD] = int(odd == CHAN_THIRD)
        return step

    def unread_mask(self):
        return sum(1 << index for index, flag in enumerate(self.unread) if flag)

    def step(self, inputs):
        # Count and saturate one cycle after the events. A cleared counter
        # restarts from the step of the clearing cycle.
        for index, amount in enumerate(self.pending):
            if (inputs.clear >> index) & 1:
                self.counts[index] = amount
            else:
                self.counts[index] = min(COUNT_MAX, self.counts[index] + amount)
        self.pending = self.steps(inputs)

        # A read of the entry being overwritten gets the old entry, which is
        # then read rather than lost
        write = inputs.rollback or inputs.escalate or self.degrade(inputs)
        read_same = inputs.log_read and inputs.log_index == self.head
        if write and self.unread[self.head] and not read_same:
            self.pending[LOST] = 1
        if inputs.log_read:
            self.unread[inputs.log_index] = False

        # Add the record to the last escalation's entry, a cycle after the entry
        if self.record_row is not None:
            row = self.record_row
            self.ring[row] &= ~(field_mask(PERMANENT) | field_mask(SUSPECT))
            self.ring[row] |= field(int(inputs.permanent), PERMANENT) | field(inputs.suspect, SUSPECT)
            self.records[row] = record_value(inputs.signature)
        self.record_row = self.head if inputs.escalate else None

        # Log every broadcast, escalation and fence. A fence's entry holds the
        # degradation record at once, and any other entry a clear one.
        if write:
            self.ring[self.head] = self.entry(inputs)
            self.records[self.head] = record_value(inputs.degrade_signature, inputs.degrade_channel,
                                                   inputs.degrade_cause) if self.degrade(inputs) else 0
            self.unread[self.head] = True
            self.head = (self.head + 1) % LOG_DEPTH
            self.fill = min(LOG_DEPTH, self.fill + 1)

        # Advance the scheduler. Voting mode walks three trees, lockstep two.
        started = self.selftest(inputs)
        self.tree, self.group = self.walk(inputs)
        if started is None:
            self.waited = self.waited + 1 if inputs.period else 0
        else:
            self.waited = 0
            if started.kind == "tcm":
                self.flip_position = (self.flip_position + 1) % (CODE_W - 1)
                self.flip_double = not self.flip_double
            else:
                trees = VOTING_TREE_COUNT if self.voting(inputs) else TREE_COUNT
                step = (self.tree * GROUP_COUNT + self.group + 1) % (GROUP_COUNT * trees)
                self.tree, self.group = divmod(step, GROUP_COUNT)
            self.next_tcm = not self.next_tcm
        self.was_voting = self.voting(inputs)

        self.evidence = Inputs(**vars(inputs))
        self.cycle += 1
        return started
