# Register block and error management tests

import logging
import random
import re
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, ReadWrite, RisingEdge, Timer

from pmltb.apb import ApbPort
from pmltb.core import MODE_RUN, read_int
from pmltb.env import Env, build_of
from pmltb.faultclass import STATUS_MASK
from pmltb.held import flip, handle_at, read_stored, slot_of
from pmltb.refmodel import GROUP_ORDER
from pmltb.refmodel_boundary import DATA_MASK, TCM_DATA_W, secded_check, secded_encode
from pmltb.soc import BoundaryBench, ScriptedCore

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
LOG_DATA = (0x028, 0x02C, 0x030)
LOG_DATA3 = 0x034
COUNT_BASE = 0x040
COUNT_CLEAR = 0x070
LOG_UNREAD = 0x074
LOG_LOST = 0x078
SCRUB_INTERVAL = 0x080
SCRUB_PROGRESS = 0x084
STORE_COUNT_BASE = 0x090
ESCALATION_SIGNATURE = 0x0A0
DEGRADATION = 0x0A4
VOTING_COUNT_BASE = 0x0B0

COUNTERS = ("comparator state", "comparator output", "TCM single", "TCM double", "link", "rollback",
            "escalation", "latent fault", "self-test")
CMP_STATE, CMP_OUTPUT, TCM_SINGLE, TCM_DOUBLE, LINK, ROLLBACK, ESCALATE, LATENT, SELFTEST = range(9)

# Counters of corrected singles, above LOG_LOST in the map and in COUNT_CLEAR
STORE_COUNTERS = ("primary covered-state single", "checker covered-state single", "held-data single",
                  "link response single")
PRI_STORE, CHK_STORE, HELD_SINGLE, LINK_SINGLE = range(9, 13)

# Counters of the third channel and voting mode, zero in the Small build
VOTING_COUNTERS = ("third covered-state single", "delay-stage parity", "degradation", "odd primary",
                   "odd checker", "odd third")
THIRD_STORE, PARITY_REPORT, DEGRADE, ODD_PRI, ODD_CHK, ODD_THIRD = range(13, 19)
COUNT_TOTAL = 19


def count_address(index):
    if index < 9:
        return COUNT_BASE + 4 * index
    if index < 13:
        return STORE_COUNT_BASE + 4 * (index - 9)
    return VOTING_COUNT_BASE + 4 * (index - 13)


def clear_bit(index):
    return 1 << index if index < 9 else 1 << (index + 1)

NAMES = {ID: "ID", CONFIG: "CONFIG", CONTROL: "CONTROL", SAFE_TIMEOUT: "SAFE_TIMEOUT",
         SELFTEST_PERIOD: "SELFTEST_PERIOD", STATUS: "STATUS", IRQ_STATUS: "IRQ_STATUS",
         IRQ_ENABLE: "IRQ_ENABLE", LOG_STATUS: "LOG_STATUS", LOG_INDEX: "LOG_INDEX",
         LOG_DATA[0]: "LOG_DATA0", LOG_DATA[1]: "LOG_DATA1", LOG_DATA[2]: "LOG_DATA2"}
NAMES.update({count_address(i): f"COUNT[{i}]" for i in range(COUNT_TOTAL)})
NAMES.update({COUNT_CLEAR: "COUNT_CLEAR", LOG_UNREAD: "LOG_UNREAD", LOG_LOST: "LOG_LOST",
              SCRUB_INTERVAL: "SCRUB_INTERVAL", SCRUB_PROGRESS: "SCRUB_PROGRESS", LOG_DATA3: "LOG_DATA3",
              ESCALATION_SIGNATURE: "ESCALATION_SIGNATURE", DEGRADATION: "DEGRADATION"})
READ_ONLY = [ID, CONFIG, STATUS, LOG_STATUS] + list(LOG_DATA) + [count_address(i) for i in range(COUNT_TOTAL)] \
    + [SCRUB_PROGRESS, LOG_DATA3, ESCALATION_SIGNATURE, DEGRADATION]

# Offsets that decode to nothing, with aliases of writable registers above the map
UNMAPPED = (0x038, 0x03C, 0x064, 0x068, 0x07C, 0x088, 0x08C, 0x0A8, 0x0AC, 0x0C8, 0x100, 0x3FC, 0x408, 0x418,
            0x41C, 0x424, 0x480, 0x808, 0x810, 0xC18, 0xFFC)

ID_VALUE = 0x504D4C02
DEGRADE_ENABLE = 1 << 4
CAUSE_RETRY = 2
CAUSE_STORE = 7
SCRUB_RESET = 256
SCRUB_WORDS = 96

# Covered-state fields [18:12] of a log entry, and the structures of a double
STORE_PRI = 1 << 6
STORE_CHK = 1 << 5
STORE_DOUBLE = 1 << 4
STORE_DOUBLE_CHK = 1 << 3
RF_WORD, RF_TAG, CSR_WORD, CSR_TAG, SCRUB_READ, SNAPSHOT = range(6)
IRQ_ROLLBACK = 1
IRQ_ESCALATE = 2
IRQ_LATENT = 4
IRQ_DEGRADE = 8

# Log entry report bits, by the reference model's report source. Bit 21 is
# taken to flag every TCM report and bit 22 to mark it double.
REPORT_BITS = {"state": 19, "output": 20, "tcm_single": 21, "tcm_double": 22, "link": 23}
SOURCE_COUNTER = {"state": CMP_STATE, "output": CMP_OUTPUT, "tcm_single": TCM_SINGLE,
                  "tcm_double": TCM_DOUBLE}

# A log stamp may count from reset release rather than cycle 0, and may be the
# report or the broadcast cycle, so it is accepted in this band around them.
STAMP_BEFORE = 4
STAMP_AFTER = 4


def channels_of(params):
    return 3 if params["XLEN"] == 64 else 2


def config_value(params):
    return (params["WINDOW"] | params["CSR_SLOTS"] << 4 | params["ISSUE"] << 8 | params["READ_PORTS"] << 12
            | params["COP_PORTS"] << 16 | params["XLEN"] << 20 | channels_of(params) << 28)


def reset_values(params, roles=0):
    """Reset values, with the roles of the mode in STATUS [22:11]."""
    values = {ID: ID_VALUE, CONFIG: config_value(params), CONTROL: params["RETRY_LIMIT"] | DEGRADE_ENABLE,
              SAFE_TIMEOUT: params["SAFE_TIMEOUT"], SELFTEST_PERIOD: 0, STATUS: roles, IRQ_STATUS: 0,
              IRQ_ENABLE: 0, LOG_STATUS: 0, LOG_INDEX: 0, SCRUB_INTERVAL: SCRUB_RESET, ESCALATION_SIGNATURE: 0,
              DEGRADATION: 0}
    values.update({count_address(i): 0 for i in range(COUNT_TOTAL)})
    return values


def show(value):
    if isinstance(value, int) and not isinstance(value, bool):
        return f"0x{value:x}" if value > 9 else str(value)
    return str(value)


class Entry:
    """One 96-bit log entry, split into its fields."""

    def __init__(self, index, words):
        self.index = index
        self.words = words
        low, middle, stamp = (0 if word is None else word for word in words)
        self.known = None not in words
        self.stamp = stamp
        self.tcm_address = middle >> 16
        self.syndrome = (middle >> 8) & 0xFF
        self.groups = middle & 0xFF
        self.cause = low >> 29
        self.escalate = (low >> 28) & 1
        self.distance = (low >> 24) & 0xF
        self.reports = (low >> 19) & 0x1F
        self.store = (low >> 12) & 0x7F
        self.permanent = (low >> 11) & 1
        self.suspect = (low >> 8) & 7
        self.third_report = (low >> 7) & 1
        self.third_double = (low >> 6) & 1
        self.parity = (low >> 5) & 1
        self.odd = (low >> 3) & 3
        self.fenced = (low >> 2) & 1
        self.zero = low & 0xFF

    def __str__(self):
        return (f"entry {self.index}: stamp {self.stamp}, C {self.distance}, reports {self.reports:05b}, "
                f"covered state {self.store:07b}, groups {self.groups:08b}, escalate {self.escalate} cause {self.cause}, "
                f"suspect {self.suspect} permanent {self.permanent}, "
                f"TCM 0x{self.tcm_address:04x} syndrome 0x{self.syndrome:02x}")


class Registers:
    """Register access through the APB4 port, with every difference from the specification kept."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.log = env.log
        self.apb = ApbPort(env.dut, cycle=lambda: env.cycle)
        self.problems = []
        self.changes = {"o_irq": [], "o_safe_state_req": []}
        cocotb.start_soon(self._watch_pins())

    async def _watch_pins(self):
        levels = {name: None for name in self.changes}
        while True:
            await FallingEdge(self.dut.i_clk)
            await ReadOnly()
            if self.env.cycle is None:
                continue
            for name, changes in self.changes.items():
                value = read_int(getattr(self.dut, name))
                if value != levels[name]:
                    changes.append((self.env.resets, self.env.cycle, value))
                    levels[name] = value

    def rise(self, name, cycle):
        """First cycle from the given one, since the last reset, in which the output is high."""
        for resets, when, value in self.changes[name]:
            if resets == self.env.resets and when >= cycle and value == 1:
                return when
        return None

    def check(self, what, expected, seen, cycle=None):
        if expected == seen:
            return True
        cycle = self.env.cycle if cycle is None else cycle
        case = f"cycle {cycle}: {what}: expected {show(expected)}, seen {show(seen)}"
        self.problems.append(case)
        self.log.error("%s", case)
        return False

    def within(self, what, low, high, seen, cycle=None):
        if seen is not None and low <= seen <= high:
            return True
        return self.check(what, f"{low}..{high}", seen, cycle)

    def cover(self, point, reached):
        self.log.info("cover: %s: %s", point, "reached" if reached else "NOT reached")
        if not reached:
            self.problems.append(f"cover point not reached: {point}")

    def finish(self):
        self.env.check()
        assert not self.problems, f"{len(self.problems)} register checks failed:\n  " + "\n  ".join(
            self.problems[:12])

    # Plain accesses
    async def transfer(self, address, error=0):
        transfer = await self.apb.read(address)
        name = NAMES.get(address, hex(address))
        self.check(f"PSLVERR of a read of {name}", error, transfer.error, transfer.cycle)
        self.check(f"wait states of a read of {name}", 0, transfer.waits, transfer.cycle)
        return transfer

    async def read(self, address, error=0):
        transfer = await self.transfer(address, error)
        return transfer.rdata

    async def write(self, address, data, strobe=0xF, error=0):
        transfer = await self.apb.write(address, data, strobe)
        name = NAMES.get(address, hex(address))
        self.check(f"PSLVERR of a write of 0x{data:x} to {name}", error, transfer.error, transfer.cycle)
        self.check(f"wait states of a write to {name}", 0, transfer.waits, transfer.cycle)
        return transfer

    async def expect(self, address, expected, what=None):
        value = await self.read(address)
        self.check(what or NAMES.get(address, hex(address)), expected, value)
        return value

    async def counters(self):
        return [await self.read(COUNT_BASE + 4 * i) for i in range(len(COUNTERS))]

    async def entry(self, index):
        await self.write(LOG_INDEX, index)
        return Entry(index, [await self.read(address) for address in LOG_DATA])

    async def log_status(self):
        value = await self.read(LOG_STATUS)
        return value & 0xFF, (value >> 8) & 0xFF

    async def snapshot(self, with_log=True):
        addresses = [ID, CONFIG, CONTROL, SAFE_TIMEOUT, SELFTEST_PERIOD, STATUS, IRQ_STATUS, IRQ_ENABLE,
                     LOG_STATUS, LOG_INDEX, SCRUB_INTERVAL, ESCALATION_SIGNATURE, DEGRADATION] \
            + [count_address(i) for i in range(COUNT_TOTAL)]
        if with_log:
            addresses += list(LOG_DATA)
        return {address: await self.read(address) for address in addresses}

    # Accesses placed on exact cycles
    async def mid_cycle(self, cycle):
        """Return in the middle of the given cycle, after both channels have been driven."""
        clock = self.dut.i_clk
        while True:
            await FallingEdge(clock)
            await Timer(2, "ps")
            if self.env.cycle is not None and self.env.cycle >= cycle:
                break
        assert self.env.cycle == cycle, f"cycle {cycle} already past (now {self.env.cycle})"

    async def write_at(self, cycle, address, data):
        """Write with the access phase in the given cycle."""
        await self.mid_cycle(cycle - 2)
        transfer = await self.apb.result(self.apb.write_nowait(address, data))
        assert transfer.cycle == cycle, f"write meant for cycle {cycle} completed in {transfer.cycle}"
        self.check(f"PSLVERR of a write to {NAMES.get(address, hex(address))}", 0, transfer.error, cycle)
        await RisingEdge(self.dut.i_clk)
        await ReadWrite()
        return transfer

    async def read_at(self, cycle, address):
        """Read with the setup phase in the cycle before the given one."""
        await self.mid_cycle(cycle - 2)
        transfer = await self.apb.result(self.apb.read_nowait(address))
        assert transfer.cycle == cycle, f"read meant for cycle {cycle} completed in {transfer.cycle}"
        self.check(f"PSLVERR of a read of {NAMES.get(address, hex(address))}", 0, transfer.error, cycle)
        await RisingEdge(self.dut.i_clk)
        await ReadWrite()
        return transfer.rdata

    async def pin(self, name):
        """A block output in the middle of the next cycle."""
        await FallingEdge(self.dut.i_clk)
        await ReadOnly()
        value = read_int(getattr(self.dut, name))
        await RisingEdge(self.dut.i_clk)
        await ReadWrite()
        return value


# Start-up
async def start(dut, seed, **options):
    options.setdefault("budget", 6000)
    env = Env(dut, build_of(dut), seed, **options)
    await env.start()
    regs = Registers(env)
    regs.log.info("%s build, seed %d", env.build, seed)
    return env, regs


async def reset_with_access(env, regs, cycles=4, delay=0):
    """Reset the core domain, with a write, a read-back and an ID read from the first cycle out of reset.

    The units leave reset on the second rising edge at which i_rst_n is
    sampled high, one edge before cycle 0. The first setup phase starts on that
    edge, or delay cycles later.
    """
    dut = env.dut

    async def access():
        await RisingEdge(dut.i_rst_n)
        for _ in range(1 + delay):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        queued = [regs.apb.write_nowait(SAFE_TIMEOUT, 0x0123), regs.apb.read_nowait(SAFE_TIMEOUT),
                  regs.apb.read_nowait(ID)]
        return [await regs.apb.result(index) for index in queued]

    task = cocotb.start_soon(access())
    await env.reset(cycles=cycles)
    transfers = await task
    where = f"{delay} cycles after the logic leaves reset"
    regs.log.info("accesses set up from the edge on which the logic leaves reset, %s:", where)
    for transfer in transfers:
        regs.log.info("  %s", transfer)
        regs.check(f"wait states of an access set up {where}", 0, transfer.waits, transfer.cycle)
        regs.check(f"PSLVERR of an access set up {where}", 0, transfer.error, transfer.cycle)
    regs.check(f"SAFE_TIMEOUT read back after a write set up {where}", 0x0123, transfers[1].rdata,
               transfers[1].cycle)
    regs.check(f"ID read {where}", ID_VALUE, transfers[2].rdata, transfers[2].cycle)
    await RisingEdge(dut.i_clk)
    await ReadWrite()
    await regs.write(SAFE_TIMEOUT, env.params["SAFE_TIMEOUT"])
    return transfers[0].cycle


async def reset_with_held_access(env, regs, cycles=4):
    """Reset the core domain with a write presented through the reset, which is taken in cycle 0."""
    dut = env.dut

    async def access():
        await FallingEdge(dut.i_rst_n)
        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        return await regs.apb.result(regs.apb.write_nowait(SAFE_TIMEOUT, 0x0456))

    task = cocotb.start_soon(access())
    await env.reset(cycles=cycles)
    transfer = await task
    regs.log.info("write presented through the reset: %s", transfer)
    regs.check("cycle in which a write held through reset completes", 0, transfer.cycle)
    regs.check("PSLVERR of a write held through reset", 0, transfer.error, transfer.cycle)
    await RisingEdge(dut.i_clk)
    await ReadWrite()
    await regs.expect(SAFE_TIMEOUT, 0x0456, "SAFE_TIMEOUT after a write held through reset")
    await regs.write(SAFE_TIMEOUT, env.params["SAFE_TIMEOUT"])
    return transfer


async def check_reset_values(env, regs, when):
    expected = reset_values(env.params, env.status_mode)
    values = await regs.snapshot(with_log=False)
    for address, value in expected.items():
        regs.check(f"{NAMES[address]} {when}", value, values[address])

    # The first scrub read may fall in cycle 0 or one interval later
    progress = await regs.read(SCRUB_PROGRESS)
    regs.within(f"SCRUB_PROGRESS next word {when}", 0, 1, progress & 0x7F)
    regs.check(f"SCRUB_PROGRESS sweeps and unlisted bits {when}", 0, progress & ~0x7F)
    for name in ("o_irq", "o_safe_state_req"):
        regs.check(f"{name} {when}", 0, await regs.pin(name))
    regs.log.info("%s: %s", when, ", ".join(f"{NAMES[a]} {show(v)}" for a, v in values.items()))


# Expectations from the reference model
def reports_between(env, first, last):
    return [report for report in env.ref.reports if first <= report[0] <= last]


def counts_of(reports):
    counts = [0] * len(COUNTERS)
    for _, source, _, _ in reports:
        if source in SOURCE_COUNTER:
            counts[SOURCE_COUNTER[source]] += 1
    return counts


def evidence(env, report_cycle):
    """Report bits and comparator groups of one report cycle."""
    bits = 0
    groups = 0
    for _, source, _, names in reports_between(env, report_cycle, report_cycle):
        bits |= 1 << (REPORT_BITS[source] - 19)
        if source == "tcm_double":
            bits |= 1 << (REPORT_BITS["tcm_single"] - 19)
        if source == "state":
            groups |= 1
        for name in names:
            groups |= 1 << GROUP_ORDER.index(name)
    return bits, groups


def tcm_evidence(env, report_cycle):
    """Address and syndrome of the TCM report of one report cycle, from the codeword read."""
    boundary = env.ref.boundary
    for cycle, named, status, address in boundary.tcm_reports:
        if cycle != report_cycle:
            continue
        for read_cycle, read_address, kind, mask in env.soc.tcm.reads:
            if read_cycle == named and read_address == address:
                codeword = secded_encode(env.soc.tcm.word(address)) ^ mask
                syndrome = secded_check(codeword & DATA_MASK) ^ (codeword >> TCM_DATA_W)
                return address, syndrome, status
        return address, None, status
    return None


def check_entry(regs, entry, where, distance=None, report_cycle=None, escalate=0, cause=0, tcm=None, store=0,
                record=None):
    env = regs.env
    regs.log.info("  %s: %s", where, entry)
    if not regs.check(f"{where}: entry fully known", True, entry.known):
        return
    regs.check(f"{where}: bits [7:0]", 0, entry.zero)
    marks = (0, 0) if record is None or not escalate else (record.permanent, record.suspect)
    regs.check(f"{where}: permanent mark [11] and suspect channel [10:8]", marks, (entry.permanent, entry.suspect))
    regs.check(f"{where}: covered-state bits [18:12]", store, entry.store)
    regs.check(f"{where}: escalation bit", escalate, entry.escalate)
    regs.check(f"{where}: escalation cause", cause, entry.cause)
    if distance is not None:
        regs.check(f"{where}: distance C", distance, entry.distance)
    if report_cycle is not None:
        bits, groups = evidence(env, report_cycle)
        regs.check(f"{where}: report bits [23:19] of report cycle {report_cycle}", bits, entry.reports)
        regs.check(f"{where}: comparator groups of report cycle {report_cycle}", groups, entry.groups)
        low = report_cycle - STAMP_BEFORE
        high = report_cycle + 1 + STAMP_AFTER
        regs.within(f"{where}: cycle stamp", low, high, entry.stamp)
    if tcm is not None:
        address, syndrome, _ = tcm
        regs.check(f"{where}: TCM word address", address, entry.tcm_address)
        if syndrome is not None:
            regs.check(f"{where}: TCM syndrome", syndrome, entry.syndrome)


async def check_counters(regs, before, expected_step, where):
    after = await regs.counters()
    for index, name in enumerate(COUNTERS):
        regs.check(f"{where}: COUNT[{index}] ({name})", before[index] + expected_step[index], after[index])
    return after


async def start_of(env, cycle):
    """Return right after the rising edge that starts the given cycle."""
    await env.run_until(lambda: env.cycle is not None and env.cycle >= cycle - 1, env.budget, f"cycle {cycle}")
    assert env.cycle == cycle - 1, f"start of cycle {cycle} already past (now {env.cycle})"


async def escalate_now(env, regs, limit=200):
    """Mismatch the checker's read addresses every cycle until the block escalates."""
    first = env.cycle
    while env.ref.safe_from is None:
        env.inject("chk", "output", "read_addr", bit=env.rng.randrange(4096))
        await env.run(1)
        if env.cycle - first > limit:
            raise AssertionError(f"no escalation within {limit} cycles of repeated faults")
    await env.run(4)
    escalation = env.ref.escalations[-1][0]
    regs.log.info("escalation in cycle %d (%s), broadcasts %s", escalation, env.ref.safe_cause,
                  [b for b in env.broadcasts if b[0] >= first])
    return escalation


def running(env):
    """Make sure that the program was still running through the checks."""
    assert env.pri.mode == MODE_RUN, f"program ended at cycle {env.cycle}, before the checks were done"
    env.log.info("checks done in cycle %d at pc %d, running the program to its end", env.cycle, env.pri.pc)


def set_retry_limit(env, limit):
    env.ref.retry_limit = limit


def set_safe_timeout(env, timeout):
    env.ref.safe_timeout = timeout
    if env.ref.boundary is not None:
        env.ref.boundary.safe_timeout = timeout


# Covered-state upsets on the scripted core
class StoreCore(ScriptedCore):
    """The scripted core with register writes and reads placed on its program steps.

    Register 0 and control register 0 are never written, so the idle read
    address returns a word that is not checked.
    """

    def __init__(self, dut, params, seed):
        super().__init__(dut, params, seed)
        self.clear_script()

    def clear_script(self):
        self.rf_writes = {}
        self.csr_writes = {}
        self.rf_reads = {}
        self.csr_reads = {}

    def _outputs(self):
        out = super()._outputs()
        step = self.state["step"]
        xlen = self.params["XLEN"]
        valid = address = data = 0
        for port, register, value in self.rf_writes.get(step, ()):
            valid |= 1 << port
            address |= register << (5 * port)
            data |= value << (xlen * port)
        out["rf_wr_valid"] = valid
        out["rf_wr_addr"] = address
        out["rf_wr_data"] = data
        if step in self.csr_writes:
            out["csr_wr_valid"] = 1
            out["csr_wr_addr"], out["csr_wr_data"] = self.csr_writes[step]
        reads = self.rf_reads.get(step, {})
        out["rf_rd_addr"] = sum(reads.get(port, 0) << (5 * port) for port in range(self.params["READ_PORTS"]))
        out["csr_rd_addr"] = self.csr_reads.get(step, 0)
        return out


class StoreBench:
    """A boundary bench whose scripted core writes and reads the covered state, with flips from outside."""

    def __init__(self, dut, seed, limit=40000):
        self.dut = dut
        self.bench = BoundaryBench(dut, build_of(dut), seed, limit=limit)
        self.core = StoreCore(dut, self.bench.params, seed)
        self.bench.core = self.core
        self.params = self.bench.params
        self.build = self.bench.build
        self.model = self.bench.model
        self.log = self.bench.log
        self.rng = random.Random(seed)
        self.window = self.params["WINDOW"]
        self.reads = {}
        self.problems = []

    @property
    def cycle(self):
        return self.bench.cycle

    async def start(self, interval=0):
        await self.bench.start()
        cocotb.start_soon(self._watch())
        if interval is not None:
            await self.write(SCRUB_INTERVAL, interval)

    async def reset(self):
        self.core.clear_script()
        await self.bench.reset()
        await self.write(SCRUB_INTERVAL, 0)

    async def _watch(self):
        dut = self.dut
        xlen = self.params["XLEN"]
        ports = self.params["READ_PORTS"]
        while True:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            if self.bench.in_reset:
                continue
            addresses = read_int(dut.i_pri_rf_rd_addr) or 0
            data = read_int(dut.o_pri_rf_rd_data)
            self.reads[self.cycle + 1] = (
                [(addresses >> (5 * port)) & 31 for port in range(ports)],
                None if data is None else [(data >> (xlen * port)) & ((1 << xlen) - 1) for port in range(ports)],
                read_int(dut.i_pri_csr_rd_addr), read_int(dut.o_pri_csr_rd_data))
            self.reads.pop(self.cycle - 600, None)

    async def run(self, cycles):
        await self.bench.run(cycles)

    async def mid_cycle(self):
        await FallingEdge(self.dut.i_clk)

    def check(self, what, expected, seen):
        if expected == seen:
            return True
        case = f"cycle {self.cycle}: {what}: expected {show(expected)}, seen {show(seen)}"
        self.problems.append(case)
        self.log.error("%s", case)
        return False

    def cover(self, point, reached):
        self.log.info("cover: %s: %s", point, "reached" if reached else "NOT reached")
        if not reached:
            self.problems.append(f"cover point not reached: {point}")

    def finish(self):
        failures = [str(failure) for failure in self.model.failures]
        for text in failures[:8]:
            self.log.error("boundary model: %s", text)
        problems = self.problems + failures
        assert not problems, f"{len(problems)} problem(s), first: {problems[0]}"

    # APB accesses beside the cycle loop, with the cycle of the setup phase
    async def _transfer(self, address, data=None, strobe=0xF):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        setup = self.cycle + 1
        dut.i_apb_paddr.value = address
        dut.i_apb_pwrite.value = int(data is not None)
        dut.i_apb_pwdata.value = data or 0
        dut.i_apb_pstrb.value = strobe if data is not None else 0
        dut.i_apb_psel.value = 1
        dut.i_apb_penable.value = 0
        await FallingEdge(dut.i_clk)
        dut.i_apb_penable.value = 1
        await Timer(1, "ps")
        ready, rdata, error = read_int(dut.o_apb_pready), read_int(dut.o_apb_prdata), read_int(dut.o_apb_pslverr)
        await FallingEdge(dut.i_clk)
        dut.i_apb_psel.value = 0
        dut.i_apb_penable.value = 0
        dut.i_apb_pwrite.value = 0
        return setup, ready, rdata, error

    async def transfer(self, address, data=None, strobe=0xF, error=0):
        task = cocotb.start_soon(self._transfer(address, data, strobe))
        while not task.done():
            await self.bench.tick()
        setup, ready, rdata, seen = task.result()
        kind = "read of" if data is None else "write to"
        name = NAMES.get(address, hex(address))
        self.check(f"PREADY of a {kind} {name} set up in cycle {setup}", 1, ready)
        self.check(f"PSLVERR of a {kind} {name} set up in cycle {setup}", error, seen)
        return setup, rdata

    async def read(self, address, error=0):
        return (await self.transfer(address, error=error))[1]

    async def write(self, address, data, strobe=0xF, error=0):
        return (await self.transfer(address, data, strobe, error))[0]

    async def expect(self, address, expected, what=None):
        value = await self.read(address)
        self.check(what or NAMES.get(address, hex(address)), expected, value)
        return value

    async def counts(self):
        return {index: await self.read(count_address(index)) for index in range(COUNT_TOTAL)}

    async def check_counts(self, expected, where):
        seen = await self.counts()
        for index, value in seen.items():
            self.check(f"{where}: COUNT[{index}]", expected.get(index, 0), value)
        return seen

    async def last_entry(self):
        head = ((await self.read(LOG_STATUS)) >> 8) & 0xFF
        index = (head - 1) % 8
        await self.write(LOG_INDEX, index)
        return Entry(index, [await self.read(address) for address in LOG_DATA])

    def check_entry(self, entry, where, distance=None, escalate=0, cause=0, store=0, stamp=None):
        self.log.info("  %s: %s", where, entry)
        if not self.check(f"{where}: log entry fully known", True, entry.known):
            return
        if distance is not None:
            self.check(f"{where}: log distance C", distance, entry.distance)
        self.check(f"{where}: log escalation bit and cause", (escalate, cause), (entry.escalate, entry.cause))
        self.check(f"{where}: log covered-state bits [18:12]", f"{store:07b}", f"{entry.store:07b}")
        self.check(f"{where}: log report bits [23:19] and groups", (0, 0), (entry.reports, entry.groups))
        self.check(f"{where}: log bits [7:0]", 0, entry.zero)

        # A covered-state double suspects its own channel and is never marked permanent
        suspect = 0
        if escalate and store & STORE_DOUBLE:
            suspect = 2 if store & STORE_DOUBLE_CHK else 1
        self.check(f"{where}: log permanent mark [11] and suspect channel [10:8]", (0, suspect),
                   (entry.permanent, entry.suspect))
        if stamp is not None and not stamp - STAMP_BEFORE - 1 <= entry.stamp <= stamp + STAMP_AFTER:
            self.check(f"{where}: log cycle stamp", f"{stamp - STAMP_BEFORE - 1}..{stamp + STAMP_AFTER}",
                       entry.stamp)

    # Covered-state storage of one channel
    def path(self, channel, tail):
        return f"u_{channel}_chan.{tail}"

    def stored(self, channel, tail):
        return read_stored(self.dut, self.path(channel, tail))

    async def flip(self, channel, tail, bits):
        """Flip stored bits in the middle of the next cycle, and return that cycle."""
        await self.mid_cycle()
        before, after = flip(self.dut, self.path(channel, tail), bits)
        self.log.info("cycle %d: %s %s bits %s flipped, 0x%x -> 0x%x", self.cycle + 1, channel, tail, list(bits),
                      before, after)
        await self.run(1)
        return self.cycle

    def broadcasts(self, since):
        return [(k, c) for k, c in self.model.broadcast_list if k >= since]

    # Scripted register traffic
    async def write_registers(self, rf=(), csr=()):
        """Write registers and control registers, one a step, and wait until every write has retired."""
        step = self.core.state["step"] + 3
        for port, register, value in rf:
            self.core.rf_writes.setdefault(step, []).append((port, register, value))
            step += 1
        for register, value in csr:
            self.core.csr_writes[step] = (register, value)
            step += self.window
        await self.bench.run_until(lambda: self.core.state["step"] > step, 40 * self.window + 200, "the writes")
        await self.run(2 * self.window + 8)

    async def read_once(self, register, port=0, control=False):
        """Read a register in one program step and return the cycle of its first pass."""
        step = self.core.state["step"] + 3
        if control:
            self.core.csr_reads[step] = register
        else:
            self.core.rf_reads[step] = {port: register}
        first = self.cycle + 1
        await self.bench.run_until(lambda: self.core.state["step"] > step, 200, f"the read of register {register}")
        for cycle in range(first, self.cycle + 2):
            addresses, _, csr_address, _ = self.reads.get(cycle, ([], None, None, None))
            if (csr_address == register) if control else (len(addresses) > port and addresses[port] == register):
                return cycle
        raise AssertionError(f"read of register {register} not presented from cycle {first}")

    def read_data(self, cycle, port=0, control=False):
        _, data, _, csr_data = self.reads.get(cycle, ([], None, None, None))
        return csr_data if control else (None if data is None else data[port])

    def reads_of(self, register, first, last, port=0, control=False):
        """Read data the primary received for one register from cycle first to cycle last."""
        out = []
        for cycle in range(first, last + 1):
            addresses, data, csr_address, csr_data = self.reads.get(cycle, ([], None, None, None))
            if control and csr_address == register:
                out.append((cycle, csr_data))
            elif not control and len(addresses) > port and addresses[port] == register and data is not None:
                out.append((cycle, data[port]))
        return out


def check_bits(params):
    """Check bits of a register word, above its data bits."""
    return 8 if params["XLEN"] == 64 else 7


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reset_values(dut):
    """Reset values and accesses from the first cycle out of reset, after power-up and mid-traffic resets."""
    env, regs = await start(dut, seed=61, program_ops=500)
    env.soc.set_backpressure(0.1)
    first = [await reset_with_access(env, regs)]
    await check_reset_values(env, regs, "after power-up reset")
    entry = await regs.entry(0)
    regs.log.info("log entry 0 after reset (no value specified): %s", entry.words)

    # Change every writable register and let a rollback and an escalation set the rest
    await regs.write(CONTROL, 0)
    set_retry_limit(env, 0)
    await regs.write(SAFE_TIMEOUT, 0x200)
    await regs.write(IRQ_ENABLE, 7)
    await regs.write(LOG_INDEX, 5)
    await regs.write(SCRUB_INTERVAL, 0x10)
    await env.run(40)
    injection = env.inject("pri", "output", "rf_write")
    await env.expect(injection)
    regs.check("rollback before the mid-traffic reset", True, injection.ok)
    escalation = await escalate_now(env, regs)
    await env.run(20)
    values = await regs.snapshot(with_log=False)
    regs.log.info("before the reset: %s", ", ".join(f"{NAMES[a]} {show(v)}" for a, v in values.items()))
    regs.check("STATUS safe-state bit before the reset", 1, values[STATUS] & 1, escalation)
    env.check()

    # Reset in the safe state and check every reset value
    set_retry_limit(env, env.params["RETRY_LIMIT"])
    regs.log.info("core reset in cycle %d, in the safe state", env.cycle)
    first.append(await reset_with_access(env, regs, cycles=3, delay=1))
    await check_reset_values(env, regs, "after a reset in the safe state")

    # Reset again under traffic with no error, then run the program to its end
    await env.run(150)
    await regs.write(SELFTEST_PERIOD, 0)
    await regs.write(IRQ_ENABLE, IRQ_ESCALATE)
    regs.log.info("core reset in cycle %d under traffic", env.cycle)
    first.append(await reset_with_access(env, regs, cycles=5))
    await check_reset_values(env, regs, "after a reset under traffic")
    regs.cover("access phases in cycles 0 and 1 after reset, the first set up before o_pri_stall falls",
               first == [0, 1, 0])

    # Hold a write through a reset under traffic
    await env.run(60)
    regs.log.info("core reset in cycle %d with a write held through it", env.cycle)
    held = await reset_with_held_access(env, regs)
    regs.cover("write presented through a reset, taken in cycle 0", held.cycle == 0 and held.waits > 0)
    running(env)
    await env.finish()
    regs.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_access_errors(dut):
    """PSLVERR on unmapped offsets and read-only writes with nothing changed; byte strobes."""
    env, regs = await start(dut, seed=62, program_ops=700)
    await env.reset()

    # Set rollback and log state so that a stray write would show
    await regs.write(IRQ_ENABLE, IRQ_ROLLBACK)
    await regs.write(LOG_INDEX, 0)
    await env.run(30)
    injection = env.inject("pri", "state")
    await env.expect(injection)
    regs.check("rollback for the test state", True, injection.ok)
    await env.quiet()
    before = await regs.snapshot()
    regs.log.info("state: %s", ", ".join(f"{NAMES[a]} {show(v)}" for a, v in before.items()))
    regs.check("IRQ_STATUS rollback bit set for the test", 1, before[IRQ_STATUS] & 1)

    # Read and write unmapped offsets
    regs.log.info("unmapped offsets %s", ", ".join(f"0x{a:03x}" for a in UNMAPPED))
    for address in UNMAPPED:
        await regs.read(address, error=1)
        await regs.write(address, 0xFFFF_FFFF, error=1)
        await regs.write(address, 0, error=1)

    # Write ones and zeros to the read-only registers
    regs.log.info("writes to the read-only registers")
    for address in READ_ONLY:
        await regs.write(address, 0xFFFF_FFFF, error=1)
        await regs.write(address, 0, error=1)
    for address in list(before):
        await regs.read(address, error=0)
    after = await regs.snapshot()
    for address, value in before.items():
        regs.check(f"{NAMES[address]} after refused writes", value, after[address])
    regs.check("o_irq after refused writes", 1, await regs.pin("o_irq"))

    # Walk byte strobes over the writable registers
    regs.log.info("byte strobes")
    timeout = env.params["SAFE_TIMEOUT"]
    steps = [
        (SAFE_TIMEOUT, 0xA5A5_A512, 0b0001, (timeout & 0xFF00) | 0x12),
        (SAFE_TIMEOUT, 0x5A5A_345A, 0b0010, 0x3412),
        (SAFE_TIMEOUT, 0xFFFF_FFFF, 0b1100, 0x3412),
        (SAFE_TIMEOUT, 0xFFFF_FFFF, 0b0000, 0x3412),
        (SAFE_TIMEOUT, timeout, 0b0011, timeout),
        (CONTROL, 0xFFFF_FF05, 0b1110, env.params["RETRY_LIMIT"] | DEGRADE_ENABLE),
        (CONTROL, 0xFFFF_FF03, 0b0001, 3),
        (CONTROL, 0xFFFF_FFFF, 0b1111, 0x1F),
        (CONTROL, env.params["RETRY_LIMIT"] | DEGRADE_ENABLE, 0b1111, env.params["RETRY_LIMIT"] | DEGRADE_ENABLE),
        (SELFTEST_PERIOD, 0xFFFF_0100, 0b1101, 0),
        (IRQ_ENABLE, 0xFFFF_FF00, 0b1110, IRQ_ROLLBACK),
        (IRQ_ENABLE, 0xFFFF_FFFF, 0b1111, 0xF),
        (IRQ_ENABLE, 0, 0b0001, 0),
        (LOG_INDEX, 0xFFFF_FFFF, 0b1110, 0),
        (LOG_INDEX, 0xFFFF_FFFF, 0b0001, 7),
        (LOG_INDEX, 0x0000_000A, 0b1111, 2),
        (LOG_INDEX, 0, 0b1111, 0),
        (SCRUB_INTERVAL, 0xFFFF_FF34, 0b0001, SCRUB_RESET | 0x34),
        (SCRUB_INTERVAL, 0xA5A5_12A5, 0b0010, 0x1234),
        (SCRUB_INTERVAL, 0xFFFF_FFFF, 0b1100, 0x1234),
        (SCRUB_INTERVAL, 0xFFFF_FFFF, 0b0000, 0x1234),
        (SCRUB_INTERVAL, 0xFFFF_0000, 0b1111, 0),
        (SCRUB_INTERVAL, SCRUB_RESET, 0b0011, SCRUB_RESET),
    ]
    for address, data, strobe, expected in steps:
        await regs.write(address, data, strobe)
        await regs.expect(address, expected, f"{NAMES[address]} after 0x{data:08x} with strobes {strobe:04b}")
    refused = [t for t in regs.apb.transfers if t.error == 1]
    regs.cover("PSLVERR on unmapped reads and writes and on read-only writes",
               {t.write for t in refused} == {False, True} and any(t.address in READ_ONLY for t in refused))

    # Clear IRQ_STATUS under byte strobes
    await regs.write(IRQ_STATUS, 0xFFFF_FFFF, 0b1110)
    await regs.expect(IRQ_STATUS, before[IRQ_STATUS], "IRQ_STATUS after a clear with byte 0 masked")
    await regs.write(IRQ_STATUS, 0, 0b1111)
    await regs.expect(IRQ_STATUS, before[IRQ_STATUS], "IRQ_STATUS after writing zeros")
    await regs.write(IRQ_STATUS, IRQ_ROLLBACK, 0b0001)
    await regs.expect(IRQ_STATUS, 0, "IRQ_STATUS after clearing bit 0")
    running(env)
    await env.finish()
    regs.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_comparator_rollback(dut):
    """Counters, log entry, IRQ_STATUS and o_irq for comparator rollbacks, and the retry count."""
    env, regs = await start(dut, seed=63, program_ops=800, budget=5000)
    env.soc.set_backpressure(0.1)
    env.soc.irq_rate = 0.02
    await env.reset()
    n = env.params["WINDOW"]
    written = 0
    stamps = []

    for channel, kind, group in (("pri", "state", None), ("chk", "output", "rf_write"),
                                 ("pri", "output", "axi"), ("chk", "state", None),
                                 ("pri", "output", "read_addr")):
        where = f"{channel} {kind} {group or ''}".strip()
        await env.quiet()
        await regs.write(IRQ_ENABLE, 0)
        await regs.write(IRQ_STATUS, 7)
        await regs.expect(IRQ_STATUS, 0, f"{where}: IRQ_STATUS cleared before the fault")
        before = await regs.counters()
        start_cycle = env.cycle
        await env.run(env.rng.randint(4, 20))
        injection = env.inject(channel, kind, group)
        regs.log.info("%s flip in cycle %d, broadcast expected in %d", where, injection.cycle, injection.broadcast)
        await env.expect(injection)
        k = injection.broadcast
        regs.check(f"{where}: broadcasts", [(k, 4)], injection.seen)
        await env.quiet()

        # Check the counters and the new log entry
        step = counts_of(reports_between(env, start_cycle, env.cycle))
        step[ROLLBACK] = len([b for b in env.broadcasts if b[0] > start_cycle])
        regs.log.info("%s: reports %s", where, reports_between(env, start_cycle, env.cycle))
        await check_counters(regs, before, step, where)
        written += 1
        fill, head = await regs.log_status()
        regs.check(f"{where}: LOG_STATUS entries written", min(written, 8), fill)
        regs.check(f"{where}: LOG_STATUS next index", written % 8, head)
        entry = await regs.entry((head - 1) % 8)
        check_entry(regs, entry, where, distance=4, report_cycle=k - 1)
        stamps.append((k, entry.stamp))

        # Check IRQ_STATUS, o_irq and write-one-to-clear
        regs.check(f"{where}: IRQ_STATUS", IRQ_ROLLBACK, await regs.read(IRQ_STATUS))
        regs.check(f"{where}: o_irq with IRQ_ENABLE 0", 0, await regs.pin("o_irq"))
        for enable, expected in ((IRQ_ROLLBACK, 1), (IRQ_ESCALATE | IRQ_LATENT, 0), (7, 1)):
            await regs.write(IRQ_ENABLE, enable)
            regs.check(f"{where}: o_irq with IRQ_ENABLE {enable:03b}", expected, await regs.pin("o_irq"))
        await regs.write(IRQ_STATUS, IRQ_ESCALATE | IRQ_LATENT)
        await regs.expect(IRQ_STATUS, IRQ_ROLLBACK, f"{where}: IRQ_STATUS after clearing other bits")
        regs.check(f"{where}: o_irq after clearing other bits", 1, await regs.pin("o_irq"))
        await regs.write(IRQ_STATUS, IRQ_ROLLBACK)
        await regs.expect(IRQ_STATUS, 0, f"{where}: IRQ_STATUS after write-one-to-clear")
        regs.check(f"{where}: o_irq after write-one-to-clear", 0, await regs.pin("o_irq"))

    regs.cover("comparator state and output rollbacks of both channels logged", len(stamps) == 5)

    # Compare stamp steps with broadcast steps
    for (k0, s0), (k1, s1) in zip(stamps, stamps[1:]):
        regs.check(f"stamp step between broadcasts {k0} and {k1}", k1 - k0, s1 - s0)

    # Make a retry with a second error during the replay
    await env.quiet()
    await env.run(10)
    first = env.inject("pri", "output", "rf_write")
    await start_of(env, first.broadcast + 1)
    second = env.inject("pri", "output", "rf_write")
    regs.log.info("retry: broadcasts expected in %d and %d (N + 1 = %d)", first.broadcast, second.broadcast, n + 1)
    status = await regs.read_at(second.broadcast + 2, STATUS)
    await env.expect(second)
    regs.check("broadcasts of the retry pair", [(first.broadcast, 4), (second.broadcast, 4)],
               [b for b in env.broadcasts if b[0] >= first.broadcast])
    regs.cover("STATUS read during a retry", second.ok and first.broadcast in dict(env.broadcasts))
    regs.check("STATUS retry count after a retry", 1, (status >> 4) & 0xF, second.broadcast + 1)
    regs.check("STATUS safe-state bits after a retry", 0, status & 3, second.broadcast + 1)
    await env.run(n + 4)
    status = await regs.read(STATUS)
    regs.check("STATUS retry count N + 1 cycles after the last broadcast", 0, (status >> 4) & 0xF)
    running(env)
    await env.finish()
    regs.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_irq_clear_same_cycle(dut):
    """A rollback in the cycle of the clearing write keeps IRQ_STATUS bit 0."""
    env, regs = await start(dut, seed=64, program_ops=450, budget=4000)
    await env.reset()
    await regs.write(IRQ_ENABLE, IRQ_ROLLBACK)
    results = {}

    # Clear bit 0 around the broadcast cycle k
    for offset in (0, -1, 2, 1, -2):
        await env.quiet()
        await regs.write(IRQ_STATUS, 7)
        await regs.expect(IRQ_STATUS, 0, f"IRQ_STATUS cleared before offset {offset}")
        await env.run(env.rng.randint(3, 12))
        injection = env.inject("pri", "output", "rf_write")
        k = injection.broadcast
        await regs.write_at(k + offset, IRQ_STATUS, IRQ_ROLLBACK)
        await env.expect(injection, slack=2)
        regs.check(f"broadcast for offset {offset}", True, injection.ok)
        await env.run(3)
        value = await regs.read(IRQ_STATUS)
        irq = await regs.pin("o_irq")
        results[offset] = value & 1
        rise = regs.rise("o_irq", k - 2)
        regs.log.info("clearing write in k %+d (k = %d): IRQ_STATUS 0x%x, o_irq %s, o_irq rose in %s", offset, k,
                      value, irq, rise)
        regs.check(f"first cycle of o_irq after a rollback in cycle {k} (offset {offset})", k + 1, rise)
        regs.check(f"o_irq against IRQ_STATUS bit 0 (offset {offset})", value & 1, irq)
        regs.check(f"IRQ_STATUS bit 0 after a clear in cycle k {offset:+d} (event in k)", int(offset <= 0),
                   value & 1)
    regs.log.info("IRQ_STATUS bit 0 by offset of the clear: %s", results)
    regs.cover("clearing write in the broadcast cycle", 0 in results)
    running(env)
    await env.finish()
    regs.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_tcm_flip(dut):
    """TCM data-bit singles and doubles roll back with C = 3 and are logged, and check-bit singles only count."""
    env, regs = await start(dut, seed=65, program_ops=700, budget=5000)
    env.soc.set_backpressure(0.1)
    await env.reset()
    written = 0
    logged = set()
    counted = 0

    for bits in ((17,), (66,), (3, 40), (0,), (70, 71), (71,)):
        kind = "single" if len(bits) == 1 else "double"
        where = f"TCM {kind} flip of bits {list(bits)}"
        await env.quiet()
        before = await regs.counters()
        start_cycle = env.cycle
        env.soc.inject_flip(bits=bits)
        regs.log.info("%s armed in cycle %d", where, start_cycle)

        # Expect a check-bit single to step COUNT[2] alone, with no rollback and no log entry
        if kind == "single" and bits[0] >= TCM_DATA_W:
            fill = await regs.log_status()
            await env.run_until(lambda: not env.soc.tcm.flips, 400, f"{where}: a TCM read")
            await env.run(2 * env.params["WINDOW"] + 8)
            await env.quiet()
            regs.check(f"{where}: broadcasts", [], [b for b in env.broadcasts if b[0] > start_cycle])
            low, high = env.ref.boundary.check_single_count(start_cycle)
            step = counts_of(reports_between(env, start_cycle, env.cycle))
            after = await regs.counters()
            for index, name in enumerate(COUNTERS):
                if index == TCM_SINGLE:
                    regs.within(f"{where}: COUNT[{index}] ({name})", before[index] + low, before[index] + high,
                                after[index])
                else:
                    regs.check(f"{where}: COUNT[{index}] ({name})", before[index] + step[index], after[index])
            regs.check(f"{where}: LOG_STATUS", fill, await regs.log_status())
            await regs.expect(IRQ_STATUS, 0, f"{where}: IRQ_STATUS")
            regs.log.info("%s: COUNT[2] %d -> %d (model %d..%d), no rollback", where, before[TCM_SINGLE],
                          after[TCM_SINGLE], low, high)
            if low == 1 and after[TCM_SINGLE] == before[TCM_SINGLE] + 1:
                counted += 1
            continue
        await env.run_until(lambda: any(b[0] > start_cycle for b in env.broadcasts), 400, f"{where} rollback")
        await env.quiet()
        seen = [b for b in env.broadcasts if b[0] > start_cycle]
        regs.check(f"{where}: broadcasts", 1, len(seen))
        regs.check(f"{where}: distance", 3, seen[0][1])
        k = seen[0][0]
        tcm = tcm_evidence(env, k - 1)
        regs.check(f"{where}: TCM report in cycle {k - 1}", True, tcm is not None)
        if tcm is not None:
            regs.check(f"{where}: decode status", kind, tcm[2])

        step = counts_of(reports_between(env, start_cycle, env.cycle))
        step[ROLLBACK] = len(seen)
        regs.check(f"{where}: TCM {kind} reports in the reference model", 1,
                   step[TCM_SINGLE if kind == "single" else TCM_DOUBLE])
        await check_counters(regs, before, step, where)
        written += 1
        fill, head = await regs.log_status()
        regs.check(f"{where}: LOG_STATUS entries written", min(written, 8), fill)
        regs.check(f"{where}: LOG_STATUS next index", written % 8, head)
        entry = await regs.entry((head - 1) % 8)
        check_entry(regs, entry, where, distance=3, report_cycle=k - 1, tcm=tcm)
        await regs.expect(IRQ_STATUS, IRQ_ROLLBACK, f"{where}: IRQ_STATUS")
        await regs.write(IRQ_STATUS, 7)
        if tcm is not None and entry.distance == 3:
            logged.add((kind, bits[0] >= TCM_DATA_W))
    regs.cover("TCM data-bit and double errors logged with C = 3, check-bit singles counted with no rollback",
               {("single", False), ("double", False), ("double", True)} <= logged and counted == 2)
    running(env)
    await env.finish()
    regs.finish()


async def retry_escalation(env, regs, limit, point):
    """A wrong ALU result at one program point, repeated on every replay, until escalation."""
    env.pri.inject_persistent(point, env.rng.randrange(env.params["XLEN"]))
    await env.wait_pc(env.pri, point)
    first = env.cycle + 1
    expected = [(first + 4 + 5 * i, 4) for i in range(limit + 1)]
    report = first + 3 + 5 * (limit + 1)
    await env.wait_cycle(report + 4)
    seen = [b for b in env.broadcasts if b[0] >= first]
    regs.log.info("retry limit %d: wrong value at pc %d in cycle %d, broadcasts %s, escalation expected in %d",
                  limit, point, first, seen, report)
    regs.check(f"broadcasts before escalation with retry limit {limit}", expected, seen)
    regs.check(f"escalation report cycle with retry limit {limit}",
               (report, True), (env.ref.escalations[-1][0] if env.ref.escalations else None,
                                env.ref.safe_cause is not None and "retry" in env.ref.safe_cause))
    await env.run_until(lambda: env.soc.sample["o_safe_state_req"] == 1, env.params["SAFE_TIMEOUT"] + 20,
                        "o_safe_state_req")
    await env.run(4)
    return expected, report


async def check_escalation(regs, expected, report, where):
    env = regs.env
    status = await regs.read(STATUS)
    regs.log.info("%s: STATUS 0x%x", where, status)
    regs.check(f"{where}: STATUS safe state", 1, status & 1)
    regs.check(f"{where}: STATUS safe-state request", 1, (status >> 1) & 1)
    regs.check(f"{where}: STATUS cause", CAUSE_RETRY, (status >> 8) & 7)
    regs.check(f"{where}: STATUS bits outside the fields", 0, status & ~0x7FFFFF7)
    record = env.ref.classifier.record
    regs.log.info("%s: model %s", where, record)
    regs.check(f"{where}: STATUS roles, suspect channel, permanent mark and degradation [26:11] and [2]",
               env.ref.classifier.status_bits(), status & STATUS_MASK)
    if record is not None:
        await regs.expect(ESCALATION_SIGNATURE, record.signature, f"{where}: ESCALATION_SIGNATURE")
    await regs.expect(IRQ_STATUS, IRQ_ROLLBACK | IRQ_ESCALATE, f"{where}: IRQ_STATUS")
    regs.check(f"{where}: o_irq with only the escalation enabled", 1, await regs.pin("o_irq"))

    step = counts_of(env.ref.reports)
    step[ROLLBACK] = len(expected)
    step[ESCALATE] = 1
    await check_counters(regs, [0] * len(COUNTERS), step, where)
    fill, head = await regs.log_status()
    regs.check(f"{where}: LOG_STATUS entries written", len(expected) + 1, fill)
    regs.check(f"{where}: LOG_STATUS next index", len(expected) + 1, head)
    entries = [await regs.entry(index) for index in range(len(expected) + 1)]
    for index, (k, distance) in enumerate(expected):
        check_entry(regs, entries[index], f"{where}: rollback {index}", distance=distance, report_cycle=k - 1)
    check_entry(regs, entries[-1], f"{where}: escalation", report_cycle=report, escalate=1, cause=CAUSE_RETRY,
                record=record)
    if record is not None:
        await regs.expect(LOG_DATA3, record.signature, f"{where}: LOG_DATA3 of the escalation entry")
        await regs.entry(len(expected) - 1)
        await regs.expect(LOG_DATA3, 0, f"{where}: LOG_DATA3 of the last rollback entry")
    for index in range(1, len(expected)):
        regs.check(f"{where}: stamp step between rollbacks {index - 1} and {index}",
                   expected[index][0] - expected[index - 1][0], entries[index].stamp - entries[index - 1].stamp)
    step = entries[-1].stamp - entries[-2].stamp
    gap = report + 1 - expected[-1][0]
    regs.within(f"{where}: stamp step from the last rollback to the escalation", gap - 1, gap, step)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_escalation(dut):
    """Escalation by a repeating fault at the default retry limit and at 0, and by the safe-state timeout."""
    point = 120
    env, regs = await start(dut, seed=66, program_ops=350, budget=4000,
                            script={point - 1: {"kind": "nop"}, point: {"kind": "alu"}})
    await env.reset()

    # Escalate at the default retry limit of 2
    await regs.write(IRQ_ENABLE, IRQ_ESCALATE)
    await regs.expect(STATUS, env.status_mode, "STATUS before the fault")
    expected, report = await retry_escalation(env, regs, env.params["RETRY_LIMIT"], point)
    await check_escalation(regs, expected, report, "retry limit 2")
    env.check()

    # Escalate on the first retry with a limit of 0
    await env.reset()
    await regs.write(CONTROL, 0)
    await regs.expect(CONTROL, 0)
    await regs.write(IRQ_ENABLE, IRQ_ESCALATE)
    set_retry_limit(env, 0)
    expected, report = await retry_escalation(env, regs, 0, point)
    await check_escalation(regs, expected, report, "retry limit 0")
    env.check()
    regs.cover("escalations by the retry limit at 2 and at 0", len(expected) == 1)

    # Clear bit 1 in the escalation event cycle, found from o_irq
    event = regs.rise("o_irq", report - 4)
    event = None if event is None else event - 1
    regs.log.info("escalation reported in cycle %d, o_irq from cycle %s", report, event and event + 1)
    regs.within("escalation event cycle (o_irq rise - 1)", report, report + 1, event)
    delta = report + 1 if event is None else event
    delta -= report
    for offset, kept in ((0, 1), (1, 0)):
        await env.reset()
        await regs.write(CONTROL, 0)
        await regs.write(IRQ_ENABLE, IRQ_ESCALATE)
        env.pri.inject_persistent(point, env.rng.randrange(env.params["XLEN"]))
        await env.wait_pc(env.pri, point)
        report = env.cycle + 1 + 3 + 5
        clear = report + delta + offset
        await regs.write_at(clear, IRQ_STATUS, IRQ_ESCALATE)
        await env.run(4)
        value = await regs.read(IRQ_STATUS)
        regs.log.info("escalation reported in cycle %d, IRQ_STATUS bit 1 cleared in cycle %d: IRQ_STATUS 0x%x",
                      report, clear, value)
        regs.check(f"IRQ_STATUS bit 1 after a clear in the escalation event cycle {offset:+d}", kept,
                   (value >> 1) & 1)
        env.check()
    regs.cover("clearing write in the escalation event cycle", env.ref.safe_from is not None)

    # Time out the safe-state request with the egress held
    set_retry_limit(env, env.params["RETRY_LIMIT"])
    await env.reset()
    timeout = 48
    await regs.write(SAFE_TIMEOUT, timeout)
    set_safe_timeout(env, timeout)
    await regs.write(IRQ_ENABLE, IRQ_ESCALATE)
    env.soc.stall_egress(True)
    await env.run_until(lambda: env.soc.sample["o_m_axi_awvalid"] == 1 or env.soc.sample["o_m_axi_arvalid"] == 1,
                        400, "a request held on the egress")
    regs.log.info("egress held with a request presented in cycle %d", env.cycle)
    escalation = await escalate_now(env, regs)
    event = regs.rise("o_irq", escalation - 4)
    event = escalation + delta if event is None else event - 1
    await start_of(env, event + timeout - 6)
    status = await regs.read(STATUS)
    regs.check("STATUS safe-state request before the timeout", 0, (status >> 1) & 1)
    await env.run_until(lambda: regs.rise("o_safe_state_req", 0) is not None, timeout + 40,
                        "o_safe_state_req after the timeout")
    await env.run(4)
    request = regs.rise("o_safe_state_req", 0)
    regs.log.info("escalation reported in cycle %d, event in cycle %d, o_safe_state_req in cycle %d, "
                  "SAFE_TIMEOUT %d", escalation, event, request, timeout)
    regs.check("o_safe_state_req with the egress held, SAFE_TIMEOUT cycles after the escalation event",
               event + timeout, request)
    regs.cover("safe-state request from a SAFE_TIMEOUT of 48 with the egress held",
               request is not None and env.soc.sample["o_m_axi_awvalid"] | env.soc.sample["o_m_axi_arvalid"] == 1)
    status = await regs.read(STATUS)
    regs.check("STATUS after the timeout", (CAUSE_RETRY << 8) | 3, status & 0x703)
    env.check()
    set_safe_timeout(env, env.params["SAFE_TIMEOUT"])
    env.soc.stall_egress(False)
    await env.reset()
    running(env)
    await env.finish()
    regs.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_log_wrap(dut):
    """Ten rollbacks: the log fill saturates at 8, the index wraps, and LOG_INDEX selects each entry."""
    env, regs = await start(dut, seed=67, program_ops=600, budget=5000)
    env.soc.set_backpressure(0.1)
    await env.reset()
    faults = [("pri", "output", "rf_write"), ("chk", "state", None), ("tcm", (5,), None),
              ("pri", "output", "csr_write"), ("chk", "output", "axi"), ("pri", "state", None),
              ("tcm", (58,), None), ("chk", "output", "tcm"), ("pri", "output", "irq"),
              ("chk", "output", "read_addr")]
    records = []
    heads = []

    for number, (channel, kind, group) in enumerate(faults):
        await env.quiet()
        start_cycle = env.cycle
        await env.run(env.rng.randint(3, 15))
        if channel == "tcm":
            env.soc.inject_flip(bits=kind)
        else:
            env.inject(channel, kind, group)
        await env.run_until(lambda: any(b[0] > start_cycle for b in env.broadcasts), 400, "the rollback")
        await env.quiet()
        seen = [b for b in env.broadcasts if b[0] > start_cycle]
        regs.check(f"rollback {number}: broadcasts", 1, len(seen))
        k, distance = seen[0]
        tcm = tcm_evidence(env, k - 1) if channel == "tcm" else None
        records.append((k, distance, tcm))
        fill, head = await regs.log_status()
        regs.log.info("rollback %d (%s %s %s) in cycle %d with C = %d: LOG_STATUS entries %d, next %d", number,
                      channel, kind, group or "", k, distance, fill, head)
        regs.check(f"rollback {number}: LOG_STATUS entries written", min(number + 1, 8), fill)
        regs.check(f"rollback {number}: LOG_STATUS next index", (number + 1) % 8, head)
        heads.append(head)

    regs.cover("log written past eight entries, next index wrapped", heads[7:] == [0, 1, 2])

    # Read every entry through LOG_INDEX
    await regs.write(LOG_INDEX, 0xFF)
    await regs.expect(LOG_INDEX, 7, "LOG_INDEX after writing 0xFF")
    entries = {}
    for index in (3, 0, 7, 1, 6, 2, 5, 4):
        entries[index] = await regs.entry(index)
        await regs.expect(LOG_INDEX, index)
    for index in range(8):
        number = max(m for m in range(len(records)) if m % 8 == index)
        k, distance, tcm = records[number]
        check_entry(regs, entries[index], f"slot {index} (rollback {number})", distance=distance,
                    report_cycle=k - 1, tcm=tcm)
    order = [(len(records) + i) % 8 for i in range(8)]
    for older, newer in zip(order, order[1:]):
        number = max(m for m in range(len(records)) if m % 8 == newer)
        gap = records[number][0] - records[number - 1][0]
        regs.check(f"stamp step from slot {older} to slot {newer}", gap,
                   entries[newer].stamp - entries[older].stamp)
    running(env)
    await env.finish()
    regs.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_selftest(dut):
    """Self-tests under traffic: the count climbs, no latent fault, no rollback, and the traffic is unchanged."""
    env, regs = await start(dut, seed=68, program_ops=1100, budget=6000)
    env.soc.set_backpressure(0.1)
    env.soc.irq_rate = 0.02
    await env.reset()
    await regs.write(IRQ_ENABLE, IRQ_LATENT)
    counter = COUNT_BASE + 4 * SELFTEST

    async def measure(period, cycles, where):
        first = await regs.transfer(counter)
        await env.run(cycles)
        last = await regs.transfer(counter)
        span = last.cycle - first.cycle
        runs = last.rdata - first.rdata
        # A self-test started just before the period is cleared still ends and
        # counts, up to four cycles later
        low, high = (span // period - 1, span // period + 1) if period else (0, 1)
        regs.log.info("%s: SELFTEST_PERIOD %d, %d self-tests in %d cycles", where, period, runs, span)
        regs.within(f"{where}: self-tests in {span} cycles at period {period}", low, high, runs, last.cycle)

    # Run self-tests at periods 4 and 16 under traffic
    before = await regs.counters()
    start_cycle = env.cycle
    await regs.write(SELFTEST_PERIOD, 4)
    await regs.expect(SELFTEST_PERIOD, 4)
    await measure(4, 240, "period 4")
    await regs.write(SELFTEST_PERIOD, 16)
    await regs.expect(SELFTEST_PERIOD, 16)
    await measure(16, 480, "period 16")
    regs.check("broadcasts during self-tests with no fault", [],
               [b for b in env.broadcasts if b[0] > start_cycle])
    after = await regs.counters()
    for index in (CMP_STATE, CMP_OUTPUT, TCM_SINGLE, TCM_DOUBLE, LINK, ROLLBACK, ESCALATE, LATENT):
        regs.check(f"COUNT[{index}] ({COUNTERS[index]}) during self-tests", before[index], after[index])
    await regs.expect(IRQ_STATUS, 0, "IRQ_STATUS during self-tests")
    regs.check("o_irq with the latent-fault interrupt enabled", 0, await regs.pin("o_irq"))

    # Inject faults while the self-tests run
    for fault in (("pri", "output", "rf_write"), ("tcm", (33,), None), ("chk", "state", None),
                  ("chk", "output", "axi")):
        await env.quiet()
        before = await regs.counters()
        start_cycle = env.cycle
        await env.run(env.rng.randint(3, 17))
        if fault[0] == "tcm":
            env.soc.inject_flip(bits=fault[1])
        else:
            env.inject(*fault)
        await env.run_until(lambda: any(b[0] > start_cycle for b in env.broadcasts), 400, "the rollback")
        await env.quiet()
        where = f"{fault[0]} {fault[1]} {fault[2] or ''} during self-tests".replace("  ", " ")
        seen = [b for b in env.broadcasts if b[0] > start_cycle]
        regs.check(f"{where}: distances", [3 if fault[0] == "tcm" else 4], [distance for _, distance in seen])
        step = counts_of(reports_between(env, start_cycle, env.cycle))
        step[ROLLBACK] = len(seen)
        after = await regs.counters()
        for index in range(SELFTEST):
            regs.check(f"{where}: COUNT[{index}] ({COUNTERS[index]})", before[index] + step[index], after[index])
        regs.check(f"{where}: self-tests still counted", True, after[SELFTEST] > before[SELFTEST])
    regs.cover("rollbacks while self-tests run", len(env.broadcasts) >= 4)
    await regs.expect(IRQ_STATUS, IRQ_ROLLBACK, "IRQ_STATUS after the faults")
    await regs.write(IRQ_STATUS, IRQ_ROLLBACK)

    # Lower the period between two self-tests
    last = await regs.read(counter)
    changed = False
    for _ in range(12):
        if await regs.read(counter) != last:
            changed = True
            break
    await env.run(6)
    written = await regs.write(SELFTEST_PERIOD, 4)
    regs.log.info("SELFTEST_PERIOD 4 written in cycle %d, about ten cycles after a self-test", written.cycle)
    regs.cover("SELFTEST_PERIOD lowered between two self-tests", changed)
    await measure(4, 240, "period 4 written between two self-tests")

    # Turn the self-tests off
    await regs.write(SELFTEST_PERIOD, 0)
    await measure(0, 100, "period 0")
    await regs.expect(COUNT_BASE + 4 * LATENT, 0, "COUNT[7] (latent fault) at the end")
    await regs.expect(IRQ_STATUS, 0, "IRQ_STATUS at the end")
    running(env)
    await env.finish()
    regs.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_stray_bus_values(dut):
    """Only a completing write changes a register: idle cycles, reads and write setup phases do not."""
    env, regs = await start(dut, seed=69, program_ops=450)
    await env.reset()
    apb = regs.apb
    clock = dut.i_clk

    async def present(select, enable, write, address, data, strobe):
        """Drive the bus for one cycle from its middle, and give o_irq in that cycle."""
        await FallingEdge(clock)
        dut.i_apb_psel.value = select
        dut.i_apb_penable.value = enable
        dut.i_apb_pwrite.value = write
        dut.i_apb_paddr.value = address
        dut.i_apb_pwdata.value = data
        dut.i_apb_pstrb.value = strobe
        await ReadOnly()
        return read_int(dut.o_irq)

    async def release():
        await present(0, 0, 0, 0, 0, 0)
        await RisingEdge(clock)
        await ReadWrite()

    # Set the writable registers away from their reset values and raise o_irq
    await regs.write(IRQ_ENABLE, IRQ_ROLLBACK)
    await regs.write(LOG_INDEX, 5)
    await regs.write(SCRUB_INTERVAL, 0x1F0)
    await env.run(30)
    injection = env.inject("pri", "state")
    await env.expect(injection)
    regs.check("rollback for the test state", True, injection.ok)
    await env.quiet()
    before = await regs.snapshot()
    regs.log.info("state: %s", ", ".join(f"{NAMES[a]} {show(v)}" for a, v in before.items()))
    regs.check("IRQ_STATUS rollback bit set for the test", 1, before[IRQ_STATUS] & 1)

    # Put the complement of each writable register on the bus outside a completing write
    writable = (CONTROL, SAFE_TIMEOUT, SELFTEST_PERIOD, IRQ_STATUS, IRQ_ENABLE, LOG_INDEX, SCRUB_INTERVAL)
    irq_levels = []
    for address in writable:
        stray = ~before[address] & 0xFFFF_FFFF
        name = NAMES[address]
        regs.log.info("%s: idle cycles and a read with 0x%08x on PWDATA", name, stray)
        for _ in range(2):
            irq_levels.append(await present(0, 0, 1, address, stray, 0xF))
        index = apb.issued
        apb.issued += 1
        irq_levels.append(await present(1, 0, 0, address, stray, 0))
        irq_levels.append(await present(1, 1, 0, address, stray, 0))
        irq_levels.append(await present(0, 0, 1, address, stray, 0xF))
        await release()
        transfer = await apb.result(index)
        regs.check(f"read of {name} with 0x{stray:08x} on PWDATA", before[address], transfer.rdata, transfer.cycle)
        regs.check(f"PSLVERR of a read of {name} with data on PWDATA", 0, transfer.error, transfer.cycle)
        await regs.expect(address, before[address], f"{name} after stray bus values")
    regs.check("o_irq while stray values were on the bus", [1] * len(irq_levels), irq_levels)
    after = await regs.snapshot()
    for address, value in before.items():
        regs.check(f"{NAMES[address]} after stray bus values", value, after[address])

    # A write changes o_irq only after its access phase
    for enable, old, new in ((0, 1, 0), (IRQ_ROLLBACK, 0, 1)):
        index = apb.issued
        apb.issued += 1
        setup = await present(1, 0, 1, IRQ_ENABLE, enable, 0xF)
        access = await present(1, 1, 1, IRQ_ENABLE, enable, 0xF)
        await release()
        transfer = await apb.result(index)
        regs.check(f"PSLVERR of a write of {enable} to IRQ_ENABLE", 0, transfer.error, transfer.cycle)
        regs.check(f"o_irq in the setup and access phases of a write of {enable} to IRQ_ENABLE",
                   [old, old], [setup, access], transfer.cycle)
        regs.check(f"o_irq after a write of {enable} to IRQ_ENABLE", new, await regs.pin("o_irq"))
    await regs.expect(IRQ_ENABLE, IRQ_ROLLBACK)
    regs.cover("reads and idle cycles with data on the bus, for every writable register",
               len(irq_levels) == 5 * len(writable))
    running(env)
    await env.finish()
    regs.finish()


# Scrubber registers
async def progress_samples(bench, cycles):
    """SCRUB_PROGRESS read back to back for the given number of cycles, as (setup cycle, value)."""
    samples = []
    end = bench.cycle + cycles
    while bench.cycle < end:
        samples.append(await bench.transfer(SCRUB_PROGRESS))
    return samples


def position(value):
    return (value >> 16) * SCRUB_WORDS + (value & 0x7F)


def check_progress(bench, samples, interval, where):
    """Every read from the first step on must fit one fixed phase of steps every interval cycles."""
    for setup, value in samples:
        if value is None or (value & 0x7F) >= SCRUB_WORDS or value & 0xFF80:
            bench.check(f"{where}: SCRUB_PROGRESS set up in cycle {setup}", "index below 96 and [15:7] zero",
                        show(value))
            return False
    moving = next((index for index, (_, value) in enumerate(samples) if value != samples[0][1]), None)
    if moving is None:
        bench.check(f"{where}: SCRUB_PROGRESS steps over {samples[-1][0] - samples[0][0]} cycles", "steps",
                    f"0x{samples[0][1]:x} throughout")
        return False
    steady = [(setup, position(value)) for setup, value in samples[moving:]]

    def steps(phase, first, last):
        return len([cycle for cycle in range(first + 1, last + 1) if (cycle - phase) % interval == 0])

    phases = [phase for phase in range(interval)
              if all(v1 - v0 == steps(phase, s0, s1) for (s0, v0), (s1, v1) in zip(steady, steady[1:]))]
    bench.log.info("%s: SCRUB_PROGRESS steps from the read set up in cycle %d, positions %s ... %s, phases %s",
                   where, samples[moving][0], steady[:3], steady[-2:], phases)
    return bench.check(f"{where}: phases of one step every {interval} cycles that fit every read", True,
                       len(phases) >= 1)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_scrub_registers(dut):
    """SCRUB_PROGRESS from reset at intervals of 1 and 3 through a whole sweep; an interval of 0 holds it."""
    bench = StoreBench(dut, seed=75)
    await bench.start(interval=None)

    # Check the values after reset
    setup, value = await bench.transfer(SCRUB_PROGRESS)
    bench.log.info("SCRUB_PROGRESS 0x%s set up in cycle %d", show(value), setup)
    bench.check("SCRUB_PROGRESS sweeps after reset", 0, None if value is None else value >> 16)
    bench.check("SCRUB_PROGRESS next word after reset, 0 or 1", True, value is not None and value & 0xFFFF <= 1)
    await bench.expect(SCRUB_INTERVAL, SCRUB_RESET, "SCRUB_INTERVAL after reset")
    await bench.write(SCRUB_PROGRESS, 0xFFFF_FFFF, error=1)

    # Step once a cycle through the first sweep; the new interval may wait for the old count to run out
    written = await bench.write(SCRUB_INTERVAL, 1)
    await bench.expect(SCRUB_INTERVAL, 1)
    samples = await progress_samples(bench, SCRUB_RESET + 3 * SCRUB_WORDS)
    check_progress(bench, samples, 1, "interval 1")
    values = [value for _, value in samples]
    wrapped = [value for value in values if value >> 16 == 1]
    bench.log.info("interval 1 written in cycle %d: first sweep ends between 0x%s and 0x%s", written,
                   show(max((v for v in values if v >> 16 == 0), default=None)), show(min(wrapped, default=None)))
    bench.cover("SCRUB_PROGRESS through word 95 and back to word 0 with one sweep counted",
          any(value & 0x7F >= SCRUB_WORDS - 3 and value >> 16 == 0 for value in values)
          and any(value & 0x7F <= 2 for value in wrapped))

    # Hold the walker where it is
    await bench.write(SCRUB_INTERVAL, 0)
    held = await progress_samples(bench, 30)
    await bench.run(SCRUB_RESET + 40)
    held += await progress_samples(bench, 9)
    bench.log.info("interval 0: SCRUB_PROGRESS %s", sorted({show(value) for _, value in held}))
    bench.check("SCRUB_PROGRESS values with SCRUB_INTERVAL at 0", 1, len({value for _, value in held}))

    # Step every third cycle
    await bench.write(SCRUB_INTERVAL, 3)
    samples = await progress_samples(bench, 3 * 3 * SCRUB_WORDS)
    check_progress(bench, samples, 3, "interval 3")
    bench.check("sweeps counted by the end", True, samples[-1][1] is not None and samples[-1][1] >> 16 >= 2)
    bench.finish()


# Counters of corrected singles
async def held_single(bench, structure="aw"):
    """Two writes held at the egress, one bit flipped in the AW or W entry behind the oldest, then released."""
    soc = bench.bench.soc
    width = bench.params["AXI_DATA_W"]
    step = bench.core.state["step"] + 3
    program = bench.core.program
    for index in range(2):
        beats = [(bench.rng.getrandbits(width), (1 << width // 8) - 1) for _ in range(2)]
        if structure == "ar":
            program.read(0x4E00_0000 + 0x100 * index, 2, at=step, ident=index + 1, data_width=width)
        else:
            program.write(0x4C00_0000 + 0x100 * index, beats, at=step, ident=index + 1, data_width=width)
    totals = {name: len(getattr(program, name)) for name in ("aw", "w", "ar")}
    received = (bench.model.b_received, bench.model.r_last_received)
    soc.stall_egress(True)
    await bench.bench.run_until(lambda: all(bench.core.state[name] == total for name, total in totals.items()),
                                400, "both requests handshaked")
    await bench.run(bench.window + 4)
    behind, bit = {"aw": (1, 30), "ar": (1, 20), "w": (2, 5)}[structure]
    slot, path = slot_of(bench.dut, structure, bench.build, behind)
    before, after = flip(bench.dut, path, (bit,))
    bench.log.info("cycle %d: %s entry %d behind the oldest (slot %d) bit %d flipped", bench.cycle + 1, structure,
                   behind, slot, bit)
    await bench.run(2)
    soc.stall_egress(False)
    await bench.bench.run_until(lambda: (bench.model.b_received, bench.model.r_last_received)
                                == (received[0] + (structure != "ar") * 2, received[1] + (structure == "ar") * 2),
                                400, "both responses")
    await bench.run(4)


async def rf_single(bench, channel, register, port=0, bit=None):
    """Flip one data bit of a register-file word and read it once; return the read cycle."""
    bit = bench.rng.randrange(bench.params["XLEN"]) if bit is None else bit
    await bench.flip(channel, f"u_irf.u_file.mem_r[{register}]", (bit,))
    cycle = await bench.read_once(register, port)
    await bench.run(2 * bench.window + 8)
    return cycle


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_store_counts_clear(dut):
    """COUNT[9] to COUNT[12] read 0 after reset, count singles, and clear through COUNT_CLEAR bits [13:10] only."""
    bench = StoreBench(dut, seed=76)
    await bench.start()
    await bench.check_counts({}, "after reset")
    for index in range(9, 13):
        await bench.write(count_address(index), 0xFFFF_FFFF, error=1)

    # Count one single of each channel's register file and one of a held AW
    values = [bench.rng.getrandbits(bench.params["XLEN"]) for _ in range(2)]
    await bench.write_registers(rf=[(0, 3, values[0]), (0, 4, values[1])])
    await rf_single(bench, "pri", 3)
    await rf_single(bench, "chk", 4)
    await held_single(bench, "aw")
    expected = {ROLLBACK: 2, PRI_STORE: 1, CHK_STORE: 1, HELD_SINGLE: 1}
    await bench.check_counts(expected, "one single of each kind")
    await bench.expect(COUNT_CLEAR, 0, "COUNT_CLEAR read back")

    # Leave the new counters alone through bits [9:0], zero bits and a masked byte 1
    for data, strobe, what in ((0x3FF, 0xF, "bits [9:0]"), (0, 0xF, "zero data"), (0x3C00, 0xD, "byte 1 masked"),
                               (0x3C00, 0x0, "no strobe")):
        await bench.write(COUNT_CLEAR, data, strobe)
        if data == 0x3FF:
            expected[ROLLBACK] = 0
        await bench.check_counts(expected, f"COUNT_CLEAR 0x{data:04x} with {what}")

    # Clear one counter a write, each bit alone
    for index in (HELD_SINGLE, PRI_STORE, LINK_SINGLE, CHK_STORE):
        await bench.write(COUNT_CLEAR, clear_bit(index), 0x2)
        expected[index] = 0
        await bench.check_counts(expected, f"COUNT_CLEAR bit {index + 1}")
    await bench.expect(COUNT_CLEAR, 0, "COUNT_CLEAR read back")

    # Count again after the clears
    await rf_single(bench, "pri", 3)
    expected.update({ROLLBACK: 1, PRI_STORE: 1})
    await bench.check_counts(expected, "a single after the clears")
    bench.finish()


# Escalation on a double in covered state
async def expect_store_escalation(bench, where, safe_from, store, broadcasts=()):
    """STATUS, the counters and the escalation's log entry after a covered-state double."""
    await bench.bench.run_until(bench.model.in_safe_state, 400 + 3 * SCRUB_WORDS, f"{where}: the escalation")
    await bench.run(8)
    seen = bench.model.safe_start
    bench.log.info("%s: safe state from cycle %d, expected %s", where, seen, safe_from or "any")
    if isinstance(safe_from, tuple):
        bench.check(f"{where}: first cycle of the safe state in", True, seen in safe_from)
    elif safe_from is not None:
        bench.check(f"{where}: first cycle of the safe state", safe_from, seen)
    bench.check(f"{where}: broadcasts", list(broadcasts), bench.broadcasts(0))
    status = await bench.read(STATUS)
    bench.check(f"{where}: STATUS safe state and cause", (1, CAUSE_STORE), (status & 1, (status >> 8) & 7))
    counts = {ESCALATE: 1}
    if broadcasts:
        counts.update({ROLLBACK: len(broadcasts), CMP_OUTPUT: len(broadcasts)})
    await bench.check_counts(counts, where)
    entry = await bench.last_entry()
    bench.check_entry(entry, where, escalate=1, cause=CAUSE_STORE, store=store, stamp=seen)

    # The record names the channel of the double, with its structure where the log code gives it
    channel = 2 if store & STORE_DOUBLE_CHK else 1
    signature = await bench.read(LOG_DATA3)
    bench.check(f"{where}: STATUS suspect channel and permanent mark", (channel, 0),
                ((status >> 23) & 7, (status >> 26) & 1))
    bench.check(f"{where}: LOG_DATA3 detector [23:21]", channel + 1, (signature >> 21) & 7)
    if store & 7 in (RF_TAG, CSR_TAG, SCRUB_READ, SNAPSHOT):
        bench.check(f"{where}: LOG_DATA3 structure [11:8]", store & 7, (signature >> 8) & 0xF)
    bench.check(f"{where}: ESCALATION_SIGNATURE against LOG_DATA3", signature, await bench.read(ESCALATION_SIGNATURE))


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_store_double(dut):
    """A double in a word read, scrubbed, or in a tag escalates with cause 7 and logs the channel and structure."""
    bench = StoreBench(dut, seed=77)
    await bench.start()
    xlen = bench.params["XLEN"]
    n = bench.window
    outcomes = []

    # Read a register-file word of the primary with two data bits flipped
    await bench.write_registers(rf=[(0, 6, bench.rng.getrandbits(xlen))])
    await bench.flip("pri", "u_irf.u_file.mem_r[6]", (1, xlen - 2))
    read = await bench.read_once(6)
    await expect_store_escalation(bench, "primary register-file word read", read + 2, STORE_DOUBLE | RF_WORD)
    outcomes.append(len(bench.problems))

    # Read a control-file word of the primary with a data and a check bit flipped
    await bench.reset()
    await bench.write_registers(csr=[(21, bench.rng.getrandbits(xlen))])
    await bench.flip("pri", "u_csr.u_file.mem_r[21]", (xlen - 1, xlen + 3))
    read = await bench.read_once(21, control=True)
    await expect_store_escalation(bench, "primary control-file word read", read + 2, STORE_DOUBLE | CSR_WORD)
    outcomes.append(len(bench.problems))

    # Roll back over a read-address mismatch and flip two bits of the checker's snapshot it restores, which
    # is that of the target cycle plus 2
    await bench.reset()
    await bench.run(20)
    await bench.mid_cycle()
    target = bench.cycle + 1
    bench.core.output_fault(target)
    await bench.run(2)
    await bench.mid_cycle()
    slot = bench.stored("chk", "u_shadow.slot_r")
    await bench.run(1)
    await bench.mid_cycle()
    flip(bench.dut, bench.path("chk", f"u_shadow.g_bank[0].u_ring.mem_r[{slot}]"), (3, 60))
    bench.log.info("cycle %d: checker snapshot of cycle %d (slot %d) bits 3 and 60 flipped, broadcast expected in %d",
                   bench.cycle + 1, target + 2, slot, target + 4)
    await expect_store_escalation(bench, "checker snapshot restored", (target + 5, target + 6),
                                  STORE_DOUBLE | STORE_DOUBLE_CHK | SNAPSHOT, broadcasts=[(target + 4, 4)])
    outcomes.append(len(bench.problems))

    # Scrub a checker control-file word with a data and a check bit flipped
    await bench.reset()
    await bench.write_registers(csr=[(9, bench.rng.getrandbits(xlen))])
    await bench.flip("chk", "u_csr.u_file.mem_r[9]", (4, xlen + 1))
    await bench.write(SCRUB_INTERVAL, 1)
    await expect_store_escalation(bench, "checker control-file word scrubbed", None,
                                  STORE_DOUBLE | STORE_DOUBLE_CHK | SCRUB_READ)
    outcomes.append(len(bench.problems))

    # Flip two tag bits of an idle delayed-write entry of the primary
    await bench.reset()
    await bench.run(20)
    await bench.mid_cycle()
    slot = (bench.stored("pri", "u_irf.slot_r") + n // 2) % n
    flip(bench.dut, bench.path("pri", f"u_irf.tag_code_r[{slot}][0]"), (1, 3))
    flipped = bench.cycle + 1
    bench.log.info("cycle %d: primary delayed-write entry %d, tag bits 1 and 3 flipped", flipped, slot)
    await expect_store_escalation(bench, "primary delayed-write tag", flipped + 1, STORE_DOUBLE | RF_TAG)
    outcomes.append(len(bench.problems))

    # Flip two tag bits of the checker's idle sparse-buffer entry
    await bench.reset()
    await bench.run(20)
    await bench.mid_cycle()
    flip(bench.dut, bench.path("chk", "u_csr.tag_code_r[0]"), (0, 5))
    flipped = bench.cycle + 1
    bench.log.info("cycle %d: checker sparse-buffer entry 0, tag bits 0 and 5 flipped", flipped)
    await expect_store_escalation(bench, "checker sparse-buffer tag", flipped + 1,
                                  STORE_DOUBLE | STORE_DOUBLE_CHK | CSR_TAG)
    outcomes.append(len(bench.problems))
    bench.cover("Escalation with cause 7 from every structure, in either channel",
                outcomes == [0] * len(outcomes))
    bench.finish()


# C header
def header_macros(text):
    """Object-like and function-like macros of a C header, as name -> (parameters, body)."""
    macros = {}
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    for match in re.finditer(r"^\s*#\s*define\s+(\w+)(\(([^)]*)\))?\s*(.*)$", text, flags=re.M):
        name, _, parameters, body = match.groups()
        names = [p.strip() for p in parameters.split(",")] if parameters is not None else None
        macros[name] = (names, body.strip())
    return macros


class HeaderValue:
    """Evaluates the integer C expressions of the header's macros."""

    TOKEN = re.compile(r"\s*(0[xX][0-9a-fA-F]+[uUlL]*|\d+[uUlL]*|\w+|<<|>>|<=|>=|==|!=|&&|\|\||[-+*/%&|^~!?:<>()])")
    BINARY = (("||",), ("&&",), ("|",), ("^",), ("&",), ("==", "!="), ("<", "<=", ">", ">="), ("<<", ">>"),
              ("+", "-"), ("*", "/", "%"))

    def __init__(self, macros):
        self.macros = macros

    def __call__(self, name, *arguments):
        parameters, body = self.macros[name]
        if parameters is None:
            return self.evaluate(body, {})
        return self.evaluate(body, dict(zip(parameters, arguments)))

    def evaluate(self, text, scope):
        tokens = []
        position = 0
        text = text.strip()
        while position < len(text):
            match = self.TOKEN.match(text, position)
            if not match:
                raise ValueError(f"cannot read {text[position:]!r}")
            tokens.append(match.group(1))
            position = match.end()
        self.tokens = tokens
        self.index = 0
        self.scope = scope
        value = self._ternary()
        if self.index != len(tokens):
            raise ValueError(f"cannot read {text!r}")
        return value & 0xFFFF_FFFF

    def _peek(self):
        return self.tokens[self.index] if self.index < len(self.tokens) else None

    def _take(self, expected=None):
        token = self._peek()
        if expected is not None and token != expected:
            raise ValueError(f"expected {expected}, found {token}")
        self.index += 1
        return token

    def _ternary(self):
        condition = self._binary(0)
        if self._peek() != "?":
            return condition
        self._take("?")
        first = self._ternary()
        self._take(":")
        second = self._ternary()
        return first if condition else second

    def _binary(self, level):
        if level == len(self.BINARY):
            return self._unary()
        value = self._binary(level + 1)
        while self._peek() in self.BINARY[level]:
            operator = self._take()
            other = self._binary(level + 1)
            value = {"||": lambda a, b: int(bool(a) or bool(b)), "&&": lambda a, b: int(bool(a) and bool(b)),
                     "|": lambda a, b: a | b, "^": lambda a, b: a ^ b, "&": lambda a, b: a & b,
                     "==": lambda a, b: int(a == b), "!=": lambda a, b: int(a != b), "<": lambda a, b: int(a < b),
                     "<=": lambda a, b: int(a <= b), ">": lambda a, b: int(a > b), ">=": lambda a, b: int(a >= b),
                     "<<": lambda a, b: a << b, ">>": lambda a, b: a >> b, "+": lambda a, b: a + b,
                     "-": lambda a, b: a - b, "*": lambda a, b: a * b, "/": lambda a, b: a // b,
                     "%": lambda a, b: a % b}[operator](value, other) & 0xFFFF_FFFF
        return value

    def _unary(self):
        token = self._peek()
        if token in ("-", "~", "!", "+"):
            self._take()
            value = self._unary()
            return {"-": -value, "~": ~value, "!": int(not value), "+": value}[token] & 0xFFFF_FFFF
        if token == "(":
            self._take()
            # Skip a cast to an integer type
            if self._peek() in ("uint32_t", "uint16_t", "uint8_t", "unsigned", "int") and \
                    self.tokens[self.index + 1] == ")":
                self.index += 2
                return self._unary()
            value = self._ternary()
            self._take(")")
            return value
        self._take()
        if re.match(r"\d", token):
            return int(token.rstrip("uUlL"), 0)
        if token in self.scope:
            return self.scope[token]
        if token not in self.macros:
            raise ValueError(f"unknown name {token}")
        parameters, body = self.macros[token]
        if parameters is None:
            return HeaderValue(self.macros).evaluate(body, {})
        self._take("(")
        arguments = [self._ternary()]
        while self._peek() == ",":
            self._take()
            arguments.append(self._ternary())
        self._take(")")
        return HeaderValue(self.macros).evaluate(body, dict(zip(parameters, arguments)))


@cocotb.test(timeout_time=10, timeout_unit="us")
async def test_header(dut):
    """sw/pml_regs.h gives every offset and field of the register map, the new ones included."""
    log = logging.getLogger("cocotb.tb")
    header = Path(__file__).resolve().parents[2] / "sw" / "pml_regs.h"
    macros = header_macros(header.read_text())
    value = HeaderValue(macros)
    problems = []

    def expect(what, expected, compute):
        try:
            seen = compute()
        except (KeyError, ValueError, IndexError) as failure:
            seen = f"not evaluated ({failure})"
        if seen != expected:
            problems.append(f"{what}: expected {show(expected)}, seen {show(seen)}")

    # Offsets by name
    offsets = {"ID": ID, "CONFIG": CONFIG, "CONTROL": CONTROL, "SAFE_TIMEOUT": SAFE_TIMEOUT,
               "SELFTEST_PERIOD": SELFTEST_PERIOD, "STATUS": STATUS, "IRQ_STATUS": IRQ_STATUS,
               "IRQ_ENABLE": IRQ_ENABLE, "LOG_STATUS": LOG_STATUS, "LOG_INDEX": LOG_INDEX, "LOG_DATA0": LOG_DATA[0],
               "LOG_DATA1": LOG_DATA[1], "LOG_DATA2": LOG_DATA[2], "COUNT_CLEAR": COUNT_CLEAR,
               "LOG_UNREAD": LOG_UNREAD, "LOG_LOST": LOG_LOST, "SCRUB_INTERVAL": SCRUB_INTERVAL,
               "SCRUB_PROGRESS": SCRUB_PROGRESS, "DEGRADATION": DEGRADATION}
    for name, offset in offsets.items():
        expect(f"PML_{name}", offset, lambda name=name: value(f"PML_{name}"))
    expect("PML_COUNT_NUM", COUNT_TOTAL, lambda: value("PML_COUNT_NUM"))
    expect("PML_CAUSE_ value 7 defined", True, lambda: any(
        name.startswith("PML_CAUSE_") and macros[name][0] is None and value(name) == CAUSE_STORE for name in macros))
    expect("PML_COUNT_CLEAR_ALL", 0xFFFFF, lambda: value("PML_COUNT_CLEAR_ALL"))

    # The ID and the STATUS flags as constants of any name
    constants = {name: _try(value, name) for name, (parameters, _) in macros.items() if parameters is None}
    expect("a constant with the ID value", True, lambda: ID_VALUE in constants.values())
    for bit, what in ((2, "degradation"), (26, "permanent mark")):
        expect(f"a PML_STATUS_ flag for the {what} [{bit}]", True, lambda bit=bit: any(
            name.startswith("PML_STATUS_") and constant == 1 << bit for name, constant in constants.items()))

    # Every counter's offset and clearing bit through some one-argument macro
    single = [name for name, (parameters, _) in macros.items() if parameters is not None and len(parameters) == 1]

    def any_macro(results):
        return lambda: sorted(name for name in single if all(_try(value, name, i) == r for i, r in results))

    counters = [(index, count_address(index)) for index in range(COUNT_TOTAL)]
    expect("a macro giving the offset of COUNT[0] to COUNT[18]", True, lambda: bool(any_macro(counters)()))
    clears = [(index, clear_bit(index)) for index in range(COUNT_TOTAL)]
    expect("a macro giving the COUNT_CLEAR bit of COUNT[0] to COUNT[18]", True, lambda: bool(any_macro(clears)()))

    # Fields of SCRUB_PROGRESS and of the log entry's covered-state bits
    probes = (0x0000_0000, 0xFFFF_FFFF, 0x1234_5678, 0xA5C3_0F5A, 0x0003_005F)
    fields = {"SCRUB_PROGRESS next word [6:0]": lambda v: v & 0x7F,
              "SCRUB_PROGRESS sweeps [31:16]": lambda v: v >> 16,
              "log structure of the double [14:12]": lambda v: (v >> 12) & 7,
              "log suspect channel [10:8]": lambda v: (v >> 8) & 7,
              "log odd channel [4:3]": lambda v: (v >> 3) & 3,
              "STATUS running channels [13:11]": lambda v: (v >> 11) & 7,
              "STATUS lead channel [15:14]": lambda v: (v >> 14) & 3,
              "STATUS mid channel [17:16]": lambda v: (v >> 16) & 3,
              "STATUS check channel [19:18]": lambda v: (v >> 18) & 3,
              "STATUS fenced channels [22:20]": lambda v: (v >> 20) & 7,
              "STATUS suspect channel [25:23]": lambda v: (v >> 23) & 7}
    for what, field in fields.items():
        expect(f"a macro reading the {what}", True, lambda field=field: bool(any_macro([(p, field(p)) for p in probes])()))
    flags = {name: value(name) for name, (parameters, _) in macros.items()
             if parameters is None and name.startswith("PML_LOG0_") and _try(value, name) is not None}
    for bit in (15, 16, 17, 18):
        expect(f"a PML_LOG0_ flag for log bit {bit}", True, lambda bit=bit: 1 << bit in flags.values())
    structures = {value(name) for name, (parameters, _) in macros.items()
                  if parameters is None and name.startswith("PML_STORE_") and _try(value, name) is not None}
    expect("PML_STORE_ structure values", set(range(6)), lambda: structures)

    log.info("sw/pml_regs.h: %d macros read, %d problems", len(macros), len(problems))
    for text in problems:
        log.error("header: %s", text)
    assert not problems, f"{len(problems)} problem(s), first: {problems[0]}"


def _try(value, name, *arguments):
    try:
        return value(name, *arguments)
    except (KeyError, ValueError, IndexError, ZeroDivisionError):
        return None
