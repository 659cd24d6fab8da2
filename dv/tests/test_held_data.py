# Check bits on held fields

import cocotb
from cocotb.triggers import Timer

from pmltb.core import read_int
from pmltb.cover import cover
from pmltb.env import CLOCK_PS
from pmltb.held import STORAGE, as_read, describe, flip, handle_at, slot_of
from pmltb.soc import BoundaryBench
from test_links import Bench, trace_bit

SEED = 51
STATUS = 0x014
CAUSE_HELD = 6
ESCALATE_POINT = "Uncorrectable held entry escalated with the held-data cause, in each structure"
CORRECT_POINT = "Single upset in data and check bits corrected, in each structure"


def build_of(dut):
    return "small" if "small" in dut._name else "large"


def lane_bits(build):
    """First bits of the W and R fields that follow the data lanes."""
    return 128 if build == "large" else 64


# Upsets as (structure, entries behind the oldest, bits, escalates). Two flips in the entry being presented
# never reach the egress, so they escalate nothing.
def commit_cases(build):
    top = lane_bits(build)
    lane_check, framing_check = (145, 161) if build == "large" else (73, 81)
    cases = [
        ("aw", 1, (30,), False), ("aw", 1, (63,), False), ("aw", 1, (18, 58), True), ("aw", 1, (61, 66), True),
        ("aw", 0, (30, 40), False),
        ("ar", 1, (20,), False), ("ar", 1, (57,), False), ("ar", 1, (26, 40), True),
        ("w", 2, (5,), False), ("w", 2, (top + 2,), False), ("w", 2, (5, top + 1), False),
        ("w", 2, (lane_check + 1,), False), ("w", 2, (framing_check,), False), ("w", 2, (5, 9), True),
        ("w", 2, (top, top + 3), True), ("w", 2, (lane_check, lane_check + 4), True),
        ("w", 2, (framing_check, framing_check + 1), True), ("w", 3, (top, top + 3), True),
        ("w", 0, (5, 9), False),
    ]
    if build == "large":
        cases += [("w", 2, (100,), False), ("w", 2, (70, 120), True)]
    return cases


def replay_cases(build):
    top = lane_bits(build)
    cases = [
        ("r", 1, (3,), False), ("r", 1, (top + 1,), False), ("r", 1, (top + 9,), False),
        ("r", 1, (3, top + 1), False), ("r", 1, (3, 17), True), ("r", 1, (top + 3, top + 5), True),
        ("b", 1, (2,), False), ("b", 1, (7,), False), ("b", 1, (0, 5), True),
        ("irq", 1, (0,), False), ("irq", 1, (9,), False), ("irq", 1, (1, 6), True),
    ]
    if build == "large":
        cases += [("r", 1, (100,), False), ("r", 1, (70, 120), True)]
    return cases


async def status(bench):
    """STATUS read beside the cycle loop."""
    task = cocotb.start_soon(bench.soc.apb_read(STATUS))
    while not task.done():
        await bench.tick()
    data, error = task.result()
    assert error == 0, "STATUS read answered with PSLVERR"
    return data


async def held_round(bench, case, prepare, release, target, found, settled):
    """Hold traffic, flip one entry, release it and check the outcome against the boundary model."""
    structure, behind, bits, bad = case
    model = bench.model
    build = bench.build
    await bench.reset()
    await prepare()

    # Flip the stored entry and give the model the payload an uncorrectable read shows
    entry = target(structure, behind)
    slot, path = slot_of(bench.dut, structure, build, behind)
    flip(bench.dut, path, bits)
    what = f"{structure} entry {behind} behind the oldest (slot {slot}), {describe(structure, build, bits)}"
    bench.log.info("cycle %d: %s flipped, %s", bench.cycle, what,
                   "escalation expected" if bad else "no escalation expected")
    present = bench.cycle + 1
    if bad and structure == "w":
        # The strobes go low and WLAST keeps the burst's framing
        data = as_read("w", build, entry.payload, bits)[0]
        entry.payload = (data, 0, entry.payload[2])
    elif bad and structure in ("r", "b", "irq"):
        entry.tainted = as_read(structure, build, entry.payload, bits)
    elif bad and structure == "burst":
        # The safe state frames its zero beats with the length as read
        burst = model.queues["aw"].history.index(entry)
        model.held_lengths[burst] = as_read("burst", build, (entry.payload[2],), bits)[0]
    await bench.run(2)
    release()

    # Run until the traffic drains or the block escalates
    await bench.run_until(lambda: settled() or model.in_safe_state(), 600, f"{what}: the traffic or an escalation")
    await bench.run(2 * bench.params["WINDOW"] + 8)
    problems = []
    if model.broadcast_list:
        problems.append(f"{what}: broadcasts {model.broadcast_list}")
    if bad:
        finding = found(structure, entry, present)
        expected = None if finding is None else finding + 2
        value = await status(bench)
        bench.log.info("  escalation from cycle %s, expected from %s; STATUS 0x%08x", model.safe_start, expected, value)
        if model.safe_start != expected:
            problems.append(f"{what}: safe state from cycle {model.safe_start}, expected {expected}")
        if value & 1 != 1 or (value >> 8) & 7 != CAUSE_HELD:
            problems.append(f"{what}: STATUS 0x{value:08x}, expected the safe state with cause {CAUSE_HELD}")
        if structure in ("aw", "ar") and entry.presented >= 0:
            problems.append(f"{what}: uncorrectable {structure} presented in cycle {entry.presented}")
        if structure in ("r", "b", "irq") and entry.deliveries:
            problems.append(f"{what}: uncorrectable {structure} delivered in cycle {entry.deliveries[0]}")
    else:
        if model.in_safe_state():
            problems.append(f"{what}: escalation from cycle {model.safe_start} for a correctable upset")
        if not settled():
            problems.append(f"{what}: traffic did not drain")
    failures = [f"{what}: {failure}" for failure in model.failures]
    model.failures = []
    for text in problems + failures[:6]:
        bench.log.error("%s", text)
    return problems + failures


@cocotb.test(timeout_time=800, timeout_unit="us")
async def test_commit_upsets(dut):
    """One and two flipped bits in held AW, AR and W entries, corrected or escalated."""
    build = build_of(dut)
    bench = BoundaryBench(dut, build, SEED, limit=30000)
    n = bench.params["WINDOW"]
    width = bench.params["AXI_DATA_W"]
    strobes = (1 << width // 8) - 1
    program = bench.core.program
    for index in range(2):
        beats = [(bench.rng.getrandbits(width), strobes) for _ in range(4)]
        program.write(0x4500_0000 + 0x100 * index, beats, at=2, ident=1 + index, data_width=width)
        program.read(0x4600_0000 + 0x100 * index, 2, at=2, ident=3 + index, data_width=width)
    core = bench.core
    model = bench.model
    await bench.start()

    async def prepare():
        bench.soc.stall_egress(True)
        await bench.run_until(lambda: core.state["aw"] == 2 and core.state["w"] == 8 and core.state["ar"] == 2,
                              200, "every request handshaked")
        await bench.run(n + 4)

    def target(structure, behind):
        return model.queues[structure].pending[behind]

    def found(structure, entry, present):
        # The entry is first at the head, unpresented, in the cycle after the one ahead of it leaves
        history = model.queues[structure].history
        ahead = history[history.index(entry) - 1]
        return None if ahead.accepted < 0 else ahead.accepted + 1

    def settled():
        return model.b_received == 2 and model.r_last_received == 2

    problems = []
    outcomes = {}
    for case in commit_cases(build):
        before = len(problems)
        problems += await held_round(bench, case, prepare, lambda: bench.soc.stall_egress(False), target, found,
                                     settled)
        outcomes.setdefault((case[0], case[3]), []).append(len(problems) == before)
    for bad, point in ((False, CORRECT_POINT), (True, ESCALATE_POINT)):
        cover(bench.log, point + " (commit)", all(all(outcomes.get((s, bad), [False])) for s in ("aw", "ar", "w")))
    assert not problems, f"{len(problems)} problem(s), first: {problems[0]}"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_burst_length_upsets(dut):
    """Upsets in the held length of a presented write burst whose WLAST has not left."""
    build = build_of(dut)
    bench = BoundaryBench(dut, build, SEED + 6, limit=20000)
    n = bench.params["WINDOW"]
    width = bench.params["AXI_DATA_W"]
    strobes = (1 << width // 8) - 1
    program = bench.core.program
    for index in range(2):
        beats = [(bench.rng.getrandbits(width), strobes) for _ in range(4)]
        program.write(0x4900_0000 + 0x100 * index, beats, at=2, ident=9 + index, data_width=width)
    core = bench.core
    model = bench.model
    await bench.start()

    # Let the AWs leave and hold the first beat on the W channel
    async def prepare():
        bench.soc.stall_egress(False)
        bench.soc.stall_egress(True, channels=("w",))
        await bench.run_until(lambda: core.state["aw"] == 2 and core.state["w"] == 8, 200, "every request handshaked")
        await bench.run(n + 4)

    def target(structure, behind):
        return model.queues["aw"].history[0]

    def found(structure, entry, present):
        # The length is decoded in the cycle it is read, and read while its burst is the oldest one open
        return present

    def settled():
        return model.b_received == 2

    # The subordinate asserts on a burst whose WLAST disagrees with its AWLEN, so stop its write process before
    # the zero beats of a corrupt length leave. The boundary model still checks every beat at the ports.
    def release():
        history = model.queues["aw"].history
        if any(length != history[burst].payload[2] for burst, length in model.held_lengths.items()):
            write = bench.soc.egress.write_if
            if write._process_write_cr is not None:
                write._process_write_cr.kill()
                write._process_write_cr = None
            bench.log.info("  subordinate's write process stopped for the mis-framed burst")
        bench.soc.stall_egress(False)

    problems = []
    outcomes = {}
    # Data and check-bit singles, two check bits, then two length bits that lengthen the burst from 4 to 7 beats
    for case in (("burst", 0, (1,), False), ("burst", 0, (6,), False), ("burst", 0, (10,), False),
                 ("burst", 0, (8, 9), True), ("burst", 0, (9, 12), True), ("burst", 0, (0, 2), True)):
        before = len(problems)
        problems += await held_round(bench, case, prepare, release, target, found, settled)
        if case[3] and model.safe_open_bursts:
            problems.append(f"burst length bits {list(case[2])}: {len(model.safe_open_bursts)} zero beats never left")
        outcomes.setdefault(case[3], []).append(len(problems) == before)
    cover(bench.log, CORRECT_POINT + " (burst length)", all(outcomes.get(False, [False])))
    cover(bench.log, ESCALATE_POINT + " (burst length)", all(outcomes.get(True, [False])))
    assert not problems, f"{len(problems)} problem(s), first: {problems[0]}"


@cocotb.test(timeout_time=800, timeout_unit="us")
async def test_replay_upsets(dut):
    """One and two flipped bits in logged R, B and interrupt entries, corrected or escalated."""
    build = build_of(dut)
    bench = BoundaryBench(dut, build, SEED + 1, limit=30000)
    width = bench.params["AXI_DATA_W"]
    strobes = (1 << width // 8) - 1
    program = bench.core.program
    for index in range(2):
        program.write(0x4700_0000 + 0x100 * index, [(bench.rng.getrandbits(width), strobes)], at=2,
                      ident=5 + index, data_width=width)
        program.read(0x4800_0000 + 0x100 * index, 2, at=2, ident=7 + index, data_width=width)
    opened = {"step": 1 << 30}
    ready = lambda step: step >= opened["step"]
    program.ready.update({"r": ready, "b": ready, "irq": ready})
    core = bench.core
    model = bench.model
    await bench.start()

    async def prepare():
        opened["step"] = 1 << 30
        bench.soc.irq_queue.clear()
        for identifier in (0x5A, 0xA5, 0x3C):
            bench.soc.send_irq(identifier)
        logs = model.logs
        await bench.run_until(lambda: len(logs["r"].entries) == 4 and len(logs["b"].entries) == 2
                              and len(logs["irq"].entries) == 3, 400, "every response and interrupt logged")
        await bench.run(4)

    def release():
        opened["step"] = core.state["step"] + 2

    def target(structure, behind):
        log = model.logs[structure]
        return log.entries[log.pointer + behind]

    def found(structure, entry, present):
        # The log would present the entry once the one ahead of it is delivered, or at once if none is
        entries = model.logs[structure].entries
        index = entries.index(entry)
        ahead = entries[index - 1].delivered if index else -1
        if index == 0 or 0 <= ahead < present:
            return present
        return ahead + 1 if ahead >= 0 else None

    def settled():
        return all(log.pointer == len(log.entries) for log in model.logs.values())

    def release_late():
        opened["step"] = core.state["step"] + 60

    problems = []
    outcomes = {}
    for case in replay_cases(build):
        before = len(problems)
        problems += await held_round(bench, case, prepare, release, target, found, settled)
        outcomes.setdefault((case[0], case[3]), []).append(len(problems) == before)
    for bad, point in ((False, CORRECT_POINT), (True, ESCALATE_POINT)):
        cover(bench.log, point + " (replay)", all(all(outcomes.get((s, bad), [False])) for s in ("r", "b", "irq")))

    # Keep the core from taking anything for 60 cycles: an uncorrectable entry at the head of its log is
    # found at once, and one behind another entry only once that entry is delivered
    before = len(problems)
    problems += await held_round(bench, ("b", 0, (0, 5), True), prepare, release_late, target, found, settled)
    problems += await held_round(bench, ("r", 1, (3, 17), True), prepare, release_late, target, found, settled)
    cover(bench.log, "Uncorrectable log entry found at the head of its log, with the core ready or not",
          len(problems) == before)
    assert not problems, f"{len(problems)} problem(s), first: {problems[0]}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_replay_upset_rewound(dut):
    """An R beat taken by the core, flipped beyond correction in its log, then rewound by a rollback."""
    build = build_of(dut)
    bench = BoundaryBench(dut, build, SEED + 2, limit=4000)
    width = bench.params["AXI_DATA_W"]
    program = bench.core.program
    program.read(0x4a00_0000, 4, at=2, ident=3, data_width=width)
    opened = {"step": 1 << 30}
    program.ready["r"] = lambda step: step == opened["step"]
    model = bench.model
    log = model.logs["r"]
    await bench.start()
    await bench.run_until(lambda: len(log.entries) == 4, 400, "every R beat logged")
    await bench.run(4)

    # Let the core take the oldest beat in one step only
    opened["step"] = bench.core.state["step"] + 2
    await bench.run_until(lambda: log.pointer == 1, 20, "the oldest beat delivered")
    entry = log.entries[0]
    delivered = entry.delivered

    # Flip the delivered beat in its slot, the first since reset, and roll back over its delivery
    bits = (3, 17)
    flip(bench.dut, f"{STORAGE['r'][0]}[0]", bits)
    entry.tainted = as_read("r", build, entry.payload, bits)
    bench.core.state_fault(delivered + 1)
    k = delivered + 4
    bench.log.info("R beat delivered in cycle %d, flipped in %s in cycle %d, broadcast expected in %d with C = 4",
                   delivered, describe("r", build, bits), bench.cycle + 1, k)
    await bench.run_until(model.in_safe_state, 60, "the held-data escalation")
    await bench.run(8)
    value = await status(bench)

    # The rewind makes the beat the one to present again, in k or from k + 1
    problems = []
    if model.broadcast_list != [(k, 4)]:
        problems.append(f"broadcasts {model.broadcast_list}, expected [({k}, 4)]")
    bench.log.info("safe state from cycle %s, findings %s, STATUS 0x%08x", model.safe_start,
                   model.held_findings[:2], value)
    if model.safe_start not in (k + 2, k + 3):
        problems.append(f"safe state from cycle {model.safe_start}, expected {k + 2} or {k + 3}")
    if value & 1 != 1 or (value >> 8) & 7 != CAUSE_HELD:
        problems.append(f"STATUS 0x{value:08x}, expected the safe state with cause {CAUSE_HELD}")
    if entry.deliveries != [delivered]:
        problems.append(f"R beat delivered in cycles {entry.deliveries}, expected only {delivered}")
    failures = [str(f) for f in model.failures]
    for text in problems + failures[:6]:
        bench.log.error("%s", text)
    cover(bench.log, "Uncorrectable log entry found once a rollback rewinds it", not problems and not failures)
    assert not problems and not failures, f"{len(problems + failures)} problem(s), first: {(problems + failures)[0]}"


# Coprocessor links
LINK = "g_link[0].u_xdom"
LINK_POINT = "Link entry upsets: single corrected, double escalated with the held-data cause"


class LinkUpsets:
    """Flips in one link structure of port 0, with the escalation the reference model is told to expect."""

    def __init__(self, bench, name):
        self.bench = bench
        self.env = bench.env
        self.name = name
        self.escalate_from = None
        self.problems = []
        self.env.ref.link_check = self._link_check

    def _link_check(self, cycle, distance):
        # Accept only the held-data escalation of an uncorrectable flip, never a broadcast
        if distance is None and self.escalate_from is not None and cycle >= self.escalate_from:
            return {CAUSE_HELD}
        return False

    def fifo_slot(self, fifo, behind):
        """Slot of the entry the given number of places behind the head, or None if the FIFO is shorter."""
        counter = handle_at(self.bench.dut, f"{LINK}.{fifo}.rd_bin_r")
        read = read_int(counter)
        write = read_int(handle_at(self.bench.dut, f"{LINK}.{fifo}.wr_bin_r"))
        slots = 2 if "cut" in fifo else 8
        if read is None or write is None or (write - read) % (1 << len(counter)) <= behind:
            return None
        return (read + behind) % slots

    def flip(self, path, bits, bad):
        before, after = flip(self.bench.dut, f"{LINK}.{path}", bits)
        self.env.log.info("cycle %d: %s bits %s flipped (%s), 0x%x -> 0x%x", self.env.cycle, path, list(bits),
                          "uncorrectable" if bad else "correctable", before, after)
        if bad:
            self.escalate_from = self.env.cycle
        return before

    async def expect_escalation(self, limit=200):
        env = self.env
        await env.run_until(lambda: env.ref.safe_from is not None, limit, f"{self.name}: the held-data escalation")
        await env.run(8)
        value, error = await env.apb_read(STATUS)
        env.log.info("%s: safe state from cycle %d, STATUS 0x%08x", self.name, env.ref.safe_from, value)
        if error or value & 1 != 1 or (value >> 8) & 7 != CAUSE_HELD:
            self.problems.append(f"{self.name}: STATUS 0x{value:08x}, expected the safe state with cause {CAUSE_HELD}")

    def check_quiet(self, since):
        broadcasts = [b for b in self.env.broadcasts if b[0] >= since]
        if broadcasts:
            self.problems.append(f"{self.name}: broadcasts {broadcasts} after a correctable flip")
        if self.env.ref.safe_from is not None:
            self.problems.append(f"{self.name}: escalation from {self.env.ref.safe_from} after a correctable flip")

    def finish(self, bad_payload=None):
        bench = self.bench
        if bad_payload is not None:
            cop = bench.port.cops[0]
            if bad_payload in cop.committed_taken():
                self.problems.append(f"{self.name}: the coprocessor took the uncorrectable request")
            if any(data == bad_payload for _, data in bench.hub.delivered[0]):
                self.problems.append(f"{self.name}: the primary took the uncorrectable response")
        for text in self.problems:
            self.env.log.error("%s", text)
        cover(self.env.log, f"{LINK_POINT} ({self.name})", not self.problems)
        assert not self.problems, f"{len(self.problems)} problem(s), first: {self.problems[0]}"


async def link_bench(dut, seed, **hub):
    options = {"total": None, "rate": 1.0, "ready": 1.0}
    options.update(hub)
    bench = await Bench.create(dut, seed, budget=6000, cop={"latency": 2, "depth": 4}, hub=options)
    await bench.env.run_until(lambda: len(bench.hub.delivered[0]) >= 4, 600, "traffic on port 0")
    return bench


async def stream_round(bench, upsets, fifo, hold, release, bits, bad):
    """Hold a stream, flip an entry two places behind the head, release it."""
    env = bench.env
    hold()
    await env.run_until(lambda: upsets.fifo_slot(fifo, 3) is not None, 200, f"{fifo} holding entries")
    slot = upsets.fifo_slot(fifo, 2)
    before = upsets.flip(f"{fifo}.u_ram.mem_r[{slot}]", bits, bad)
    await env.run(4)
    release()
    return before & ((1 << 64) - 1)


async def drain_and_check(bench, upsets, since):
    hub = bench.hub
    await bench.run(100)
    upsets.check_quiet(since)
    hub.total = [hub.state[p]["sent"] for p in range(bench.ports)]
    await bench.drain(limit=3000)
    for port in range(bench.ports):
        if not bench.check_port(port):
            upsets.problems.append(f"{upsets.name}: committed traffic of port {port} differs")
    hub.total = [None] * bench.ports


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_link_request_fifo(dut):
    """Payload and header upsets in the request stream FIFO while the coprocessor is busy."""
    bench = await link_bench(dut, SEED + 2)
    cop = bench.port.cops[0]
    upsets = LinkUpsets(bench, "request stream FIFO")

    def hold():
        cop.busy = 1.0

    def release():
        cop.busy = 0.0

    for bits in ((10,), (66,), (75,), (82,)):
        since = bench.env.cycle
        await stream_round(bench, upsets, "u_req_fifo", hold, release, bits, False)
        await drain_and_check(bench, upsets, since)
    bad = await stream_round(bench, upsets, "u_req_fifo", hold, release, (3, 40), True)
    await upsets.expect_escalation()
    upsets.finish(bad)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_link_response_fifo(dut):
    """Payload and header upsets in the response stream FIFO while the primary takes no response."""
    bench = await link_bench(dut, SEED + 3)
    hub = bench.hub
    upsets = LinkUpsets(bench, "response stream FIFO")

    def hold():
        hub.ready = 0.0

    def release():
        hub.ready = 1.0

    for bits in ((20,), (70,), (73,), (84,)):
        since = bench.env.cycle
        await stream_round(bench, upsets, "u_rsp_fifo", hold, release, bits, False)
        await drain_and_check(bench, upsets, since)
    bad = await stream_round(bench, upsets, "u_rsp_fifo", hold, release, (74, 77), True)
    await upsets.expect_escalation()
    upsets.finish(bad)


class Trigger:
    """Injects a primary state flip at the end of the cycle in which port 0 accepts a request or delivers a response.

    The flip lands in the next cycle, so the rollback of C = 4 that follows
    restores that cycle and voids the handshake.
    """

    def __init__(self, bench):
        self.bench = bench
        self.armed = None
        self.injection = None
        self.handshake = None
        bench.hub.watchers.append(self._watch)

    def arm(self, kind, bit):
        self.armed = (kind, bit)
        self.injection = None

    def _watch(self, t, stall, rb_valid, rb_distance, samples, drive):
        if self.armed is None or t is None or stall == 1 or rb_valid == 1:
            return
        kind, bit = self.armed
        if kind == "request":
            taken = drive[0]["req_valid"] and samples[0]["req_ready"] == 1
            data = drive[0]["req_data"]
        else:
            taken = drive[0]["rsp_ready"] and samples[0]["rsp_valid"] == 1
            data = samples[0]["rsp_data"]
        if taken:
            self.armed = None
            self.handshake = (t, data)
            self.injection = self.bench.env.inject("pri", "state", bit=trace_bit(self.bench.env, bit))

    async def fire(self, kind, bit, in_broadcast=False):
        env = self.bench.env
        self.arm(kind, bit)
        await env.run_until(lambda: self.injection is not None, 600, f"a {kind} handshake on port 0")
        env.log.info("%s 0x%016x handshaked in cycle %d, broadcast expected in %d", kind, self.handshake[1],
                     self.handshake[0], self.injection.broadcast)

        # Return late in the broadcast cycle, before the edge that loads what the link presents next
        if in_broadcast:
            await env.wait_cycle(self.injection.broadcast - 1)
            await Timer(CLOCK_PS * 3 // 4, "ps")
            return self.injection

        # Return just after the edge that ends the broadcast cycle, once its register updates are visible and
        # before anything logged or cut is used again
        await env.wait_cycle(self.injection.broadcast)
        await Timer(1, "ps")
        return self.injection


async def hub_cut(bench, upsets, trigger, bits, bad, index):
    """Roll the hub back over a request it has just accepted and flip the cut it writes."""
    env = bench.env
    injection = await trigger.fire("request", index)
    slot = upsets.fifo_slot("u_req_cut_fifo", 0)
    if slot is None:
        text = f"cut after broadcast {injection.broadcast} not found in the request cut FIFO"
        env.log.error("%s", text)
        upsets.problems.append(text)
        return injection
    upsets.flip(f"u_req_cut_fifo.u_ram.mem_r[{slot}]", bits, bad)
    return injection


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_link_cut_fifo(dut):
    """Upsets in a hub cut waiting in the request cut FIFO for a port clock of 10 MHz."""
    bench = await link_bench(dut, SEED + 4, rate=0.3)
    env = bench.env
    env.soc.cop_half_period_ps = 50_000
    upsets = LinkUpsets(bench, "request cut FIFO")
    trigger = Trigger(bench)
    await env.run(200)
    for index, bits in enumerate(((10,), (1,), (17,))):
        await env.quiet()
        injection = await hub_cut(bench, upsets, trigger, bits, False, index)
        await env.expect(injection)
        if not injection.ok:
            upsets.problems.append(f"hub rollback: {injection.row()}")
        await drain_and_check(bench, upsets, injection.broadcast + 1)
    await env.quiet()
    await hub_cut(bench, upsets, trigger, (9, 12), True, 5)
    await upsets.expect_escalation(limit=600)
    upsets.finish()


async def port_answer(bench, upsets, trigger, bits, bad, index):
    """Roll the hub back over a request it has just accepted and flip the port's answer before the hub sees it."""
    env = bench.env
    injection = await trigger.fire("request", index)
    for _ in range(400):
        slot = upsets.fifo_slot("u_rsp_cut_fifo", 0)
        if slot is not None:
            upsets.flip(f"u_rsp_cut_fifo.u_ram.mem_r[{slot}]", bits, bad)
            return injection
        await env.run(1)
        await Timer(1, "ps")
    upsets.problems.append(f"no answer to the cut of broadcast {injection.broadcast} in the response cut FIFO")
    return injection


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_link_answer_fifo(dut):
    """Upsets in the port's answer to a hub cut, caught in the response cut FIFO before the hub applies it."""
    bench = await link_bench(dut, SEED + 8, rate=0.3)
    env = bench.env
    env.soc.cop_half_period_ps = 50_000
    upsets = LinkUpsets(bench, "response cut FIFO")
    trigger = Trigger(bench)
    await env.run(200)
    for index, bits in enumerate(((11,), (2,), (15,))):
        await env.quiet()
        injection = await port_answer(bench, upsets, trigger, bits, False, 20 + index)
        await env.expect(injection)
        if not injection.ok:
            upsets.problems.append(f"hub rollback: {injection.row()}")
        await drain_and_check(bench, upsets, injection.broadcast + 1)
    await env.quiet()
    await port_answer(bench, upsets, trigger, (10, 13), True, 25)
    await upsets.expect_escalation(limit=600)
    upsets.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_link_hub_log(dut):
    """Upsets in a response that a hub rollback sends back to the hub's replay log."""
    bench = await link_bench(dut, SEED + 5, rate=0.5)
    env = bench.env
    hub = bench.hub
    env.soc.cop_half_period_ps = 50_000
    upsets = LinkUpsets(bench, "hub replay log")
    trigger = Trigger(bench)
    await env.run(200)
    rounds = ((7,), (65,), (5, 50))
    for index, bits in enumerate(rounds):
        bad = len(bits) == 2
        await env.quiet()
        taken = len(hub.delivered[0])
        injection = await trigger.fire("response", 10 + index, in_broadcast=True)

        # Flip the voided response in the broadcast cycle, before the hub loads it to present again. The
        # log holds the responses in the order the hub took them.
        slot = taken % env.params["WINDOW"]
        env.log.info("hub replay log: head_r %d, tail_r %d, voided response %d of the link in slot %d",
                     read_int(handle_at(bench.dut, f"{LINK}.u_hub.u_end.head_r")),
                     read_int(handle_at(bench.dut, f"{LINK}.u_hub.u_end.tail_r")), taken, slot)
        before = upsets.flip(f"u_hub.u_end.u_log.mem_r[{slot}]", bits, bad)
        original = before & ((1 << 64) - 1)
        if original != trigger.handshake[1]:
            upsets.problems.append(f"slot {slot} of the hub replay log holds 0x{original:016x}, "
                                   f"not the voided response 0x{trigger.handshake[1]:016x}")
        if bad:
            flipped = env.cycle
            mask = sum(1 << bit for bit in bits)
            try:
                await upsets.expect_escalation(limit=600)
            finally:
                later = [(t, f"0x{data:016x}") for t, data in hub.delivered[0] if t >= flipped]
                env.log.info("responses delivered to the primary after the flip: %s", later[:4])
            if any(data in (original, original ^ mask) for t, data in hub.delivered[0] if t >= flipped):
                upsets.problems.append(f"{upsets.name}: the primary took the uncorrectable response again")

            # The first re-delivery is loaded at the end of k, so the flip is found in k + 1 and the safe
            # state begins in k + 3
            k = injection.broadcast
            if env.ref.safe_from != k + 3:
                upsets.problems.append(f"{upsets.name}: safe state from cycle {env.ref.safe_from}, expected "
                                       f"{k + 3} after the broadcast in {k}")
            break
        await env.expect(injection)
        await drain_and_check(bench, upsets, injection.broadcast + 1)
    upsets.finish()


class PortTrigger:
    """Rolls the coprocessor back on its own over the request it has just taken.

    The request is flipped in the port's replay log in the cycle of that
    rollback, before the port side loads it to present again.
    """

    def __init__(self, bench, upsets):
        self.bench = bench
        self.upsets = upsets
        self.armed = None
        self.taken = None
        self.flipped = None
        bench.port.watchers.append(self._watch)

    def arm(self, bits, bad):
        self.armed = (bits, bad)
        self.taken = None
        self.flipped = None

    def _watch(self, port, p, now, sample, drive):
        if port != 0 or self.armed is None:
            return
        if self.taken is None and drive["req_ready"] and sample["req_valid"] == 1 and sample["rst_n"] == 1:
            self.taken = (p, sample["req_data"])
            self.bench.port.cops[0].roll_back_at(p + 1, 1)
            cocotb.start_soon(self._flip(*self.armed))
            self.armed = None

    async def _flip(self, bits, bad):
        # The taken request was written at the tail in the cycle of its delivery
        await Timer(1, "ps")
        tail = read_int(handle_at(self.bench.dut, f"{LINK}.u_port.u_end.tail_r"))
        slot = (tail - 1) % 8
        before = self.upsets.flip(f"u_port.u_end.u_log.mem_r[{slot}]", bits, bad)
        self.flipped = (slot, before & ((1 << 64) - 1))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_link_port_log(dut):
    """Upsets in a request that a coprocessor rollback sends back to the port's replay log."""
    bench = await link_bench(dut, SEED + 7, rate=0.6)
    env = bench.env
    hub = bench.hub
    upsets = LinkUpsets(bench, "port replay log")
    trigger = PortTrigger(bench, upsets)
    bad_request = None
    for bits in ((12,), (67,), (2, 33)):
        bad = len(bits) == 2
        await env.quiet()
        since = env.cycle

        # Keep every response away from the primary, so that the coprocessor's rollback voids none it consumed
        hub.ready = 0.0
        await env.run(8)
        trigger.arm(bits, bad)
        await env.run_until(lambda: trigger.flipped is not None, 400, "a request taken and logged again")
        slot, before = trigger.flipped
        if before != trigger.taken[1]:
            upsets.problems.append(f"slot {slot} of the port replay log holds 0x{before:016x}, not the request "
                                   f"0x{trigger.taken[1]:016x} taken in port cycle {trigger.taken[0]}")
        await env.run(20)
        hub.ready = 1.0
        if bad:
            bad_request = before
            await upsets.expect_escalation(limit=400)
            break
        await drain_and_check(bench, upsets, since)
    upsets.finish(bad_request)
