"""Unit tests of the APB4 register block against its cycle model."""

import random
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from regs_model import (
    CLEAR_BITS,
    CONFIG,
    CONTROL,
    COUNT_CLEAR,
    COUNTERS,
    COUNTS,
    DEGRADATION,
    DEGRADE_ENABLE,
    ESCALATION_SIGNATURE,
    FIRST_COUNTERS,
    ID,
    ID_VALUE,
    IRQ_ENABLE,
    IRQ_STATUS,
    LOG_DATA0,
    LOG_DATA1,
    LOG_DATA2,
    LOG_DATA3,
    LOG_INDEX,
    LOG_LOST,
    LOG_UNREAD,
    LOST_BIT,
    PARAMS,
    READABLE,
    SCRUB_INTERVAL,
    SCRUB_PROGRESS,
    SCRUB_RESET_INTERVAL,
    STATUS,
    UNMAPPED,
    VOTING_FIRST,
    WRITABLE,
    Inputs,
    RegsModel,
    roles_value,
)

SEED = 52817
CYCLE_LIMIT = 200_000
PORTS = ("safe_state", "safe_request", "retry_count", "escalate", "cause", "log_fill", "log_head",
         "log_unread", "log_lost")
SCRUB_WORDS = 96
NEAR_NEW = (0x060, 0x0D4)

# Roles the roles unit can give: lockstep and split of any channels, and voting
# with any lead, before and after a degradation
ROLES = [roles_value(0b011, 1, 0, 2, 0b100), roles_value(0b011, 2, 0, 1, 0b100),
         roles_value(0b110, 2, 0, 3, 0b001), roles_value(0b101, 3, 0, 1, 0b010),
         roles_value(0b001, 1, 0, 0, 0b110), roles_value(0b100, 3, 0, 0, 0b011),
         roles_value(0b111, 1, 2, 3, 0), roles_value(0b111, 2, 3, 1, 0), roles_value(0b111, 3, 1, 2, 0)]


class Harness:
    """Drives one cycle at a time and checks every output against the model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.channels = int(dut.CHANNELS.value)
        self.rng = random.Random(seed + 1000 * self.channels)
        self.model = RegsModel(self.channels)
        self.cycles = 0
        self.wait_rate = 0.0
        self.ring = [self.rng.getrandbits(96) for _ in range(8)]
        self.records = [self.random_record() for _ in range(8)]
        self.status = Inputs()
        self.covers = {"clear with partial strobes": 0, "log read with waits": 0,
                       "log read beside a ring write": 0, "copy read after another index": 0,
                       "unmapped near the new registers": set(), "scrub progress values": set(),
                       "late counter clears": set(), "cause 7 read": 0, "records read": set(),
                       "roles read": set(), "degradation read": 0, "log records read": 0}
        self.last_copy_index = None
        self.next_cause = None
        self.record_cause = None
        self.next_degrade = None
        self.degrade_rate = 0.0
        self.roles_rate = 0.01

    def random_record(self):
        """A LOG_DATA3 value: a signature, and now and then a degradation's channel and cause."""
        record = self.rng.getrandbits(24)
        if self.rng.random() < 0.4:
            record |= self.rng.randint(1, 3) << 24 | self.rng.choice((2, 7)) << 26
        return record

    async def start(self):
        self.dut.i_rst_n.value = 0
        self.drive(Inputs())
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        for _ in range(3):
            await FallingEdge(self.dut.i_clk)
        self.model.reset()

    def drive(self, inputs):
        dut = self.dut
        dut.i_psel.value = inputs.psel
        dut.i_penable.value = inputs.penable
        dut.i_pwrite.value = inputs.pwrite
        dut.i_paddr.value = inputs.paddr
        dut.i_pwdata.value = inputs.pwdata
        dut.i_pstrb.value = inputs.pstrb
        dut.i_ready.value = inputs.ready
        dut.i_safe_state.value = inputs.safe_state
        dut.i_safe_request.value = inputs.safe_request
        dut.i_retry_count.value = inputs.retry_count
        dut.i_escalate_valid.value = inputs.escalate
        dut.i_escalate_cause.value = inputs.cause
        dut.i_count.value = sum(count << (32 * index) for index, count in enumerate(inputs.counts))
        dut.i_log_entry.value = inputs.log_entry
        dut.i_log_fill.value = inputs.log_fill
        dut.i_log_head.value = inputs.log_head
        dut.i_log_unread.value = inputs.log_unread
        dut.i_log_lost.value = inputs.log_lost
        dut.i_scrub_index.value = inputs.scrub_index
        dut.i_scrub_sweeps.value = inputs.scrub_sweeps
        dut.i_event_rollback.value = inputs.events & 1
        dut.i_event_escalate.value = (inputs.events >> 1) & 1
        dut.i_event_latent.value = (inputs.events >> 2) & 1
        dut.i_event_degrade.value = (inputs.events >> 3) & 1
        dut.i_roles.value = inputs.roles
        dut.i_escalate_signature.value = inputs.signature
        dut.i_escalate_suspect.value = inputs.suspect
        dut.i_escalate_permanent.value = inputs.permanent
        dut.i_log_record.value = inputs.log_record
        dut.i_degrade_valid.value = inputs.degrade
        dut.i_degrade_channel.value = inputs.degrade_channel
        dut.i_degrade_cause.value = inputs.degrade_cause
        dut.i_degrade_signature.value = inputs.degrade_signature

    def churn(self, inputs):
        """Move the unit's side: counters, log state, status and events."""
        rng = self.rng
        if rng.random() < 0.3:
            self.status = replace(self.status, counts=[rng.getrandbits(32) if rng.random() < 0.3 else count
                                                       for count in self.status.counts])
        if rng.random() < 0.2:
            self.status = replace(self.status, **{name: rng.getrandbits(width) for name, width in
                                                   zip(PORTS, (1, 1, 4, 0, 3, 4, 3, 8, 32))})
        if rng.random() < 0.2:
            self.status = replace(self.status, scrub_index=rng.randrange(SCRUB_WORDS),
                                  scrub_sweeps=rng.choice((0, 0xFFFF, rng.getrandbits(16))))
        inputs.safe_state = self.status.safe_state
        inputs.safe_request = self.status.safe_request
        inputs.retry_count = self.status.retry_count
        inputs.counts = list(self.status.counts)
        inputs.log_fill = min(8, self.status.log_fill)
        inputs.log_head = self.status.log_head
        inputs.log_unread = self.status.log_unread
        inputs.log_lost = self.status.log_lost
        inputs.scrub_index = self.status.scrub_index
        inputs.scrub_sweeps = self.status.scrub_sweeps

        # Hold the cause into the next cycle, which carries the record, and start
        # no escalation in that cycle, as the coordinator never escalates twice
        record_cause, self.record_cause = self.record_cause, None
        if record_cause is not None:
            inputs.escalate, inputs.cause = 0, record_cause
        else:
            inputs.escalate = int(rng.random() < 0.05)
            inputs.cause = rng.randint(1, 7) if inputs.escalate else 0
            if self.next_cause is not None:
                inputs.escalate, inputs.cause, self.next_cause = 1, self.next_cause, None
        if inputs.escalate:
            self.record_cause = inputs.cause
        inputs.events = rng.getrandbits(4) if rng.random() < 0.1 else 0

        # Roles change now and then, to any value the roles unit gives and
        # sometimes to bits that the build lacks, which STATUS must drop
        if rng.random() < self.roles_rate:
            roles = rng.choice(ROLES) if rng.random() < 0.8 else rng.getrandbits(12)
            self.status = replace(self.status, roles=roles)
        inputs.roles = self.status.roles

        # Drive a record in every cycle, which the block must take only in the cycle after an escalation
        inputs.signature = rng.getrandbits(24)
        inputs.suspect = rng.choice((0, 1, 2, 3, 7))
        inputs.permanent = int(rng.random() < 0.5)

        # Drive a degradation record in every cycle too, taken only with its valid
        inputs.degrade_channel = rng.randrange(4)
        inputs.degrade_cause = rng.randrange(8)
        inputs.degrade_signature = rng.getrandbits(24)
        if self.next_degrade is not None:
            inputs.degrade = 1
            inputs.degrade_channel, inputs.degrade_cause, inputs.degrade_signature = self.next_degrade
            self.next_degrade = None
        else:
            inputs.degrade = int(rng.random() < self.degrade_rate)

        # The ring is written now and then; a write lands after this cycle
        inputs.log_entry = self.ring[self.model.log_index]
        inputs.log_record = self.records[self.model.log_index]
        return rng.random() < 0.1

    async def cycle(self, inputs):
        written = self.churn(inputs)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.drive(inputs)
        await ReadOnly()
        self.check(inputs)
        self.record(inputs, written)
        self.model.step(inputs)
        if written:
            index = self.rng.randrange(8)
            self.ring[index] = self.rng.getrandbits(96)
            self.records[index] = self.random_record()
        self.cycles += 1
        assert self.cycles < CYCLE_LIMIT, f"watchdog: {self.cycles} cycles"

    def check(self, inputs):
        dut = self.dut
        want = self.model.outputs(inputs)
        bad = []
        seen = {"pready": dut.o_pready, "prdata": dut.o_prdata, "pslverr": dut.o_pslverr,
                "retry_limit": dut.o_retry_limit, "safe_timeout": dut.o_safe_timeout,
                "selftest_period": dut.o_selftest_period, "selftest_last": dut.o_selftest_last,
                "log_index": dut.o_log_index,
                "scrub_interval": dut.o_scrub_interval, "degrade_enable": dut.o_degrade_enable,
                "count_clear": dut.o_count_clear, "log_read": dut.o_log_read, "irq": dut.o_irq}
        for name, handle in seen.items():
            value = int(handle.value)
            if value != getattr(want, name):
                bad.append(f"{name} 0x{value:x}, expected 0x{getattr(want, name):x}")
        assert not bad, f"cycle {self.cycles}, address 0x{inputs.paddr:03x}: " + ", ".join(bad)

    def record(self, inputs, written):
        capture = inputs.psel and not (inputs.penable and inputs.ready)
        if inputs.psel and inputs.penable and inputs.ready and inputs.pwrite and inputs.paddr == COUNT_CLEAR \
                and inputs.pstrb not in (0, 0xF):
            self.covers["clear with partial strobes"] += 1
        if capture and not inputs.pwrite and inputs.paddr == LOG_DATA0:
            if inputs.penable:
                self.covers["log read with waits"] += 1
            if written:
                self.covers["log read beside a ring write"] += 1
            self.last_copy_index = self.model.log_index
        if capture and not inputs.pwrite and inputs.paddr in (LOG_DATA1, LOG_DATA2) \
                and self.last_copy_index is not None and self.last_copy_index != self.model.log_index:
            self.covers["copy read after another index"] += 1
        complete = inputs.psel and inputs.penable and inputs.ready
        if complete and NEAR_NEW[0] < inputs.paddr < NEAR_NEW[1] and inputs.paddr in UNMAPPED:
            self.covers["unmapped near the new registers"].add(inputs.paddr)
        if capture and not inputs.pwrite and inputs.paddr == SCRUB_PROGRESS:
            self.covers["scrub progress values"].add((inputs.scrub_index, inputs.scrub_sweeps))
        if capture and not inputs.pwrite and inputs.paddr == STATUS and self.model.cause == 7:
            self.covers["cause 7 read"] += 1
        if capture and not inputs.pwrite and inputs.paddr == STATUS:
            self.covers["records read"].add((inputs.roles, self.model.suspect, self.model.permanent))
            self.covers["roles read"].add(inputs.roles)
        if capture and not inputs.pwrite and inputs.paddr == DEGRADATION and self.model.degradation:
            self.covers["degradation read"] += 1
        if capture and not inputs.pwrite and inputs.paddr == LOG_DATA3 and self.model.record_copy >> 24:
            self.covers["log records read"] += 1
        if complete and inputs.pwrite and inputs.paddr == COUNT_CLEAR:
            bits = inputs.pwdata & sum(0xFF << (8 * lane) for lane in range(4) if (inputs.pstrb >> lane) & 1)
            self.covers["late counter clears"].update(bit for bit in range(LOST_BIT + 1, CLEAR_BITS)
                                                      if (bits >> bit) & 1)

    async def access(self, address, write=False, data=0, strobes=0xF):
        """One APB transfer: setup, access phases until ready, sometimes an idle cycle."""
        rng = self.rng
        base = Inputs(psel=1, pwrite=int(write), paddr=address, pwdata=data if write else rng.getrandbits(32),
                      pstrb=strobes if write else 0)
        await self.cycle(replace(base, ready=int(rng.random() >= self.wait_rate)))
        while True:
            ready = int(rng.random() >= self.wait_rate)
            await self.cycle(replace(base, penable=1, ready=ready))
            if ready:
                break
        if rng.random() < 0.5:
            await self.cycle(Inputs(paddr=rng.getrandbits(12), pwdata=rng.getrandbits(32), pstrb=0xF))

    async def random_access(self):
        rng = self.rng
        choice = rng.random()
        if choice < 0.25:
            address = rng.choice([LOG_DATA0, LOG_DATA1, LOG_DATA2, LOG_DATA3, LOG_INDEX, LOG_UNREAD,
                                  LOG_LOST, ESCALATION_SIGNATURE, DEGRADATION])
        elif choice < 0.4:
            address = COUNT_CLEAR
        elif choice < 0.55:
            address = rng.choice(UNMAPPED)
        else:
            address = rng.choice(READABLE + list(WRITABLE))
        write = rng.random() < 0.35
        strobes = rng.choice((0xF, 0xF, rng.getrandbits(4)))
        await self.access(address, write, rng.getrandbits(32), strobes)


async def setup(dut, offset):
    h = Harness(dut, SEED + offset)
    await h.start()
    return h


@cocotb.test()
async def log_copy_and_read_strobe(dut):
    """A LOG_DATA0 read takes the entry in its capture cycle, strobes o_log_read
    once per capture, and LOG_DATA1 and LOG_DATA2 return its copy."""
    h = await setup(dut, 0)

    # Drain every entry in order, without waits and then with them
    for wait_rate in (0.0, 0.4):
        h.wait_rate = wait_rate
        for index in range(8):
            await h.access(LOG_INDEX, write=True, data=index)
            for address in (LOG_DATA0, LOG_DATA1, LOG_DATA2):
                await h.access(address)
        dut._log.info("cycle %d: log drained at wait rate %.1f", h.cycles, wait_rate)

    # Read the copy after moving LOG_INDEX, and read LOG_UNREAD and LOG_LOST
    for _ in range(40):
        await h.access(LOG_DATA0)
        await h.access(LOG_INDEX, write=True, data=h.rng.getrandbits(32))
        await h.access(h.rng.choice((LOG_DATA1, LOG_DATA2, LOG_UNREAD, LOG_LOST)))

    # Random traffic with waits
    h.wait_rate = 0.2
    for _ in range(1500):
        await h.random_access()

    covers = h.covers
    dut._log.info("cover: log reads with waits %d, beside a ring write %d, copy read after another "
                  "index %d", covers["log read with waits"], covers["log read beside a ring write"],
                  covers["copy read after another index"])
    assert covers["log read with waits"] and covers["log read beside a ring write"]
    assert covers["copy read after another index"]


@cocotb.test()
async def count_clear_and_map(dut):
    """COUNT_CLEAR passes exactly the strobed one bits for one cycle, reads 0, and
    the offsets around the new registers stay unmapped."""
    h = await setup(dut, 1)

    # Every single bit, then all, then partial strobes
    for bit in range(CLEAR_BITS + 2):
        await h.access(COUNT_CLEAR, write=True, data=1 << bit)
    await h.access(COUNT_CLEAR, write=True, data=0xFFFF_FFFF)
    for strobes in range(16):
        await h.access(COUNT_CLEAR, write=True, data=h.rng.getrandbits(32), strobes=strobes)
    await h.access(COUNT_CLEAR)
    dut._log.info("cycle %d: COUNT_CLEAR written bit by bit and under every strobe mask", h.cycles)

    # Every counter and the new read-only registers, read and written
    for address in COUNTS + [LOG_UNREAD, LOG_LOST, LOG_DATA1, LOG_DATA2]:
        await h.access(address)
        await h.access(address, write=True, data=0xFFFF_FFFF)
    for address in UNMAPPED:
        await h.access(address)
        await h.access(address, write=True, data=h.rng.getrandbits(32))

    dut._log.info("cycle %d: read-only and unmapped offsets read and written", h.cycles)

    # Random traffic
    h.wait_rate = 0.1
    for _ in range(1500):
        await h.random_access()

    covers = h.covers
    dut._log.info("cover: clears with partial strobes %d, unmapped offsets near the new registers %s",
                  covers["clear with partial strobes"],
                  sorted(hex(address) for address in covers["unmapped near the new registers"]))
    assert covers["clear with partial strobes"]
    assert len(covers["unmapped near the new registers"]) == 11
    assert COUNTERS == len(COUNTS)


@cocotb.test()
async def scrub_and_late_counters(dut):
    """SCRUB_INTERVAL resets to 256 and drives o_scrub_interval, SCRUB_PROGRESS
    packs the scrubber's index and sweeps, counters 9 to 12 read at 0x090 on and
    13 to 18 at 0x0B0 on, their clear bits sit above LOG_LOST, and STATUS shows
    cause 7."""
    h = await setup(dut, 2)

    # Reset value, then writes under every strobe mask
    await h.access(SCRUB_INTERVAL)
    assert h.model.prdata == SCRUB_RESET_INTERVAL, f"SCRUB_INTERVAL reset 0x{h.model.prdata:x}"
    for strobes in range(16):
        await h.access(SCRUB_INTERVAL, write=True, data=h.rng.getrandbits(32), strobes=strobes)
        await h.access(SCRUB_INTERVAL)
    for value in (0, 1, 0xFFFF, SCRUB_RESET_INTERVAL):
        await h.access(SCRUB_INTERVAL, write=True, data=value)
    dut._log.info("cycle %d: SCRUB_INTERVAL written under every strobe mask, now %d", h.cycles,
                  h.model.scrub_interval)

    # SCRUB_PROGRESS is read-only
    for _ in range(40):
        await h.access(SCRUB_PROGRESS)
    await h.access(SCRUB_PROGRESS, write=True, data=0xFFFF_FFFF)

    # Each later counter alone, and its clear bit alone
    for index in range(FIRST_COUNTERS, COUNTERS):
        h.status.counts[index] = 0xA5A5_0000 | index
        await h.access(COUNTS[index])
        await h.access(COUNT_CLEAR, write=True, data=1 << (index + 1))
    await h.access(COUNT_CLEAR, write=True, data=1 << LOST_BIT)
    dut._log.info("cycle %d: COUNT[9] to COUNT[18] read and cleared one by one", h.cycles)

    # Cause 7 held in STATUS
    h.next_cause = 7
    await h.cycle(Inputs())
    for _ in range(4):
        await h.access(STATUS)

    # Random traffic
    h.wait_rate = 0.1
    for _ in range(1000):
        await h.random_access()

    covers = h.covers
    dut._log.info("cover: %d SCRUB_PROGRESS values read, late clear bits %s, cause 7 read %d times",
                  len(covers["scrub progress values"]), sorted(covers["late counter clears"]),
                  covers["cause 7 read"])
    assert len(covers["scrub progress values"]) >= 10
    assert covers["late counter clears"] == set(range(LOST_BIT + 1, CLEAR_BITS))
    assert covers["cause 7 read"]


@cocotb.test()
async def escalation_record_registers(dut):
    """STATUS shows the mode, suspect channel and permanent mark, ESCALATION_SIGNATURE
    the record's signature, and LOG_DATA3 the signature of the copied entry."""
    h = await setup(dut, 3)
    for index in range(8):
        await h.access(LOG_INDEX, write=True, data=index)
        for address in (LOG_DATA0, LOG_DATA3, LOG_DATA1, LOG_DATA2, LOG_DATA3):
            await h.access(address)
    for _ in range(60):
        await h.access(h.rng.choice((STATUS, ESCALATION_SIGNATURE)))
    await h.access(ESCALATION_SIGNATURE, write=True, data=0xFFFF_FFFF)
    await h.access(LOG_DATA3, write=True, data=0xFFFF_FFFF)

    h.wait_rate = 0.2
    for _ in range(1500):
        await h.random_access()
    records = h.covers["records read"]
    dut._log.info("cover: %d roles, suspect and permanent combinations read in STATUS", len(records))
    assert len(records) >= 12


@cocotb.test()
async def voting_registers(dut):
    """ID and CONFIG give the layout and the channels, CONTROL bit 4 enables
    degradation from reset, STATUS shows the roles and the degradation flag,
    DEGRADATION and IRQ_STATUS bit 3 follow a degradation from the cycle after
    it, and LOG_DATA3 gives the copied entry's fenced channel and cause."""
    h = await setup(dut, 4)

    # Identification and reset values
    for address in (ID, CONFIG, CONTROL, DEGRADATION):
        await h.access(address)
    await h.access(ID)
    assert h.model.prdata == ID_VALUE
    await h.access(CONFIG)
    assert h.model.prdata >> 28 == h.channels
    await h.access(CONTROL)
    assert h.model.prdata == PARAMS["RETRY_LIMIT"] | DEGRADE_ENABLE
    await h.access(DEGRADATION)
    assert h.model.prdata == 0
    dut._log.info("cycle %d: ID 0x%08x, CONFIG channels %d, CONTROL 0x%x at reset", h.cycles, ID_VALUE,
                  h.channels, PARAMS["RETRY_LIMIT"] | DEGRADE_ENABLE)

    # Degradation enable under every strobe mask, with the retry limit beside it
    for strobes in range(16):
        await h.access(CONTROL, write=True, data=h.rng.getrandbits(32), strobes=strobes)
        await h.access(CONTROL)
    for value in (0x0, DEGRADE_ENABLE, 0xF, DEGRADE_ENABLE | 0x3):
        await h.access(CONTROL, write=True, data=value)
        assert h.model.control == value
    dut._log.info("cycle %d: CONTROL written under every strobe mask", h.cycles)

    # STATUS for every mode the roles unit can give
    h.roles_rate = 0.0
    for roles in ROLES:
        h.status = replace(h.status, roles=roles)
        await h.access(STATUS)
    dut._log.info("cycle %d: STATUS read with %d sets of roles", h.cycles, len(ROLES))

    # A degradation in the setup cycle of a read is seen by the next read
    h.next_degrade = (3, 7, 0xC00209)
    await h.access(DEGRADATION)
    assert h.model.prdata == 0, "DEGRADATION read in the cycle of the degradation"
    await h.access(DEGRADATION)
    assert h.model.prdata == 0xC00209 | 3 << 24 | 7 << 26
    await h.access(STATUS)
    assert (h.model.prdata >> 2) & 1, "STATUS lacks the degradation flag"
    dut._log.info("cycle %d: DEGRADATION 0x%08x from the cycle after the degradation", h.cycles,
                  h.model.degradation)

    # Interrupt bit 3: enable, event, clear
    await h.access(IRQ_ENABLE, write=True, data=0x8)
    await h.access(IRQ_STATUS, write=True, data=0xF)
    for _ in range(30):
        await h.access(h.rng.choice((IRQ_STATUS, IRQ_ENABLE, STATUS)))
        if h.model.irq_status & 0x8:
            await h.access(IRQ_STATUS, write=True, data=0x8)
    await h.access(IRQ_ENABLE, write=True, data=0xF)

    # The copied entry's record in LOG_DATA3
    for index in range(8):
        await h.access(LOG_INDEX, write=True, data=index)
        await h.access(LOG_DATA0)
        await h.access(LOG_DATA3)

    # Random traffic with degradations now and then
    h.roles_rate = 0.01
    h.degrade_rate = 0.005
    h.wait_rate = 0.2
    for _ in range(1500):
        await h.random_access()

    covers = h.covers
    dut._log.info("cover: %d roles read in STATUS, DEGRADATION read %d times after a degradation, "
                  "%d LOG_DATA3 reads with a fenced channel", len(covers["roles read"]),
                  covers["degradation read"], covers["log records read"])
    assert set(ROLES) <= covers["roles read"]
    assert covers["degradation read"] and covers["log records read"]
