"""Checker presentation decoders against the codes of the specification."""

import random

import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import Timer

from unit.commit.held_code import B, IRQ, Layout, ecc_check, r_layout
from unit.tcm.secded_model import CODE_W, DATA_MASK, DATA_W, decode, encode

COP = Layout(0, [("data", 64)])


def cop_word(data):
    """Response codeword: 64 payload bits, then the 8 check bits of the held-field code."""
    return ecc_check(data, 64) << 64 | data


class PresentBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.data_w = int(dut.AXI_DATA_W.value)
        self.ports = int(dut.COP_PORTS.value)
        self.layouts = {"r": r_layout(self.data_w), "b": B, "irq": IRQ}
        self.checked = 0
        dut._log.info("data width %d, %d coprocessor ports", self.data_w, self.ports)

    def random_values(self, name):
        rng = self.rng
        if name == "r":
            return {"id": rng.randrange(16), "data": rng.getrandbits(self.data_w),
                    "resp": rng.randrange(4), "last": rng.randrange(2)}
        if name == "b":
            return {"id": rng.randrange(16), "resp": rng.randrange(4)}
        return {"id": rng.randrange(256)}

    async def present(self, words, cop, tcm=(0, 0, 0)):
        dut = self.dut
        dut.i_tcm_code.value, dut.i_tcm_held.value, dut.i_tcm_poison.value = tcm
        dut.i_r_word.value = words["r"]
        dut.i_b_word.value = words["b"]
        dut.i_irq_word.value = words["irq"]
        packed = 0
        for port, word in enumerate(cop):
            packed |= word << (72 * port)
        dut.i_cop_rsp_word.value = packed
        await Timer(10, unit="ns")

    def outputs(self):
        dut = self.dut
        rsp = int(dut.o_cop_rsp_data.value)
        return {
            "r": {"id": int(dut.o_axi_rid.value), "data": int(dut.o_axi_rdata.value),
                  "resp": int(dut.o_axi_rresp.value), "last": int(dut.o_axi_rlast.value)},
            "b": {"id": int(dut.o_axi_bid.value), "resp": int(dut.o_axi_bresp.value)},
            "irq": {"id": int(dut.o_irq_id.value)},
            "cop": [(rsp >> (64 * port)) & ((1 << 64) - 1) for port in range(self.ports)],
        }

    def check(self, expected, expected_cop, what):
        seen = self.outputs()
        for name in ("r", "b", "irq"):
            assert seen[name] == expected[name], (f"{what}: {name} {seen[name]}, "
                                                  f"expected {expected[name]}")
        assert seen["cop"] == expected_cop, (f"{what}: responses {seen['cop']}, "
                                             f"expected {expected_cop}")
        self.checked += 1


@cocotb.test()
async def test_clean_and_zero(dut):
    """Codewords without flips decode to their data, and zero words to zero."""
    bench = PresentBench(dut, 201)
    zero = {"r": {"id": 0, "data": 0, "resp": 0, "last": 0}, "b": {"id": 0, "resp": 0},
            "irq": {"id": 0}}
    await bench.present({"r": 0, "b": 0, "irq": 0}, [0] * bench.ports)
    bench.check(zero, [0] * bench.ports, "zero words")
    for _ in range(200):
        values = {name: bench.random_values(name) for name in bench.layouts}
        words = {name: bench.layouts[name].pack(values[name]) for name in bench.layouts}
        payloads = [bench.rng.getrandbits(64) for _ in range(bench.ports)]
        await bench.present(words, [cop_word(data) for data in payloads])
        bench.check(values, payloads, "clean words")
    dut._log.info("%d clean presentations decoded", bench.checked)


@cocotb.test()
async def test_single_flips(dut):
    """One flip in every bit position of every codeword is corrected."""
    bench = PresentBench(dut, 202)
    flips = 0
    for name, layout in bench.layouts.items():
        for bit in range(layout.store_w):
            values = {other: bench.random_values(other) for other in bench.layouts}
            words = {other: bench.layouts[other].pack(values[other]) for other in bench.layouts}
            words[name] ^= 1 << bit
            payloads = [bench.rng.getrandbits(64) for _ in range(bench.ports)]
            await bench.present(words, [cop_word(data) for data in payloads])
            bench.check(values, payloads, f"{name} bit {bit} flipped")
            flips += 1
    for port in range(bench.ports):
        for bit in range(72):
            values = {name: bench.random_values(name) for name in bench.layouts}
            words = {name: bench.layouts[name].pack(values[name]) for name in bench.layouts}
            payloads = [bench.rng.getrandbits(64) for _ in range(bench.ports)]
            cop = [cop_word(data) for data in payloads]
            cop[port] ^= 1 << bit
            await bench.present(words, cop)
            bench.check(values, payloads, f"response {port} bit {bit} flipped")
            flips += 1
    dut._log.info("%d single flips corrected", flips)


@cocotb.test()
async def test_double_flips_as_read(dut):
    """Two flips in one codeword leave its data as read."""
    bench = PresentBench(dut, 203)
    rng = bench.rng
    for name, layout in bench.layouts.items():
        for kind in layout.classes():
            for _ in range(20):
                values = {other: bench.random_values(other) for other in bench.layouts}
                words = {other: bench.layouts[other].pack(values[other])
                         for other in bench.layouts}
                words[name] ^= layout.two_flips(rng, kind)
                values[name] = layout.unpack(words[name])
                if name == "irq":
                    values[name] = {"id": values[name]["id"]}
                payloads = [rng.getrandbits(64) for _ in range(bench.ports)]
                await bench.present(words, [cop_word(data) for data in payloads])
                bench.check(values, payloads, f"{name} {kind} with two flips")
        dut._log.info("%s: two flips in each of %s presented as read", name, layout.classes())
    for port in range(bench.ports):
        for _ in range(40):
            payloads = [rng.getrandbits(64) for _ in range(bench.ports)]
            cop = [cop_word(data) for data in payloads]
            cop[port] ^= COP.two_flips(rng, rng.choice(["data", "check"]))
            payloads[port] = cop[port] & ((1 << 64) - 1)
            values = {name: bench.random_values(name) for name in bench.layouts}
            words = {name: bench.layouts[name].pack(values[name]) for name in bench.layouts}
            await bench.present(words, cop)
            bench.check(values, payloads, f"response {port} with two flips")
    dut._log.info("two flips in every response port presented as read")


# Verilator does not apply a force from the testbench, so the coverage run skips this test
@cocotb.test(skip=cocotb.SIM_NAME.lower().startswith("verilator"))
async def test_forced_correction(dut):
    """A forced correction net changes the decoded data by exactly its value."""
    bench = PresentBench(dut, 204)
    rng = bench.rng
    decoders = {"r": dut.u_r_dec, "b": dut.u_b_dec, "irq": dut.u_irq_dec}
    for name, layout in bench.layouts.items():
        values = {other: bench.random_values(other) for other in bench.layouts}
        words = {other: bench.layouts[other].pack(values[other]) for other in bench.layouts}
        payloads = [rng.getrandbits(64) for _ in range(bench.ports)]
        term = 1 << rng.randrange(layout.width)
        decoders[name].correction.value = Force(term)
        await bench.present(words, [cop_word(data) for data in payloads])
        expected = dict(values)
        expected[name] = layout.unpack(words[name] ^ term)
        if name == "irq":
            expected[name] = {"id": expected[name]["id"]}
        bench.check(expected, payloads, f"{name} correction forced to {term:#x}")
        decoders[name].correction.value = Release()
        await bench.present(words, [cop_word(data) for data in payloads])
        bench.check(values, payloads, f"{name} correction released")
        dut._log.info("%s: correction forced to %#x and released", name, term)
    for port in range(bench.ports):
        values = {name: bench.random_values(name) for name in bench.layouts}
        words = {name: bench.layouts[name].pack(values[name]) for name in bench.layouts}
        payloads = [rng.getrandbits(64) for _ in range(bench.ports)]
        term = 1 << 17
        decoder = dut.g_cop[port].u_dec
        decoder.correction.value = Force(term)
        await bench.present(words, [cop_word(data) for data in payloads])
        expected = list(payloads)
        expected[port] ^= term
        bench.check(values, expected, f"response {port} correction forced")
        decoder.correction.value = Release()
        await bench.present(words, [cop_word(data) for data in payloads])
        bench.check(values, payloads, f"response {port} correction released")
        dut._log.info("response %d: correction forced to %#x and released", port, term)


def tcm_expected(code, held, copies):
    """TCM word the checker should see: decoded and voted when held, raw when live."""
    vote = bin(copies & 0b111).count("1") >= 2
    if not held:
        return code & DATA_MASK, int(vote)
    result = decode(code)
    return result.data, int(vote or result.double)


async def check_tcm(bench, code, held, copies, what):
    values = {name: bench.random_values(name) for name in bench.layouts}
    words = {name: bench.layouts[name].pack(values[name]) for name in bench.layouts}
    await bench.present(words, [0] * bench.ports, (code, held, copies))
    seen = (int(bench.dut.o_tcm_data.value), int(bench.dut.o_tcm_poison.value))
    expected = tcm_expected(code, held, copies)
    assert seen == expected, f"{what}: TCM ({seen[0]:016x}, {seen[1]}), expected ({expected[0]:016x}, {expected[1]})"
    bench.checked += 1
    return seen


@cocotb.test()
async def test_tcm_held_word(dut):
    """A held TCM word is decoded and its poison copies voted, and a live word is taken raw."""
    bench = PresentBench(dut, 205)
    rng = bench.rng
    for bit in range(CODE_W):
        data = rng.getrandbits(DATA_W)
        seen = await check_tcm(bench, encode(data) ^ (1 << bit), 1, 0, f"held word, bit {bit} flipped")
        assert seen == (data, 0)
    dut._log.info("held word: every single flip corrected")
    for _ in range(60):
        first, second = rng.sample(range(CODE_W), 2)
        code = encode(rng.getrandbits(DATA_W)) ^ (1 << first) ^ (1 << second)
        for copies in (0b000, 0b111):
            seen = await check_tcm(bench, code, 1, copies, f"held double, bits {first} and {second}")
            assert seen == (code & DATA_MASK, 1)
    dut._log.info("held word: doubles presented as read and poisoned, clean or poisoned copies")
    for copies in range(8):
        data = rng.getrandbits(DATA_W)
        await check_tcm(bench, encode(data), 1, copies, f"clean held word, copies {copies:03b}")
        await check_tcm(bench, encode(data) ^ (1 << 5), 1, copies, f"held single, copies {copies:03b}")
    dut._log.info("held word: one upset poison copy outvoted both ways")
    for bit in range(CODE_W):
        data = rng.getrandbits(DATA_W)
        code = encode(data) ^ (1 << bit)
        seen = await check_tcm(bench, code, 0, 0, f"live word, bit {bit} flipped")
        assert seen == (code & DATA_MASK, 0)
    dut._log.info("live word: taken raw with every single flip, poison low")


# Verilator does not apply a force from the testbench, so the coverage run skips this test
@cocotb.test(skip=cocotb.SIM_NAME.lower().startswith("verilator"))
async def test_tcm_forced_correction(dut):
    """A forced correction net of the TCM decoder changes a held word only."""
    bench = PresentBench(dut, 206)
    data = bench.rng.getrandbits(DATA_W)
    term = 1 << 33
    dut.u_tcm_dec.correction.value = Force(term)
    seen = await check_tcm_forced(bench, encode(data), 1)
    assert seen == (data ^ term, 0), f"held word with a forced correction: {seen}"
    seen = await check_tcm_forced(bench, encode(data), 0)
    assert seen == (data, 0), f"live word with a forced correction: {seen}"
    dut.u_tcm_dec.correction.value = Release()
    await check_tcm(bench, encode(data), 1, 0, "held word, correction released")
    dut._log.info("TCM correction forced to %#x and released", term)


async def check_tcm_forced(bench, code, held):
    values = {name: bench.random_values(name) for name in bench.layouts}
    words = {name: bench.layouts[name].pack(values[name]) for name in bench.layouts}
    await bench.present(words, [0] * bench.ports, (code, held, 0))
    return int(bench.dut.o_tcm_data.value), int(bench.dut.o_tcm_poison.value)
