# Decoding of presented held entries

import random

import cocotb
from cocotb.handle import Force, PackedObject, Release
from cocotb.triggers import RisingEdge, Timer

from pmltb.core import read_int
from pmltb.cover import cover
from pmltb.env import Injection, make_env
from pmltb.held import as_read, flip, handle_at, slot_of
from test_held_data import LinkUpsets, link_bench, stream_round
from test_links import Bench, trace_bit

SEED = 61
STATUS = 0x014
CAUSE_HELD = 6
ONE_SIDE_POINT = "Upset after a decoder or stuck correction term on one side, rolled back and delivered again"
SKEW_POINT = ("Skew-line upset of an R codeword and of a response codeword: single corrected, double reported by "
              "the comparator")
LINK_NEVER_POINT = "Uncorrectable link payload never presented (two flips, three flips that name no position)"

# Nets of the replay presentations below u_top, with the side each one feeds and the first bit of the field
R_FORCES = (
    ("r", "pri", "replay_rdata", 0, "after the primary's decoder"),
    ("r", "pri", "u_replay.u_r.u_dec.correction", 0, "correction term of the primary's decoder"),
    ("r", "chk", "u_chk_present.u_r_dec.correction", 0, "correction term of the checker's decoder"),
)
B_IRQ_FORCES = (
    ("b", "pri", "replay_bid", 0, "after the primary's decoder"),
    ("b", "chk", "u_chk_present.u_b_dec.correction", 2, "correction term of the checker's decoder"),
    ("irq", "pri", "u_replay.u_irq.u_dec.correction", 0, "correction term of the primary's decoder"),
    ("irq", "pri", "replay_irq_id", 0, "after the primary's decoder"),
)

# Nets of the response presentation of port 0, and whether the delivery must come from the hub's replay log
OFFER = "g_link[0].u_xdom.u_hub.u_end.u_check.g_offer"
COP_FORCES = (
    ("pri", "link_rsp_data[0]", "after the primary's decoder", False),
    ("pri", f"{OFFER}[0].u_dec.correction", "correction term of the primary's stream decoder", False),
    ("pri", f"{OFFER}[1].u_dec.correction", "correction term of the primary's replay-log decoder", True),
    ("chk", "u_chk_present.g_cop[0].u_dec.correction", "correction term of the checker's decoder", False),
)

# The force lands this long after the edge that starts the cycle, well before the channels sample
SETTLE_PS = 200


def r_taken(env):
    """Whether the primary takes an R beat in the cycle that has just begun."""
    dut = env.dut
    if read_int(dut.o_pri_stall) != 0 or read_int(dut.o_pri_rollback_valid) != 0:
        return False
    fields = env.pri.fields
    return read_int(dut.o_pri_axi_rvalid) == 1 and fields["r_left"] > 0 and not fields["r_hold"]


def b_taken(env):
    dut = env.dut
    if read_int(dut.o_pri_stall) != 0 or read_int(dut.o_pri_rollback_valid) != 0:
        return False
    return read_int(dut.o_pri_axi_bvalid) == 1 and env.pri.fields["b_pending"] > 0


def irq_taken(env):
    # The channel core acknowledges every interrupt it is shown
    dut = env.dut
    if read_int(dut.o_pri_stall) != 0 or read_int(dut.o_pri_rollback_valid) != 0:
        return False
    return read_int(dut.o_pri_irq_valid) == 1


# Delivery test, presentation port and field width of each replay log
REPLAY = {"r": (r_taken, "axi_rdata", None), "b": (b_taken, "axi_bid", 4), "irq": (irq_taken, "irq_id", 8)}


def net_at(dut, path, mask):
    """Handle and mask to force for path, which may name one element of a packed array."""
    whole, _, index = path.rpartition("[")
    if whole and "." not in index:
        parent = handle_at(dut, whole)
        if isinstance(parent, PackedObject):
            # The simulator ignores a force on one element of a packed array, so force the whole vector
            width = len(handle_at(dut, path))
            return parent, mask << (width * int(index.rstrip("]")))
    return handle_at(dut, path), mask


async def force_for_one_cycle(dut, path, mask):
    """Force path to its value XOR mask until just after the next rising edge; return the value before."""
    handle, mask = net_at(dut, path, mask)
    value = read_int(handle)
    if value is None:
        raise AssertionError(f"{path} holds X or Z bits")
    handle.value = Force(value ^ mask)
    await RisingEdge(dut.i_clk)
    await Timer(SETTLE_PS // 2, "ps")
    handle.value = Release()
    return value


async def next_delivery(env, taken, limit=400):
    """Wait for the next cycle in which taken() sees a delivery coming; return that cycle, just after its start."""
    for _ in range(limit):
        await RisingEdge(env.dut.i_clk)
        await Timer(SETTLE_PS, "ps")
        if taken(env):
            return env.cycle + 1
    raise AssertionError(f"no delivery to the primary within {limit} cycles")


async def force_at_delivery(env, taken, side, path, mask, port=None, noted=None, limit=400, port_mask=None):
    """Wait for a delivery that taken() sees coming and force path in that cycle, or two later for the checker.

    Returns the primary's delivery cycle and the value of the net before the force.
    """
    dut = env.dut
    cycle = await next_delivery(env, taken, limit)
    if side == "chk":
        for _ in range(2):
            await RisingEdge(dut.i_clk)
        await Timer(SETTLE_PS, "ps")
    if port is not None:
        env.ref.boundary.force(side, cycle + (2 if side == "chk" else 0), f"o_{side}_{port}",
                               mask if port_mask is None else port_mask)
    if noted is not None:
        noted(cycle)
    value = await force_for_one_cycle(dut, path, mask)
    return cycle, value


async def replay_one_side(env, forces):
    """Force each net in turn on a delivery of its log and check the rollback and the delivery again."""
    boundary = env.ref.boundary
    problems = []
    for kind, side, path, offset, what in forces:
        taken_now, port, width = REPLAY[kind]
        what = f"{kind} {what}"
        await env.quiet()
        await env.run(env.rng.randint(4, 20))
        bit = env.rng.randrange(width or env.params["AXI_DATA_W"])
        start = len(boundary.deliveries[kind])
        cycle, _ = await force_at_delivery(env, taken_now, side, path, 1 << (offset + bit), port=port,
                                           port_mask=1 << bit)
        injection = Injection(side, "force", kind, bit, cycle, cycle + 4, 4)
        env.log.info("%s: %s bit %d forced in the primary's delivery of cycle %d, broadcast expected in %d", what,
                     port, bit, cycle, injection.broadcast)
        await env.expect(injection)
        await env.run(3 * env.params["WINDOW"])

        # The entry taken in the forced cycle must be delivered again after the rollback
        deliveries = boundary.deliveries[kind][start:]
        taken = [index for seen, index, _ in deliveries if seen == cycle]
        again = [seen for seen, index, _ in deliveries if taken and index == taken[0] and seen > injection.broadcast]
        env.log.info("  %s; log entry %s delivered again in %s", injection.row(), taken, again[:1])
        if not injection.ok:
            problems.append(f"{what}: {injection.row()}")
        if not taken or not again:
            problems.append(f"{what}: log entry of cycle {cycle} not delivered again after the rollback")
        if env.ref.safe_from is not None:
            problems.append(f"{what}: escalation from cycle {env.ref.safe_from}")

    await env.finish(check=False)
    failures = [str(f) for f in env.ref.all_failures()]
    for text in problems + failures[:10]:
        env.log.error("%s", text)
    return problems + failures


# Verilator does not apply a force from the testbench, so the coverage run skips this test
@cocotb.test(timeout_time=600, timeout_unit="us", skip=cocotb.SIM_NAME.lower().startswith("verilator"))
async def test_r_one_side(dut):
    """An R beat changed after the primary's decoder or by a stuck correction term on either side."""
    env = await make_env(dut, SEED, program_ops=500, budget=8000, profile="traffic")
    env.soc.set_backpressure(0.1)
    problems = await replay_one_side(env, R_FORCES)
    cover(env.log, f"{ONE_SIDE_POINT} (R)", not problems)
    assert not problems, f"{len(problems)} problem(s), first: {problems[0]}"


# Verilator does not apply a force from the testbench, so the coverage run skips this test
@cocotb.test(timeout_time=600, timeout_unit="us", skip=cocotb.SIM_NAME.lower().startswith("verilator"))
async def test_b_irq_one_side(dut):
    """B responses and interrupts changed after the primary's decoder or by a stuck correction term."""
    env = await make_env(dut, SEED + 8, program_ops=500, budget=8000, profile="traffic")
    env.soc.irq_rate = 0.05
    problems = await replay_one_side(env, B_IRQ_FORCES)
    cover(env.log, f"{ONE_SIDE_POINT} (B and interrupt)", not problems)
    assert not problems, f"{len(problems)} problem(s), first: {problems[0]}"


class FoldBench(Bench):
    """The link bench with a core that folds each response it takes into its state.

    A response that the checker takes differently from the primary two cycles
    earlier flips a trace bit of the checker's next state, as a core that used
    the data would, so the comparator sees the difference.
    """

    def __init__(self, env, seed, cop=None, hub=None):
        super().__init__(env, seed, cop, hub)
        self.taken = {}
        self.forced = set()
        self.folds = []
        self.hub.watchers.append(self._fold)

    def _watch_checker(self, t, stall, rb_valid, rb_distance, samples, drive):
        # A forced presentation differs on one side by design, and the fold below checks it
        if t in self.forced:
            return
        super()._watch_checker(t, stall, rb_valid, rb_distance, samples, drive)

    def _fold(self, t, stall, rb_valid, rb_distance, samples, drive):
        dut = self.dut
        if t is None:
            self.taken = {}
            return
        if stall != 1 and rb_valid != 1:
            for port in range(self.ports):
                if drive[port]["rsp_ready"] and samples[port]["rsp_valid"] == 1:
                    self.taken[(t, port)] = samples[port]["rsp_data"]
        self.taken.pop((t - 8, 0), None)
        if read_int(dut.o_chk_stall) != 0 or read_int(dut.o_chk_rollback_valid) != 0:
            return
        valid = read_int(dut.o_chk_cop_rsp_valid) or 0
        ready = read_int(dut.i_chk_cop_rsp_ready) or 0
        data = read_int(dut.o_chk_cop_rsp_data) or 0
        for port in range(self.ports):
            primary = self.taken.get((t - 2, port))
            if primary is None or not (valid >> port) & 1 or not (ready >> port) & 1:
                continue
            seen = (data >> (64 * port)) & ((1 << 64) - 1)
            if seen != primary:
                injection = self.env.inject("chk", "state", bit=trace_bit(self.env, 40 + len(self.folds)))
                self.folds.append((t, port, primary, seen, injection))
                self.log.info("cycle %d: the checker took 0x%016x on port %d, the primary 0x%016x in cycle %d; "
                              "checker state flipped in cycle %d", t, seen, port, primary, t - 2, injection.cycle)


def cop_taken(bench):
    def taken(env):
        dut = env.dut
        if read_int(dut.o_pri_stall) != 0 or read_int(dut.o_pri_rollback_valid) != 0:
            return False
        return bench.hub.drive[0]["rsp_ready"] == 1 and (read_int(dut.o_pri_cop_rsp_valid) or 0) & 1 == 1
    return taken


async def fold_bench(dut, seed, **hub):
    options = {"total": None, "rate": 0.6, "ready": 0.8}
    options.update(hub)
    bench = await FoldBench.create(dut, seed, budget=8000, cop={"latency": 2, "depth": 4}, hub=options)
    await bench.env.run_until(lambda: len(bench.hub.delivered[0]) >= 4, 600, "traffic on port 0")
    return bench


async def cop_one_side(dut, forces, seed):
    bench = await fold_bench(dut, seed)
    env = bench.env
    hub = bench.hub
    problems = []
    for side, path, what, redelivery in forces:
        await env.quiet()
        await env.run(env.rng.randint(4, 20))

        # Roll the hub back over a response it delivers, so that the next delivery comes from its replay log
        voided = None
        if redelivery:
            delivered = await next_delivery(env, cop_taken(bench))
            await RisingEdge(dut.i_clk)
            await Timer(1, "ps")
            voided = hub.delivered[0][-1][1] if hub.delivered[0] and hub.delivered[0][-1][0] == delivered else None
            rollback = env.inject("pri", "state", bit=trace_bit(env, 60))
            env.log.info("response %s delivered in cycle %d, state flip for a broadcast in %d",
                         "none" if voided is None else f"0x{voided:016x}", delivered, rollback.broadcast)
            await env.wait_cycle(rollback.broadcast - 1)
        bit = env.rng.randrange(64)
        cycle, _ = await force_at_delivery(env, cop_taken(bench), side, path, 1 << bit, port="cop_rsp_data",
                                           noted=lambda primary: bench.forced.add(primary + 2))
        taken = [data for t, data in hub.delivered[0] if t == cycle]
        injection = Injection(side, "force", "cop", bit, cycle, cycle + 4, 4)
        env.log.info("response bit %d forced %s, the primary's delivery in cycle %d; broadcast expected in %d",
                     bit, what, cycle, injection.broadcast)
        await env.expect(injection)
        await env.run(3 * env.params["WINDOW"])

        # The response taken in the forced cycle must be delivered again, as the coprocessor sent it
        original = taken[0] ^ (1 << bit if side == "pri" else 0) if taken else None
        again = [t for t, data in hub.delivered[0] if t > injection.broadcast and data == original]
        env.log.info("  %s; response %s delivered again in %s", injection.row(),
                     "none" if original is None else f"0x{original:016x}", again[:1])
        if not injection.ok:
            problems.append(f"{what}: {injection.row()}")
        if not bench.folds or bench.folds[-1][0] != cycle + 2:
            problems.append(f"{what}: the checker did not take a different response in cycle {cycle + 2}")
        if not taken:
            problems.append(f"{what}: no response taken by the primary in cycle {cycle}")
        elif redelivery and original != voided:
            problems.append(f"{what}: the delivery of cycle {cycle} is not the response voided by the rollback")
        elif not again:
            problems.append(f"{what}: response 0x{original:016x} not delivered again after the rollback")
        if env.ref.safe_from is not None:
            problems.append(f"{what}: escalation from cycle {env.ref.safe_from}")

    hub.total = [hub.state[p]["sent"] for p in range(bench.ports)]
    await bench.drain(limit=3000)
    for port in range(bench.ports):
        if not bench.check_port(port):
            problems.append(f"committed traffic of port {port} differs")
    for text in problems:
        env.log.error("%s", text)
    cover(env.log, f"{ONE_SIDE_POINT} (coprocessor response)", not problems)
    bench.errors += problems
    bench.finish(allowed_broadcasts=())


# Verilator does not apply a force from the testbench, so the coverage run skips this test
@cocotb.test(timeout_time=600, timeout_unit="us", skip=cocotb.SIM_NAME.lower().startswith("verilator"))
async def test_cop_one_side(dut):
    """A coprocessor response changed after the primary's decoder or by a stuck correction term on either side."""
    await cop_one_side(dut, COP_FORCES, SEED + 1)


def hamming_positions(count):
    """Hamming positions of the data bits of the held-field code, powers of two skipped from position 3."""
    positions = []
    position = 3
    while len(positions) < count:
        if position & (position - 1):
            positions.append(position)
        position += 1
    return positions


def unnamed_triple(rng, width=64):
    """Three data bits whose positions XOR to a syndrome that names no position of the code."""
    positions = hamming_positions(width)
    while True:
        bits = sorted(rng.sample(range(width), 3))
        syndrome = positions[bits[0]] ^ positions[bits[1]] ^ positions[bits[2]]
        if syndrome > positions[-1]:
            return tuple(bits)


class Presentations:
    """Every payload presented on port 0 to the primary, the checker and the coprocessor."""

    def __init__(self, bench):
        self.bench = bench
        self.rows = []
        bench.hub.watchers.append(self._hub)
        bench.port.watchers.append(self._port)

    def _hub(self, t, stall, rb_valid, rb_distance, samples, drive):
        dut = self.bench.dut
        if t is None:
            return
        if samples[0]["rsp_valid"] == 1:
            self.rows.append(("primary", t, samples[0]["rsp_data"]))
        if (read_int(dut.o_chk_cop_rsp_valid) or 0) & 1:
            self.rows.append(("checker", t, (read_int(dut.o_chk_cop_rsp_data) or 0) & ((1 << 64) - 1)))

    def _port(self, port, p, now, sample, drive):
        if port == 0 and sample["req_valid"] == 1:
            self.rows.append(("coprocessor", p, sample["req_data"]))

    def of(self, values, since=0):
        return [(side, cycle, f"0x{data:016x}") for side, cycle, data in self.rows[since:] if data in values]


async def cop_uncorrectable(dut, seed, stream, bits):
    """Flip a held payload of port 0 beyond correction and check that it is never presented."""
    bench = await link_bench(dut, seed)
    env = bench.env
    fifo = "u_req_fifo" if stream == "request" else "u_rsp_fifo"
    upsets = LinkUpsets(bench, f"{stream} stream FIFO, payload bits {list(bits)}")
    seen = Presentations(bench)
    cop = bench.port.cops[0]
    hub = bench.hub

    def hold():
        if stream == "request":
            cop.busy = 1.0
        else:
            hub.ready = 0.0

    def release():
        cop.busy = 0.0
        hub.ready = 1.0

    since = len(seen.rows)
    original = await stream_round(bench, upsets, fifo, hold, release, bits, True)
    mask = sum(1 << bit for bit in bits)
    await upsets.expect_escalation()
    await env.run(20)
    shown = seen.of({original, original ^ mask}, since)
    env.log.info("payload 0x%016x, as read 0x%016x; presentations of either after the flip: %s", original,
                 original ^ mask, shown or "none")
    if shown:
        upsets.problems.append(f"{upsets.name}: presented {shown[:4]}")
    upsets.finish(original ^ mask)
    cover(env.log, f"{LINK_NEVER_POINT} ({stream}, {len(bits)} flips)", True)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_cop_response_double(dut):
    """Two flipped payload bits of a held response: never presented to either channel, held-data escalation."""
    await cop_uncorrectable(dut, SEED + 2, "response", (9, 44))


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_cop_response_three_flips(dut):
    """Three flipped payload bits of a held response that name no position: never presented, escalation."""
    await cop_uncorrectable(dut, SEED + 3, "response", unnamed_triple(random.Random(SEED + 3)))


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_cop_request_three_flips(dut):
    """Three flipped payload bits of a held request that name no position: never presented to the coprocessor."""
    await cop_uncorrectable(dut, SEED + 4, "request", unnamed_triple(random.Random(SEED + 4)))


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_r_uncorrectable(dut):
    """Two flips in an R beat waiting behind the presented one, for a core that folds every beat it takes."""
    env = await make_env(dut, SEED + 5, program_ops=400, budget=4000, profile="traffic")
    boundary = env.ref.boundary
    log = boundary.logs["r"]
    build = env.build

    # Wait, just after an edge, for a beat logged behind the one the log presents
    for _ in range(2000):
        await RisingEdge(dut.i_clk)
        await Timer(SETTLE_PS, "ps")
        if len(log.entries) > log.pointer + 1 and env.ref.safe_from is None:
            break
    else:
        raise AssertionError("no R beat waited behind the presented one")
    bits = (3, 17)
    entry = log.entries[log.pointer + 1]
    slot, path = slot_of(dut, "r", build, 1)
    flip(dut, path, bits)
    entry.tainted = as_read("r", build, entry.payload, bits)
    env.log.info("cycle %d: R log entry %d (slot %d) flipped in rdata bits %s behind entry %d", env.cycle + 1,
                 log.pointer + 1, slot, list(bits), log.pointer)

    await env.run_until(lambda: env.ref.safe_from is not None, 200, "the held-data escalation")
    await env.run(20)
    value, error = await env.apb_read(STATUS)
    finding = boundary.held_findings[0][0] if boundary.held_findings else None
    env.log.info("found in cycle %s, safe state from cycle %d, STATUS 0x%08x", finding, env.ref.safe_from, value)
    problems = []
    if finding is None or env.ref.safe_from != finding + 2:
        problems.append(f"safe state from cycle {env.ref.safe_from}, expected two cycles after the finding "
                        f"in {finding}")
    if error or value & 1 != 1 or (value >> 8) & 7 != CAUSE_HELD:
        problems.append(f"STATUS 0x{value:08x}, expected the safe state with cause {CAUSE_HELD}")
    if entry.deliveries:
        problems.append(f"uncorrectable R beat delivered in cycle {entry.deliveries[0]}")
    failures = [str(f) for f in env.ref.all_failures()]
    for text in problems + failures[:10]:
        env.log.error("%s", text)
    cover(env.log, "Uncorrectable R beat never presented to a core that uses it", not problems and not failures)
    assert not problems and not failures, f"{len(problems + failures)} problem(s), first: {(problems + failures)[0]}"


# First bit of the R codeword and of the port 0 response codeword in the skew line
SKEW = "u_lockstep.skew_d2_r"
SKEW_R = {"large": 238, "small": 164}
SKEW_COP = {"large": 0, "small": 0}


async def flip_skew_at_delivery(env, taken, first, bits, limit=400):
    """Flip codeword bits in the last skew register in the cycle the checker takes the primary's delivery."""
    dut = env.dut
    cycle = await next_delivery(env, taken, limit)
    for _ in range(2):
        await RisingEdge(dut.i_clk)
    await Timer(SETTLE_PS, "ps")
    flip(dut, SKEW, [first + bit for bit in bits])
    return cycle


async def skew_round(env, taken, first, bits, port, data_bits, what, noted=None):
    """Flip one codeword in the skew line on its way to the checker and check the outcome."""
    problems = []
    bad = len(bits) == 2
    mask = sum(1 << bit for bit in bits if bit < data_bits)
    await env.quiet()
    await env.run(env.rng.randint(4, 20))
    since = len(env.broadcasts)
    cycle = await flip_skew_at_delivery(env, taken, first, bits)
    if noted is not None:
        noted(cycle)

    # The checker gets an uncorrectable codeword as read and a single flip corrected
    if bad:
        env.ref.boundary.force("chk", cycle + 2, f"o_chk_{port}", mask)
    env.log.info("%s: bits %s of the codeword flipped in the skew line in cycle %d, the primary's delivery in %d; %s",
                 what, list(bits), cycle + 2, cycle,
                 f"broadcast expected in {cycle + 4}" if bad else "no broadcast expected")
    await env.run(4 + 3 * env.params["WINDOW"])
    seen = env.broadcasts[since:]
    expected = [(cycle + 4, 4)] if bad else []
    env.log.info("  broadcasts %s, expected %s", seen, expected)
    if seen != expected:
        problems.append(f"{what}, bits {list(bits)}: broadcasts {seen}, expected {expected}")
    if env.ref.safe_from is not None:
        problems.append(f"{what}, bits {list(bits)}: escalation from cycle {env.ref.safe_from}")
    return problems


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_r_skew_line(dut):
    """One and two flipped bits of an R codeword in the skew line, corrected or reported by the comparator."""
    env = await make_env(dut, SEED + 6, program_ops=500, budget=8000, profile="traffic")
    width = env.params["AXI_DATA_W"]
    first = SKEW_R[env.build]
    problems = []
    # A data bit, an rresp bit, a check bit of lane 0, then two data bits of lane 0
    for bits in ((5,), (width + 2,), (width + 8,), (3, 17)):
        problems += await skew_round(env, r_taken, first, bits, "axi_rdata", width, "R codeword")
    await env.finish(check=False)
    failures = [str(f) for f in env.ref.all_failures()]
    for text in problems + failures[:10]:
        env.log.error("%s", text)
    cover(env.log, f"{SKEW_POINT} (R)",
          not problems and not failures)
    assert not problems and not failures, f"{len(problems + failures)} problem(s), first: {(problems + failures)[0]}"


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_cop_skew_line(dut):
    """One and two flipped bits of a response codeword in the skew line, corrected or reported."""
    bench = await fold_bench(dut, SEED + 7)
    env = bench.env
    hub = bench.hub
    problems = []
    # A payload bit, a check bit, then two payload bits
    for bits in ((20,), (66,), (7, 40)):
        problems += await skew_round(env, cop_taken(bench), SKEW_COP[env.build], bits, "cop_rsp_data", 64,
                                     "response codeword", noted=lambda primary: bench.forced.add(primary + 2))
    hub.total = [hub.state[p]["sent"] for p in range(bench.ports)]
    await bench.drain(limit=3000)
    for port in range(bench.ports):
        if not bench.check_port(port):
            problems.append(f"committed traffic of port {port} differs")
    for text in problems:
        env.log.error("%s", text)
    cover(env.log, f"{SKEW_POINT} (response)",
          not problems)
    bench.errors += problems
    bench.finish()
