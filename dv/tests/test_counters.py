# Clearable counters and the unread log

import cocotb

from pmltb.cover import cover
from pmltb.held import flip, slot_of
from test_held_data import LinkUpsets, drain_and_check, link_bench, stream_round
from test_regs import (CHK_STORE, CMP_OUTPUT, CMP_STATE, COUNT_BASE, COUNTERS, HELD_SINGLE, LINK_SINGLE, LOG_DATA,
                       LOG_INDEX, LOG_STATUS, NAMES, PRI_STORE, ROLLBACK, SCRUB_INTERVAL, SCRUB_WORDS, SELFTEST,
                       SELFTEST_PERIOD, STORE_CHK, STORE_PRI, Entry, StoreBench, check_bits, check_entry,
                       COUNT_TOTAL, count_address, counts_of, held_single, reports_between, running, start)

COUNT_CLEAR = 0x070
LOG_UNREAD = 0x074
LOG_LOST = 0x078
STORE_COUNTS = (PRI_STORE, CHK_STORE, HELD_SINGLE, LINK_SINGLE)
CLEAR_ALL = (1 << len(COUNTERS)) - 1
CLEAR_LOST = 1 << 9
ENTRIES = 8

NAMES.update({COUNT_CLEAR: "COUNT_CLEAR", LOG_UNREAD: "LOG_UNREAD", LOG_LOST: "LOG_LOST"})

# Cover points
SAME_CYCLE_POINT = "Clearing write in the cycle a counter steps, for a report and for a rollback"
LOST_POINT = "Log overwritten past eight unread entries, LOG_LOST stepping"
READ_WRITE_POINT = "LOG_DATA0 read in the cycle its entry, and another entry, is written"
SELFTEST_POINT = "Clearing write in the cycle after a self-test ends, and two cycles after"
STORE_POINT = "Covered-state singles of both channels counted: word reads, check bits, tags and scrub reads"
HELD_POINT = "Held-data singles counted as their AW, W, AR and R entries leave"
LINK_POINT = "Link response single counted as the primary takes the response"


async def rollback(env, regs, where):
    """Roll back once from a primary output flip and return the broadcast cycle."""
    await env.quiet()
    await env.run(env.rng.randint(3, 12))
    injection = await env.expect(env.inject("pri", "output", "rf_write"))
    regs.check(f"{where}: broadcast", [(injection.broadcast, 4)], injection.seen)
    return injection.broadcast


def expected_counts(env, since=0):
    """Counter values the reference model gives for the reports and broadcasts from cycle since on."""
    counts = counts_of(reports_between(env, since, env.cycle))
    counts[ROLLBACK] = len([b for b in env.broadcasts if b[0] >= since])
    return counts


async def check_counts(regs, expected, where):
    seen = await regs.counters()
    for index, name in enumerate(COUNTERS):
        regs.check(f"{where}: COUNT[{index}] ({name})", expected[index], seen[index])
    return seen


def unread_mask(written):
    """Flags after the given number of unread writes from an empty log."""
    return (1 << min(written, ENTRIES)) - 1


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_count_clear(dut):
    """COUNT_CLEAR masks, strobes and the clearing write in the cycle an event's count steps."""
    env, regs = await start(dut, seed=71, program_ops=1400, budget=7000)
    await env.reset()

    # Check the new registers out of reset
    await regs.expect(COUNT_CLEAR, 0, "COUNT_CLEAR read after reset")
    for address in (LOG_UNREAD, LOG_LOST, LOG_DATA[1], LOG_DATA[2]):
        await regs.expect(address, 0, f"{NAMES[address]} after reset")
    for address in (LOG_UNREAD, LOG_LOST):
        await regs.write(address, 0xFFFF_FFFF, error=1)
    await regs.expect(LOG_LOST, 0, "LOG_LOST after a refused write")

    # Count three rollbacks
    for number in range(3):
        await rollback(env, regs, f"rollback {number}")
    await env.quiet()
    counts = await check_counts(regs, expected_counts(env), "three rollbacks")
    regs.log.info("counters after three rollbacks: %s", counts)

    # Leave the counters alone with zero bits and low strobes
    for data, strobe, what in ((0, 0xF, "zero data"), (CLEAR_ALL, 0x0, "no strobe"),
                               (CLEAR_ALL & 0xFF, 0xE, "byte 0 masked"), (CLEAR_ALL & ~0xFF, 0x1, "byte 1 masked")):
        await regs.write(COUNT_CLEAR, data, strobe)
        await check_counts(regs, counts, f"COUNT_CLEAR 0x{data:03x} with {what}")
        await regs.expect(COUNT_CLEAR, 0, "COUNT_CLEAR read back")

    # Clear one counter, then all of them
    await regs.write(COUNT_CLEAR, 1 << CMP_OUTPUT, 0x1)
    counts[CMP_OUTPUT] = 0
    await check_counts(regs, counts, "COUNT[1] cleared alone")
    await regs.write(COUNT_CLEAR, 1 << ROLLBACK | 1 << 8 | CLEAR_LOST)
    counts[ROLLBACK] = 0
    await check_counts(regs, counts, "COUNT[5] and COUNT[8] cleared")
    await regs.write(COUNT_CLEAR, CLEAR_ALL)
    await check_counts(regs, [0] * len(COUNTERS), "every counter cleared")

    # Place the clearing write around the report cycle r and the broadcast k = r + 1
    results = {}
    for offset in (1, 2, -1, 3, 0):
        await env.quiet()
        before = await regs.counters()
        await env.run(env.rng.randint(3, 12))
        injection = env.inject("pri", "output", "rf_write")
        planned = injection.broadcast - 1
        clear = planned + offset
        await regs.write_at(clear, COUNT_CLEAR, 1 << CMP_OUTPUT | 1 << ROLLBACK)
        await env.expect(injection, slack=2)
        regs.check(f"clear in r {offset:+d}: broadcast", True, injection.ok)
        await env.quiet()

        # Expect a counter to restart from the events of the cycle before the clear
        reports = [r for r, source, _, _ in env.ref.reports if source == "output" and r >= injection.cycle]
        report = reports[0] if reports else planned
        expected = list(before)
        expected[CMP_OUTPUT] = int(report >= clear - 1)
        expected[ROLLBACK] = int(injection.broadcast >= clear - 1)
        seen = await check_counts(regs, expected, f"clear in r {offset:+d}")
        results[offset] = (seen[CMP_OUTPUT], seen[ROLLBACK])
        regs.log.info("report in %d, broadcast in %d, clearing access phase in %d: COUNT[1] %d, COUNT[5] %d "
                      "(expected %d, %d)", report, injection.broadcast, clear, seen[CMP_OUTPUT], seen[ROLLBACK],
                      expected[CMP_OUTPUT], expected[ROLLBACK])
    regs.cover(SAME_CYCLE_POINT, 1 in results and 2 in results)

    # Count on after the clears
    base = await regs.counters()
    await rollback(env, regs, "rollback after the clears")
    await env.quiet()
    step = expected_counts(env, env.broadcasts[-1][0] - 8)
    await check_counts(regs, [base[i] + step[i] for i in range(len(COUNTERS))], "rollback after the clears")
    running(env)
    await env.finish()
    regs.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_log_unread_and_lost(dut):
    """Unread flags, LOG_LOST past eight unread entries, the LOG_DATA copy and same-cycle reads and writes."""
    env, regs = await start(dut, seed=72, program_ops=2400, budget=10000)
    env.soc.set_backpressure(0.1)
    await env.reset()
    broadcasts = []

    # Write ten entries with none read
    for number in range(10):
        broadcasts.append(await rollback(env, regs, f"rollback {number}"))
        written = number + 1
        regs.check(f"LOG_UNREAD after {written} unread entries", unread_mask(written), await regs.read(LOG_UNREAD))
        regs.check(f"LOG_LOST after {written} unread entries", max(0, written - ENTRIES), await regs.read(LOG_LOST))
    fill, head = await regs.log_status()
    regs.log.info("ten entries written, none read: LOG_STATUS %d entries, next %d", fill, head)
    regs.cover(LOST_POINT, await regs.read(LOG_LOST) == 2)

    def owner(index, count):
        """Rollback number that wrote log entry index, after count writes."""
        return max(m for m in range(count) if m % ENTRIES == index)

    # Read entry 2, the next to be overwritten, then check the copy against another index
    entry = await regs.entry(2)
    check_entry(regs, entry, "entry 2", distance=4, report_cycle=broadcasts[owner(2, 10)] - 1)
    regs.check("LOG_UNREAD after reading entry 2", 0xFF & ~(1 << 2), await regs.read(LOG_UNREAD))
    await regs.write(LOG_INDEX, 5)
    copy = [await regs.read(LOG_DATA[1]), await regs.read(LOG_DATA[2])]
    regs.check("LOG_DATA1 and LOG_DATA2 with LOG_INDEX moved to 5", entry.words[1:], copy)
    regs.check("LOG_UNREAD after reading LOG_DATA1 and LOG_DATA2 of entry 5", 0xFF & ~(1 << 2),
               await regs.read(LOG_UNREAD))
    other = await regs.entry(5)
    check_entry(regs, other, "entry 5", distance=4, report_cycle=broadcasts[owner(5, 10)] - 1)
    regs.check("LOG_DATA2 follows the last LOG_DATA0 read", True, other.stamp != entry.stamp)
    regs.check("LOG_UNREAD after reading entry 5", 0xFF & ~(1 << 2 | 1 << 5), await regs.read(LOG_UNREAD))

    # Overwrite the read entry 2: nothing lost
    broadcasts.append(await rollback(env, regs, "rollback 10"))
    regs.check("LOG_LOST after overwriting a read entry", 2, await regs.read(LOG_LOST))
    regs.check("LOG_UNREAD after overwriting a read entry", 0xFF & ~(1 << 5), await regs.read(LOG_UNREAD))

    # Read entry 3 in the cycle it is overwritten
    await regs.write(LOG_INDEX, 3)
    await env.quiet()
    await env.run(env.rng.randint(3, 12))
    injection = env.inject("pri", "output", "rf_write")
    low = await regs.read_at(injection.broadcast + 1, LOG_DATA[0])
    await env.expect(injection)
    regs.check("rollback 11: broadcast", True, injection.ok)
    broadcasts.append(injection.broadcast)
    old = Entry(3, [low, await regs.read(LOG_DATA[1]), await regs.read(LOG_DATA[2])])
    regs.log.info("LOG_DATA0 of entry 3 read with its setup phase in broadcast cycle %d", injection.broadcast)
    check_entry(regs, old, "entry 3 read as it is overwritten", distance=4,
                report_cycle=broadcasts[owner(3, 11)] - 1)
    same_lost = await regs.read(LOG_LOST)
    same_unread = await regs.read(LOG_UNREAD)
    regs.check("LOG_LOST after reading an entry in the cycle it is overwritten", 2, same_lost)
    regs.check("LOG_UNREAD after reading an entry in the cycle it is overwritten", 0xFF & ~(1 << 5), same_unread)

    # Read entry 6 in the cycle unread entry 4 is overwritten
    await regs.write(LOG_INDEX, 6)
    await env.quiet()
    await env.run(env.rng.randint(3, 12))
    injection = env.inject("pri", "output", "rf_write")
    low = await regs.read_at(injection.broadcast + 1, LOG_DATA[0])
    await env.expect(injection)
    regs.check("rollback 12: broadcast", True, injection.ok)
    broadcasts.append(injection.broadcast)
    read = Entry(6, [low, await regs.read(LOG_DATA[1]), await regs.read(LOG_DATA[2])])
    check_entry(regs, read, "entry 6 read as entry 4 is overwritten", distance=4,
                report_cycle=broadcasts[owner(6, 13)] - 1)
    other_lost = await regs.read(LOG_LOST)
    other_unread = await regs.read(LOG_UNREAD)
    regs.check("LOG_LOST after reading another entry in the cycle an unread one is overwritten", 3, other_lost)
    regs.check("LOG_UNREAD after reading entry 6 as entry 4 is overwritten", 0xFF & ~(1 << 5 | 1 << 6),
               other_unread)
    regs.cover(READ_WRITE_POINT, same_lost == 2 and other_lost == 3)

    # Drain the log from the next index on
    unread = await regs.read(LOG_UNREAD)
    _, head = await regs.log_status()
    drained = []
    for step in range(ENTRIES):
        index = (head + step) % ENTRIES
        if unread >> index & 1:
            entry = await regs.entry(index)
            check_entry(regs, entry, f"drained entry {index}", distance=4,
                        report_cycle=broadcasts[owner(index, len(broadcasts))] - 1)
            drained.append(entry)
    stamps = [entry.stamp for entry in drained]
    regs.log.info("drained %d entries from index %d, stamps %s", len(drained), head, stamps)
    regs.check("drained entries in write order", sorted(stamps), stamps)
    regs.check("LOG_UNREAD after the drain", 0, await regs.read(LOG_UNREAD))
    regs.check("LOG_LOST after the drain", 3, await regs.read(LOG_LOST))

    # Clear LOG_LOST through bit 9 only
    await regs.write(COUNT_CLEAR, CLEAR_ALL)
    await regs.expect(LOG_LOST, 3, "LOG_LOST after clearing the counters")
    await regs.write(COUNT_CLEAR, CLEAR_LOST, 0x1)
    await regs.expect(LOG_LOST, 3, "LOG_LOST after bit 9 with byte 1 masked")
    await regs.write(COUNT_CLEAR, CLEAR_LOST, 0x2)
    await regs.expect(LOG_LOST, 0, "LOG_LOST after bit 9")

    # Reset clears the flags, LOG_LOST and the copy
    await rollback(env, regs, "rollback before the reset")
    await regs.entry(0)
    await env.reset()
    for address in (LOG_UNREAD, LOG_LOST, LOG_DATA[1], LOG_DATA[2], LOG_STATUS):
        await regs.expect(address, 0, f"{NAMES[address]} after reset")
    for index in (CMP_STATE, CMP_OUTPUT, ROLLBACK, SELFTEST):
        await regs.expect(COUNT_BASE + 4 * index, 0, f"COUNT[{index}] after reset")
    running(env)
    await env.finish()
    regs.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_count_clear_self_tests(dut):
    """A self-test that ends in the cycle before a clearing write is counted, one that ends two cycles before is not."""
    env, regs = await start(dut, seed=73, program_ops=700, budget=5000)
    await env.reset()
    counter = COUNT_BASE + 4 * SELFTEST

    # A period of 2 acts as 4: a comparator self-test ends 1 cycle after its start, the TCM one 4 cycles later
    # ends 3 cycles after its own, so in every 8 cycles self-tests end in the cycles p and p + 6
    await regs.write(SELFTEST_PERIOD, 2)
    await env.run(16)
    first = env.cycle + 4
    samples = []
    for access in range(first, first + 27, 3):
        samples.append((access - 1, await regs.read_at(access, counter)))

    def ending(phase, low, high):
        """Self-tests that end from cycle low to cycle high."""
        return len([cycle for cycle in range(low, high + 1) if (cycle - phase) % 8 in (0, 6)])

    # A read set up in cycle s counts the events up to s - 2
    phases = [phase for phase in range(8)
              if all(v1 - v0 == ending(phase, s0 - 1, s1 - 2) for (s0, v0), (s1, v1) in zip(samples, samples[1:]))]
    regs.log.info("COUNT[8] by setup cycle: %s; comparator self-tests end in the cycles %s modulo 8", samples,
                  phases)
    regs.check("phases modulo 8 that fit self-tests at a period of 2 acting as 4", 1, len(phases))

    # Clear with a self-test ending in w - 1, which is counted, and in w - 2, which is not
    results = {}
    for offset in (1, 2) if len(phases) == 1 else ():
        phase = phases[0]
        clear = env.cycle + 6
        while (clear - offset - phase) % 8:
            clear += 1
        await regs.write_at(clear, COUNT_CLEAR, 1 << SELFTEST)
        value = await regs.read_at(clear + 4, counter)
        expected = ending(phase, clear - 1, clear + 1)
        results[offset] = value == expected
        regs.log.info("self-test ending in w - %d, clearing write in w = %d: COUNT[8] %d, expected %d", offset, clear,
                      value, expected)
        regs.check(f"COUNT[8] read in w + 4 after a clear in w with a self-test ending in w - {offset}", expected,
                   value, clear + 4)
    regs.cover(SELFTEST_POINT, results.get(1) is True and results.get(2) is True)
    await regs.write(SELFTEST_PERIOD, 0)
    running(env)
    await env.finish()
    regs.finish()


# Covered-state singles
async def read_single(bench, expected, channel, register, bit, port=0, control=False):
    """Flip one bit of a file word, read it once, and check the rollback, the read data and the repair."""
    xlen = bench.params["XLEN"]
    tail = f"u_csr.u_file.mem_r[{register}]" if control else f"u_irf.u_file.mem_r[{register}]"
    word = "control register" if control else "register"
    where = f"{channel} {word} {register} bit {bit}" + ("" if control else f" read on port {port}")
    stored = bench.stored(channel, tail)
    fill = await bench.read(LOG_STATUS)
    await bench.flip(channel, tail, (bit,))
    read = await bench.read_once(register, port, control)
    await bench.run(2 * bench.window + 8)
    value = stored & ((1 << xlen) - 1)
    if channel == "pri":
        raw = value ^ (1 << bit) if bit < xlen else value
        bench.check(f"{where}: raw read data in cycle {read}", hex(raw), hex(bench.read_data(read, port, control)))

    # Expect a check-bit single to be repaired and counted with no rollback
    if bit >= xlen:
        bench.check(f"{where}: broadcasts", [], bench.broadcasts(read))
        bench.check(f"{where}: stored word after the repair", hex(stored), hex(bench.stored(channel, tail)))
        expected[PRI_STORE if channel == "pri" else CHK_STORE] += 1
        await bench.check_counts(expected, where)
        bench.check(f"{where}: LOG_STATUS", fill, await bench.read(LOG_STATUS))
        bench.log.info("%s: read in cycle %d, repaired and counted, no rollback", where, read)
        return

    # Expect C = 2 for the primary, and C = 4 for the checker, which reads two cycles later
    k, distance = (read + 2, 2) if channel == "pri" else (read + 4, 4)
    bench.check(f"{where}: broadcasts", [(k, distance)], bench.broadcasts(read))
    replays = bench.reads_of(register, k + 1, bench.cycle, port, control)
    bench.check(f"{where}: reads replayed after the broadcast", True, len(replays) >= 1)
    for cycle, data in replays:
        bench.check(f"{where}: read data in cycle {cycle}", hex(value), hex(data))
    bench.check(f"{where}: stored word after the repair", hex(stored), hex(bench.stored(channel, tail)))

    expected[ROLLBACK] += 1
    expected[PRI_STORE if channel == "pri" else CHK_STORE] += 1
    await bench.check_counts(expected, where)
    entry = await bench.last_entry()
    bench.check_entry(entry, where, distance=distance, store=STORE_PRI if channel == "pri" else STORE_CHK, stamp=k)


async def tag_single(bench, expected, channel, structure, bit=2):
    """Flip one bit of the tag codeword of an idle delayed-write or sparse-buffer entry."""
    n = bench.window
    fill = await bench.read(LOG_STATUS)
    await bench.mid_cycle()
    if structure == "ring":
        slot = (bench.stored(channel, "u_irf.slot_r") + n // 2) % n
        tail = f"u_irf.tag_code_r[{slot}][{bench.params['ISSUE'] - 1}]"
        data_bits = 6
    else:
        tail = "u_csr.tag_code_r[0]"
        data_bits = 7
    stored = bench.stored(channel, tail)
    flipped = bench.cycle + 1
    flip(bench.dut, bench.path(channel, tail), (bit,))
    part = "check" if bit >= data_bits else "tag"
    where = f"{channel} {tail} {part} bit {bit}, flipped in cycle {flipped}"
    await bench.run(2 * n + 8)

    # Expect a check-bit single to be corrected and counted with no rollback
    if bit >= data_bits:
        bench.check(f"{where}: broadcasts", [], bench.broadcasts(flipped))
        bench.check(f"{where}: entry after the correction", hex(stored), hex(bench.stored(channel, tail)))
        expected[PRI_STORE if channel == "pri" else CHK_STORE] += 1
        await bench.check_counts(expected, where)
        bench.check(f"{where}: LOG_STATUS", fill, await bench.read(LOG_STATUS))
        bench.log.info("%s: corrected and counted, no rollback", where)
        return
    distance = 2 if channel == "pri" else 4
    bench.check(f"{where}: broadcasts", [(flipped + 1, distance)], bench.broadcasts(flipped))
    bench.check(f"{where}: entry after the correction", hex(stored), hex(bench.stored(channel, tail)))
    expected[ROLLBACK] += 1
    expected[PRI_STORE if channel == "pri" else CHK_STORE] += 1
    await bench.check_counts(expected, where)
    entry = await bench.last_entry()
    bench.check_entry(entry, where, distance=distance, store=STORE_PRI if channel == "pri" else STORE_CHK,
                      stamp=flipped + 1)


async def scrub_single(bench, expected, channel, register, bit, control=False):
    """Flip one bit of a file word that no core reads and let the scrubber repair it."""
    tail = f"u_csr.u_file.mem_r[{register}]" if control else f"u_irf.u_file.mem_r[{register}]"
    where = f"{channel} {tail} bit {bit}, scrubbed"
    stored = bench.stored(channel, tail)
    fill = await bench.read(LOG_STATUS)
    since = await bench.flip(channel, tail, (bit,))
    await bench.write(SCRUB_INTERVAL, 1)
    await bench.bench.run_until(lambda: bench.stored(channel, tail) == stored, 300 + 2 * SCRUB_WORDS,
                                f"{where}: the repair")
    await bench.write(SCRUB_INTERVAL, 0)
    await bench.run(2 * bench.window + 8)
    bench.log.info("%s: repaired by cycle %d", where, bench.cycle)
    bench.check(f"{where}: broadcasts", [], bench.broadcasts(since))
    expected[PRI_STORE if channel == "pri" else CHK_STORE] += 1
    await bench.check_counts(expected, where)
    bench.check(f"{where}: LOG_STATUS", fill, await bench.read(LOG_STATUS))


@cocotb.test(timeout_time=800, timeout_unit="us")
async def test_store_singles(dut):
    """COUNT[9] and COUNT[10] step once for a single found by a read, a tag check or the scrubber."""
    bench = StoreBench(dut, seed=74)
    await bench.start()
    xlen = bench.params["XLEN"]
    last = bench.params["READ_PORTS"] - 1
    values = [bench.rng.getrandbits(xlen) for _ in range(4)]
    await bench.write_registers(rf=[(0, 5, values[0]), (0, 7, values[1])], csr=[(11, values[2]), (12, values[3])])
    expected = {index: 0 for index in range(COUNT_TOTAL)}
    before = len(bench.problems)

    # Read singles in data bits roll back, those in check bits do not
    await read_single(bench, expected, "pri", 5, bench.rng.randrange(xlen))
    await read_single(bench, expected, "chk", 7, bench.rng.randrange(xlen), port=last)
    await read_single(bench, expected, "pri", 7, bench.rng.randrange(xlen), port=last)
    await read_single(bench, expected, "pri", 7, xlen + bench.rng.randrange(check_bits(bench.params)), port=last)
    await read_single(bench, expected, "chk", 5, xlen + 1)
    await read_single(bench, expected, "pri", 11, bench.rng.randrange(xlen), control=True)
    await read_single(bench, expected, "chk", 12, bench.rng.randrange(xlen), control=True)
    await read_single(bench, expected, "pri", 12, xlen + bench.rng.randrange(check_bits(bench.params)),
                      control=True)

    # Tag singles, corrected in place
    for channel, structure in (("pri", "ring"), ("chk", "ring"), ("pri", "sparse"), ("chk", "sparse")):
        await tag_single(bench, expected, channel, structure)
    await tag_single(bench, expected, "chk", "ring", bit=8)
    await tag_single(bench, expected, "pri", "sparse", bit=11)

    # Scrubbed singles raise no report
    await scrub_single(bench, expected, "pri", 5, bench.rng.randrange(xlen))
    await scrub_single(bench, expected, "chk", 12, xlen + 2, control=True)
    bench.cover(STORE_POINT, len(bench.problems) == before)
    bench.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_held_singles(dut):
    """COUNT[11] steps once for each AW, W, AR and R entry with a corrected single that leaves, and nothing else moves."""
    bench = StoreBench(dut, seed=78)
    await bench.start()
    before = len(bench.problems)
    expected = {index: 0 for index in range(COUNT_TOTAL)}
    for structure in ("aw", "w", "ar"):
        await held_single(bench, structure)
        expected[HELD_SINGLE] += 1
        await bench.check_counts(expected, f"{structure} single")

    # Hold an R burst in its log, flip its second beat, then let the core take both
    width = bench.params["AXI_DATA_W"]
    program = bench.core.program
    opened = {"step": 1 << 30}
    program.ready["r"] = lambda step: step >= opened["step"]
    log = bench.model.logs["r"]
    logged = len(log.entries)
    program.read(0x4D00_0000, 2, at=bench.core.state["step"] + 3, ident=6, data_width=width)
    await bench.bench.run_until(lambda: len(log.entries) == logged + 2, 400, "the R beats logged")
    await bench.run(4)
    slot, path = slot_of(bench.dut, "r", bench.build, 1)
    flip(bench.dut, path, (3,))
    bench.log.info("cycle %d: R beat 1 (slot %d) bit 3 flipped", bench.cycle + 1, slot)
    opened["step"] = bench.core.state["step"] + 2
    await bench.bench.run_until(lambda: log.pointer == logged + 2, 200, "both R beats delivered")
    await bench.run(2 * bench.window + 8)
    expected[HELD_SINGLE] += 1
    await bench.check_counts(expected, "R single")
    bench.check("broadcasts", [], bench.broadcasts(0))
    bench.cover(HELD_POINT, len(bench.problems) == before)
    bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_link_single(dut):
    """COUNT[12] steps once for a response with a corrected payload single that the primary takes."""
    bench = await link_bench(dut, 79)
    env = bench.env
    hub = bench.hub
    upsets = LinkUpsets(bench, "response payload single")
    before = {}
    for index in STORE_COUNTS:
        before[index], _ = await env.apb_read(count_address(index))

    def hold():
        hub.ready = 0.0

    def release():
        hub.ready = 1.0

    since = env.cycle
    await stream_round(bench, upsets, "u_rsp_fifo", hold, release, (20,), False)
    await drain_and_check(bench, upsets, since)
    after = {}
    for index in STORE_COUNTS:
        after[index], _ = await env.apb_read(count_address(index))
    env.log.info("COUNT[9] to COUNT[12] before %s, after %s", before, after)
    for index in STORE_COUNTS:
        step = 1 if index == LINK_SINGLE else 0
        if after[index] != before[index] + step:
            upsets.problems.append(f"COUNT[{index}] {after[index]}, expected {before[index] + step}")
    cover(env.log, LINK_POINT, not upsets.problems)
    env.check()
    upsets.finish()
