# Permanent faults and the escalation record

import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from pmltb.cop import COP_PERIOD_PS, HubCore, LinkReports, PortSide
from pmltb.core import PROFILES, read_int
from pmltb.cover import cover
from pmltb.env import CLOCK_PS, make_env
from pmltb.faultclass import (CAUSES, STATUS_MASK, STATUS_RECORD, SUSPECT_CHK, SUSPECT_NONE, SUSPECT_PRI,
                              SUSPECT_UNKNOWN, covered_signature, describe, link_signature)
from pmltb.held import flip, handle_at, slot_of
from pmltb.store import SCRUB_INTERVAL, SCRUB_PROGRESS, Store, codeword_bit
from test_store import csr_script, data_bits, find_entry, find_read, tag_after_target

CONTROL = 0x008
STATUS = 0x014
LOG_STATUS = 0x020
LOG_INDEX = 0x024
LOG_DATA0 = 0x028
LOG_DATA1 = 0x02C
LOG_DATA2 = 0x030
LOG_DATA3 = 0x034
ESCALATION_SIGNATURE = 0x0A0
RECORD_PORTS = ("o_escalate_cause", "o_escalate_signature", "o_escalate_suspect", "o_escalate_permanent")
SUSPECT = {"pri": SUSPECT_PRI, "chk": SUSPECT_CHK}
SPLIT_MODE = {SUSPECT_PRI: "checker", SUSPECT_CHK: "primary"}

# A force lands this long after the edge that starts the cycle, before the channels sample
SETTLE_PS = 200

# Codeword and data widths of a snapshot slice
CODE_W = 72
SLICE_W = 64

# Program points of the scripted word traffic
WRITE_PC = 20
READ_PC = 24
REGISTER = 6
CONTROL_REGISTER = 0x0C


def quiet_ops(script, first, last):
    """ALU operations from first to last that write x9 alone and read x0."""
    for pc in range(first, last):
        script.setdefault(pc, {"kind": "alu", "dest0": 9, "dest1": None, "srcs": [0, 0, 0, 0], "csr_src": 0})
    return script


def word_script(ops, control):
    """Write one register or control register early, then read it in every operation."""
    script = {}
    if control:
        script[WRITE_PC] = {"kind": "csr_cfg", "csr_addr": CONTROL_REGISTER}
        for pc in range(WRITE_PC + 1, ops):
            script[pc] = {"kind": "alu", "dest0": 9, "dest1": None, "csr_src": CONTROL_REGISTER,
                          "srcs": [0, 0, 0, 0]}
    else:
        script[WRITE_PC] = {"kind": "alu", "dest0": REGISTER, "dest1": None}
        for pc in range(WRITE_PC + 1, ops):
            script[pc] = {"kind": "alu", "dest0": 9, "dest1": None, "srcs": [REGISTER] * 4, "csr_src": 0}
    return script


# The traffic mix without control-register writes, and a mix of mostly stores and loads
NO_CSR = {kind: rate for kind, rate in PROFILES["traffic"].items() if not kind.startswith("csr")}
EGRESS = {"alu": 0.25, "nop": 0.05, "store": 0.35, "load": 0.25, "tcm": 0.10}

# Coprocessor reach in port cycles, and the port clock steps of the link escalation
REACH = {"large": 4, "small": 2}
SLOW_STEPS = 8

# Register and setup cycle, counted from the first cycle of the safe state, of the reads after each escalation
EDGE_PLANS = (((STATUS, 1), (ESCALATION_SIGNATURE, 3)), ((STATUS, 2), (ESCALATION_SIGNATURE, 4)),
              ((ESCALATION_SIGNATURE, 1), (STATUS, 3)), ((ESCALATION_SIGNATURE, 2), (STATUS, 4)))


class Bench:
    """The environment with the record checked on the outputs in every cycle, and the problems kept."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.log = env.log
        self.store = Store(env)
        self.problems = []
        self.missing = [name for name in RECORD_PORTS if not hasattr(env.dut, name)]
        self.seen_records = 0
        self.mismatches = 0
        self.edge_reads = set()
        self.escalations = 0
        if self.missing:
            self.problems.append(f"the top has no {', '.join(self.missing)}")
        env.ref.store_strict = True
        env.at_cycle_end(self._watch)

    @property
    def classifier(self):
        return self.env.ref.classifier

    def _watch(self, cycle, sample):
        if self.missing:
            return
        seen = tuple(read_int(getattr(self.dut, name)) for name in RECORD_PORTS)
        expected = self.classifier.expected_outputs(cycle)
        if expected != (0, 0, 0, 0):
            self.seen_records += 1
        if seen != expected:
            self.mismatches += 1
            if self.mismatches <= 4:
                self.fail(f"cycle {cycle}: escalation record on the outputs (cause, signature, suspect, "
                          f"permanent)", fmt(expected), fmt(seen))

        # The record is on the outputs before the safe-state request can rise
        safe_from = self.env.ref.safe_from
        if safe_from is not None and cycle == safe_from and read_int(self.dut.o_safe_state_req) != 0:
            self.fail(f"cycle {cycle}: o_safe_state_req in the first cycle of the safe state, before the record",
                      0, read_int(self.dut.o_safe_state_req))

    def fail(self, what, expected, seen):
        text = f"{what}: expected {expected}, seen {seen}"
        self.problems.append(text)
        self.log.error("%s", text)

    def check(self, what, expected, seen):
        if expected != seen:
            self.fail(what, expected, seen)
        return expected == seen

    async def apb_read(self, address):
        data, error = await self.env.apb_read(address)
        self.check(f"PSLVERR of the read of 0x{address:03x}", 0, error)
        return data

    async def apb_write(self, address, data):
        error = await self.env.soc.apb_write(address, data)
        self.check(f"PSLVERR of the write to 0x{address:03x}", 0, error)

    async def timed_write(self, address, data):
        """Write one register and return the cycle of its access phase, at whose end it takes effect."""
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_apb_paddr.value = address
        dut.i_apb_pwdata.value = data
        dut.i_apb_pstrb.value = 0xF
        dut.i_apb_pwrite.value = 1
        dut.i_apb_psel.value = 1
        dut.i_apb_penable.value = 0
        await RisingEdge(dut.i_clk)
        setup = self.env.cycle
        await FallingEdge(dut.i_clk)
        dut.i_apb_penable.value = 1
        await Timer(1, "ps")
        ready, error = read_int(dut.o_apb_pready), read_int(dut.o_apb_pslverr)
        await RisingEdge(dut.i_clk)
        self.check(f"PREADY and PSLVERR of the write to 0x{address:03x}", (1, 0), (ready, error))
        await self._bus_idle()
        dut.i_apb_pwrite.value = 0
        return setup + 1

    async def reset(self, mode=None, during=None):
        # Start from a rising edge: a reset begun in the falling-edge step that ends an APB access can run
        # before the channel loop in that step, which then still reads i_rst_n high and restarts the count
        await RisingEdge(self.dut.i_clk)
        await self.env.reset(mode=mode, during=during)
        await self.apb_write(SCRUB_INTERVAL, 0)

    # Registers against the model's record
    async def check_registers(self, where, covered=False):
        classifier = self.classifier
        record = classifier.record
        status = await self.apb_read(STATUS)
        signature = await self.apb_read(ESCALATION_SIGNATURE)
        expected = classifier.status_bits()
        self.log.info("%s: STATUS 0x%08x, ESCALATION_SIGNATURE 0x%06x, model %s", where, status, signature,
                      record if record is not None else "no escalation")
        self.check(f"{where}: STATUS [26:11] and [2] (roles, suspect, permanent, degradation)", hex(expected),
                   hex(status & STATUS_MASK))
        cause = record.cause if record is not None else 0
        self.check(f"{where}: STATUS cause", cause, (status >> 8) & 7)
        self.check(f"{where}: ESCALATION_SIGNATURE", hex(record.signature if record else 0), hex(signature))
        if record is None:
            return

        # Read the escalation's log entry, the newest
        fill = await self.apb_read(LOG_STATUS)
        index = ((fill >> 8) - 1) % 8
        await self.apb_write(LOG_INDEX, index)
        low = await self.apb_read(LOG_DATA0)
        data3 = await self.apb_read(LOG_DATA3)
        self.check(f"{where}: log entry escalation bit and cause", (1, record.cause), ((low >> 28) & 1, low >> 29))
        self.check(f"{where}: log entry [11] permanent", record.permanent, (low >> 11) & 1)
        self.check(f"{where}: log entry [10:8] suspect channel", record.suspect, (low >> 8) & 7)
        self.check(f"{where}: log entry [7:0]", 0, low & 0xFF)
        self.check(f"{where}: LOG_DATA3 of the escalation entry", hex(record.signature), hex(data3))
        if covered:
            self.check(f"{where}: log entry [18:12] covered state", hex(self.env.ref.covered_log_bits(record.report)),
                       hex((low >> 12) & 0x7F))

        # An entry of a rollback carries no record
        if (fill & 0xFF) >= 2:
            await self.apb_write(LOG_INDEX, (index - 1) % 8)
            low = await self.apb_read(LOG_DATA0)
            data3 = await self.apb_read(LOG_DATA3)
            if not (low >> 28) & 1:
                self.check(f"{where}: rollback log entry [11:8]", 0, (low >> 8) & 0xF)
                self.check(f"{where}: LOG_DATA3 of a rollback entry", 0, data3)

    async def wait_escalation(self, limit, what):
        env = self.env
        samples = []
        running = [True]
        reader = cocotb.start_soon(self._edge_reads(samples, running))
        await env.run_until(lambda: env.ref.safe_from is not None, limit, what)
        await env.run(4)
        running[0] = False
        await reader
        record = self.classifier.record
        self.log.info("%s: %s, broadcasts %s", what, record, env.broadcasts[-6:])
        self._check_edge_reads(what, samples)
        return record

    # Register reads across the escalation, with the cycle of each setup phase
    async def _timed_read(self, address):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_apb_paddr.value = address
        dut.i_apb_pwrite.value = 0
        dut.i_apb_psel.value = 1
        dut.i_apb_penable.value = 0
        await RisingEdge(dut.i_clk)
        setup = self.env.cycle
        await FallingEdge(dut.i_clk)
        dut.i_apb_penable.value = 1
        await Timer(1, "ps")
        ready, error, data = read_int(dut.o_apb_pready), read_int(dut.o_apb_pslverr), read_int(dut.o_apb_prdata)
        await RisingEdge(dut.i_clk)
        return setup, ready, error, data

    async def _bus_idle(self):
        await FallingEdge(self.dut.i_clk)
        self.dut.i_apb_psel.value = 0
        self.dut.i_apb_penable.value = 0

    async def _safe_start(self, found, running):
        # Take the lead's stall without a restore strobe as the first cycle of the safe state, for timing only
        env = self.env
        stall = getattr(self.dut, f"o_{env.lead}_stall")
        restore = getattr(self.dut, f"o_{env.lead}_restore_valid")
        while running[0] and not found:
            await RisingEdge(self.dut.i_clk)
            await Timer(SETTLE_PS, "ps")
            if env.cycle is not None and read_int(stall) == 1 and read_int(restore) == 0:
                found.append(env.cycle + 1)

    async def _edge_reads(self, samples, running):
        env = self.env
        plan = EDGE_PLANS[self.escalations % len(EDGE_PLANS)]
        self.escalations += 1
        found = []
        watcher = cocotb.start_soon(self._safe_start(found, running))

        # Read the two registers in turn, one read every three cycles, until the safe state begins
        turn = 0
        while running[0] and not found:
            address = (STATUS, ESCALATION_SIGNATURE)[turn % 2]
            turn += 1
            setup, ready, error, data = await self._timed_read(address)
            samples.append((setup, address, ready, error, data))
            await self._bus_idle()

        # Then set up each planned read in its cycle of the safe state, or as soon after as the bus allows
        for address, offset in plan:
            if not found or env.cycle is None:
                break
            while env.cycle + 1 < found[0] + offset:
                await RisingEdge(self.dut.i_clk)
            setup, ready, error, data = await self._timed_read(address)
            samples.append((setup, address, ready, error, data))
        await self._bus_idle()
        running[0] = False
        await watcher

    def _check_edge_reads(self, what, samples):
        """STATUS [26:23] and ESCALATION_SIGNATURE zero until the cycle after the outputs take the record."""
        classifier = self.classifier
        safe_from = self.env.ref.safe_from
        record = classifier.record
        if safe_from is None or record is None:
            return
        edges = set()
        for setup, address, ready, error, data in samples:
            if setup is None or setup < safe_from - 4:
                continue
            where = f"{what}: read of 0x{address:03x} set up in cycle {setup} (safe state from {safe_from})"
            if not self.check(f"{where}: PREADY and PSLVERR", (1, 0), (ready, error)) or data is None:
                continue
            present = classifier.record_registered(setup)
            if address == STATUS:
                expected = ((record.suspect << 23) | (record.permanent << 26)) if present else 0
                self.check(f"{where}: STATUS [26:23] (suspect, permanent)", hex(expected), hex(data & STATUS_RECORD))
                self.log.info("%s: STATUS 0x%08x, cause %d", where, data, (data >> 8) & 7)
            else:
                self.check(f"{where}: ESCALATION_SIGNATURE", hex(record.signature if present else 0), hex(data))
            if setup - safe_from in (1, 2):
                edges.add((address, setup - safe_from))
        self.edge_reads |= edges

    async def hold_record(self, cycles=40):
        """Run on in the safe state, with the record checked on the outputs, then check the registers."""
        await self.env.run(cycles)

    def finish(self):
        cover(self.log, "STATUS and ESCALATION_SIGNATURE read set up in the second and third cycles of the safe "
                        "state", {(STATUS, 1), (STATUS, 2)} <= self.edge_reads
              or {(ESCALATION_SIGNATURE, 1), (ESCALATION_SIGNATURE, 2)} <= self.edge_reads)
        failures = [str(f) for f in self.env.ref.all_failures()]
        for text in failures[:12]:
            self.log.error("model: %s", text)
        problems = self.problems + failures
        assert not problems, f"{len(problems)} problem(s), first: {problems[0]}"


def fmt(values):
    cause, signature, suspect, permanent = (-1 if v is None else v for v in values)
    return f"({cause}, 0x{signature & 0xFFFFFF:06x} {describe(signature) if signature >= 0 else 'X'}, " \
           f"{suspect}, {permanent})"


class Stuck:
    """One stored bit held at a value: put back in the design and in the model at the start of every cycle."""

    def __init__(self, bench, channel, structure, location, bit):
        self.bench = bench
        self.env = bench.env
        self.store = bench.store
        self.channel = channel
        self.structure = structure
        self.location = location
        self.bit = bit
        self.value = None
        self.running = False
        self.deposits = 0
        self.model_deposits = 0

    def _model_bit(self, location):
        ref = self.env.ref
        store = ref.stores[self.channel]
        xlen = self.env.params["XLEN"]
        if self.structure == "snapshot":
            state = ref.tracks[self.channel].states.get(location)
            if state is None:
                return None
            slice_index, offset = divmod(self.bit, CODE_W)
            value = (state >> (SLICE_W * slice_index + offset)) & 1 if offset < SLICE_W else 0
            if offset >= SLICE_W:
                # The stored check bit is the encoding of the true slice
                from pmltb.refmodel_boundary import secded_check
                check = secded_check((state >> (SLICE_W * slice_index)) & ((1 << SLICE_W) - 1))
                value = (check >> (offset - SLICE_W)) & 1
            return value ^ (store.snapshots.get(location, []).count(self.bit) & 1)
        files = store.rf if self.structure == "rf_word" else store.csr
        word = files.file.get(location)
        if word is None:
            return None
        if self.bit >= xlen:
            raise ValueError("a stuck word bit must be a data bit")
        return (word.raw >> self.bit) & 1

    def _flip_design(self, location, cycle):
        for path, index, width, offset, count in self.store.paths(self.channel, self.structure, location, cycle):
            if offset <= self.bit < offset + count:
                if index is None:
                    flip(self.env.dut, path, [self.bit - offset])
                else:
                    self.store._vector(path, index, width, [self.bit - offset])

    def _snapshot_cycle(self, cycle):
        """Cycle whose snapshot the held slot holds at the start of cycle."""
        n = self.env.params["WINDOW"]
        current = self.store._read(f"{self.store._instance(self.channel)}.u_shadow.slot_r")
        back = (current - self.location) % n or n
        return cycle - back

    async def run(self, until=None):
        self.running = True
        env = self.env
        while self.running and env.ref.safe_from is None:
            cycle = await self.store.next_cycle()
            if until is not None and cycle >= until:
                break
            location = self.location
            if self.structure == "snapshot":
                location = self._snapshot_cycle(cycle)
                if location < 0 or location in env.ref.broadcasts or location in env.ref.restrobe_cycles:
                    continue
            stored = (self.store.read(self.channel, self.structure, location, cycle) >> self.bit) & 1
            if self.value is None:
                self.value = stored ^ 1
                env.log.info("cycle %d: %s %s %s bit %d held at %d", cycle, self.channel, self.structure,
                             self.location, self.bit, self.value)
            if stored != self.value:
                self._flip_design(location, cycle)
                self.deposits += 1
            model = self._model_bit(location)
            if model is not None and model != self.value:
                env.ref.upset(cycle, self.channel, self.structure, location, [self.bit])
                self.model_deposits += 1
        self.running = False

    def stop(self):
        self.running = False


async def start(dut, seed, ops=260, budget=8000, script=None, profile="noaxi", mode=None):
    options = {"script": script} if script else {}
    if profile is not None:
        options["profile"] = profile
    if mode is not None:
        options["mode"] = mode
    env = await make_env(dut, seed=seed, program_ops=ops, budget=budget, **options)
    bench = Bench(env)
    await bench.apb_write(SCRUB_INTERVAL, 0)
    return env, bench


async def until_file_word(env, channel, control, limit=400):
    """Run until the written word has retired into the file and the reads have begun."""
    core = env.pri if channel == "pri" else env.chk
    kind = "csr" if control else "rf"
    address = CONTROL_REGISTER if control else REGISTER
    for _ in range(limit):
        await RisingEdge(env.dut.i_clk)
        where = env.ref.store_location(channel, kind, address, env.cycle + 1)
        if core.pc > READ_PC + 2 and where == (f"{kind}_word", address):
            return
    raise AssertionError(f"{channel} {kind} word {address} not in the file within {limit} cycles")


async def stuck_word_case(bench, channel, control):
    """A bit stuck in a file word that every operation reads: repeated reports, the retry limit, permanent."""
    env = bench.env
    structure = "csr_word" if control else "rf_word"
    address = CONTROL_REGISTER if control else REGISTER
    what = f"{channel} {structure} {address}"
    await until_file_word(env, channel, control)
    bit = codeword_bit(structure, env.params, "data", 5 + (3 if channel == "chk" else 0))
    stuck = Stuck(bench, channel, structure, address, bit)
    task = cocotb.start_soon(stuck.run())
    first = env.cycle + 1
    record = await bench.wait_escalation(600, f"{what} stuck")
    stuck.stop()
    await task

    # The read single comes back after every repair, so the bit is put back once per repair
    reports = [(r, source) for r, source, _ in env.ref.stored_reports(first)]
    run = bench.classifier.run
    rollbacks = len(run.broadcasts) if run is not None else 0
    env.log.info("%s: %d deposits in the design, %d in the model, %d rollbacks, reports %s", what,
                 stuck.deposits, stuck.model_deposits, rollbacks, reports[:10])
    bench.check(f"{what}: bit put back in the design and in the model as often", stuck.model_deposits,
                stuck.deposits)
    bench.check(f"{what}: design repaired after each rollback of the run", True, stuck.deposits > rollbacks > 0)
    await bench.hold_record()
    await bench.check_registers(what)
    cover(env.log, "Retry-limit escalation marked permanent with each channel as the suspect, for a "
                   f"register-file and a control-file word: {what}, suspect {channel}",
          record is not None and record.cause == CAUSES["retry"] and record.permanent == 1
          and record.suspect == SUSPECT[channel])
    return record


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_stuck_words(dut):
    """A stuck bit in each channel's register-file word and control-file word ends permanent, and a core
    reset into split mode with the other channel leading runs clean."""
    ops = 200
    env, bench = await start(dut, seed=141, ops=ops, script=word_script(ops, False))
    first = True

    # The last case of each pass sets the lead of the split-mode run after it
    for control, order in ((False, ("chk", "pri")), (True, ("pri", "chk"))):
        env.set_script(word_script(ops, control))
        env.set_core_option("profile", "noaxi")
        record = None
        for channel in order:
            if not first:
                await bench.reset(mode="lockstep")
            first = False
            record = await stuck_word_case(bench, channel, control)

        # Restart in split mode with the channel that was not suspected leading
        mode = SPLIT_MODE.get(record.suspect if record is not None else SUSPECT_CHK, "primary")
        env.set_script({})
        env.set_core_option("profile", "traffic")
        await bench.reset(mode=mode)
        await bench.check_registers(f"after the reset into {mode} mode")
        fenced = len(env.fence.failures)
        await env.finish(check=False)
        bench.problems += [f"fenced channel: {text}" for text in env.fence.failures[fenced:]]
        await bench.check_registers(f"end of the {mode} mode run")
        cover(env.log, "Core reset into split mode with each channel leading after a permanent fault, clean run "
                       f"with the egress checked: {mode} leading", not bench.problems)
    await bench.reset(mode="lockstep")
    bench.finish()


@cocotb.test(timeout_time=1200, timeout_unit="us")
async def test_stuck_snapshot(dut):
    """A bit stuck in one slot of each channel's shadow ring, under comparator rollbacks that restore it."""
    env, bench = await start(dut, seed=143, ops=600, budget=9000, profile=None)
    n = env.params["WINDOW"]
    for channel in ("pri", "chk"):
        await env.quiet()
        stuck = Stuck(bench, channel, "snapshot", 1, CODE_W * 2 + 17)
        task = cocotb.start_soon(stuck.run())

        # Time each comparator rollback so that the channel restores from the held slot. The primary
        # restores the cycle of the flip and the checker the cycle two later.
        offset = 0 if channel == "pri" else 2
        instance = bench.store._instance(channel)
        for _ in range(4):
            if env.ref.safe_from is not None:
                break
            await env.quiet(n + 4)
            for _ in range(2 * n):
                await bench.store.next_cycle()
                if (bench.store._read(f"{instance}.u_shadow.slot_r") + offset) % n == 1:
                    break
            await env.expect(env.inject("pri", "output", "rf_write"), slack=n)
        stuck.stop()
        await task
        restrobes = sorted(entry[1] for entry in env.ref.stored_findings
                           if entry[0] == "finding" and entry[2] == channel and entry[3] == "restore"
                           and entry[5] == "single")
        record = bench.classifier.record
        env.log.info("%s shadow slot 1 stuck: %d deposits, re-strobes %s, %s", channel, stuck.deposits,
                     restrobes[-6:], record or "no escalation")
        await bench.hold_record(16)
        await bench.check_registers(f"{channel} shadow ring")
        cover(env.log, f"Stuck shadow-ring bit re-strobed on restore, in each channel: {channel}", bool(restrobes))
        await bench.reset()
    bench.finish()


class RestoreForce:
    """One bit of a channel's restore data held at a value in every restore cycle (simulator forces)."""

    def __init__(self, bench, channel, bit):
        self.bench = bench
        self.env = bench.env
        self.channel = channel
        self.bit = bit
        self.value = None
        self.forced = []
        self.running = False

    async def run(self):
        env = self.env
        dut = env.dut
        valid = getattr(dut, f"o_{self.channel}_restore_valid")
        data = getattr(dut, f"o_{self.channel}_restore_state")
        self.running = True
        forced = False
        while self.running and env.ref.safe_from is None:
            # Look at the cycle that a release has just entered as well, for back-to-back restores
            if forced:
                await Timer(SETTLE_PS - SETTLE_PS // 2, "ps")
            else:
                await RisingEdge(dut.i_clk)
                await Timer(SETTLE_PS, "ps")
            forced = False
            if read_int(valid) != 1:
                continue
            cycle = env.cycle + 1
            value = read_int(data)
            if value is None:
                self.bench.fail(f"cycle {cycle}: o_{self.channel}_restore_state", "known", "X")
                continue
            if self.value is None:
                self.value = ((value >> self.bit) & 1) ^ 1
            mask = (((value >> self.bit) & 1) ^ self.value) << self.bit
            env.ref.restore_forced[(self.channel, cycle)] = mask
            self.forced.append((cycle, mask != 0))
            data.value = Force(value ^ mask)
            await RisingEdge(dut.i_clk)
            await Timer(SETTLE_PS // 2, "ps")
            data.value = Release()
            forced = True

    def stop(self):
        self.running = False


# Verilator does not apply a force from the testbench, so the coverage run skips this test
@cocotb.test(timeout_time=1200, timeout_unit="us", skip=cocotb.SIM_NAME.lower().startswith("verilator"))
async def test_stuck_restore_path(dut):
    """A bit stuck on each channel's restore data: the restore check reports it, and the escalation names
    that channel."""
    env, bench = await start(dut, seed=144, ops=500, budget=8000, profile=None)

    # Hold program counter bit 16, which is 0 in every state of the run, so that every restore target
    # differs from the forced value. The rollbacks of a run restore several targets here.
    offset = next(start for name, start, _ in env.pri.layout.fields if name == "pc")
    bit = offset + 16
    for channel in ("pri", "chk"):
        await env.quiet()
        await env.run(env.rng.randint(4, 12))
        force = RestoreForce(bench, channel, bit)
        task = cocotb.start_soon(force.run())

        # Start from a TCM rollback (C = 3). In Large its restore check rolls back with C = 6, and the check of
        # that restore escalates with C = 9.
        env.soc.inject_flip(bits=(9,))
        env.log.info("cycle %d: single-bit TCM flip armed with the %s restore bit %d held", env.cycle, channel, bit)
        record = await bench.wait_escalation(400, f"{channel} restore data bit {bit} stuck")
        force.stop()
        await task
        env.log.info("%s restore path: forced in %s", channel, force.forced)
        await bench.hold_record()
        await bench.check_registers(f"{channel} restore path")
        cover(env.log, f"Stuck restore data bit named by the restore check, in each channel: {channel}",
              record is not None and record.suspect == SUSPECT[channel])
        await bench.reset()
    bench.finish()


def stick_state(core, bit, value, ref):
    """Drive one bit of the core's i_X_state input stuck, and show the model the stuck list."""
    drive = core._drive
    respond = core.respond
    mask = 1 << bit
    name = f"i_{core.prefix}_state"

    def held(state):
        return (state & ~mask) | (value << bit)

    # Change the one write of the state list, so that no second write in the step can undo it
    def stuck_drive(port, data):
        drive(port, held(data) if port == name else data)

    # The model takes the stuck bit as a flip of the state presented after a restore
    def stuck_respond(cycle):
        view = respond(cycle)
        state = held(view.state)
        if state != view.state:
            ref.state_flips[(core.prefix, cycle)] = state ^ view.state
        view.state = state
        return view

    core._drive = stuck_drive
    core.respond = stuck_respond

    def release():
        core._drive = drive
        core.respond = respond
    return release


@cocotb.test(timeout_time=1200, timeout_unit="us")
async def test_stuck_state_bit(dut):
    """A state-list input bit of one channel stuck at 0 that the program sets later ends permanent with the
    channel unknown."""
    env, bench = await start(dut, seed=145, ops=500, budget=8000, profile=None)

    # Program counter bit 7, which is first set at operation 128
    offset = next(start for name, start, _ in env.pri.layout.fields if name == "pc")
    bit = offset + 7
    for channel in ("pri", "chk"):
        core = env.pri if channel == "pri" else env.chk

        # Stick the bit between two cycles, so that the model and the block see it from the same one
        await RisingEdge(dut.i_clk)
        release = stick_state(core, bit, 0, env.ref)
        record = await bench.wait_escalation(1200, f"{channel} i_{channel}_state bit {bit} (pc bit 7) stuck at 0")
        release()
        await bench.hold_record()
        await bench.check_registers(f"{channel} state list")
        cover(env.log, f"Stuck state-list input bit, permanent with the channel unknown: {channel}",
              record is not None and record.permanent == 1 and record.suspect == SUSPECT_UNKNOWN)
        await bench.reset()
    bench.finish()


@cocotb.test(timeout_time=1200, timeout_unit="us")
async def test_transient_tcm_in_run(dut):
    """A transient TCM report in one retry of a stuck-word run leaves the run permanent."""
    script = word_script(200, False)
    for pc in range(READ_PC, 200):
        script[pc] = dict(script[pc], kind="tcm")
    env, bench = await start(dut, seed=146, ops=200, script=script)
    await until_file_word(env, "chk", False)
    stuck = Stuck(bench, "chk", "rf_word", REGISTER, 7)
    task = cocotb.start_soon(stuck.run())

    # The checker's read report of a replay comes in k + 4, with the TCM report of a request in k + 2
    flipped = []
    while not flipped and env.ref.safe_from is None:
        count = len(env.broadcasts)
        await env.run_until(lambda: len(env.broadcasts) > count or env.ref.safe_from is not None, 300,
                            "a broadcast of the stuck word")
        if env.ref.safe_from is not None:
            break
        k = env.broadcasts[-1][0]
        await env.wait_cycle(k + 1)
        await FallingEdge(dut.i_clk)
        await Timer(SETTLE_PS, "ps")
        if read_int(dut.o_tcm_req) == 1 and env.cycle == k + 2:
            address = read_int(dut.o_tcm_addr)
            env.soc.inject_flip(address=address, bits=(11,))
            flipped.append((k + 2, address))
            env.log.info("cycle %d: TCM read of 0x%04x flipped, two cycles after the broadcast in %d", k + 2,
                         address, k)
    record = await bench.wait_escalation(600, "chk x6 stuck with a TCM flip")
    stuck.stop()
    await task
    tcm_cycles = [r for r, slots in bench.classifier.signatures.items() if "tcm" in slots and "chk" in slots]
    env.log.info("report cycles with a TCM and a checker report: %s", tcm_cycles)
    await bench.hold_record()
    await bench.check_registers("stuck word with a TCM report")
    cover(env.log, "Transient TCM report inside a permanent run",
          bool(tcm_cycles) and record is not None and record.permanent == 1)
    bench.finish()


@cocotb.test(timeout_time=1200, timeout_unit="us")
async def test_transient_run(dut):
    """Singles in different words, read on every port in one cycle, reach the retry limit unmarked."""
    registers = (6, 7, 8, 10)
    script = {}
    for index, register in enumerate(registers):
        script[WRITE_PC + index] = {"kind": "alu", "dest0": register, "dest1": None}
    first = READ_PC + 20
    script[first] = {"kind": "alu", "dest0": 9, "dest1": None, "srcs": list(registers), "csr_src": 0}
    quiet_ops(script, WRITE_PC + len(registers), 200)
    env, bench = await start(dut, seed=147, ops=200, script=script)

    # One repair per rollback, so the retry limit is two below the read ports
    ports = env.params["READ_PORTS"]
    limit = ports - 2
    await bench.apb_write(CONTROL, limit)
    env.ref.retry_limit = limit
    await env.wait_pc(env.pri, first - 4)
    for register in registers[:ports]:
        location = env.ref.store_location("pri", "rf", register, env.cycle + 1)
        if location != ("rf_word", register):
            bench.fail(f"x{register} before the reads", "a file word", location)
            continue
        bench.store.deposit("pri", "rf_word", register, [3])
    record = await bench.wait_escalation(400, f"one single in each of {ports} words read together")
    await bench.hold_record()
    await bench.check_registers("transient run")
    cover(env.log, f"Retry limit reached by different words, not marked: limit {limit}",
          record is not None and record.cause == CAUSES["retry"] and record.permanent == 0)
    env.ref.retry_limit = env.params["RETRY_LIMIT"]
    bench.finish()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_record_causes(dut):
    """The record of an escalation by distance, target before reset, stored state and held data, held until
    reset."""
    env, bench = await start(dut, seed=148, ops=400, budget=9000, profile=None)
    seen = {}

    # Distance: a restore flip on every rollback, found by the restore check (in Large the first check
    # rolls back with C = 7 and the check of that restore escalates with C = 10)
    await env.quiet()
    flips = {"left": 3}

    def again(cycle, distance):
        if flips["left"] > 0:
            flips["left"] -= 1
            env.pri.inject_restore_flip(env.params["STATE_W"] - 9)

    env.on_rollback(again)
    again(None, None)
    env.inject("pri", "output", "rf_write")
    record = await bench.wait_escalation(300, "restore flips on three rollbacks")
    flips["left"] = 0
    seen["distance"] = record
    await bench.hold_record()
    await bench.check_registers("cause distance")

    # Target before reset: the primary's state list of cycle 0 differs from the checker's
    bit = env.params["STATE_W"] - 2

    def flip_cycle0(edge):
        if edge >= 4:
            env.pri.state = env.pri.model.initial() ^ (1 << bit)

    await bench.reset(during=flip_cycle0)
    record = await bench.wait_escalation(100, "state of cycle 0 flipped")
    seen["target"] = record
    await bench.hold_record()
    await bench.check_registers("cause target before reset")

    # Stored state: two bits of a register-file word that the primary reads
    await bench.reset()
    await env.run(30)
    for _ in range(400):
        cycle = await bench.store.next_cycle()
        addresses, _ = env.pri.model.read_addresses(env.pri.layout.unpack(env.pri.state))
        words = [a for a in addresses if a and env.ref.store_location("pri", "rf", a, cycle) == ("rf_word", a)]
        if words and not env.broadcasts:
            bench.store.deposit("pri", "rf_word", words[0], [2, 40 % env.params["XLEN"]])
            break
    record = await bench.wait_escalation(100, "double in a register-file word")
    seen["stored"] = record
    await bench.hold_record()
    await bench.check_registers("cause stored state")

    # Held data: two bits of the AR entry behind the presented one, held back past its window. The
    # presented entry sits in the egress register, where a flip of its slot never shows.
    await bench.reset()
    n = env.params["WINDOW"]
    queue = env.ref.boundary.queues["ar"]
    env.soc.stall_egress(True, channels=("ar",))
    await env.run_until(lambda: len(queue.pending) > 1 and env.cycle > queue.pending[1].cycle + n + 2, 600,
                        "two AR entries held past their window")
    await RisingEdge(dut.i_clk)
    slot, path = slot_of(dut, "ar", env.build, 1)
    flip(dut, path, (26, 31))
    queue.pending[1].tainted = True
    env.log.info("cycle %d: AR entry of cycle %d (slot %d) flipped in two address bits", env.cycle + 1,
                 queue.pending[1].cycle, slot)
    env.soc.stall_egress(False, channels=("ar",))
    record = await bench.wait_escalation(100, "uncorrectable AR entry")
    seen["held"] = record
    await bench.hold_record()
    await bench.check_registers("cause held data")
    await bench.reset()
    for name, record in seen.items():
        env.log.info("cause %s: %s", name, record)
    cover(env.log, "Record of causes 1, 4, 6 and 7 held until reset",
          all(seen.get(name) is not None and seen[name].cause == CAUSES[name] for name in seen))
    bench.finish()


# Snapshot data bit that makes a restore re-strobe, and the state-list bit that a bad load flips
SNAPSHOT_BIT = CODE_W * 2 + 17
LOAD_BIT_FROM_TOP = 9

# Log entry bits of the report that starts each case, and field [18:17] for each physical channel
LOG_OUTPUT_REPORT = 20
LOG_TCM_REPORT = 21
LOG_COVERED = {"pri": 2, "chk": 1}


def settled(env, cycle):
    """No broadcast for 2N + 4 cycles, no escalation, and the lead well inside its program."""
    n = env.params["WINDOW"]
    last = env.broadcasts[-1][0] if env.broadcasts else -100
    lead = env.pri
    return cycle - last > 2 * n + 4 and env.ref.safe_from is None and cycle > 12 and lead.mode == 0 \
        and lead.pc < lead.model.program_ops - 60


async def log_next(bench):
    """Index of the log entry that will be written next."""
    return ((await bench.apb_read(LOG_STATUS)) >> 8) % 8


async def log_entries(bench, first, count):
    """Log entries from index first on, as (LOG_DATA0, cycle stamp)."""
    entries = []
    for index in range(first, first + count):
        await bench.apb_write(LOG_INDEX, index % 8)
        low = await bench.apb_read(LOG_DATA0)
        stamp = await bench.apb_read(LOG_DATA2)
        entries.append((low or 0, stamp or 0))
    return entries


def log_fields(low):
    """C, escalation, cause and covered-state reports [18:17] of one entry."""
    return (low >> 24) & 15, (low >> 28) & 1, low >> 29, (low >> 17) & 3


async def first_rollback(env, store, source):
    """Start a rollback from a calm cycle: a comparator report (C = 4) or a TCM single (C = 3).

    Returns the distance, the broadcast cycle and the cycle that has just begun.
    """
    await env.run(env.rng.randint(20, 40))
    cycle = await store.next_cycle()
    while not settled(env, cycle):
        cycle = await store.next_cycle()
    if source == "tcm":
        env.soc.inject_flip(bits=(9,))
        cycle = await store.next_cycle()
        while env.soc.sample["o_tcm_req"] != 1:
            cycle = await store.next_cycle()
        return 3, cycle + 2, cycle
    env.inject("pri", "output", "rf_write")
    return 4, cycle + 4, cycle


async def short_rollback_case(bench, channel, restrobe, source):
    """A wrong load after a restore of one role, with a broadcast of C = 1 from a lead tag report between the
    restore and its restore-check report.

    Returns whether every step fell in its cycle as specified, and the covered-state reports [18:17]
    of the log entry that the restore-check report leaves.
    """
    env = bench.env
    store = bench.store
    n = env.params["WINDOW"]
    core = env.pri if channel == "pri" else env.chk
    physical = bench.classifier.physical(channel)
    lead = bench.classifier.physical("pri")
    what = f"{env.mode} mode, {'re-strobe' if restrobe else 'restore'} of the {channel} role ({physical}) after " \
           f"a {source} rollback"
    problems = len(bench.problems)
    first_entry = await log_next(bench)
    first, k, cycle = await first_rollback(env, store, source)
    target = k - first + (2 if channel == "chk" else 0)
    bit = env.params["STATE_W"] - LOAD_BIT_FROM_TOP
    env.log.info("%s: broadcast expected in %d with C = %d, restoring %d", what, k, first, target)

    # Upset the snapshot or spoil the load
    if restrobe:
        while cycle <= target:
            cycle = await store.next_cycle()
        store.deposit(channel, "snapshot", target, [SNAPSHOT_BIT])
    else:
        core.inject_restore_flip(bit)

    # Arm the flip only now, so that it lands on the re-strobe in k + 1 and not on the restore of k.
    while cycle < k + 1:
        cycle = await store.next_cycle()
    if restrobe:
        core.inject_restore_flip(bit)

    # Flip a lead tag for C = 1
    tag_cycle = k + 2 if restrobe and channel == "pri" else k + 1
    while cycle < tag_cycle:
        cycle = await store.next_cycle()
    location, tag_bit = tag_after_target(env, "pri", cycle)
    if location is None:
        bench.fail(f"{what}: lead ring entry held in {cycle}", "one", "none")
        return False, None
    store.deposit("pri", "ring_tag", location, [tag_bit])

    # Expect the restore check to name k - C
    c1_cycle = tag_cycle + 1
    report = k + 2 + int(restrobe)
    distance = first + 3 + int(restrobe)
    expected = [(k, first), (c1_cycle, 1)]
    if distance <= n:
        expected.append((report + 1, distance))
        await env.wait_cycle(report + 2 * n + 6)
        record = None
    else:
        record = await bench.wait_escalation(4 * n + 20, what)
    seen = [b for b in env.broadcasts if b[0] >= k]
    env.log.info("%s: broadcasts %s, expected %s, restore-check report in %d with C = %d%s", what, seen, expected,
                 report, distance, "" if distance <= n else f" above N, escalation from {report + 1}")
    bench.check(f"{what}: broadcasts (cycle, C)", expected, seen)
    if distance > n:
        bench.check(f"{what}: first cycle of the safe state", report + 1, env.ref.safe_from)
        bench.check(f"{what}: record (cause, signature, suspect)",
                    (CAUSES["distance"], hex(covered_signature(physical, "restore", 0)), SUSPECT[physical]),
                    None if record is None else (record.cause, hex(record.signature), record.suspect))

    # Check the re-strobe and the reports
    view = env.ref.tracks[channel].views.get(k + 1)
    restrobed = view is not None and bool(view.restore_valid) and not view.rollback_valid
    bench.check(f"{what}: o_{physical}_restore_valid without a rollback in {k + 1} (re-strobe)", restrobe, restrobed)
    findings = [entry for entry in env.ref.stored_findings if entry[0] == "finding" and entry[1] >= k]
    checks = [(entry[1], entry[6]) for entry in findings if entry[2] == channel and entry[3] == "restore_check"]
    tags = [entry[1] for entry in findings if entry[2] == "pri" and entry[3] == "tag" and entry[5] == "single"]
    bench.check(f"{what}: restore-check report (cycle, named cycle)", [(report, k - first)], checks)
    bench.check(f"{what}: lead tag report cycles", [tag_cycle], tags)

    # Check the case's log entries
    count = (await log_next(bench) - first_entry) % 8
    bench.check(f"{what}: log entries written", 3, count)
    entries = await log_entries(bench, first_entry, 3)
    fields = [log_fields(low) for low, _ in entries]
    env.log.info("%s: log stamps %s, fields (C, escalation, cause, covered-state reports) %s", what,
                 [stamp for _, stamp in entries], fields)
    bench.check(f"{what}: log stamps", [k, c1_cycle, report + 1], [stamp for _, stamp in entries])
    report_bit = LOG_TCM_REPORT if source == "tcm" else LOG_OUTPUT_REPORT
    bench.check(f"{what}: first entry (C, escalation, report bit {report_bit})", (first, 0, 1),
                fields[0][:2] + ((entries[0][0] >> report_bit) & 1,))
    bench.check(f"{what}: C = 1 entry (C, escalation, cause, covered-state reports)", (1, 0, 0, LOG_COVERED[lead]),
                fields[1])
    if distance <= n:
        bench.check(f"{what}: third entry (C, escalation, cause)", (distance, 0, 0), fields[2][:3])
    else:
        bench.check(f"{what}: escalation entry (escalation, cause)", (1, CAUSES["distance"]), fields[2][1:3])
    return len(bench.problems) == problems and not env.ref.all_failures(), fields[2][3]


async def after_case(bench, what):
    """Check the record of an escalation and restart, in the same mode."""
    if bench.env.ref.safe_from is not None:
        await bench.hold_record()
        await bench.check_registers(what)
        await bench.reset()


async def short_rollback_test(dut, seed, channel, restrobe, sources, mode="lockstep"):
    """Run the case after each starting rollback, then the program to its end against the golden run."""
    env, bench = await start(dut, seed=seed, ops=400, budget=8000, profile=None, mode=mode)
    reached = []
    for source in sources:
        outcome, _ = await short_rollback_case(bench, channel, restrobe, source)
        reached.append(outcome)
        await after_case(bench, f"{mode} mode, restore check of the {channel} role after a {source} rollback")
    fenced = len(env.fence.failures)
    await env.finish(check=False)
    bench.problems += [f"fenced channel: {text}" for text in env.fence.failures[fenced:]]
    return env, bench, all(reached)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_restrobe_check_of_checker_with_c1(dut):
    """The checker's re-strobe loads a wrong state, and a lead tag report gives a broadcast of C = 1 between
    the re-strobe and its restore-check report, which must still name the first restore's target."""
    env, bench, reached = await short_rollback_test(dut, 149, "chk", True, ("comparator", "tcm"))
    cover(env.log, "Restore check of the checker's re-strobe followed at once by a broadcast of C = 1", reached)
    bench.finish()


@cocotb.test(timeout_time=1200, timeout_unit="us")
async def test_restrobe_check_of_lead_with_c1(dut):
    """The same with the primary's own re-strobe, which the tag report follows in k + 2."""
    env, bench, reached = await short_rollback_test(dut, 150, "pri", True, ("comparator",))
    cover(env.log, "Restore check of the lead's re-strobe followed at once by a broadcast of C = 1: lockstep",
          reached)
    bench.finish()


@cocotb.test(timeout_time=1200, timeout_unit="us")
async def test_restore_check_of_checker_with_c1(dut):
    """A wrong load of the checker's restore, with no re-strobe, reported in the cycle of a broadcast of
    C = 1."""
    env, bench, reached = await short_rollback_test(dut, 151, "chk", False, ("comparator",))
    cover(env.log, "Restore check without a re-strobe followed at once by a broadcast of C = 1: checker", reached)
    bench.finish()


@cocotb.test(timeout_time=1200, timeout_unit="us")
async def test_restore_check_of_lead_with_c1(dut):
    """A wrong load of the primary's restore, with no re-strobe, reported in the cycle of a broadcast of
    C = 1."""
    env, bench, reached = await short_rollback_test(dut, 152, "pri", False, ("comparator",))
    cover(env.log, "Restore check without a re-strobe followed at once by a broadcast of C = 1: lead", reached)
    bench.finish()


@cocotb.test(timeout_time=1200, timeout_unit="us")
async def test_restrobe_check_checker_leading_with_c1(dut):
    """The lead's re-strobe case in split mode with the checker leading, after a TCM rollback."""
    env, bench, reached = await short_rollback_test(dut, 153, "pri", True, ("tcm",), mode="checker")
    cover(env.log, "Restore check of the lead's re-strobe followed at once by a broadcast of C = 1: checker "
                   "leading", reached)
    bench.finish()


@cocotb.test(timeout_time=1200, timeout_unit="us")
async def test_restore_check_checker_leading_with_c1(dut):
    """The lead's case without a re-strobe in split mode with the checker leading."""
    env, bench, reached = await short_rollback_test(dut, 154, "pri", False, ("tcm",), mode="checker")
    cover(env.log, "Restore check without a re-strobe followed at once by a broadcast of C = 1: checker leading",
          reached)
    bench.finish()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_restore_check_in_log(dut):
    """The log entry written for a restore-check report marks the physical channel that reported it in
    [18:17], in lockstep for each role and with the checker leading."""
    env, bench = await start(dut, seed=155, ops=400, budget=8000, profile=None)
    for mode, channel, source in (("lockstep", "chk", "comparator"), ("lockstep", "pri", "comparator"),
                                  ("checker", "pri", "tcm")):
        if mode != env.mode:
            await bench.reset(mode=mode)
        physical = bench.classifier.physical(channel)
        _, covered = await short_rollback_case(bench, channel, False, source)
        bench.check(f"{mode} mode, restore check of the {physical} channel: log entry [18:17]", LOG_COVERED[physical],
                    covered)
        await after_case(bench, f"{mode} mode, restore check of the {channel} role")
class ChecksOff:
    """The assertion enable of one instance held off, one deposit after every clock edge (a channel's control
    file by default)."""

    def __init__(self, bench, channel=None, instance=None):
        self.bench = bench
        if instance is None:
            instance = f"{bench.store._instance(channel)}.u_csr"
        self.base = f"{instance}.u_checks_on"
        self.running = False
        self.task = None

    def _clear(self):
        for name in ("reset_seen", "on_r"):
            handle_at(self.bench.dut, f"{self.base}.{name}").value = 0

    async def _hold(self):
        while self.running:
            await self.bench.store.next_cycle()
            if self.running:
                self._clear()

    def start(self):
        self._clear()
        self.running = True
        self.task = cocotb.start_soon(self._hold())
        self.bench.log.info("assertions of %s held off", self.base)

    async def stop(self):
        self.running = False
        if self.task is not None:
            await self.task


async def burst_start(bench, after=0, limit=600):
    """First write of a control-register burst after the given cycle, with no broadcast near, seen at the start
    of the next cycle."""
    env = bench.env
    n = env.params["WINDOW"]
    for _ in range(limit):
        cycle = await bench.store.next_cycle()
        accepted = env.ref.tracks["pri"].accepted
        first = cycle - 1
        last = env.broadcasts[-1][0] if env.broadcasts else -100
        if first in accepted and not any(first - n <= c < first for c in accepted) and cycle - last > 2 * n + 4 \
                and env.ref.safe_from is None and first > max(after, 12):
            return first
    raise AssertionError(f"no control-register burst within {limit} cycles")


@cocotb.test(timeout_time=1200, timeout_unit="us")
async def test_record_overflow(dut):
    """A write-monitor bit set in a cycle that a rollback discards makes it drop more writes than the sparse buffer
    holds, and the overflow escalates with cause 3, no signature and no suspect."""
    ops = 400
    script = {pc: {"kind": "csr_trap"} for pc in range(40, ops, 60)}
    env, bench = await start(dut, seed=149, ops=ops, budget=9000, script=script, profile=NO_CSR)
    n = env.params["WINDOW"]
    m = env.params["CSR_SLOTS"]
    path = "u_pri_chan.u_csr.monitor_r"
    records = []
    for case in range(2):
        # A checker output flip in the cycle after the burst's first write a rolls the primary back to a - 1.
        # The second case takes a later burst of the same program.
        first = await burst_start(bench, after=100 * case)
        injection = env.inject("chk", "output", "rf_write")
        k = injection.broadcast
        bench.check(f"case {case}: broadcast of the checker flip", first + 3, k)
        env.log.info("case %d: first write of the burst in %d, broadcast expected in %d with C = 4", case, first, k)

        # The burst leaves M writes in the rolled-back cycles. Set the monitor bit of cycle a - 1, which
        # accepted none, after the burst's last write in the window. The monitor then holds M + 1 writes, which
        # breaks the control file's assertions, so they are held off in this channel until the reset.
        cycle = await bench.store.next_cycle()
        bench.check(f"case {case}: cycle of the monitor upset", first + 2, cycle)
        written = first - 1
        bit = cycle - 1 - written
        real = [c for c in env.ref.tracks["pri"].accepted if written <= c < cycle]
        bench.check(f"case {case}: writes accepted in the cycles that the broadcast in {k} discards", m, len(real))
        monitor = read_int(handle_at(dut, path))
        bench.check(f"case {case}: {path} bit {bit} (cycle {written}) before the upset", 0, (monitor >> bit) & 1)
        checks = ChecksOff(bench, "pri")
        checks.start()
        flip(dut, path, [bit])
        env.ref.monitor_upset(cycle, "pri", written)
        env.log.info("cycle %d: %s bit %d set, a write of cycle %d that was never accepted", cycle, path, bit, written)

        record = await bench.wait_escalation(40, f"case {case}: monitor upset in a rolled-back cycle")
        bench.check(f"case {case}: broadcasts", [(k, 4)], [b for b in env.broadcasts if b[0] >= first])
        await bench.hold_record()
        await bench.check_registers(f"case {case}: overflow")
        await checks.stop()
        records.append(record)
        await bench.reset()
    cover(env.log, "Record of a sparse-buffer overflow (cause 3) from a write-monitor upset",
          all(r is not None and r.outputs() == (CAUSES["overflow"], 0, SUSPECT_NONE, 0) for r in records))
    bench.finish()


def name_entry(bench, channel, structure, location, cycle):
    """Word of a ring or sparse-buffer location in a signature, given to the classifier as well."""
    env = bench.env
    store = bench.store
    classifier = bench.classifier
    n = env.params["WINDOW"]
    if structure in ("ring", "ring_tag"):
        write, port = location
        slot = store.slot(channel, "u_irf", cycle, write)
        classifier.ring_slot = lambda written: slot if written == write else written % n
        return slot * env.params["ISSUE"] + port
    entry = store.sparse_entry(channel, location)
    classifier.sparse_index = lambda held: entry if held.cycle == location else 0
    return entry


async def structure_double(bench, channel, structure, seed):
    """Two flipped bits in a ring or sparse-buffer entry: cause 7 with the entry's own signature."""
    env = bench.env
    kind = "rf" if structure.startswith("ring") else "csr"
    if structure.endswith("_tag"):
        cycle, location = await find_entry(env, bench.store, channel, kind, written_last=False)
        width = 5 if kind == "rf" else 6
        bits = [codeword_bit(structure, env.params, "tag", seed % width), codeword_bit(structure, env.params, "valid")]
        found = cycle
    else:
        cycle, location, _ = await find_read(env, bench.store, channel, kind, structure)
        bits = data_bits(env, structure, 2, seed)
        found = cycle + 1
    word = name_entry(bench, channel, structure, location, cycle)
    bench.store.deposit(channel, structure, location, bits)
    return covered_signature(channel, structure, word), {found + 1}


async def scrub_double(bench, channel, kind, seed):
    """Two flipped bits in a file word that only the scrubber reads, once the program has ended."""
    env = bench.env
    await env.finish(check=False)
    progress = await bench.apb_read(SCRUB_PROGRESS)
    first = progress & 0x7F
    files = env.ref.stores[channel].rf if kind == "rf" else env.ref.stores[channel].csr
    base = 0 if kind == "rf" else 32

    # The ended program reads x0 and control register 0 alone, so take a written word beyond them
    words = sorted(base + address for address in files.file if address and base + address >= first)
    if not words:
        raise AssertionError(f"no written {kind} word at or after scrub word {first}")
    index = words[0]
    structure = f"{kind}_word"

    # Flip the word with the walker held, then start it at one word a cycle
    await bench.store.next_cycle()
    bench.store.deposit(channel, structure, index - base, data_bits(env, structure, 2, seed))
    start = await bench.timed_write(SCRUB_INTERVAL, 1)
    env.ref.scrub_start(start, 1, first)
    read = start + index - first + 1
    env.log.info("scrub word %d next, interval 1 written in cycle %d, word %d read in %d or %d", first, start, index,
                 read, read + 1)
    return covered_signature(channel, "scrub", index - base), {read + 2, read + 3}


@cocotb.test(timeout_time=2500, timeout_unit="us")
async def test_record_structures(dut):
    """A double in a ring tag, a sparse-buffer tag, a scrubbed file word, ring entry data and sparse-buffer entry
    data of each channel gives cause 7 with that structure's signature and the channel as the suspect."""
    ops = 300
    env, bench = await start(dut, seed=151, ops=ops, budget=12000, script=csr_script(ops), profile="traffic")
    reached = {"pri": set(), "chk": set()}
    cases = [(channel, structure) for channel in ("pri", "chk") for structure in ("ring_tag", "sparse_tag", "ring",
                                                                                  "sparse")]
    cases += [(channel, kind) for channel in ("pri", "chk") for kind in ("rf", "csr")]
    for index, (channel, structure) in enumerate(cases):
        # Give the scrub cases a short program, which they run to its end
        if index:
            env.set_core_option("program_ops", ops if structure not in ("rf", "csr") else 120)
            await bench.reset()
        if structure in ("rf", "csr"):
            what = f"{channel} scrubbed {structure} word double"
            expected, safe_from = await scrub_double(bench, channel, structure, 3 + index)
        else:
            what = f"{channel} {structure} double"
            expected, safe_from = await structure_double(bench, channel, structure, 3 + index)
        env.log.info("%s: expected signature 0x%06x (%s), safe state from %s", what, expected, describe(expected),
                     " or ".join(str(c) for c in sorted(safe_from)))
        record = await bench.wait_escalation(300, what)
        bench.check(f"{what}: first cycle of the safe state in {sorted(safe_from)}", True,
                    env.ref.safe_from in safe_from)
        if record is not None:
            bench.check(f"{what}: the model's record", fmt((CAUSES["stored"], expected, SUSPECT[channel], 0)),
                        fmt(record.outputs()))
            if record.outputs() == (CAUSES["stored"], expected, SUSPECT[channel], 0):
                reached[channel].add("scrub" if structure in ("rf", "csr") else structure)
        await bench.hold_record()
        await bench.check_registers(what, covered=True)
        env.ref.scrub = None
    await bench.reset()
    for channel in ("pri", "chk"):
        cover(env.log, f"Record of a double in a ring tag, a sparse-buffer tag, a scrub read, ring entry data and "
                       f"sparse-buffer entry data: {channel}",
              reached[channel] == {"ring_tag", "sparse_tag", "scrub", "ring", "sparse"})
    bench.finish()


async def slow_port_rollbacks(bench, port_side, reports, port):
    """Own rollbacks of the full reach, the reach after a response handshake, on a port clock slowed step by step.

    The guard covers the reach at 250 MHz only, so once the reach lasts a few core cycles longer the primary has
    consumed the voided response too far back, and the hub escalates. Each step adds about one core cycle to the
    reach. Returns the port period that escalated.
    """
    env = bench.env
    n = env.params["WINDOW"]
    reach = REACH[env.build]
    cop = port_side.cops[port]
    for step in range(SLOW_STEPS):
        period = COP_PERIOD_PS + step * CLOCK_PS // reach
        env.soc.set_cop_period(period)
        await env.quiet(6 * n + 20)
        start = len(cop.sent)
        await env.run_until(lambda: len(cop.sent) > start, 300, f"a response on port {port}")
        handshake, data = cop.sent[start]
        mark = env.cycle
        before = len(env.broadcasts)
        cop.roll_back_at(handshake + reach, reach)

        def own():
            return next((v for v in reports.voids if v[0] == port and v[2] >= mark), None)

        await env.run_until(lambda: own() is not None, 100, f"the own rollback on port {port}")
        cycle = own()[2]
        await env.run_until(lambda: env.ref.safe_from is not None or env.cycle - cycle > 3 * n + 8, 200,
                            f"the outcome of the rollback on port {port}")
        consumed = [d for d, p, value in reports.deliveries if p == port and value == data and d <= cycle]
        new = env.broadcasts[before:]
        env.log.info("port %d at %d ps: response 0x%016x handshaked in port cycle %d, own rollback of %d in core cycle "
                     "%d, consumed in %s, broadcasts %s", port, period, data, handshake, reach, cycle,
                     consumed or "none", new or "none")
        if env.ref.safe_from is not None:
            return period
        if consumed and not new:
            bench.fail(f"port {port} at {period} ps: voided response consumed in {consumed[0]}",
                       "a hub rollback or an escalation", "neither")
    bench.fail(f"port {port}: escalation with the port period up to {period} ps", "reached", "not reached")
    return None


@cocotb.test(timeout_time=2500, timeout_unit="us")
async def test_record_link(dut):
    """A coprocessor rollback that voids a response the primary consumed too far back escalates with cause 5, the
    link's signature and no suspect, and nothing uncommitted leaves the egress."""
    seed = 152
    env, bench = await start(dut, seed=seed, ops=100000, budget=30000, profile=EGRESS)
    ports = env.params["COP_PORTS"]
    n = env.params["WINDOW"]
    port_side = PortSide(dut, ports, seed, latency=2, depth=4)
    hub = HubCore(dut, env, ports, seed, total=None, rate=0.9, ready=1.0)
    port_side.start()
    hub.start()
    reports = LinkReports(env, hub, port_side, escalations=True)
    reached = []
    dropped = []
    for port in range(ports):
        await env.run(60)

        # Hold off the hub's own assertions on this port
        # The hub asserts that no link report reaches beyond the window, which holds within the link's contract
        # only. This test leaves the contract on purpose, with a port clock slowed below 250 MHz, to reach the
        # escalation that the specification gives for that case.
        checks = ChecksOff(bench, instance=f"g_link[{port}].u_xdom.u_hub")
        checks.start()
        period = await slow_port_rollbacks(bench, port_side, reports, port)
        record = bench.classifier.record
        if period is not None and record is not None:
            t, found = reports.escalations[-1]
            _, consumed, _ = next(f for f in found if f[0] == port)
            env.log.info("port %d: escalation from %d, response consumed in %d, hub distance %d above N = %d, port "
                         "period %d ps", port, t, consumed, t - consumed, n, period)
            expected = (CAUSES["link"], link_signature(port), SUSPECT_NONE, 0)
            if bench.check(f"port {port}: the model's record", fmt(expected), fmt(record.outputs())):
                reached.append(port)

        # Count what the safe state holds back, and let the boundary model check that none of it leaves
        boundary = env.ref.boundary
        held = {name: len([e for e in queue.pending if e.presented < 0]) for name, queue in boundary.queues.items()}
        await bench.hold_record()
        env.log.info("port %d: egress entries never presented at the escalation %s, egress transfers %s", port, held,
                     {name: len(rows) for name, rows in boundary.egress_transfers.items()})
        if sum(held.values()) and period is not None:
            dropped.append(port)
        await bench.check_registers(f"port {port} link escalation")
        env.soc.set_cop_period(COP_PERIOD_PS)
        await checks.stop()
        await bench.reset()
        reports.clear()
    cover(env.log, "Record of a link escalation (cause 5) for a response consumed too far back, on each port, "
                   "with uncommitted egress entries held back", reached == dropped == list(range(ports)))
    bench.finish()
