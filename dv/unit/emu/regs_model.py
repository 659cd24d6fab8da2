"""Cycle model of the APB4 register block."""

from dataclasses import dataclass, field

# Register offsets
ID = 0x000
CONFIG = 0x004
CONTROL = 0x008
SAFE_TIMEOUT = 0x00C
SELFTEST_PERIOD = 0x010
STATUS = 0x014
IRQ_STATUS = 0x018
IRQ_ENABLE = 0x01C
LOG_STATUS = 0x020
LOG_INDEX = 0x024
LOG_DATA0 = 0x028
LOG_DATA1 = 0x02C
LOG_DATA2 = 0x030
LOG_DATA3 = 0x034
COUNT_BASE = 0x040
COUNT_CLEAR = 0x070
LOG_UNREAD = 0x074
LOG_LOST = 0x078
SCRUB_INTERVAL = 0x080
SCRUB_PROGRESS = 0x084
COUNT_MORE_BASE = 0x090
ESCALATION_SIGNATURE = 0x0A0
DEGRADATION = 0x0A4
COUNT_VOTING_BASE = 0x0B0

# Counters 0 to 8 sit at COUNT_BASE, 9 to 12 at COUNT_MORE_BASE and 13 to 18
# at COUNT_VOTING_BASE
FIRST_COUNTERS = 9
VOTING_FIRST = 13
COUNTERS = 19
CLEAR_BITS = COUNTERS + 1
LOST_BIT = 9


def count_offset(index):
    if index < FIRST_COUNTERS:
        return COUNT_BASE + 4 * index
    if index < VOTING_FIRST:
        return COUNT_MORE_BASE + 4 * (index - FIRST_COUNTERS)
    return COUNT_VOTING_BASE + 4 * (index - VOTING_FIRST)


COUNTS = [count_offset(index) for index in range(COUNTERS)]
SCRUB_RESET_INTERVAL = 256
SELFTEST_MIN = 4
RETRY_MASK = 0xF
DEGRADE_ENABLE = 1 << 4
WRITABLE = {CONTROL: RETRY_MASK | DEGRADE_ENABLE, SAFE_TIMEOUT: 0xFFFF, SELFTEST_PERIOD: 0xFFFF,
            IRQ_ENABLE: 0xF, LOG_INDEX: 0x7, SCRUB_INTERVAL: 0xFFFF}
IRQ_BITS = 0xF
READABLE = [ID, CONFIG, CONTROL, SAFE_TIMEOUT, SELFTEST_PERIOD, STATUS, IRQ_STATUS, IRQ_ENABLE, LOG_STATUS,
            LOG_INDEX, LOG_DATA0, LOG_DATA1, LOG_DATA2, LOG_DATA3, COUNT_CLEAR, LOG_UNREAD, LOG_LOST,
            SCRUB_INTERVAL, SCRUB_PROGRESS, ESCALATION_SIGNATURE, DEGRADATION] + COUNTS
UNMAPPED = [0x038, 0x03C, 0x064, 0x068, 0x06C, 0x07C, 0x088, 0x08C, 0x0A8, 0x0AC, 0x0C8, 0x0CC, 0x0D0,
            0x400, 0x428, 0x434, 0x470, 0x480, 0x490, 0x4A0, 0x4A4, 0x4B0, 0xFFC]
ID_VALUE = 0x504D4C02

# Parameters of the Large build, which the unit test runs on. CHANNELS is
# read from the unit, so that a two-channel unit runs the same tests.
PARAMS = {"XLEN": 64, "ISSUE": 2, "READ_PORTS": 4, "WINDOW": 8, "CSR_SLOTS": 2, "COP_PORTS": 2,
          "RETRY_LIMIT": 2, "SAFE_TIMEOUT": 1024}


def config_value(channels):
    return (PARAMS["WINDOW"] | PARAMS["CSR_SLOTS"] << 4 | PARAMS["ISSUE"] << 8
            | PARAMS["READ_PORTS"] << 12 | PARAMS["COP_PORTS"] << 16 | PARAMS["XLEN"] << 20
            | channels << 28)


def roles_value(running, lead, mid, check, fenced):
    """The roles as the roles unit packs them, which is also STATUS [22:11]."""
    return running | lead << 3 | mid << 5 | check << 7 | fenced << 9


def status_roles(roles, channels):
    """STATUS shows running and fenced bits of the build's channels only."""
    build = (1 << channels) - 1
    running = roles & 0x7 & build
    fenced = (roles >> 9) & 0x7 & build
    return (roles & 0x1F8) | running | fenced << 9


def strobe_mask(strobes):
    return sum(0xFF << (8 * lane) for lane in range(4) if (strobes >> lane) & 1)


def unit_clear(bits):
    """COUNT_CLEAR bits as the unit takes them: counters 0 to 18, then LOG_LOST."""
    first = bits & ((1 << FIRST_COUNTERS) - 1)
    more = (bits >> (LOST_BIT + 1)) & ((1 << (COUNTERS - FIRST_COUNTERS)) - 1)
    lost = (bits >> LOST_BIT) & 1
    return first | more << FIRST_COUNTERS | lost << COUNTERS


@dataclass
class Inputs:
    """Every input of one cycle."""

    psel: int = 0
    penable: int = 0
    pwrite: int = 0
    paddr: int = 0
    pwdata: int = 0
    pstrb: int = 0
    ready: int = 1
    safe_state: int = 0
    safe_request: int = 0
    retry_count: int = 0
    escalate: int = 0
    cause: int = 0
    counts: list = field(default_factory=lambda: [0] * COUNTERS)
    log_entry: int = 0
    log_fill: int = 0
    log_head: int = 0
    log_unread: int = 0
    log_lost: int = 0
    scrub_index: int = 0
    scrub_sweeps: int = 0
    events: int = 0
    roles: int = 0
    signature: int = 0
    suspect: int = 0
    permanent: int = 0
    log_record: int = 0
    degrade: int = 0
    degrade_channel: int = 0
    degrade_cause: int = 0
    degrade_signature: int = 0


@dataclass
class Outputs:
    """Every output of one cycle, as the block must drive it."""

    pready: int
    prdata: int
    pslverr: int
    retry_limit: int
    safe_timeout: int
    selftest_period: int
    selftest_last: int
    log_index: int
    scrub_interval: int
    count_clear: int
    log_read: int
    irq: int
    degrade_enable: int


class RegsModel:
    def __init__(self, channels=3):
        self.channels = channels
        self.reset()

    def reset(self):
        self.control = PARAMS["RETRY_LIMIT"] | DEGRADE_ENABLE
        self.safe_timeout = PARAMS["SAFE_TIMEOUT"]
        self.selftest_period = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.log_index = 0
        self.scrub_interval = SCRUB_RESET_INTERVAL
        self.cause = 0
        self.signature = 0
        self.suspect = 0
        self.permanent = 0
        self.prdata = 0
        self.pslverr = 0
        self.copy = 0
        self.record_copy = 0
        self.record_due = False
        self.degraded = 0
        self.degradation = 0

    def read_value(self, inputs):
        address = inputs.paddr
        values = {ID: ID_VALUE, CONFIG: config_value(self.channels), CONTROL: self.control,
                  SAFE_TIMEOUT: self.safe_timeout, SELFTEST_PERIOD: self.selftest_period,
                  STATUS: inputs.safe_state | inputs.safe_request << 1 | self.degraded << 2
                  | inputs.retry_count << 4 | self.cause << 8
                  | status_roles(inputs.roles, self.channels) << 11 | self.suspect << 23
                  | self.permanent << 26,
                  IRQ_STATUS: self.irq_status, IRQ_ENABLE: self.irq_enable,
                  LOG_STATUS: inputs.log_fill | inputs.log_head << 8, LOG_INDEX: self.log_index,
                  LOG_DATA0: inputs.log_entry & 0xFFFF_FFFF, LOG_DATA1: self.copy & 0xFFFF_FFFF,
                  LOG_DATA2: self.copy >> 32, LOG_DATA3: self.record_copy, COUNT_CLEAR: 0,
                  LOG_UNREAD: inputs.log_unread, LOG_LOST: inputs.log_lost,
                  SCRUB_INTERVAL: self.scrub_interval,
                  SCRUB_PROGRESS: inputs.scrub_index | inputs.scrub_sweeps << 16,
                  ESCALATION_SIGNATURE: self.signature, DEGRADATION: self.degradation}
        values.update({address: inputs.counts[index] for index, address in enumerate(COUNTS)})
        return values.get(address, 0)

    def outputs(self, inputs):
        complete = inputs.psel and inputs.penable and inputs.ready
        write = complete and inputs.pwrite
        capture = inputs.psel and not (inputs.penable and inputs.ready)
        mask = strobe_mask(inputs.pstrb)
        clear = unit_clear(inputs.pwdata & mask) if write and inputs.paddr == COUNT_CLEAR else 0
        return Outputs(pready=inputs.ready, prdata=self.prdata, pslverr=int(bool(complete and self.pslverr)),
                       retry_limit=self.control & RETRY_MASK, safe_timeout=self.safe_timeout,
                       selftest_period=self.selftest_period,
                       selftest_last=max(self.selftest_period, SELFTEST_MIN) - 1, log_index=self.log_index,
                       scrub_interval=self.scrub_interval, count_clear=clear,
                       log_read=int(bool(capture and not inputs.pwrite and inputs.paddr == LOG_DATA0)),
                       irq=int(bool(self.irq_status & self.irq_enable)),
                       degrade_enable=int(bool(self.control & DEGRADE_ENABLE)))

    def step(self, inputs):
        """Advance one clock edge; return the outputs of the cycle."""
        out = self.outputs(inputs)
        complete = inputs.psel and inputs.penable and inputs.ready
        write = complete and inputs.pwrite
        capture = inputs.psel and not (inputs.penable and inputs.ready)
        mask = strobe_mask(inputs.pstrb)

        # Read data and error of the coming access phase
        if capture:
            if inputs.pwrite:
                self.prdata = 0
                self.pslverr = int(inputs.paddr not in WRITABLE and inputs.paddr not in (IRQ_STATUS, COUNT_CLEAR))
            else:
                self.prdata = self.read_value(inputs)
                self.pslverr = int(inputs.paddr not in READABLE)
        if out.log_read:
            self.copy = inputs.log_entry >> 32
            self.record_copy = inputs.log_record

        # Writes, masked by byte
        clear = 0
        if write and inputs.paddr in WRITABLE:
            name = {CONTROL: "control", SAFE_TIMEOUT: "safe_timeout", SELFTEST_PERIOD: "selftest_period",
                    IRQ_ENABLE: "irq_enable", LOG_INDEX: "log_index",
                    SCRUB_INTERVAL: "scrub_interval"}[inputs.paddr]
            old = getattr(self, name)
            setattr(self, name, ((inputs.pwdata & mask) | (old & ~mask)) & WRITABLE[inputs.paddr])
        if write and inputs.paddr == IRQ_STATUS:
            clear = inputs.pwdata & mask & IRQ_BITS
        self.irq_status = (self.irq_status & ~clear) | inputs.events

        # Load the record that arrives a cycle after the escalation pulse
        if self.record_due:
            self.cause = inputs.cause
            self.signature = inputs.signature
            self.suspect = inputs.suspect
            self.permanent = inputs.permanent
        self.record_due = bool(inputs.escalate)

        # Take the degradation record in its valid cycle
        if inputs.degrade:
            self.degraded = 1
            self.degradation = (inputs.degrade_signature | inputs.degrade_channel << 24
                                | inputs.degrade_cause << 26)
        return out
