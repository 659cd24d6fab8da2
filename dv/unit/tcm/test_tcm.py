"""Unit tests of the TCM checker against the cycle model and the SECDED model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

from secded_model import CODE_W, DATA_MASK, DATA_W, encode, syndrome_of_flip
from tcm_model import FREE, TCM_AGE, Inputs, TcmModel

PERIOD_NS = 10
ADDR_W = 16
IDLE = None


def read(addr):
    return ("read", addr)


def write(addr, value):
    return ("write", addr, value)


class TcmBench:
    """Primary, TCM, coordinator and scoreboard around one checker."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.window = int(dut.WINDOW.value)
        self.rng = random.Random(seed)
        self.model = TcmModel(self.window, int(dut.ENTRIES.value))
        self.program = {}
        self.program_fn = None
        self.golden = {}
        self.flips = {}
        self.random_inject = 0.0
        self.random_selftest = 0.0
        self.random_restrobe = 0.0
        self.coordinate = True
        self.reports_seen = 0
        self.words_checked = 0
        self.commits_checked = 0
        self.selftests_seen = 0
        self.restrobes_seen = 0
        self.held_checked = 0
        self.epoch_start()
        dut._log.info("build: WINDOW %d, ENTRIES %d", self.window, self.model.entry_count)

    def epoch_start(self):
        """Cycle numbers restart at zero after every reset."""
        self.t = 0
        self.override = {}
        self.tcm_events = {}
        self.inject = {}
        self.selftest_plan = {}
        self.hooks = {}
        self.pending = None
        self.pcs = {}
        self.broadcasts = {}
        self.restrobes = set()
        self.restrobe_plan = set()
        self.read_golden = {}
        self.read_code = {}
        self.requests = {}
        self.consumed = {}
        self.actual = {}
        self.reports = []
        self.selftests = []
        self.writes = {}
        self.wptr = {}
        self.check_singles = []
        self.held_corrected = []
        self.held_faults = []

    # TCM contents
    def set_word(self, addr, data, flip=0):
        self.golden[addr] = data & DATA_MASK
        self.flips[addr] = flip

    def code_of(self, addr):
        if addr not in self.golden:
            self.golden[addr] = self.rng.getrandbits(DATA_W)
            self.flips[addr] = 0
        return encode(self.golden[addr]) ^ self.flips.get(addr, 0)

    def upset_decoder(self, decoder, bit):
        """Flip one bit of a decoder's codeword register for the current cycle."""
        code = int(self.dut.code_r.value)
        self.dut.code_r.value = code ^ (1 << (decoder * CODE_W + bit))

    # Upsets of the stored history records and entries, mirrored in the model
    def flip_history(self, cycle, bits):
        """Flip bits of the record of a cycle: [71:0] codeword, [74:72] poison copies."""
        slot = self.wptr[cycle + 1]
        handle = self.dut.u_history.mem_r[slot]
        flip = sum(1 << bit for bit in bits)
        handle.value = int(handle.value) ^ flip
        self.model.upset_history(cycle, flip)
        self.dut._log.info("cycle %d: record of cycle %d (slot %d) bits %s flipped", self.t, cycle, slot, bits)

    def flip_entry(self, addr, bits):
        """Flip bits of the live entry of an address: [71:0] codeword, [74:72] poison copies."""
        dut = self.dut
        entries = self.model.entry_count
        addrs = int(dut.entry_addr_r.value)
        lives = int(dut.entry_life_r.value)
        life_w = len(dut.entry_life_r) // entries
        found = [e for e in range(entries)
                 if (addrs >> (ADDR_W * e)) & ((1 << ADDR_W) - 1) == addr
                 and (lives >> (life_w * e)) & ((1 << life_w) - 1)]
        assert len(found) == 1, f"address {addr:#x} is in entries {found}"
        flip = sum(1 << bit for bit in bits)
        code = dut.entry_code_r[found[0]]
        copies = dut.entry_poison_r[found[0]]
        code.value = int(code.value) ^ (flip & ((1 << CODE_W) - 1))
        copies.value = int(copies.value) ^ (flip >> CODE_W)
        self.model.upset_entry(addr, flip & ((1 << CODE_W) - 1), flip >> CODE_W)
        dut._log.info("cycle %d: entry %d of address %#x bits %s flipped", self.t, found[0], addr, bits)

    def at(self, cycle, action):
        self.tcm_events.setdefault(cycle, []).append(action)

    # Discarded cycles of the current epoch
    def discarded(self, cycle):
        if cycle in self.restrobes:
            return True
        return any(k - c <= cycle <= k for k, c in self.broadcasts.items())

    def target_ok(self, k, distance):
        target = k - distance
        if target < 0 or target in self.restrobes:
            return False
        return not any(b - c <= target <= b for b, c in self.broadcasts.items() if b < k)

    def step_at(self, pc):
        if pc in self.program:
            return self.program[pc]
        if self.program_fn is not None:
            return self.program_fn(pc)
        return IDLE

    async def start(self):
        self.dut.i_rst_n.value = 0
        self.drive_idle()
        cocotb.start_soon(Clock(self.dut.i_clk, PERIOD_NS, unit="ns").start())
        await self.next_cycle()
        await self.reset(3)

    async def next_cycle(self):
        """Inputs change 1 ns after the rising edge and outputs are read 7 ns after it."""
        await RisingEdge(self.dut.i_clk)
        await Timer(1, unit="ns")

    def drive_idle(self):
        dut = self.dut
        dut.i_rollback_valid.value = 0
        dut.i_rollback_distance.value = 0
        dut.i_restrobe.value = 0
        dut.i_pri_req.value = 0
        dut.i_pri_addr.value = 0
        dut.i_tcm_rdata.value = 0
        dut.i_selftest_valid.value = 0
        dut.i_selftest_flip.value = 0

    async def reset(self, cycles):
        """Hold reset with traffic offered and check that every valid stays low."""
        dut = self.dut
        self.check_commits()
        for _ in range(cycles):
            dut.i_rst_n.value = 0
            dut.i_pri_req.value = 1
            dut.i_pri_addr.value = self.rng.getrandbits(ADDR_W)
            dut.i_tcm_rdata.value = self.rng.getrandbits(CODE_W)
            dut.i_rollback_valid.value = 0
            dut.i_restrobe.value = 0
            dut.i_selftest_valid.value = 1
            dut.i_selftest_flip.value = 1
            await Timer(6, unit="ns")
            assert int(dut.o_tcm_req.value) == 0, "TCM request in reset"
            assert int(dut.o_report_valid.value) == 0, "report in reset"
            assert int(dut.o_selftest_done.value) == 0, "self-test result in reset"
            await self.next_cycle()
        self.model.reset()
        self.epoch_start()
        dut.i_rst_n.value = 1
        self.drive_idle()

    async def cycle(self):
        dut = self.dut
        t = self.t
        window = self.window

        # TCM writes and upsets of this cycle
        for action in self.tcm_events.pop(t, []):
            action()
        landing = t - window - 1
        if landing in self.writes and not self.discarded(landing):
            addr, value = self.writes[landing]
            self.set_word(addr, value)

        # Re-strobe in the cycle after a broadcast, unless a new broadcast comes
        distance = self.pending
        strobe = (t - 1) in self.broadcasts and distance is None and (
            t in self.restrobe_plan
            or (self.random_restrobe and self.rng.random() < self.random_restrobe)
        )
        self.restrobe_plan.discard(t)
        if strobe:
            self.restrobes.add(t)
            self.restrobes_seen += 1

        # Primary step, restarted after a broadcast and stalled in a re-strobe
        if strobe:
            pc = self.pcs[t - 1]
        elif (t - 1) in self.restrobes:
            pc = self.pcs[t - 2 - self.broadcasts[t - 2]]
        elif (t - 1) in self.broadcasts:
            pc = self.pcs[t - 1 - self.broadcasts[t - 1]]
        else:
            pc = self.pcs.get(t - 1, -1) + 1
        self.pcs[t] = pc
        if strobe:
            step = IDLE
        else:
            step = self.override[t] if t in self.override else self.step_at(pc)
        req = step is not None and step[0] == "read"
        addr = step[1] if req else self.rng.getrandbits(ADDR_W)
        if step is not None and step[0] == "write":
            self.writes[t] = (step[1], step[2])

        # Codeword of the previous request, or noise on an idle bus
        if (t - 1) in self.read_code:
            rdata = self.read_code[t - 1]
        else:
            rdata = self.rng.getrandbits(CODE_W)
        if req:
            self.requests[t] = addr
            self.read_code[t] = self.code_of(addr)
            self.read_golden[t] = self.golden[addr]

        # Broadcast registered by the coordinator in the previous cycle
        if distance is not None:
            self.broadcasts[t] = distance

        # Self-test request
        flip = self.selftest_plan.pop(t, None)
        if flip is None and self.random_selftest and self.rng.random() < self.random_selftest:
            first, second = self.rng.sample(range(CODE_W), 2)
            flip = (1 << first) | ((1 << second) if self.rng.random() < 0.5 else 0)

        dut.i_pri_req.value = int(req)
        dut.i_pri_addr.value = addr
        dut.i_rollback_valid.value = int(distance is not None)
        dut.i_rollback_distance.value = distance or 0
        dut.i_restrobe.value = int(strobe)
        dut.i_tcm_rdata.value = rdata
        dut.i_selftest_valid.value = int(flip is not None)
        dut.i_selftest_flip.value = flip or 0
        self.wptr[t] = int(dut.wptr_r.value)
        hook = self.hooks.pop(t, None)
        if hook is not None:
            hook()
        await Timer(6, unit="ns")

        expect = self.model.cycle(
            Inputs(
                req,
                addr,
                distance is not None,
                distance or 0,
                rdata,
                flip is not None,
                flip or 0,
                strobe,
            )
        )
        self.check_outputs(t, req, addr, expect)
        if strobe:
            assert int(dut.o_pri_poison.value) == 0, f"cycle {t}: poison high in a re-strobe"

        # What the primary consumed, and what it should have been
        data = int(dut.o_pri_data.value)
        poison = int(dut.o_pri_poison.value)
        self.actual[t] = (data, poison)
        if strobe:
            self.consumed[t] = None
        elif (t - 1) in self.restrobes:
            self.consumed[t] = self.consumed.get(t - 2 - self.broadcasts[t - 2])
        elif (t - 1) in self.broadcasts:
            self.consumed[t] = self.consumed.get(t - 1 - self.broadcasts[t - 1])
        else:
            self.consumed[t] = self.read_golden.get(t - 1)

        # Coordinator decision for the next cycle
        decision = self.inject.pop(t + 1, None)
        if decision is None and self.random_inject and self.rng.random() < self.random_inject:
            choices = [c for c in range(1, window + 1) if self.target_ok(t + 1, c)]
            if choices:
                decision = self.rng.choice(choices)
        if int(dut.o_report_valid.value) and self.coordinate:
            decision = max(decision or 0, TCM_AGE + 1)
        if decision is not None:
            assert self.target_ok(t + 1, decision), f"bad target for C = {decision} in {t + 1}"
        self.pending = decision
        self.t += 1
        await self.next_cycle()

    def check_outputs(self, t, req, addr, expect):
        dut = self.dut
        assert int(dut.o_tcm_req.value) == int(req), f"cycle {t}: TCM request not passed through"
        if req:
            assert int(dut.o_tcm_addr.value) == addr, f"cycle {t}: TCM address not passed through"

        valid = int(dut.o_report_valid.value)
        if valid:
            report = (
                bool(int(dut.o_report_double.value)),
                int(dut.o_report_addr.value),
                int(dut.o_report_syndrome.value),
            )
            self.reports.append((t,) + report)
            self.reports_seen += 1
            assert int(dut.o_report_age.value) == TCM_AGE, f"cycle {t}: report age"
        if expect.report is not FREE:
            if expect.report is None:
                assert not valid, f"cycle {t}: unexpected report {self.reports[-1]}"
            else:
                assert valid, f"cycle {t}: missing report {expect.report}"
                assert self.reports[-1][1:] == expect.report, (
                    f"cycle {t}: report {self.reports[-1][1:]} expected {expect.report}"
                )

        # Skew-line word, held-word events and check-bit singles
        seen_skew = (int(dut.o_skew_code.value), int(dut.o_skew_held.value), int(dut.o_skew_poison.value))
        if expect.skew is not FREE:
            assert seen_skew == expect.skew, (
                f"cycle {t}: skew word {seen_skew[0]:018x} held {seen_skew[1]} poison {seen_skew[2]:03b}, "
                f"expected {expect.skew[0]:018x} held {expect.skew[1]} poison {expect.skew[2]:03b}"
            )
        for name, wanted, log in (
            ("o_check_single", expect.check_single, self.check_singles),
            ("o_held_corrected", expect.corrected, self.held_corrected),
            ("o_held_fault", expect.fault, self.held_faults),
        ):
            seen = int(getattr(dut, name).value)
            if seen:
                log.append(t)
            if wanted is not FREE:
                assert seen == int(wanted), f"cycle {t}: {name} {seen}, expected {int(wanted)}"
        if expect.skew is not FREE and expect.skew[1]:
            self.held_checked += 1

        done = int(dut.o_selftest_done.value)
        if expect.selftest is None:
            assert not done, f"cycle {t}: unexpected self-test result"
        else:
            passed = int(dut.o_selftest_pass.value)
            assert done, f"cycle {t}: missing self-test result"
            assert passed == int(expect.selftest), (
                f"cycle {t}: self-test pass {passed}, expected {expect.selftest}"
            )
            self.selftests.append((t, bool(passed)))
            self.selftests_seen += 1

        if expect.data is not None and expect.data is not FREE:
            data = int(dut.o_pri_data.value)
            poison = int(dut.o_pri_poison.value)
            word, flag = expect.data
            assert (data, poison) == (word, int(flag)), (
                f"cycle {t}: {expect.source} word {data:016x} poison {poison}, "
                f"expected {word:016x} poison {int(flag)}"
            )
            self.words_checked += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def drain(self):
        """Let every report and rollback of the traffic so far play out."""
        saved = (self.program_fn, self.random_inject, self.random_selftest)
        self.program_fn, self.random_inject, self.random_selftest = None, 0.0, 0.0
        for cycle in range(self.t, self.t + 4 * self.window + 8):
            self.override[cycle] = IDLE
        await self.run(4 * self.window + 8)
        self.program_fn, self.random_inject, self.random_selftest = saved

    def check_commits(self):
        """Every kept cycle consumed the true word, or a poisoned one."""
        if not self.coordinate:
            return
        horizon = self.t - 2 * self.window - 6
        for cycle, golden in self.consumed.items():
            if golden is None or cycle >= horizon or self.discarded(cycle):
                continue
            data, poison = self.actual[cycle]
            assert poison or data == golden, (
                f"cycle {cycle} kept word {data:016x}, true word {golden:016x}"
            )
            self.commits_checked += 1

    def summary(self):
        self.check_commits()
        self.dut._log.info(
            "checked %d words (%d held), %d reports, %d check-bit singles, %d kept reads, %d self-tests",
            self.words_checked,
            self.held_checked,
            self.reports_seen,
            len(self.check_singles),
            self.commits_checked,
            self.selftests_seen,
        )

    def reports_for(self, addr):
        return [report for report in self.reports if report[2] == addr]


async def setup(dut, seed):
    bench = TcmBench(dut, seed)
    await bench.start()
    await bench.run(4)
    return bench


@cocotb.test()
async def test_single_flips(dut):
    """Every single flip of a data bit reports with age 2 and the replayed read gets the corrected word."""
    bench = await setup(dut, 101)
    spacing = bench.window + 8
    cases = []
    for bit in range(DATA_W):
        addr = 0x1000 + bit
        bench.set_word(addr, bench.rng.getrandbits(DATA_W), 1 << bit)
        pc = 10 + bit * spacing
        bench.program[pc] = read(addr)
        cases.append((bit, addr, pc))
    await bench.run(10 + DATA_W * (spacing + 5) + 20)
    await bench.drain()

    for bit, addr, pc in cases:
        reports = bench.reports_for(addr)
        assert len(reports) == 1, f"bit {bit}: {len(reports)} reports"
        cycle, double, _, syndrome = reports[0]
        reads = sorted(t for t, a in bench.requests.items() if a == addr)
        assert cycle == reads[0] + 2, f"bit {bit}: report in {cycle}, request in {reads[0]}"
        assert not double, f"bit {bit}: reported as double"
        assert syndrome == syndrome_of_flip(1 << bit), f"bit {bit}: syndrome {syndrome:02x}"
        assert bench.broadcasts.get(cycle + 1) == TCM_AGE + 1
        replayed = cycle + 2
        assert bench.requests.get(replayed) == addr, f"bit {bit}: no replayed read in {replayed}"
        corrected = (bench.golden[addr], 0)
        assert bench.actual[replayed + 1] == corrected, f"bit {bit}: replayed read not corrected"
    assert not bench.check_singles, f"check-bit singles counted in {bench.check_singles}"
    dut._log.info("64 data-bit single flips reported and corrected on replay")
    bench.summary()


@cocotb.test()
async def test_check_bit_singles(dut):
    """A single in a check bit is counted, with no report and no entry, and its record replays clean."""
    bench = await setup(dut, 111)
    window = bench.window
    for bit in range(DATA_W, CODE_W):
        addr = 0x1100 + bit
        word = bench.rng.getrandbits(DATA_W)
        bench.set_word(addr, word, 1 << bit)
        q = bench.t + 4
        for cycle in range(bench.t, q + window + 8):
            bench.override[cycle] = IDLE
        bench.override[q] = read(addr)
        bench.override[q + 2] = read(addr)
        k = q + 6
        bench.inject[k] = k - q - 1
        await bench.run(k + 3 - bench.t)
        assert not bench.reports_for(addr), f"bit {bit}: reported {bench.reports_for(addr)}"
        assert q + 2 in bench.check_singles and q + 4 in bench.check_singles, (
            f"bit {bit}: check-bit singles counted in {bench.check_singles}"
        )
        assert bench.actual[q + 1] == (word, 0) and bench.actual[q + 3] == (word, 0)
        assert bench.actual[k + 1] == (word, 0), f"bit {bit}: replay of cycle {q + 1} got {bench.actual[k + 1]}"
        assert k + 1 not in bench.held_corrected, f"bit {bit}: the record was not kept corrected"
        await bench.drain()
    dut._log.info("8 check-bit singles counted, never reported, and their records replayed clean")
    bench.summary()


@cocotb.test()
async def test_double_flips(dut):
    """Double flips report as double and the replayed read is poisoned."""
    bench = await setup(dut, 202)
    rng = random.Random(7)
    pairs = [(a, b) for a in range(DATA_W, CODE_W) for b in range(a + 1, CODE_W)]
    pairs += [tuple(sorted(rng.sample(range(CODE_W), 2))) for _ in range(90)]
    pairs += [(bit, bit + 1) for bit in range(0, CODE_W - 1, 7)]
    spacing = bench.window + 8
    cases = []
    for index, (first, second) in enumerate(pairs):
        addr = 0x2000 + index
        flip = (1 << first) | (1 << second)
        bench.set_word(addr, bench.rng.getrandbits(DATA_W), flip)
        pc = 10 + index * spacing
        bench.program[pc] = read(addr)
        cases.append((flip, addr))
    await bench.run(10 + len(pairs) * (spacing + 5) + 20)
    await bench.drain()

    for flip, addr in cases:
        reports = bench.reports_for(addr)
        assert len(reports) == 1, f"flip {flip:x}: {len(reports)} reports"
        cycle, double, _, syndrome = reports[0]
        assert double and syndrome == syndrome_of_flip(flip)
        replayed = cycle + 2
        assert bench.requests.get(replayed) == addr
        data, poison = bench.actual[replayed + 1]
        assert poison == 1, f"flip {flip:x}: replayed read not poisoned"
        assert data == (encode(bench.golden[addr]) ^ flip) & DATA_MASK
    dut._log.info("%d double flips reported and poisoned on replay", len(pairs))
    bench.summary()


@cocotb.test()
async def test_r1_other_address_in_broadcast(dut):
    """A different address read in the broadcast cycle does not steal the correction."""
    bench = await setup(dut, 303)
    window = bench.window
    first, other = 0x0A0A, 0x0B0B
    bench.set_word(first, 0x1111_2222_3333_4444, 1 << 17)
    bench.set_word(other, 0x5555_6666_7777_8888)
    start = 10
    bench.program[start] = read(first)
    bench.program[start + 3] = read(other)
    later = start + 3 + window + 4
    bench.program[later] = read(first)
    await bench.run(start + 8)

    report, broadcast = start + 2, start + 3
    assert [r[0] for r in bench.reports_for(first)] == [report]
    assert bench.broadcasts.get(broadcast) == 3
    assert bench.requests.get(broadcast) == other, "broadcast cycle must read the other address"
    assert bench.requests.get(broadcast + 1) == first, "replay must read the first address again"
    assert bench.actual[broadcast + 2] == (0x1111_2222_3333_4444, 0)
    dut._log.info("corrected word reached the replayed read in cycle %d", broadcast + 2)

    # The entry has expired by the time the program reads the word again
    await bench.run(window + 12)
    reads = sorted(t for t, a in bench.requests.items() if a == first)
    assert reads[-1] >= broadcast + window
    assert len(bench.reports_for(first)) == 2, "a read after expiry must start a new correction"
    dut._log.info("entry freed, read in cycle %d starts a new correction", reads[2])
    await bench.drain()
    bench.summary()


@cocotb.test()
async def test_replace_oldest(dut):
    """With every entry live a new error replaces the oldest, which a read in that cycle misses."""
    bench = await setup(dut, 909)
    bench.coordinate = False
    words = {
        0x0A00: 0xAAAA_0000_0000_000A,
        0x0B00: 0xBBBB_0000_0000_000B,
        0x0C00: 0xCCCC_0000_0000_000C,
    }
    for bit, (addr, word) in enumerate(words.items()):
        bench.set_word(addr, word, 1 << (bit + 30))
    s = bench.t + 2
    for cycle in range(bench.t, s + 12):
        bench.override[cycle] = IDLE
    bench.override[s] = read(0x0A00)
    bench.override[s + 1] = read(0x0B00)
    bench.override[s + 2] = read(0x0C00)
    bench.override[s + 4] = read(0x0A00)
    bench.override[s + 5] = read(0x0B00)
    bench.override[s + 6] = read(0x0C00)
    await bench.run(s + 10 - bench.t)
    assert [r[0] for r in bench.reports] == [s + 2, s + 3, s + 4, s + 6], f"reports {bench.reports}"
    raw = (words[0x0A00] ^ (1 << 30), 0)
    assert bench.actual[s + 5] == raw, "read in the replacing cycle must get the raw word"
    assert bench.actual[s + 6] == (words[0x0B00], 0), "second entry must still be live"
    assert bench.actual[s + 7] == (words[0x0C00], 0), "new entry must serve the third word"
    dut._log.info("oldest entry replaced, a read in the same cycle went to the TCM")
    bench.summary()


@cocotb.test()
async def test_replayed_input(dut):
    """Cycle k + 1 presents the word of cycle k - C for every C, with a read in flight."""
    bench = await setup(dut, 404)
    window = bench.window
    base = 0x3000

    async def one_rollback(distance, flavour):
        start = bench.t + 2 * window + 4
        k = start + window + 2
        bench.program_fn = None
        for pc in range(start, k + 2):
            bench.override[pc] = read(base + pc % 251)
        for pc in range(start, k + 2):
            bench.set_word(base + pc % 251, bench.rng.getrandbits(DATA_W))
        source = k - distance - 1
        if flavour == "single":
            bench.flips[base + source % 251] = 1 << bench.rng.randrange(CODE_W)
        elif flavour == "double":
            first, second = bench.rng.sample(range(CODE_W), 2)
            bench.flips[base + source % 251] = (1 << first) | (1 << second)
        elif flavour == "entry":
            # An earlier error leaves an entry that the read of k - C - 1 hits
            addr = 0x3F00
            bench.set_word(addr, bench.rng.getrandbits(DATA_W), 1 << 5)
            bench.override[source - 4] = read(addr)
            bench.override[source] = read(addr)
        bench.inject[k] = distance
        await bench.run(k + 2 - bench.t)
        assert bench.broadcasts.get(k) == distance
        expected = bench.actual[k - distance]
        if flavour == "single":
            expected = (bench.golden[bench.requests[source]], 0)
        elif flavour == "double":
            expected = (expected[0], 1)
        elif flavour == "entry":
            cycles = [r[0] for r in bench.reports_for(0x3F00) if r[0] >= source - 4]
            assert cycles == [source - 2], f"read of k - C - 1 missed the entry, reports {cycles}"
        assert bench.actual[k + 1] == expected, (
            f"C = {distance} {flavour}: cycle k + 1 got {bench.actual[k + 1]}, expected {expected}"
        )
        assert bench.consumed[k + 1] == bench.golden[bench.requests[source]]
        dut._log.info("C = %d (%s): cycle k + 1 presented the word of k - C", distance, flavour)
        await bench.drain()

    for distance in range(1, window + 1):
        await one_rollback(distance, "clean")
    for distance in range(1, window + 1):
        await one_rollback(distance, "entry")
    await one_rollback(1, "single")
    await one_rollback(1, "double")
    bench.summary()


@cocotb.test()
async def test_restrobe_replay(dut):
    """A re-strobe in k + 1 delays the word of k - C to k + 2, for C = 3, N - 1 and N."""
    bench = await setup(dut, 414)
    window = bench.window
    base = 0x3400

    async def one_rollback(distance, flavour):
        start = bench.t + 2 * window + 4
        k = start + window + 2
        bench.program_fn = None
        for cycle in range(start, k + 4):
            if cycle != k + 1:
                bench.override[cycle] = read(base + cycle % 251)
                bench.set_word(base + cycle % 251, bench.rng.getrandbits(DATA_W))
        source = k - distance - 1
        if flavour == "single":
            bench.flips[base + source % 251] = 1 << bench.rng.randrange(CODE_W)
        elif flavour == "double":
            first, second = bench.rng.sample(range(CODE_W), 2)
            bench.flips[base + source % 251] = (1 << first) | (1 << second)

        # Leave the report of an upset word without its own rollback, so that
        # the broadcast in k can restore the cycle that received it
        bench.coordinate = flavour == "clean"
        bench.inject[k] = distance
        bench.restrobe_plan.add(k + 1)
        await bench.run(k + 4 - bench.t)
        assert bench.broadcasts.get(k) == distance and k + 1 in bench.restrobes
        assert k + 1 not in bench.requests, "request in the re-strobe cycle"
        assert bench.actual[k + 1][1] == 0, "poison high in the re-strobe cycle"
        expected = bench.actual[k - distance]
        if flavour == "single":
            expected = (bench.golden[bench.requests[source]], 0)
        elif flavour == "double":
            expected = (expected[0], 1)
        assert bench.actual[k + 2] == expected, (
            f"C = {distance} {flavour}: cycle k + 2 got {bench.actual[k + 2]}, expected {expected}"
        )
        assert bench.consumed[k + 2] == bench.golden[bench.requests[source]]

        # A request in k + 2 is answered live in k + 3
        assert bench.actual[k + 3] == (bench.golden[bench.requests[k + 2]], 0)
        dut._log.info("C = %d (%s): word of k - C presented in k + 2", distance, flavour)
        await bench.drain()
        bench.coordinate = True

    distances = sorted({3, window - 1, window})
    for distance in distances:
        for flavour in ("clean", "single", "double"):
            await one_rollback(distance, flavour)
    for distance in range(1, window + 1):
        await one_rollback(distance, "clean")
    bench.summary()


@cocotb.test()
async def test_entry_expiry(dut):
    """An entry that is never read again expires, and the new TCM word is seen."""
    bench = await setup(dut, 505)
    window = bench.window

    # Changed word: the TCM is rewritten in the first cycle after expiry
    addr = 0x4444
    bench.set_word(addr, 0xDEAD_BEEF_0000_0001, 1 << 40)
    q = bench.t + 4
    k = q + 3
    bench.override[q] = read(addr)
    for cycle in range(q + 1, k + window + 4):
        bench.override.setdefault(cycle, IDLE)
    bench.at(k + window, lambda: bench.set_word(addr, 0x0123_0000_4567_0000))
    bench.override[k + window] = read(addr)
    bench.override[k + window + 2] = read(addr)
    await bench.run(k + window + 6 - bench.t)
    assert [r[0] for r in bench.reports_for(addr)] == [q + 2]
    assert bench.broadcasts.get(k) == 3
    for cycle in (k + window + 1, k + window + 3):
        assert bench.actual[cycle] == (0x0123_0000_4567_0000, 0), f"cycle {cycle} saw the old word"
    dut._log.info("read in k + N sees the rewritten word")

    # Unchanged bad word: the last live cycle hits, the next one corrects again
    addr = 0x5555
    bench.set_word(addr, 0xCAFE_F00D_0000_0002, 1 << 46)
    q = bench.t + 4
    k = q + 3
    bench.override[q] = read(addr)
    for cycle in range(q + 1, k + window + 4):
        bench.override.setdefault(cycle, IDLE)
    bench.override[k + window - 1] = read(addr)
    bench.override[k + window] = read(addr)
    await bench.run(k + window + 3 - bench.t)
    corrected = (0xCAFE_F00D_0000_0002, 0)
    assert bench.actual[k + window] == corrected, "last live cycle missed the entry"
    assert [r[0] for r in bench.reports_for(addr)] == [q + 2, k + window + 2]
    dut._log.info("read in k + N - 1 hits, read in k + N starts a new correction")
    await bench.drain()
    bench.summary()


@cocotb.test()
async def test_squashed_requests(dut):
    """Requests in discarded cycles make no report and no entry."""
    bench = await setup(dut, 606)
    window = bench.window
    cases = []
    for offset in (0, 1, 2):
        for distance in range(1, window + 1):
            cases.append((offset, distance))

    for index, (offset, distance) in enumerate(cases):
        addr = 0x6000 + index
        bench.set_word(addr, bench.rng.getrandbits(DATA_W), 1 << bench.rng.randrange(DATA_W))
        q = bench.t + window + 4
        for cycle in range(bench.t, q + 12):
            bench.override[cycle] = IDLE
        bench.override[q] = read(addr)
        bench.override[q + 6] = read(addr)
        bench.inject[q + offset] = distance
        await bench.run(q + 12 - bench.t)
        cycles = [r[0] for r in bench.reports_for(addr)]
        if offset == 2 and distance == 1:
            assert cycles[0] == q + 2, f"C = 1 in q + 2 must keep the report, got {cycles}"
        else:
            case = f"broadcast in q + {offset}, C = {distance}"
            assert q + 2 not in cycles, f"{case}: squashed request reported"
            assert q + 8 in cycles, f"{case}: squashed request left an entry"
        await bench.drain()
    dut._log.info("%d broadcast positions and distances checked", len(cases))
    bench.summary()


@cocotb.test()
async def test_selftest(dut):
    """Each decoder passes every single and double self-test while traffic runs."""
    bench = await setup(dut, 707)
    pool = [0x7000 + index for index in range(12)]
    for addr in pool:
        bench.set_word(addr, bench.rng.getrandbits(DATA_W))

    def traffic(pc):
        rng = random.Random(pc * 7919 + 17)
        return read(rng.choice(pool)) if rng.random() < 0.6 else IDLE

    bench.program_fn = traffic
    rng = random.Random(11)
    flips = [1 << bit for bit in range(CODE_W)]
    for _ in range(60):
        first, second = rng.sample(range(CODE_W), 2)
        flips.append((1 << first) | (1 << second))
    cycle = bench.t + 2
    for index, flip in enumerate(flips):
        bench.selftest_plan[cycle] = flip
        cycle += 1 if index % 3 else 2
    # Upsets during the self-tests keep the serving decoder busy
    for index in range(8):
        addr = pool[index]
        flip = 1 << (addr % CODE_W)
        bench.at(bench.t + 20 + 25 * index, lambda a=addr, f=flip: bench.flips.__setitem__(a, f))
    await bench.run(cycle - bench.t + 6)
    await bench.drain()
    assert bench.selftests_seen == len(flips) and all(passed for _, passed in bench.selftests)
    dut._log.info("%d self-tests passed on alternating decoders", len(flips))

    # A fault in one decoder's codeword copy fails exactly that decoder's tests
    bench.program_fn = lambda pc: IDLE
    for decoder in (0, 1):
        bench.model.faulty[decoder] = "extra_flip"
        results = {}
        for bit in (3, 40, 66, 71):
            for _ in range(2):
                tested = bench.model.tested_decoder()
                bench.selftest_plan[bench.t] = 1 << bit
                if tested == decoder:
                    extra = (bit + 9) % CODE_W
                    bench.hooks[bench.t + 1] = lambda d=decoder, b=extra: bench.upset_decoder(d, b)
                await bench.run(4)
                results.setdefault(tested, []).append(bench.selftests[-1][1])
        bench.model.faulty.clear()
        assert not any(results[decoder]), f"decoder {decoder} passed with a fault: {results}"
        assert all(results[1 - decoder]), f"decoder {1 - decoder} failed: {results}"
        dut._log.info("fault in decoder %d found by its own self-tests only", decoder)
    bench.summary()


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-traffic drops every entry, and a read in the first cycle after reset works."""
    bench = await setup(dut, 808)
    window = bench.window
    addr = 0x0808
    bench.set_word(addr, 0x0F0F_0F0F_0F0F_0F0F, 1 << 2)
    q = bench.t
    bench.override[q] = read(addr)
    for cycle in range(q + 1, q + 5):
        bench.override[cycle] = read(0x0900 + cycle)
    await bench.run(6)
    assert [r[0] for r in bench.reports_for(addr)] == [q + 2]

    # Reset while the entry is live and the replay is running
    await bench.reset(2)
    bench.override[0] = read(addr)
    bench.override[1] = IDLE
    bench.override[2] = IDLE
    bench.override[4] = read(addr)
    await bench.run(3)
    cycles = [r[0] for r in bench.reports_for(addr)]
    assert cycles == [2], "read after reset must not hit an old entry"
    await bench.run(4)
    assert bench.actual[5] == (0x0F0F_0F0F_0F0F_0F0F, 0)
    await bench.drain()

    # Reset with a self-test and a report in flight
    bench.selftest_plan[bench.t] = 1 << 11
    bench.set_word(addr + 1, 0x1234, 1 << 12)
    bench.override[bench.t] = read(addr + 1)
    await bench.run(2)
    await bench.reset(1)
    await bench.run(window + 6)
    assert not bench.reports and not bench.selftests, "a result from before reset came out"
    bench.summary()


async def random_run(dut, seed, cycles):
    bench = await setup(dut, seed)
    await random_run_on(bench, seed, cycles)


async def random_run_on(bench, seed, cycles):
    window = bench.window
    rng = random.Random(seed)
    pool = [0x8000 + index * 3 for index in range(10)]
    for addr in pool:
        bench.set_word(addr, rng.getrandbits(DATA_W))
    last_write = {addr: -100 for addr in pool}
    steps = {}

    def program(pc):
        # Reads of an address wait until its last write has landed
        while len(steps) <= pc:
            index = len(steps)
            roll = rng.random()
            ready = [a for a in pool if index - last_write[a] > window + 2]
            if roll < 0.5 and ready:
                steps[index] = read(rng.choice(ready))
            elif roll < 0.58:
                addr = rng.choice(pool)
                steps[index] = write(addr, rng.getrandbits(DATA_W))
                last_write[addr] = index
            else:
                steps[index] = IDLE
        return steps[pc]

    def upset():
        addr = rng.choice(pool)
        flip = bench.flips.get(addr, 0)
        if bin(flip).count("1") < 2:
            bit = rng.randrange(CODE_W)
            if not (flip >> bit) & 1:
                bench.flips[addr] = flip | (1 << bit)

    for cycle in range(20, cycles, 11):
        bench.at(cycle + rng.randrange(11), upset)
    bench.program_fn = program
    bench.random_inject = 0.02
    bench.random_selftest = 0.03
    await bench.run(cycles)
    await bench.drain()
    bench.summary()
    assert bench.reports_seen > 10 and bench.selftests_seen > 10


@cocotb.test()
async def test_random_a(dut):
    """Random reads, writes, upsets, rollbacks and self-tests, seed 1."""
    await random_run(dut, 1, 4000)


@cocotb.test()
async def test_random_b(dut):
    """Random reads, writes, upsets, rollbacks and self-tests, seed 2."""
    await random_run(dut, 2, 4000)


@cocotb.test()
async def test_random_restrobe(dut):
    """Random traffic with a re-strobe after about half of the broadcasts, seed 3."""
    bench = await setup(dut, 3)
    bench.random_restrobe = 0.5
    await random_run_on(bench, 3, 4000)
    dut._log.info("%d re-strobes", bench.restrobes_seen)
    assert bench.restrobes_seen > 20


@cocotb.test()
async def test_entry_upsets(dut):
    """Upsets in a live entry's codeword and poison copies end corrected, outvoted or poisoned."""
    bench = await setup(dut, 121)
    bench.coordinate = False
    cases = [
        ("correction", [7], "corrected"),
        ("correction", [68], "corrected"),
        ("correction", [CODE_W + 1], "clean"),
        ("correction", [3, 50], "upset"),
        ("poison", [20], "poisoned"),
        ("poison", [CODE_W + 2], "poisoned"),
    ]
    for index, (kind, bits, outcome) in enumerate(cases):
        addr = 0x2200 + index
        word = bench.rng.getrandbits(DATA_W)
        flip = (1 << 9) if kind == "correction" else (1 << 9) | (1 << 40)
        bench.set_word(addr, word, flip)
        q = bench.t + 4
        for cycle in range(bench.t, q + 12):
            bench.override[cycle] = IDLE
        bench.override[q] = read(addr)
        bench.override[q + 4] = read(addr)
        bench.override[q + 6] = read(addr)
        bench.inject[q + 3] = 3
        bench.hooks[q + 6] = lambda a=addr, b=bits: bench.flip_entry(a, b)
        await bench.run(q + 10 - bench.t)
        assert [r[0] for r in bench.reports_for(addr)] == [q + 2], f"{kind}: reports {bench.reports_for(addr)}"
        data, poison = bench.actual[q + 7]
        what = f"{kind} entry, bits {bits}"
        if outcome in ("corrected", "clean"):
            assert (data, poison) == (word, 0), f"{what}: got ({data:016x}, {poison})"
        else:
            assert poison == 1, f"{what}: not poisoned"
        # A third flip in a poisoned double can decode as a single, which the model predicts
        if outcome != "poisoned":
            assert (q + 7 in bench.held_corrected) == (outcome == "corrected"), (
                f"{what}: held corrections {bench.held_corrected}"
            )
        assert (q + 8 in bench.held_faults) == (outcome == "upset"), f"{what}: held faults {bench.held_faults}"
        dut._log.info("%s: %s", what, outcome)
        await bench.drain()
    bench.summary()


@cocotb.test()
async def test_history_upsets(dut):
    """Upsets in the record of cycle k - C end corrected, outvoted or poisoned in k + 1."""
    bench = await setup(dut, 131)
    bench.coordinate = False
    window = bench.window
    cases = [
        ("clean", [11], "corrected"),
        ("clean", [70], "corrected"),
        ("clean", [CODE_W], "clean"),
        ("clean", [0, 63], "upset"),
        ("double", [5], "poisoned"),
        ("double", [CODE_W + 1], "poisoned"),
    ]
    base = 0x2400
    for index, (kind, bits, outcome) in enumerate(cases):
        distance = 1 + index % window
        start = bench.t + 4
        k = start + window + 2
        for cycle in range(bench.t, k + 4):
            bench.override[cycle] = read(base + cycle % 97)
            bench.set_word(base + cycle % 97, bench.rng.getrandbits(DATA_W))
        source = k - distance - 1
        addr = base + source % 97
        if kind == "double":
            bench.flips[addr] = (1 << 2) | (1 << 44)
        bench.inject[k] = distance
        bench.hooks[k + 1] = lambda c=k - distance, b=bits: bench.flip_history(c, b)
        await bench.run(k + 3 - bench.t)
        data, poison = bench.actual[k + 1]
        what = f"C = {distance}, {kind} record, bits {bits}"
        if outcome in ("corrected", "clean"):
            assert (data, poison) == (bench.golden[addr], 0), f"{what}: got ({data:016x}, {poison})"
        else:
            assert poison == 1, f"{what}: not poisoned"
        # A third flip in a poisoned double can decode as a single, which the model predicts
        if outcome != "poisoned":
            assert (k + 1 in bench.held_corrected) == (outcome == "corrected"), (
                f"{what}: held corrections {bench.held_corrected}"
            )
        assert (k + 2 in bench.held_faults) == (outcome == "upset"), f"{what}: held faults {bench.held_faults}"
        dut._log.info("%s: %s", what, outcome)
        bench.flips.pop(addr, None)
        await bench.drain()
    bench.summary()
