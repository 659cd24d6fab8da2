# Check bits on covered state

import cocotb
from cocotb.triggers import ReadWrite, RisingEdge

from pmltb.core import read_int
from pmltb.cover import cover
from pmltb.env import make_env
from pmltb.refmodel import Entry
from pmltb.store import (COUNT_CHK_SINGLES, COUNT_PRI_SINGLES, DOUBLE_CODES, SCRUB_INTERVAL, SLICE_W, Store,
                         codeword_bit)
from test_lockstep import silent_restore_flip

STATUS = 0x014
LOG_STATUS = 0x020
LOG_INDEX = 0x024
LOG_DATA0 = 0x028
CAUSE_STORED = 7
DISTANCE = {"pri": 2, "chk": 4}
AGE = {"pri": 1, "chk": 3}


def csr_script(ops):
    """Hot control registers, each written and then read back within the window."""
    script = {}
    for pc in range(12, ops, 10):
        address = 8 + (pc // 10) % 6
        script[pc] = {"kind": "csr_cfg", "csr_addr": address}
        for step in (1, 2, 3, 4, 6):
            script[pc + step] = {"kind": "alu", "csr_src": address}
    return script


async def start(dut, seed, ops=300, budget=6000):
    env = await make_env(dut, seed=seed, program_ops=ops, budget=budget, profile="noaxi", script=csr_script(ops))
    env.ref.store_strict = True
    store = Store(env)
    await stop_scrubbers(env)
    return env, store


async def stop_scrubbers(env):
    error = await env.soc.apb_write(SCRUB_INTERVAL, 0)
    assert not error, "SCRUB_INTERVAL write answered with PSLVERR"


def calm(env, cycle):
    """No broadcast near, no escalation and both channels running their program."""
    n = env.params["WINDOW"]
    last = env.broadcasts[-1][0] if env.broadcasts else -100
    return cycle - last > 2 * n + 4 and env.ref.safe_from is None and cycle > 12 \
        and not env.pri.done and not env.chk.done and env.pri.mode == 0


async def find_read(env, store, channel, kind, structure, limit=400, fresh=False):
    """Start of a cycle in which the channel reads a word of the structure, with the location read.

    A fresh read is one of an entry written in the cycle before, any other read of an entry is of
    one written earlier.
    """
    core = env.pri if channel == "pri" else env.chk
    for _ in range(limit):
        cycle = await store.next_cycle()
        if not calm(env, cycle):
            continue
        addresses, csr_address = core.model.read_addresses(core.layout.unpack(core.state))
        for address in (addresses if kind == "rf" else [csr_address]):
            where = env.ref.store_location(channel, kind, address, cycle)
            if where is None or where[0] != structure:
                continue
            if structure in ("ring", "sparse"):
                written = where[1][0] if structure == "ring" else where[1]
                if (written == cycle - 1) != fresh:
                    continue
            elif fresh:
                continue
            return cycle, where[1], address
    raise AssertionError(f"no {channel} {'fresh ' if fresh else ''}read of a {structure} word within {limit} cycles")


async def find_entry(env, store, channel, kind, written_last, limit=400):
    """Start of a cycle with a valid entry, written in the cycle before or earlier."""
    n = env.params["WINDOW"]
    for _ in range(limit):
        cycle = await store.next_cycle()
        if not calm(env, cycle):
            continue
        entries = [e for e in env.ref.held_entries(channel, kind) if e.valid]
        if written_last:
            entries = [e for e in entries if e.cycle == cycle - 1]
        else:
            entries = [e for e in entries if cycle - n < e.cycle <= cycle - 2]
        if entries:
            entry = entries[-1]
            return cycle, ((entry.cycle, entry.port) if kind == "rf" else entry.cycle)
    raise AssertionError(f"no {channel} {kind} entry within {limit} cycles")


def data_bits(env, structure, count, seed):
    """One or two bits of a word, a data bit and then a check bit."""
    xlen = env.params["XLEN"]
    bits = [codeword_bit(structure, env.params, "data", seed % xlen)]
    if count == 2:
        bits.append(codeword_bit(structure, env.params, "check", seed % 5))
    return bits


async def status(env):
    data, error = await env.apb_read(STATUS)
    assert error == 0, "STATUS read answered with PSLVERR"
    return data


async def last_log_entry(env):
    """Bits [31:0] of the newest log entry."""
    data, _ = await env.apb_read(LOG_STATUS)
    index = ((data >> 8) - 1) % 8
    await env.soc.apb_write(LOG_INDEX, index)
    word, _ = await env.apb_read(LOG_DATA0)
    return word


async def expect_rollback(env, what, broadcast, distance, problems):
    await env.wait_cycle(broadcast + 2 * env.params["WINDOW"] + 6)
    seen = [b for b in env.broadcasts if b[0] >= broadcast - 4]
    env.log.info("%s: broadcast expected in %d with C = %d, seen %s", what, broadcast, distance, seen)
    if not seen or seen[0] != (broadcast, distance):
        problems.append(f"{what}: broadcast ({broadcast}, {distance}) expected, seen {seen}")
    if env.ref.safe_from is not None:
        problems.append(f"{what}: escalation from cycle {env.ref.safe_from}")
    return seen


async def expect_escalation(env, what, safe_from, structure, channel, problems):
    await env.wait_cycle(safe_from + 3)
    value = await status(env)
    log = await last_log_entry(env)
    covered = (log >> 12) & 0x7F
    expected = (1 << 4) | (int(channel == "chk") << 3) | DOUBLE_CODES[structure]
    env.log.info("%s: safe state from %s (expected %d), STATUS 0x%08x, log [18:12] 0x%02x (expected 0x%02x "
                 "in [16:12])", what, env.ref.safe_from, safe_from, value, covered, expected)
    if env.ref.safe_from != safe_from:
        problems.append(f"{what}: safe state from {env.ref.safe_from}, expected {safe_from}")
    if not value & 1 or (value >> 8) & 7 != CAUSE_STORED:
        problems.append(f"{what}: STATUS 0x{value:08x}, expected the safe state with cause {CAUSE_STORED}")
    if covered & 0x1F != expected:
        problems.append(f"{what}: log bits [16:12] 0x{covered & 0x1F:02x}, expected 0x{expected:02x}")
    if structure != "snapshot" and env.broadcasts and env.broadcasts[-1][0] >= safe_from - 2:
        problems.append(f"{what}: broadcast {env.broadcasts[-1]} next to the escalation")


async def counters(env):
    pri, _ = await env.apb_read(COUNT_PRI_SINGLES)
    chk, _ = await env.apb_read(COUNT_CHK_SINGLES)
    return pri, chk


def finish_problems(env, problems):
    failures = [str(f) for f in env.ref.all_failures()]
    for text in problems + failures[:12]:
        env.log.error("%s", text)
    assert not problems and not failures, f"{len(problems)} problems and {len(failures)} model mismatches"


async def read_single(env, store, channel, kind, structure, seed, problems, fresh=False):
    """One flipped bit in a word that the channel reads: a report with C = 2 or 4 and a repair."""
    cycle, location, address = await find_read(env, store, channel, kind, structure, limit=1200 if fresh else 400,
                                                fresh=fresh)
    before = store.read(channel, structure, location, cycle)
    files = env.ref.stores[channel].rf if kind == "rf" else env.ref.stores[channel].csr
    word = files.lookup(address, cycle)
    word = getattr(word, "word", word)
    store.deposit(channel, structure, location, data_bits(env, structure, 1, seed))
    what = f"{channel} {structure} {location} (x{address} read in {cycle})" if kind == "rf" else \
        f"{channel} {structure} {location} (control register {address} read in {cycle})"

    # The repair lands at the end of cycle + 2, unless the word has been rewritten or has retired
    await env.wait_cycle(cycle + 1)
    await store.next_cycle()
    if files.live(word) and (structure.endswith("_word") or location_young(env, structure, location, cycle)):
        after = store.read(channel, structure, location, env.cycle + 1)
        if after != before:
            problems.append(f"{what}: stored word 0x{after:x} after the repair, expected 0x{before:x}")
    await expect_rollback(env, what, cycle + 2, DISTANCE[channel], problems)


def location_young(env, structure, location, cycle):
    written = location[0] if structure == "ring" else location
    return written > env.cycle + 1 - env.params["WINDOW"]


async def tag_single(env, store, channel, kind, field, seed, problems):
    """One flipped tag or valid bit of a held entry: a report in the same cycle, corrected at once."""
    structure = "ring_tag" if kind == "rf" else "sparse_tag"
    cycle, location = await find_entry(env, store, channel, kind, written_last=False)
    width = 5 if kind == "rf" else 6
    bit = codeword_bit(structure, env.params, field, seed % width)
    store.deposit(channel, structure, location, [bit])
    await expect_rollback(env, f"{channel} {structure} {location} {field} bit", cycle + 1, DISTANCE[channel],
                          problems)


@cocotb.test()
async def test_single_upsets(dut):
    """One flipped bit in every structure of each channel is reported, corrected and replayed."""
    env, store = await start(dut, seed=71, ops=420, budget=9000)
    problems = []
    cases = [("rf", "rf_word"), ("rf", "ring"), ("csr", "csr_word"), ("csr", "sparse")]
    for channel in ("pri", "chk"):
        for index, (kind, structure) in enumerate(cases):
            await read_single(env, store, channel, kind, structure, 5 + 7 * index, problems)
        for index, (kind, field) in enumerate((("rf", "tag"), ("rf", "valid"), ("csr", "tag"), ("csr", "valid"))):
            await tag_single(env, store, channel, kind, field, 3 + index, problems)

    # Count the cycles with a single found, per channel
    await env.run(4)
    pri, chk = await counters(env)
    expected = (len(env.ref.single_cycles["pri"]), len(env.ref.single_cycles["chk"]))
    env.log.info("COUNT[9] %d and COUNT[10] %d, model %s", pri, chk, expected)
    if (pri, chk) != expected:
        problems.append(f"COUNT[9], COUNT[10] = {pri}, {chk}, expected {expected}")
    if env.ref.retry_history and max(max(c) for c in env.ref.retry_history.values()) > 0:
        problems.append("a single upset was retried")

    await env.finish(check=False)
    reached = len(env.broadcasts) >= 16 and not problems
    cover(env.log, "Single upset corrected in every covered structure of each channel", reached)
    finish_problems(env, problems)


@cocotb.test()
async def test_double_upsets(dut):
    """Two flipped bits in one codeword of any structure escalate with cause 7 and name it in the log."""
    env, store = await start(dut, seed=72, ops=300)
    problems = []
    structures = {"rf_word": "rf", "ring": "rf", "csr_word": "csr", "sparse": "csr"}
    for channel in ("pri", "chk"):
        for index, (structure, kind) in enumerate(structures.items()):
            cycle, location, address = await find_read(env, store, channel, kind, structure)
            store.deposit(channel, structure, location, data_bits(env, structure, 2, 11 + index))
            await expect_escalation(env, f"{channel} {structure} double", cycle + 2, kind, channel, problems)
            await env.reset()
            await stop_scrubbers(env)
        for kind in ("rf", "csr"):
            structure = f"{'ring' if kind == 'rf' else 'sparse'}_tag"
            cycle, location = await find_entry(env, store, channel, kind, written_last=False)
            bits = [codeword_bit(structure, env.params, "tag", 1), codeword_bit(structure, env.params, "valid")]
            store.deposit(channel, structure, location, bits)
            await expect_escalation(env, f"{channel} {structure} double", cycle + 1, structure, channel, problems)
            await env.reset()
            await stop_scrubbers(env)
    cover(env.log, "Double upset escalated with cause 7 in every covered structure of each channel", not problems)
    finish_problems(env, problems)


@cocotb.test()
async def test_write_compare(dut):
    """An entry is a codeword from the end of its write cycle: a flip in the next cycle is found by a read
    or by the tag check of that cycle."""
    env, store = await start(dut, seed=73, ops=600, budget=12000)
    problems = []
    for channel in ("pri", "chk"):
        # Flip a data bit of an entry read in the cycle after its write
        for index, (kind, structure) in enumerate((("rf", "ring"), ("csr", "sparse"))):
            await read_single(env, store, channel, kind, structure, 3 + 5 * index, problems, fresh=True)

        # Flip a tag bit of an entry in the cycle after its write
        for kind in ("rf", "csr"):
            structure = "ring_tag" if kind == "rf" else "sparse_tag"
            cycle, location = await find_entry(env, store, channel, kind, written_last=True)
            store.deposit(channel, structure, location, [codeword_bit(structure, env.params, "tag", 2)])
            await expect_rollback(env, f"{channel} {structure} {location} tag bit flipped in the cycle after the write",
                                  cycle + 1, DISTANCE[channel], problems)
    if env.ref.retry_history and max(max(c) for c in env.ref.retry_history.values()) > 0:
        problems.append("a single upset was retried")
    await env.finish(check=False)
    cover(env.log, "Flip in an entry read in the cycle after its write, in each channel", not problems)
    finish_problems(env, problems)


async def expect_quiet(env, what, cycle, before, channel, problems):
    """No broadcast and no escalation after a check-bit single, and its counter stepped as the model says."""
    await env.wait_cycle(cycle + 2 * env.params["WINDOW"] + 6)
    after = await counters(env)
    index = 0 if channel == "pri" else 1
    step = [b - a for a, b in zip(before[0], after)]
    model = [len(env.ref.single_cycles[name]) - count for name, count in zip(("pri", "chk"), before[1])]
    seen = [b for b in env.broadcasts if b[0] >= cycle]
    env.log.info("%s: broadcasts since %d %s, COUNT[9], COUNT[10] stepped by %s, model %s", what, cycle, seen,
                 step, model)
    if seen:
        problems.append(f"{what}: broadcasts {seen}, expected none")
    if env.ref.safe_from is not None:
        problems.append(f"{what}: escalation from cycle {env.ref.safe_from}")
    if step != model:
        problems.append(f"{what}: COUNT[9], COUNT[10] stepped by {step}, expected {model}")
    if model[index] < 1:
        problems.append(f"{what}: the model counted no single for the {channel} channel")


async def count_mark(env):
    return await counters(env), [len(env.ref.single_cycles[name]) for name in ("pri", "chk")]


def check_bit(env, structure, seed):
    """One check bit of a word or of a tag codeword."""
    count = 5 if structure.endswith("_tag") else (8 if env.params["XLEN"] == 64 else 7)
    return codeword_bit(structure, env.params, "check", seed % count)


@cocotb.test()
async def test_check_bits(dut):
    """A flipped check bit in any covered codeword of either channel is repaired and counted with no rollback."""
    env, store = await start(dut, seed=78, ops=700, budget=14000)
    problems = []
    for channel in ("pri", "chk"):
        # Words that the channel reads
        for index, (kind, structure) in enumerate((("rf", "ring"), ("csr", "sparse"), ("rf", "rf_word"),
                                                   ("csr", "csr_word"))):
            mark = await count_mark(env)
            cycle, location, address = await find_read(env, store, channel, kind, structure)
            before = store.read(channel, structure, location, cycle)
            files = env.ref.stores[channel].rf if kind == "rf" else env.ref.stores[channel].csr
            word = files.lookup(address, cycle)
            word = getattr(word, "word", word)
            store.deposit(channel, structure, location, [check_bit(env, structure, index + 1)])
            what = f"{channel} {structure} {location} check bit, read in {cycle}"
            await env.wait_cycle(cycle + 1)
            await store.next_cycle()
            if files.live(word) and (structure.endswith("_word") or location_young(env, structure, location, cycle)):
                after = store.read(channel, structure, location, env.cycle + 1)
                env.log.info("%s: stored codeword %s", what, "repaired" if after == before else "NOT repaired")
                if after != before:
                    problems.append(f"{what}: stored 0x{after:x} after the repair, expected 0x{before:x}")
            await expect_quiet(env, what, cycle, mark, channel, problems)

        # Tag codewords of held entries
        for index, kind in enumerate(("rf", "csr")):
            structure = "ring_tag" if kind == "rf" else "sparse_tag"
            mark = await count_mark(env)
            cycle, location = await find_entry(env, store, channel, kind, written_last=False)
            before = store.read(channel, structure, location, cycle)
            store.deposit(channel, structure, location, [check_bit(env, structure, 2 + index)])
            what = f"{channel} {structure} {location} check bit"
            await store.next_cycle()
            if location_young(env, structure.split("_")[0], location, cycle):
                after = store.read(channel, structure, location, env.cycle + 1)
                env.log.info("%s: tag codeword %s", what, "corrected" if after == before else "NOT corrected")
                if after != before:
                    problems.append(f"{what}: tag codeword 0x{after:x} after the correction, expected 0x{before:x}")
            await expect_quiet(env, what, cycle, mark, channel, problems)

        # A restored snapshot slice
        mark = await count_mark(env)
        broadcast = await snapshot_case(env, store, channel, 4, 1, problems, field="check")
        if broadcast is not None:
            what = f"{channel} restored snapshot check bit"
            if (broadcast, 4) not in env.broadcasts:
                problems.append(f"{what}: no broadcast ({broadcast}, 4) to restore it, seen "
                                f"{[b for b in env.broadcasts if b[0] >= broadcast - 8]}")
            await expect_quiet(env, what, broadcast + 1, mark, channel, problems)

    # Count the cycles with a single found, per channel
    await env.run(4)
    pri, chk = await counters(env)
    expected = (len(env.ref.single_cycles["pri"]), len(env.ref.single_cycles["chk"]))
    env.log.info("COUNT[9] %d and COUNT[10] %d, model %s", pri, chk, expected)
    if (pri, chk) != expected:
        problems.append(f"COUNT[9], COUNT[10] = {pri}, {chk}, expected {expected}")
    await env.finish(check=False)
    cover(env.log, "Check-bit single in every covered structure of each channel, no rollback", not problems)
    finish_problems(env, problems)


@cocotb.test()
async def test_check_bit_after_read(dut):
    """A check bit flipped in the cycle after a register read is found by that read's check, which fetches the
    check bits then, and is repaired with no rollback. The control read port registers its whole codeword, so
    there the flip waits for a later read or the scrubber, as the model follows."""
    env, store = await start(dut, seed=77, ops=300)
    problems = []
    for channel in ("pri", "chk"):
        for kind, structure in (("rf", "rf_word"), ("rf", "ring"), ("csr", "csr_word")):
            mark = await count_mark(env)

            # A ring entry must still be held in the cycle after its read
            while True:
                cycle, location, _ = await find_read(env, store, channel, kind, structure)
                if structure != "ring" or location[0] > cycle + 1 - env.params["WINDOW"]:
                    break
            await store.next_cycle()
            store.deposit(channel, structure, location, [codeword_bit(structure, env.params, "check", 2)])
            what = f"{channel} {structure} {location} check bit flipped after its read in {cycle}"
            if kind == "rf":
                await expect_quiet(env, what, cycle, mark, channel, problems)
            else:
                await env.wait_cycle(cycle + 2 * env.params["WINDOW"] + 6)
                env.log.info("%s: broadcasts since %d %s", what, cycle, [b for b in env.broadcasts if b[0] > cycle])
    await env.finish(check=False)
    finish_problems(env, problems)


@cocotb.test()
async def test_stuck_check_bit(dut):
    """A check bit stuck in a register-file word that is read again and again is repaired on every read,
    counted, and never rolls back."""
    reads = 60
    script = {}
    for channel_index in range(2):
        first = 120 + 200 * channel_index
        script[first - 30] = {"kind": "alu", "dest0": 6, "dest1": None}
        for pc in range(first - 29, first + reads + 10):
            script[pc] = {"kind": "alu", "dest0": 9, "dest1": None}
            if pc >= first:
                script[pc]["srcs"] = [6, 6, 6, 6]
    env = await make_env(dut, seed=79, program_ops=600, budget=9000, profile="noaxi", script=script)
    env.ref.store_strict = True
    store = Store(env)
    await stop_scrubbers(env)
    problems = []
    for channel_index, channel in enumerate(("pri", "chk")):
        core = env.pri if channel == "pri" else env.chk
        first = 120 + 200 * channel_index
        await env.wait_pc(core, first - 26)
        mark = await count_mark(env)
        start_cycle = env.cycle + 1
        bit = codeword_bit("rf_word", env.params, "check", 3 + channel_index)
        deposits = 0

        # Put the bit back whenever the model has seen it repaired
        while core.pc < first + reads:
            cycle = await store.next_cycle()
            word = env.ref.stores[channel].rf.file.get(6)
            if word is None:
                if core.pc >= first:
                    problems.append(f"{channel}: x6 is not a file word in cycle {cycle}")
                    break
                continue
            if not word.check_err:
                store.deposit(channel, "rf_word", 6, [bit])
                deposits += 1

        # Let the last flip be found and repaired before the counters are read
        await env.run(2 * env.params["WINDOW"] + 20)
        await expect_quiet(env, f"{channel} x6 with check bit {bit} stuck", start_cycle, mark, channel, problems)
        counted = len([c for c in env.ref.single_cycles[channel] if c >= start_cycle])
        env.log.info("%s x6: %d deposits, %d cycles with a single counted by the model", channel, deposits, counted)
        if counted < reads // 2:
            problems.append(f"{channel} x6: {counted} singles counted over {reads} reads")
    await env.finish(check=False)
    cover(env.log, "Check bit stuck in a register-file word read many times", not problems)
    finish_problems(env, problems)


def tag_after_target(env, channel, cycle):
    """A ring entry held in cycle, valid if one is, as (write cycle, port), with the bit to flip.

    Small holds no valid entry right after a rollback of C = 4, so there the valid bit of a cleared
    entry is set, which points reads of x0 at it.
    """
    n = env.params["WINDOW"]
    entries = [e for e in env.ref.held_entries(channel, "rf") if cycle - n < e.cycle < cycle]
    if not entries:
        return None, None
    entries.sort(key=lambda e: (e.valid, e.cycle))
    entry = entries[-1]
    field = "tag" if entry.valid else "valid"
    return (entry.cycle, entry.port), codeword_bit("ring_tag", env.params, field, 1)


@cocotb.test()
async def test_tag_after_broadcast(dut):
    """A tag single first seen in the first cycle after a broadcast or a re-strobe names the cycle that its
    channel executes, for one further rollback of C = 1 (primary) or C = 3 (checker)."""
    env = await make_env(dut, seed=80, program_ops=900, budget=14000, profile="traffic", script=csr_script(900))
    env.ref.store_strict = True
    store = Store(env)
    await stop_scrubbers(env)
    problems = []
    short = {"pri": 1, "chk": 3}
    for after in ("broadcast", "re-strobe"):
        for channel in ("pri", "chk"):
            await store.next_cycle()
            while not calm(env, env.cycle + 1):
                await store.next_cycle()
            injection = env.inject("pri", "output", "rf_write")
            broadcast = injection.broadcast
            if after == "re-strobe":
                # Flip a data bit of the primary's snapshot that the rollback restores
                target = broadcast - injection.distance
                await store.next_cycle()
                while env.cycle + 1 <= target:
                    await store.next_cycle()
                store.deposit("pri", "snapshot", target, [SLICE_W + 5])

            # The first cycle that the channel executes after the restore
            first = broadcast + 1 + (after == "re-strobe") + (2 if channel == "chk" else 0)
            while env.cycle + 1 < first:
                await store.next_cycle()
            location, bit = tag_after_target(env, channel, first)
            if location is None:
                problems.append(f"{channel} after a {after}: no ring entry held in {first}")
                continue
            store.deposit(channel, "ring_tag", location, [bit])
            what = f"{channel} tag flip in {first}, the first cycle after the {after} in {broadcast}"
            await env.wait_cycle(first + 2 * env.params["WINDOW"] + 6)
            seen = [b for b in env.broadcasts if b[0] >= broadcast]
            expected = [(broadcast, injection.distance), (first + 1, short[channel])]
            env.log.info("%s: broadcasts %s, expected %s", what, seen, expected)
            if seen != expected:
                problems.append(f"{what}: broadcasts {seen}, expected {expected}")
            if env.ref.safe_from is not None:
                problems.append(f"{what}: escalation from cycle {env.ref.safe_from}")
                break
    await env.finish(check=False)
    cover(env.log, "Tag single after a broadcast and after a re-strobe, in each channel", not problems)
    finish_problems(env, problems)


async def reset_with_tag_flip(env, store, channel, cycle, bit, port):
    """Reset, then flip one tag bit of a cleared ring entry at the start of the given cycle.

    The model holds no entry from before cycle 0, so the cleared entry of cycle -1 is added to it.
    """
    dut = env.dut
    armed = []
    flipped = []

    async def watch():
        count = None
        while True:
            await RisingEdge(dut.i_clk)
            await ReadWrite()
            if not armed:
                continue
            if count is None:
                if read_int(dut.i_rst_n) != 1 or read_int(dut.o_pri_stall) != 0:
                    continue
                count = 0
            else:
                count += 1
            if count < cycle:
                continue

            # Flip the stored bit and tell the model
            location = (-1, port)
            files = env.ref.stores[channel].rf
            files.entries.insert(0, Entry(-1, port, 0, 0, 0))
            for path, index, width, offset, _ in store.paths(channel, "ring_tag", location, cycle):
                store._vector(path, index, width, [bit - offset])
            env.ref.upset(cycle, channel, "ring_tag", location, [bit])
            env.log.info("cycle %d: %s ring_tag %s bit %d flipped", cycle, channel, location, bit)
            flipped.append(cycle)
            return

    task = cocotb.start_soon(watch())
    await env.reset(during=lambda edge: armed.append(edge))
    await env.wait_cycle(cycle)
    if not flipped:
        task.cancel()
        raise AssertionError(f"{channel} tag flip for cycle {cycle} not made")


@cocotb.test()
async def test_tag_before_start(dut):
    """A tag single in the first cycles after reset names cycle 0 or is dropped: C = 1 for the primary
    in cycle 0, nothing for the checker in cycles 0 and 1, C = 3 for the checker in cycle 2."""
    env = await make_env(dut, seed=81, program_ops=160, budget=4000, profile="traffic")
    env.ref.store_strict = True
    store = Store(env)
    problems = []
    cases = [("pri", 0, [(1, 1)]), ("chk", 0, []), ("chk", 1, []), ("chk", 2, [(3, 3)])]
    for index, (channel, cycle, expected) in enumerate(cases):
        bit = codeword_bit("ring_tag", env.params, "tag", index + 1)
        port = index % env.params["ISSUE"]
        await reset_with_tag_flip(env, store, channel, cycle, bit, port)
        what = f"{channel} tag flip in cycle {cycle}"

        # Expect the spec's broadcasts, which the model predicts as well
        await env.wait_cycle(cycle + 2 * env.params["WINDOW"] + 6)
        seen = list(env.broadcasts)
        model = [(rollback.cycle, rollback.distance) for rollback in env.ref.rollbacks]
        env.log.info("%s: broadcasts %s, model %s, expected %s", what, seen, model, expected)
        if seen != expected:
            problems.append(f"{what}: broadcasts {seen}, expected {expected}")
        if model != expected:
            problems.append(f"{what}: model predicts {model}, expected {expected}")

        # Check no escalation and the single counted. A block in the safe state never ends its program,
        # so go on with the next reset.
        value = await status(env)
        if value & 1 or env.ref.safe_from is not None:
            problems.append(f"{what}: STATUS 0x{value:08x}, model safe state from {env.ref.safe_from}")
            continue
        counts = await counters(env)
        model_counts = (len(env.ref.single_cycles["pri"]), len(env.ref.single_cycles["chk"]))
        env.log.info("%s: COUNT[9], COUNT[10] = %s, model %s", what, counts, model_counts)
        if counts != model_counts:
            problems.append(f"{what}: COUNT[9], COUNT[10] = {counts}, expected {model_counts}")

        # Run to the end against the golden run
        await env.finish(check=False)
        env.log.info("%s: program ended in cycle %d, %d model mismatches so far", what, env.cycle,
                     len(env.ref.all_failures()))
    cover(env.log, "Tag single before the checker starts and in the primary's cycle 0", not problems)
    finish_problems(env, problems)


async def snapshot_case(env, store, channel, distance, count, problems, field="data"):
    """Flip the snapshot that a rollback of the given C will restore, and check the re-strobe.

    A single check bit leaves the loaded state right, so it must give no re-strobe. Returns the
    broadcast cycle.
    """
    n = env.params["WINDOW"]
    target = None
    broadcast = None

    # Start a rollback of C = 2 (a register read), 3 (TCM), 4 (comparator) or N
    if distance == 2:
        cycle, location, _ = await find_read(env, store, "pri", "rf", "rf_word")
        store.deposit("pri", "rf_word", location, data_bits(env, "rf_word", 1, 9))
        broadcast = cycle + 2
    elif distance == 4 or (distance == n and n == 4):
        # Inject right after a clock edge, as the expected broadcast cycle assumes
        await store.next_cycle()
        while not calm(env, env.cycle + 1):
            await store.next_cycle()
        injection = env.inject("pri", "output", "rf_write")
        broadcast = injection.broadcast
    else:
        await store.next_cycle()
        while not calm(env, env.cycle + 1):
            await store.next_cycle()
        if distance == n:
            silent_restore_flip(env.pri, env.rng)
        env.soc.inject_flip(bits=(9,))
        while True:
            cycle = await store.next_cycle()
            if env.soc.sample["o_tcm_req"] == 1:
                broadcast = cycle - 1 + 3
                break
        if distance == n:
            # The flip keeps the check bits, so the restore check passes it and the state
            # group names the cycle before the snapshot: C = 3 + 5
            await env.wait_cycle(broadcast)
            broadcast += 4
    target = broadcast - distance if channel == "pri" else broadcast - distance + 2

    # Deposit once the snapshot is written and before the broadcast, right
    # after a clock edge, where the ring pointers are read
    await store.next_cycle()
    while env.cycle + 1 <= target:
        await store.next_cycle()
    if env.cycle + 1 > broadcast:
        problems.append(f"{channel} C = {distance}: snapshot deposit missed the broadcast in {broadcast}")
        return None
    if count == 2:
        bits = [SLICE_W * 2 + 17, SLICE_W * 2 + 66]
    else:
        bits = [SLICE_W * 2 + (17 if field == "data" else 64 + 3)]
    store.deposit(channel, "snapshot", target, bits)
    what = f"{channel} snapshot of {target} flipped ({count} {field} bits), restored by C = {distance} in {broadcast}"
    if count == 1:
        await env.wait_cycle(broadcast + 6)
        restrobe = env.ref.tracks[channel].views.get(broadcast + 1)
        given = restrobe is not None and bool(restrobe.restore_valid)
        env.log.info("%s: re-strobe in %d %s", what, broadcast + 1, "seen" if given else "not seen")
        if field == "data" and not given:
            problems.append(f"{what}: no re-strobe in {broadcast + 1}")
        if field == "check" and given:
            problems.append(f"{what}: re-strobe in {broadcast + 1} for a check bit")
        if env.ref.safe_from is not None:
            problems.append(f"{what}: escalation from {env.ref.safe_from}")
        await env.quiet()
    else:
        await expect_escalation(env, what, broadcast + 2, "snapshot", channel, problems)
        await env.reset()
        await stop_scrubbers(env)
    return broadcast


@cocotb.test()
async def test_restored_snapshot(dut):
    """An upset in the restored snapshot re-strobes a cycle later, and a double escalates."""
    env, store = await start(dut, seed=74, ops=500, budget=9000)
    n = env.params["WINDOW"]
    problems = []
    distances = sorted({2, 3, 4, n})
    for channel in ("pri", "chk"):
        for distance in distances:
            # A checker rolled back by 0 restores its current state, which is not stored
            if channel == "chk" and distance == 2:
                continue
            await snapshot_case(env, store, channel, distance, 1, problems)
    for channel in ("pri", "chk"):
        await snapshot_case(env, store, channel, 4, 2, problems)
    cover(env.log, "Single restored snapshot at C = 2, 3, 4 and N, re-strobed", not problems)
    finish_problems(env, problems)


@cocotb.test()
async def test_races(dut):
    """Retire-cycle reads, reads before a broadcast, two singles in one cycle, and a single in a replay."""
    env, store = await start(dut, seed=75, ops=420, budget=9000)
    n = env.params["WINDOW"]
    problems = []

    # A ring entry read in its retire cycle
    for _ in range(600):
        cycle, location, address = await find_read(env, store, "pri", "rf", "ring")
        if location[0] == cycle - n:
            store.deposit("pri", "ring", location, data_bits(env, "ring", 1, 21))
            await expect_rollback(env, f"ring entry {location} read in its retire cycle {cycle}", cycle + 2, 2,
                                  problems)
            after = store.read("pri", "rf_word", address, env.cycle + 1)
            env.log.info("x%d in the file after the repair: 0x%x", address, after)
            break
    else:
        problems.append("no read of a ring entry in its retire cycle")

    # A file word read in the cycle before another rollback's broadcast
    while not calm(env, env.cycle + 1):
        await store.next_cycle()
    injection = env.inject("pri", "output", "tcm")
    while env.cycle + 1 < injection.broadcast - 1:
        await store.next_cycle()
    core = env.pri
    addresses, _ = core.model.read_addresses(core.layout.unpack(core.state))
    cycle = env.cycle + 1
    where = env.ref.store_location("pri", "rf", addresses[0], cycle)
    if where is not None and where[0] == "rf_word":
        store.deposit("pri", "rf_word", where[1], data_bits(env, "rf_word", 1, 2))
    await env.wait_cycle(injection.broadcast + 3 * n)
    env.log.info("file word read in %d before the broadcast in %d: broadcasts since %s", cycle,
                 injection.broadcast, [b for b in env.broadcasts if b[0] >= cycle - 4])

    # Two words with a single each, read in one cycle
    reached_two = False
    for _ in range(300):
        cycle = await store.next_cycle()
        if not calm(env, cycle):
            continue
        addresses, _ = core.model.read_addresses(core.layout.unpack(core.state))
        words = sorted({a for a in addresses
                        if (env.ref.store_location("pri", "rf", a, cycle) or ("",))[0] == "rf_word"})
        if len(words) >= 2:
            for address in words[:2]:
                store.deposit("pri", "rf_word", address, data_bits(env, "rf_word", 1, address))
            await env.wait_cycle(cycle + 4 * n)
            seen = [b for b in env.broadcasts if b[0] >= cycle]
            env.log.info("two singles read in %d: broadcasts %s", cycle, seen)
            reached_two = len(seen) == 2 and seen[0] == (cycle + 2, 2)
            if not reached_two:
                problems.append(f"two singles read in {cycle}: broadcasts {seen}, expected two of C = 2")
            break

    # A single found during the replay of another rollback
    while not calm(env, env.cycle + 1):
        await store.next_cycle()
    injection = env.inject("chk", "output", "rf_write")
    await env.wait_cycle(injection.broadcast + 1)
    cycle, location, address = await find_read_any(env, store, "pri")
    store.deposit("pri", "rf_word", location, data_bits(env, "rf_word", 1, 6))
    await env.wait_cycle(cycle + 3 * n)
    env.log.info("single read in %d during the replay of %d: broadcasts %s", cycle, injection.broadcast,
                 [b for b in env.broadcasts if b[0] >= injection.broadcast])

    await env.finish(check=False)
    cover(env.log, "Two singles read in one cycle, two rollbacks", reached_two)
    finish_problems(env, problems)


async def find_read_any(env, store, channel):
    """The next cycle in which the channel reads a file word, calm or not."""
    core = env.pri if channel == "pri" else env.chk
    for _ in range(40):
        cycle = await store.next_cycle()
        addresses, _ = core.model.read_addresses(core.layout.unpack(core.state))
        for address in addresses:
            where = env.ref.store_location(channel, "rf", address, cycle)
            if where is not None and where[0] == "rf_word":
                return cycle, where[1], address
    raise AssertionError("no file-word read within 40 cycles")


@cocotb.test()
async def test_scrub(dut):
    """Unread words are repaired by the scrubber, a double escalates, and a reset mid-repair is clean."""
    env, store = await start(dut, seed=76, ops=120)
    problems = []
    await env.finish(check=False)

    # The finished core reads x0 and control register 0 only, so the scrubber alone finds these
    for channel, structure in (("pri", "rf_word"), ("chk", "rf_word"), ("pri", "csr_word")):
        address = written_word(env, channel, structure, 0)
        cycle = await store.next_cycle()
        before = store.read(channel, structure, address, cycle)
        singles = await counters(env)
        store.deposit(channel, structure, address, data_bits(env, structure, 1, address))
        await env.soc.apb_write(SCRUB_INTERVAL, 1)
        await env.run(110)
        await stop_scrubbers(env)
        after = store.read(channel, structure, address, env.cycle + 1)
        now = await counters(env)
        step = [b - a for a, b in zip(singles, now)]
        env.log.info("%s %s %d scrubbed: stored word %s, COUNT[9], COUNT[10] stepped by %s", channel, structure,
                     address, "repaired" if after == before else "NOT repaired", step)
        if after != before:
            problems.append(f"{channel} {structure} {address} not repaired by the scrubber")
        if step != ([1, 0] if channel == "pri" else [0, 1]):
            problems.append(f"{channel} {structure} {address}: single counters stepped by {step}")
    if env.broadcasts and env.broadcasts[-1][0] > env.cycle - 400:
        problems.append(f"scrub repair gave a broadcast {env.broadcasts[-1]}")

    # Reset while a scrub repair is on its way
    store.deposit("pri", "rf_word", written_word(env, "pri", "rf_word", 1), data_bits(env, "rf_word", 1, 4))
    await env.soc.apb_write(SCRUB_INTERVAL, 1)
    await env.run(30)
    await env.reset()
    await stop_scrubbers(env)
    await env.run(40)

    # A double found by the scrubber escalates
    env.ref.link_check = lambda cycle, distance: {7} if distance is None else False
    await env.finish(check=False)
    store.deposit("chk", "rf_word", written_word(env, "chk", "rf_word", 2), data_bits(env, "rf_word", 2, 5))
    await env.soc.apb_write(SCRUB_INTERVAL, 1)
    await env.run(120)
    value = await status(env)
    env.log.info("scrubbed double: STATUS 0x%08x", value)
    if (value >> 8) & 7 != CAUSE_STORED:
        problems.append(f"scrubbed double: STATUS 0x{value:08x}, expected cause {CAUSE_STORED}")
    cover(env.log, "Scrub repair of an unread word, scrubbed double, reset in a repair", not problems)
    finish_problems(env, problems)


def written_word(env, channel, structure, index):
    """A file word other than word 0 that the program has written."""
    store = env.ref.stores[channel]
    files = store.rf if structure == "rf_word" else store.csr
    words = sorted(address for address in files.file if address)
    assert words, f"no {structure} written by the program"
    return words[index % len(words)]


@cocotb.test()
async def test_error_free(dut):
    """Without upsets no covered-state check fires and the error-free stall count stays zero."""
    env = await make_env(dut, seed=77, program_ops=400, budget=6000, profile="mix")
    env.ref.store_strict = True
    await env.finish(check=False)
    pri, chk = await counters(env)
    stalls = env.ref.stall_cycles
    figure = env.ref.throttle_figure()
    env.log.info("COUNT[9] %d, COUNT[10] %d, stalls %s, broadcasts %d, throttle %.3f%%", pri, chk, stalls,
                 len(env.broadcasts), 100 * figure)
    problems = []
    if pri or chk or env.broadcasts:
        problems.append(f"error-free run: singles {pri}, {chk}, broadcasts {env.broadcasts}")
    if stalls["pri"] or stalls["chk"] != 2:
        problems.append(f"error-free run: stall cycles {stalls}, expected none after cycle 1")
    if figure >= 0.01:
        problems.append(f"throttle {100 * figure:.2f}% of cycles")
    cover(env.log, "Error-free run with no covered-state finding and no stall", not problems)
    finish_problems(env, problems)
