# TCM checker tests

import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import RisingEdge, Timer

from pmltb.core import read_int
from pmltb.cover import cover
from pmltb.env import make_env
from pmltb.held import flip, handle_at
from pmltb.refmodel_boundary import held_delivery, secded_encode
from pmltb.soc import TCM_BASE, BoundaryBench

SEED = 31
STATUS = 0x014
COUNT_TCM_SINGLE = 0x048
COUNT_HELD_SINGLE = 0x098
CAUSE_HELD = 6
SETTLE_PS = 200
CODE_MASK = (1 << 72) - 1
HELD_POINT = "Held TCM word upset in an entry's codeword or poison copies, or in a history word, corrected or poisoned"


def build_of(dut):
    return "small" if "small" in dut._name else "large"


def tcm_write(program, word_address, value, step, width):
    """Write one TCM word through the egress with an 8-byte AXI write."""
    address = TCM_BASE + 8 * word_address
    lane = (address % (width // 8)) // 8
    program.write(address, [(value << (64 * lane), 0xFF << (8 * lane))], at=step, size=3, data_width=width)


async def apb_read(bench, address):
    """APB read beside the scripted bench's cycle loop."""
    task = cocotb.start_soon(bench.soc.apb_read(address))
    while not task.done():
        await bench.tick()
    return task.result()


def record_tcm(bench):
    seen = {}

    def hook(cycle):
        s = bench.soc.sample
        seen[cycle] = {"pri": (s["o_pri_tcm_data"], s["o_pri_tcm_poison"]),
                       "chk": (s["o_chk_tcm_data"], s["o_chk_tcm_poison"]),
                       "req": (s["i_pri_tcm_req"], s["i_pri_tcm_addr"])}

    bench.hooks.append(hook)
    return seen


async def flip_case(dut, bits):
    build = build_of(dut)
    bench = BoundaryBench(dut, build, SEED + len(bits), limit=2000)
    n = bench.params["WINDOW"]
    width = bench.params["AXI_DATA_W"]
    program = bench.core.program
    a, b, c, d, e = 0x0A0, 0x0B0, 0x0C0, 0x0D0, 0x0E0
    q = 30
    k = q + 3

    # Reads around the flipped one, with another address in the broadcast cycle
    for step, address in ((q - 1, e), (q, a), (q + 1, c), (q + 2, d), (q + 3, b), (q + 4, c)):
        program.tcm_read(step, address)
    new_value = 0x0123_4567_89AB_CDEF
    tcm_write(program, a, new_value, q + 20, width)
    program.tcm_read(q + 20 + 3 * n + 20, a)
    original = bench.soc.tcm.word(a)
    bench.soc.inject_flip(a, bits)
    seen = record_tcm(bench)

    await bench.start()
    bench.log.info("%s: read of 0x%x in cycle %d with bits %s flipped, 0x%x read in the broadcast cycle",
                   build, a, q, list(bits), b)
    await bench.run(q + 20 + 3 * n + 40)
    model = bench.model
    bench.log.info("broadcasts (cycle, C): %s", model.broadcast_list)
    bench.log.info("TCM reports (cycle, named, kind, address): %s", model.tcm_reports)

    # Corrected word or poison to both channels
    status = "single" if len(bits) == 1 else "double"
    if status == "single":
        wanted = (original, 0)
    else:
        wanted = [(secded_encode(original) ^ sum(1 << bit for bit in bits)) & ((1 << 64) - 1), 1]
    replay = seen[k + 2]
    bench.log.info("replayed read of 0x%x: primary %s in cycle %d, checker %s in cycle %d", a,
                   (hex(replay["pri"][0]), replay["pri"][1]), k + 2, (hex(seen[k + 4]["chk"][0]),
                                                                     seen[k + 4]["chk"][1]), k + 4)

    # Later read after the entry expired and the word was rewritten
    later = [cycle for cycle, item in seen.items() if item["req"] == (1, a) and cycle > k + 2]
    last = seen[later[-1] + 1]["pri"] if later else None
    bench.log.info("read of 0x%x after the write: %s", a, (hex(last[0]), last[1]) if last else None)
    logged = model.tcm_reports and model.tcm_reports[0][1:] == (q, status, a)
    cover(bench.log, "Single and double TCM errors, each with C = 3",
          bool(logged) and model.broadcast_list == [(k, 3)])

    model.finish()
    model.check_clean()
    assert model.broadcast_list == [(k, 3)], f"broadcasts {model.broadcast_list}, expected [({k}, 3)]"
    assert model.tcm_reports and model.tcm_reports[0][1:] == (q, status, a)
    assert replay["req"] == (1, c)
    if status == "single":
        assert replay["pri"] == wanted, f"primary got {replay['pri']}, expected the corrected word"
    else:
        assert replay["pri"][1] == 1, "primary did not get the poison flag"
    assert seen[k + 4]["chk"] == replay["pri"], "checker did not get the primary's word two cycles later"
    assert last == (new_value, 0), f"read after the rewrite got {last}, expected the new word"


@cocotb.test()
async def tcm_single_flip(dut):
    """Single flip with another address requested in the broadcast cycle: corrected word to both channels."""
    await flip_case(dut, (17,))


@cocotb.test()
async def tcm_double_flip(dut):
    """Double flip: the replayed read is poisoned in both channels."""
    await flip_case(dut, (3, 40))


@cocotb.test()
async def tcm_check_bit_flip(dut):
    """Single flip of a check bit in a live read: the data was right, so no report and no rollback, COUNT[2] steps."""
    build = build_of(dut)
    bench = BoundaryBench(dut, build, SEED + 7, limit=2000)
    program = bench.core.program
    a = 0x0A4
    q = 30
    program.tcm_read(q - 2, 0x0B4)
    program.tcm_read(q, a)
    program.tcm_read(q + 2, a)
    original = bench.soc.tcm.word(a)
    bench.soc.inject_flip(a, (66,))
    seen = record_tcm(bench)

    await bench.start()
    bench.log.info("%s: read of 0x%x in cycle %d with check bit 66 flipped", build, a, q)
    await bench.run(q + 20)
    count, error = await apb_read(bench, COUNT_TCM_SINGLE)
    model = bench.model
    bench.log.info("broadcasts %s, TCM reports %s, check-bit singles %s, COUNT[2] %d", model.broadcast_list,
                   model.tcm_reports, model.tcm_check_singles, count)
    low, high = model.check_single_count()
    cover(bench.log, "Check-bit single in a live TCM read counted with no report",
          not model.broadcast_list and count == 1 and (low, high) == (1, 1))
    model.finish()
    model.check_clean()
    assert error == 0, "COUNT[2] read answered with PSLVERR"
    assert model.broadcast_list == [], f"broadcasts {model.broadcast_list}, expected none"
    assert model.tcm_reports == [], f"TCM reports {model.tcm_reports}, expected none"
    assert (low, high) == (1, 1), f"model check-bit singles {model.tcm_check_singles}, expected one"
    assert count == 1, f"COUNT[2] {count}, expected 1"
    assert seen[q + 1]["pri"] == (original, 0), f"primary got {seen[q + 1]['pri']}, expected the word as read"
    assert seen[q + 3]["pri"] == (original, 0), "second read did not get the word"


@cocotb.test()
async def tcm_rollback_between_request_and_data(dut):
    """A rollback that discards the data cycle of a read: the replayed cycle sees the original word."""
    build = build_of(dut)
    bench = BoundaryBench(dut, build, SEED + 5, limit=2000)
    program = bench.core.program
    a, b = 0x111, 0x222
    q = 30
    k = q + 5
    program.tcm_read(q, a)
    program.tcm_read(q + 5, b)
    original = bench.soc.tcm.word(a)
    bench.core.state_fault(q + 2)
    seen = record_tcm(bench)

    # Change the word behind the block's back once it has been read
    def rewrite(cycle):
        if cycle == q + 2:
            bench.soc.tcm.set_word(a, ~original)

    bench.hooks.append(rewrite)
    await bench.start()
    bench.log.info("%s: read of 0x%x in cycle %d, rollback to cycle %d expected in cycle %d", build, a, q, q + 1, k)
    await bench.run(k + 30)
    model = bench.model
    bench.log.info("broadcasts (cycle, C): %s", model.broadcast_list)
    bench.log.info("data in cycle %d: 0x%x, in cycle %d after the broadcast: 0x%x (original word 0x%x)",
                   q + 1, seen[q + 1]["pri"][0], k + 1, seen[k + 1]["pri"][0], original)
    cover(bench.log, "Word of cycle k - C presented in k + 1",
          model.broadcast_list == [(k, 4)] and seen[k + 1]["pri"] == (original, 0))
    model.finish()
    model.check_clean()
    assert model.broadcast_list == [(k, 4)], f"broadcasts {model.broadcast_list}, expected [({k}, 4)]"
    assert seen[k]["req"] == (1, b), "no other read in the broadcast cycle"
    assert seen[k + 1]["pri"] == (original, 0), "replayed cycle did not see the original word"
    assert seen[k + 3]["chk"] == seen[k + 1]["pri"]


@cocotb.test()
async def tcm_entry_expiry(dut):
    """An entry never read again expires N cycles after its rollback."""
    build = build_of(dut)
    bench = BoundaryBench(dut, build, SEED + 6, limit=2000)
    n = bench.params["WINDOW"]
    width = bench.params["AXI_DATA_W"]
    program = bench.core.program
    a, other = 0x0321, 0x0654
    q = 30
    k = q + 3
    program.tcm_read(q, a)
    bench.soc.inject_flip(a, (9,))
    seen = record_tcm(bench)
    backdoor = 0x0BAD_C0DE_F00D_0001
    rewritten = 0x5EED_5EED_5EED_0002

    # Steer the replay to another word, then read a rewritten A just past the expiry
    def steer(cycle):
        if cycle == k - 1:
            program.tcm[q] = other
            bench.soc.tcm.set_word(a, backdoor)
            program.tcm[q + n] = a
            tcm_write(program, a, rewritten, q + n + 4, width)
            program.tcm[q + n + 4 + 3 * n + 16] = a

    bench.hooks.append(steer)
    await bench.start()
    bench.log.info("%s: flipped read of 0x%x in cycle %d, broadcast expected in %d", build, a, q, k)
    await bench.run(k + 6 * n + 40)
    model = bench.model
    reads = [(cycle, item["pri"]) for cycle, item in sorted(seen.items())
             if cycle > k and seen.get(cycle - 1, {}).get("req") == (1, a)]
    bench.log.info("broadcasts (cycle, C): %s", model.broadcast_list)
    bench.log.info("reads of 0x%x after the broadcast (data cycle, word): %s", a,
                   [(cycle, hex(word[0]), word[1]) for cycle, word in reads])
    expired = bool(reads) and reads[0][0] == k + n + 2 and reads[0][1] == (backdoor, 0)
    cover(bench.log, "Correction entry expired without a replayed read", expired and model.broadcast_list == [(k, 3)])
    model.finish()
    model.check_clean()
    assert model.broadcast_list == [(k, 3)], f"broadcasts {model.broadcast_list}, expected [({k}, 3)]"
    assert reads and reads[0][0] == k + n + 2, f"first read of A after the rollback in {reads[:1]}"
    assert reads[0][1] == (backdoor, 0), "read past the expiry did not see the new word"
    assert reads[-1][1] == (rewritten, 0), "read after the egress write did not see the written word"


# Held words in the TCM checker's entries and history
def entry_slot(env, entry):
    """Index of the correction entry whose stored codeword is the model entry's."""
    for index in range(2):
        if read_int(handle_at(env.dut, f"u_tcm.entry_code_r[{index}]")) == entry.code:
            return index
    raise AssertionError(f"no correction entry holds the codeword 0x{entry.code:018x} of the report")


async def count(env, address):
    value, error = await env.apb_read(address)
    assert error == 0, f"read of 0x{address:03x} answered with PSLVERR"
    return value


async def entry_round(env, bits, code_bits=(), copy_bits=()):
    """Roll back on a flipped TCM read and flip its entry before the replayed read hits it."""
    boundary = env.ref.boundary
    await env.quiet()
    before = await count(env, COUNT_HELD_SINGLE)
    start = env.cycle
    done = {}

    def upset(k, distance):
        if done or k <= start:
            return
        entry = boundary.tcm_entries[-1] if boundary.tcm_entries else None
        if entry is None or entry.allocated != k - 1:
            done["problem"] = f"no entry allocated by a report in cycle {k - 1}"
            return
        index = entry_slot(env, entry)
        code_mask = sum(1 << bit for bit in code_bits)
        copies_mask = sum(1 << bit for bit in copy_bits)
        if code_mask:
            flip(env.dut, f"u_tcm.entry_code_r[{index}]", code_bits)
        if copies_mask:
            flip(env.dut, f"u_tcm.entry_poison_r[{index}]", copy_bits)
        boundary.upset_tcm_entry(entry, code_mask, copies_mask)
        done.update(k=k, entry=entry, index=index, delivery=held_delivery(entry.code, entry.copies))

    env.on_rollback(upset)
    env.soc.inject_flip(bits=bits)
    await env.run_until(lambda: done, 400, "the TCM rollback")
    if "problem" in done:
        return [done["problem"]]
    k = done["k"]
    env.log.info("read flipped in bits %s, broadcast in %d; entry %d flipped in codeword bits %s and poison copies %s,"
                 " delivered as (0x%x, %d) with a %s decode", list(bits), k, done["index"], list(code_bits),
                 list(copy_bits), done["delivery"][0][0], done["delivery"][0][1], done["delivery"][1])
    await env.run(3 * env.params["WINDOW"] + 8)

    # One rollback, no escalation, and COUNT[11] as the model counts the corrected singles
    problems = []
    seen = [b for b in env.broadcasts if b[0] > start]
    if seen != [(k, 3)]:
        problems.append(f"broadcasts {seen}, expected [({k}, 3)]")
    if env.ref.safe_from is not None:
        problems.append(f"escalation from cycle {env.ref.safe_from}")
    after = await count(env, COUNT_HELD_SINGLE)
    low, high = boundary.held_single_count(start)
    env.log.info("  broadcasts %s, COUNT[11] stepped by %d, model %d to %d", seen, after - before, low, high)
    if not low <= after - before <= high:
        problems.append(f"COUNT[11] stepped by {after - before}, expected {low} to {high}")
    return [f"entry round, read bits {list(bits)}, codeword bits {list(code_bits)}, copies {list(copy_bits)}: {text}"
            for text in problems]


async def history_round(env, bits, escalates=False):
    """Roll back to the data cycle of a TCM read and flip its history word before the replay delivers it."""
    boundary = env.ref.boundary
    n = env.params["WINDOW"]
    await env.quiet()
    before = await count(env, COUNT_HELD_SINGLE)
    start = env.cycle
    state = {}

    # Put an output fault into the data cycle of the next read, so C = 4 restores that cycle
    def watch(cycle, sample):
        if "injection" not in state and cycle > start + 2 and sample.get("i_pri_tcm_req") == 1 \
                and sample.get("o_pri_stall") == 0 and sample.get("o_pri_rollback_valid") == 0:
            state["injection"] = env.inject("pri", "output", "rf_write", bit=3)

    def upset(k, distance):
        injection = state.get("injection")
        if "k" in state or injection is None or k != injection.broadcast:
            return
        d = injection.cycle
        slot = (read_int(handle_at(env.dut, "u_tcm.wptr_r")) - (k - d - 1)) % n
        path = f"u_tcm.u_history.mem_r[{slot}]"
        stored = read_int(handle_at(env.dut, path))
        options = boundary._history_options(d) if d in boundary.tcm_held else []
        if stored is None or (stored & CODE_MASK, stored >> 72) not in options:
            state["problem"] = (f"history slot {slot} holds {stored if stored is None else hex(stored)}, "
                                f"expected one of {[(hex(c), p) for c, p in options]} for the word of cycle {d}")
        flip(env.dut, path, bits)
        boundary.upset_tcm_history(d, sum(1 << bit for bit in bits))
        state.update(k=k, d=d, slot=slot)

    env.at_cycle_end(watch)
    env.on_rollback(upset)
    await env.run_until(lambda: "k" in state, 400, "the rollback to a TCM data cycle")
    k, d = state["k"], state["d"]
    env.log.info("output fault in the data cycle %d, broadcast in %d; history slot %d flipped in bits %s", d, k,
                 state["slot"], list(bits))
    problems = [state["problem"]] if "problem" in state else []
    if escalates:
        await env.run_until(lambda: env.ref.safe_from is not None, 40, "the held-data escalation")
        await env.run(10)
        value = await count(env, STATUS)
        env.log.info("  safe state from cycle %s, expected %d; STATUS 0x%08x", env.ref.safe_from, k + 3, value)
        received = boundary.tcm_received.get(k + 1)
        if received is None or received[1] != 1:
            problems.append(f"word of cycle {k + 1} {received}, expected poison")
        if env.ref.safe_from != k + 3:
            problems.append(f"safe state from cycle {env.ref.safe_from}, expected {k + 3}")
        if value & 1 != 1 or (value >> 8) & 7 != CAUSE_HELD:
            problems.append(f"STATUS 0x{value:08x}, expected the safe state with cause {CAUSE_HELD}")
    else:
        await env.run(3 * n + 8)
        seen = [b for b in env.broadcasts if b[0] > start]
        if seen != [(k, 4)]:
            problems.append(f"broadcasts {seen}, expected [({k}, 4)]")
        if env.ref.safe_from is not None:
            problems.append(f"escalation from cycle {env.ref.safe_from}")
        after = await count(env, COUNT_HELD_SINGLE)
        low, high = boundary.held_single_count(start)
        env.log.info("  broadcasts %s, COUNT[11] stepped by %d, model %d to %d", seen, after - before, low, high)
        if not low <= after - before <= high or low < 1:
            problems.append(f"COUNT[11] stepped by {after - before}, model {low} to {high}")
    return [f"history round, bits {list(bits)}: {text}" for text in problems]


def report(env, problems, point):
    failures = [str(f) for f in env.ref.all_failures()]
    for text in problems + failures[:10]:
        env.log.error("%s", text)
    cover(env.log, point, not problems and not failures)
    assert not problems and not failures, f"{len(problems + failures)} problem(s), first: {(problems + failures)[0]}"


@cocotb.test(timeout_time=800, timeout_unit="us")
async def test_tcm_held_upsets(dut):
    """One flip in an entry's codeword or poison copies, or in a history word, where the word is delivered."""
    env = await make_env(dut, SEED + 20, program_ops=900, budget=9000, profile="quiet")
    problems = []
    problems += await entry_round(env, (9,), code_bits=(20,))
    problems += await entry_round(env, (9,), code_bits=(69,))
    problems += await entry_round(env, (3, 40), code_bits=(20,))
    problems += await entry_round(env, (3, 40), copy_bits=(1,))
    problems += await entry_round(env, (9,), copy_bits=(0,))
    problems += await history_round(env, (11,))
    problems += await history_round(env, (70,))
    await env.finish(check=False)
    report(env, problems, HELD_POINT)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_tcm_history_double(dut):
    """Two flips in a clean history word: poison to both channels and the held-data escalation."""
    env = await make_env(dut, SEED + 21, program_ops=600, budget=4000, profile="quiet")
    problems = await history_round(env, (5, 44), escalates=True)
    report(env, problems, "Uncorrectable history word with its poison voted low delivered poisoned and escalated")


async def force_for_one_cycle(dut, path, mask):
    handle = handle_at(dut, path)
    value = read_int(handle)
    if value is None:
        raise AssertionError(f"{path} holds X or Z bits")
    handle.value = Force(value ^ mask)
    await RisingEdge(dut.i_clk)
    await Timer(SETTLE_PS // 2, "ps")
    handle.value = Release()


async def entry_delivery(env, bits=(9,)):
    """Roll back on a flipped TCM read and return the broadcast cycle once the next cycle has begun."""
    await env.quiet()
    start = env.cycle
    env.soc.inject_flip(bits=bits)
    await env.run_until(lambda: any(b[0] > start for b in env.broadcasts), 400, "the TCM rollback")
    return [b for b in env.broadcasts if b[0] > start][0][0]


async def wait_for_cycle_start(env, cycle):
    """Return just after the rising edge that starts the given cycle."""
    # The cycle count steps at the falling edge, so the edge that starts the cycle finds the one before
    while True:
        await RisingEdge(env.dut.i_clk)
        if env.cycle is not None and env.cycle >= cycle - 1:
            break
    if env.cycle != cycle - 1:
        raise AssertionError(f"cycle {cycle} had already begun")
    await Timer(SETTLE_PS, "ps")


# Verilator does not apply a force from the testbench, so the coverage run skips this test
@cocotb.test(timeout_time=400, timeout_unit="us", skip=cocotb.SIM_NAME.lower().startswith("verilator"))
async def test_tcm_held_one_side(dut):
    """A correction term forced on one side's held-word decoder: the comparator rolls back."""
    env = await make_env(dut, SEED + 22, program_ops=700, budget=6000, profile="quiet")
    boundary = env.ref.boundary
    problems = []
    for side, path in (("pri", "u_tcm.u_held_dec.correction"), ("chk", "u_chk_present.u_tcm_dec.correction")):
        k = await entry_delivery(env)
        d = k + 2
        when = d + (2 if side == "chk" else 0)
        await wait_for_cycle_start(env, when)
        mask = 1 << 6
        boundary.force(side, when, f"o_{side}_tcm_data", mask)
        await force_for_one_cycle(env.dut, path, mask)
        env.log.info("%s: correction bit 6 forced in cycle %d, the primary's entry hit in %d; broadcast expected "
                     "in %d", side, when, d, d + 4)
        await env.run(3 * env.params["WINDOW"] + 8)
        seen = [b for b in env.broadcasts if b[0] > k]
        env.log.info("  broadcasts after %d: %s", k, seen)
        if seen != [(d + 4, 4)]:
            problems.append(f"{side}: broadcasts after {k}: {seen}, expected [({d + 4}, 4)]")
        if env.ref.safe_from is not None:
            problems.append(f"{side}: escalation from cycle {env.ref.safe_from}")
    await env.finish(check=False)
    report(env, problems, "Held TCM word decoder with a stuck correction term on one side, rolled back")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_tcm_skew_line(dut):
    """One and two flipped bits of a held TCM codeword in the skew line: corrected, or reported by the comparator."""
    env = await make_env(dut, SEED + 23, program_ops=700, budget=6000, profile="quiet")
    first = {"large": 166, "small": 92}[env.build]
    problems = []
    for bits in ((12,), (67,), (4, 30)):
        k = await entry_delivery(env)
        d = k + 2
        await wait_for_cycle_start(env, d + 2)
        flip(env.dut, "u_lockstep.skew_d2_r", [first + bit for bit in bits])
        bad = len(bits) == 2
        if bad:
            env.ref.boundary.force("chk", d + 2, "o_chk_tcm_data", sum(1 << bit for bit in bits if bit < 64))
            env.ref.boundary.force("chk", d + 2, "o_chk_tcm_poison", 1)
        env.log.info("TCM codeword bits %s flipped in the skew line in cycle %d, the primary's entry hit in %d", list(bits),
                     d + 2, d)
        await env.run(3 * env.params["WINDOW"] + 8)
        seen = [b for b in env.broadcasts if b[0] > k]
        expected = [(d + 4, 4)] if bad else []
        env.log.info("  broadcasts after %d: %s, expected %s", k, seen, expected)
        if seen != expected:
            problems.append(f"bits {list(bits)}: broadcasts after {k}: {seen}, expected {expected}")
        if env.ref.safe_from is not None:
            problems.append(f"bits {list(bits)}: escalation from cycle {env.ref.safe_from}")
    await env.finish(check=False)
    report(env, problems, "Skew-line upset of a held TCM codeword: single corrected, double reported")
