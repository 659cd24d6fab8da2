# TCM checker tests

import cocotb

from pmltb.cover import cover
from pmltb.refmodel_boundary import secded_encode
from pmltb.soc import TCM_BASE, BoundaryBench

SEED = 31


def build_of(dut):
    return "small" if "small" in dut._name else "large"


def tcm_write(program, word_address, value, step, width):
    """Write one TCM word through the egress with an 8-byte AXI write."""
    address = TCM_BASE + 8 * word_address
    lane = (address % (width // 8)) // 8
    program.write(address, [(value << (64 * lane), 0xFF << (8 * lane))], at=step, size=3, data_width=width)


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
    cover(bench.log, "Single, double and check-bit TCM errors, each with C = 3",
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
    """Single flip of a check bit: reported and corrected like a data bit."""
    await flip_case(dut, (66,))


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
