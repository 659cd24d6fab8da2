# Random error stress

import os
import random

import cocotb
from cocotb.triggers import FallingEdge

from pmltb.cover import cover
from pmltb.core import read_int
from pmltb.env import build_of, make_env
from pmltb.held import flip
from pmltb.stress import Cover, StressBench
from test_lockstep import silent_restore_flip
from test_regs import (CAUSE_STORE, CSR_TAG, CSR_WORD, RF_TAG, RF_WORD, SCRUB_INTERVAL, SCRUB_READ, STATUS,
                       STORE_DOUBLE, STORE_DOUBLE_CHK, StoreBench, check_bits)

# Cycles of each seed, STRESS_CYCLES in the environment for a longer run
CYCLES = int(os.environ.get("STRESS_CYCLES", "7000"))
RUNS = 3
MODULE_COVER = Cover()
DONE = []


def run_seed(index):
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1")) * 1000 + index


async def stress(dut, index):
    seed = run_seed(index)
    build = build_of(dut)
    bench = StressBench(dut, build, seed, CYCLES, MODULE_COVER)
    await bench.start()
    await bench.run()
    DONE.append(index)

    # List the cover points reached so far by the tests of this module
    bench.log.info("stress: cover points after %d of %d seeds:", len(DONE), RUNS)
    for name, count in MODULE_COVER.lines(build):
        if len(DONE) == RUNS:
            cover(bench.log, f"stress: {name}", count > 0)
        else:
            bench.log.info("  %-66s %d", name, count)
    failures = bench.failures()
    for text in failures[:12]:
        bench.log.error("stress: %s", text)
    assert not failures, f"{len(failures)} failure(s), first: {failures[0]}"


@cocotb.test()
async def test_stress_0(dut):
    """Random errors, resets and backpressure on the first seed of the job."""
    await stress(dut, 0)


@cocotb.test()
async def test_stress_1(dut):
    """Random errors, resets and backpressure on the second seed of the job."""
    await stress(dut, 1)


@cocotb.test()
async def test_stress_2(dut):
    """Random errors, resets and backpressure on the third seed of the job."""
    await stress(dut, 2)


@cocotb.test()
async def test_link_up_after_escalation(dut):
    """After an escalation that follows crossing rollbacks, and a core reset, every link comes up again."""
    bench = StressBench(dut, build_of(dut), 5, 0, Cover())
    env = bench.env
    await bench.start()
    await env.reset()
    stuck = []

    # Answer each rollback command of port 0 with an own rollback a little later
    answer = {"delay": None}

    def own_after_command(port, p, now, sample, drive):
        if port == 0 and sample["rb_valid"] == 1 and answer["delay"] is not None:
            bench.port.cops[0].roll_back_at(p + answer["delay"], 1)
            answer["delay"] = None

    bench.port.watchers.append(own_after_command)
    for round_index, delay in enumerate((1, 2, 1, 3)):
        await env.run(60)
        if stuck:
            break
        await env.run_until(lambda: bench.hub.outstanding(0) >= 1, 200, "a request outstanding")

        # Roll the hub back, answer its command with an own rollback, roll back again and escalate
        answer["delay"] = delay
        first = env.inject("pri", "state", bit=env.pri.layout.trace_offset + round_index)
        await env.wait_cycle(first.broadcast + 5)
        env.chk.inject_state_flip(env.chk.layout.trace_offset + 40 + round_index)
        env.ref.state_flips[("chk", env.cycle + 1)] = 1 << (env.chk.layout.trace_offset + 40 + round_index)
        await env.run(8)

        # Keep the check bits of the bad restore, so that the state group escalates by distance in both
        # builds. The rollback of a one-bit flip's restore check reloads the snapshot in Large.
        silent_restore_flip(env.pri, env.rng)
        env.inject("pri", "output", "rf_write")
        await env.run_until(lambda: env.ref.safe_from is not None, 100, "the escalation")
        bench.log.info("round %d: broadcasts %s, escalation in cycle %d (%s)", round_index,
                       sorted(env.ref.broadcasts.items()), env.ref.safe_from, env.ref.safe_cause)
        await env.run(40)
        await env.reset()
        up = {}

        def ready():
            mask = read_int(dut.o_pri_cop_req_ready) or 0
            for port in range(bench.ports):
                if (mask >> port) & 1 and port not in up:
                    up[port] = env.cycle
            return len(up) == bench.ports

        for _ in range(200):
            if ready():
                break
            await env.run(1)
        bench.log.info("round %d (own rollback %d port cycles after the command): links up in cycles %s",
                       round_index, delay, up)
        if len(up) < bench.ports:
            stuck.append(f"round {round_index}: port(s) {[p for p in range(bench.ports) if p not in up]} "
                         f"not up within 200 cycles of the reset")
    for text in stuck:
        bench.log.error("%s", text)
    assert not stuck, stuck[0]


@cocotb.test()
async def test_tcm_copy_of_a_copy(dut):
    """A rollback to the cycle after a broadcast presents there the TCM word that cycle received."""
    env = await make_env(dut, seed=7, program_ops=3000, budget=20000, profile={"tcm": 0.8, "alu": 0.2})
    wrong = []
    for round_index in range(8):
        await env.quiet()
        await env.run(round_index % 2)

        # Roll back once, from a TCM error or a comparator fault, with TCM reads in flight
        start = env.cycle
        if round_index % 4 < 2:
            env.inject("pri", "output", "rf_write")
        else:
            env.soc.inject_flip(bits=(5 + round_index,))
        await env.run_until(lambda: any(k > start for k in env.ref.broadcasts), 300, "the first rollback")
        first = min(k for k in env.ref.broadcasts if k > start)

        # Flip a primary output in the cycle after the broadcast, so that the next target is that cycle
        await env.wait_cycle(first)
        env.inject("pri", "output", "rf_write")
        await env.run(12)
        later = sorted((k, c) for k, c in env.ref.broadcasts.items() if k > first)
        request = env.ref.boundary.tcm_requests.get(first, (False, 0))[0]
        env.log.info("round %d: rollback k=%d C=%d with%s a TCM request in it, then %s", round_index, first,
                     env.ref.broadcasts[first], "" if request else "out", later)
        if later[:1] != [(first + 5, 4)]:
            wrong.append(f"round {round_index}: expected k={first + 5} C=4 after k={first}, seen {later}")
    env.check()
    assert not wrong, wrong[0]


# Covered-state upsets under scripted register traffic
class CoveredStress:
    """Random register traffic on the scripted core, with flipped bits in the covered storage of both channels."""

    def __init__(self, dut, seed, steps):
        self.bench = StoreBench(dut, seed, limit=20 * steps + 20000)
        self.rng = random.Random(f"covered-{seed}")
        self.seed = seed
        self.steps = steps
        self.params = self.bench.params
        self.window = self.params["WINDOW"]
        self.log = self.bench.log
        self.upsets = []
        self.flipped = {}
        self.next_upset = None
        self.double = None

    # Script the traffic, then one read of every register on port 0 and of every control register
    def script(self):
        core = self.bench.core
        core.clear_script()
        n = self.window
        xlen = self.params["XLEN"]
        ports = self.params["READ_PORTS"]
        rf = {}
        csr = {}
        last = {}
        step = 0
        next_csr = 2 * n
        while step < self.steps:
            if self.rng.random() < 0.3:
                registers = self.rng.sample(range(1, 32), self.params["ISSUE"])
                for port, register in enumerate(registers):
                    if self.rng.random() < 0.6:
                        value = self.rng.getrandbits(xlen)
                        core.rf_writes.setdefault(step, []).append((port, register, value))
                        rf[register] = value
                        last[("rf", register)] = step
            # Control-register writes are spaced so that the ready never refuses one
            if step >= next_csr:
                register = self.rng.randrange(1, 64)
                value = self.rng.getrandbits(xlen)
                core.csr_writes[step] = (register, value)
                csr[register] = value
                last[("csr", register)] = step
                next_csr = step + self.rng.randint(2 * n + 2, 6 * n)
            core.rf_reads[step] = {port: self.rng.randrange(32) for port in range(ports)}
            core.csr_reads[step] = self.rng.randrange(64)
            step += 1
        step += 2 * n
        dump = {}
        for register in range(1, 32):
            core.rf_reads[step] = {0: register}
            dump[("rf", register)] = step
            step += 1
        for register in range(1, 64):
            core.csr_reads[step] = register
            dump[("csr", register)] = step
            step += 1
        self.rf = rf
        self.csr = csr
        self.last = last
        self.dump = dump
        self.last_step = step

    # Covered storage of one channel, as (name, path below the channel, width)
    def targets(self):
        p = self.params
        n = self.window
        xlen = p["XLEN"]
        check = check_bits(p)
        issue = p["ISSUE"]
        out = []
        for register in self.rf:
            out.append(("register-file word", f"u_irf.u_file.mem_r[{register}]", xlen + check))
        for register in self.csr:
            out.append(("control-file word", f"u_csr.u_file.mem_r[{register}]", xlen + check))
        for slot in range(n):
            for port in range(issue):
                out.append(("ring data", f"u_irf.g_port[{port}].u_data.mem_r[{slot}]", xlen))
                out.append(("ring check bits", f"u_irf.g_port[{port}].u_check.mem_r[{slot}]", check))
                out.append(("ring valid and tag", f"u_irf.tag_code_r[{slot}][{port}]", 11))
        for entry in range(p["CSR_SLOTS"]):
            out.append(("sparse-buffer data", f"u_csr.u_data.mem_r[{entry}]", xlen))
            out.append(("sparse-buffer check bits", f"u_csr.u_check.mem_r[{entry}]", check))
            out.append(("sparse-buffer valid and tag", f"u_csr.tag_code_r[{entry}]", 12))
        return out

    async def _inject(self, singles):
        bench = self.bench
        while True:
            await FallingEdge(bench.dut.i_clk)
            cycle = bench.cycle + 1
            if bench.bench.in_reset or bench.model.in_safe_state() or self.next_upset is None \
                    or cycle < self.next_upset or not singles:
                continue
            self.next_upset = cycle + self.rng.randint(40, 160)
            channel = self.rng.choice(("pri", "chk"))
            name, tail, width = self.rng.choice(self.targets())

            # Keep a second upset out of a codeword until the scrubber or a rewrite has cleaned it
            if cycle - self.flipped.get((channel, tail), -10 ** 6) < 1500:
                continue
            bit = self.rng.randrange(width)
            try:
                flip(bench.dut, bench.path(channel, tail), (bit,))
            except AssertionError as failure:
                self.log.info("covered stress: %s %s not flipped (%s)", channel, tail, failure)
                continue
            self.flipped[(channel, tail)] = cycle
            self.upsets.append((cycle, channel, name, tail, bit))

    async def run_singles(self):
        bench = self.bench
        self.script()
        await bench.start(interval=5)
        self.next_upset = bench.cycle + self.rng.randint(20, 80)
        cocotb.start_soon(self._inject(True))
        await self._run_to_end()
        self.next_upset = None
        await bench.run(2 * self.window + 8)

        # Check the end state and the counters
        safe = bench.model.safe_start
        bench.check("escalation under single upsets", None, safe)
        broadcasts = list(bench.model.broadcast_list)
        distances = sorted({c for _, c in broadcasts})
        bench.check("rollback distances of covered-state reports, 1 to 4", True, set(distances) <= {1, 2, 3, 4})
        if safe is None:
            self._check_dump()
        counts = await bench.counts()
        bench.check("COUNT[0] to COUNT[4] (comparator, TCM and link reports)", [0] * 5, [counts[i] for i in range(5)])
        bench.check("COUNT[5] (rollbacks) against the broadcasts seen", len(bench.broadcasts(0)), counts[5])
        bench.check("COUNT[6] (escalations)", 0, counts[6])
        kinds = {}
        for _, _, name, _, _ in self.upsets:
            kinds[name] = kinds.get(name, 0) + 1
        self.log.info("covered stress: seed %d, %d cycles, %d upsets (%s), %d broadcasts with C %s, COUNT[9] %d, "
                      "COUNT[10] %d", self.seed, bench.cycle, len(self.upsets),
                      ", ".join(f"{k} {v}" for k, v in sorted(kinds.items())), len(broadcasts), distances,
                      counts[9], counts[10])
        bench.cover("covered-state singles in both channels, rolled back and scrubbed, with the program's "
                    "register values intact", len(broadcasts) > 0 and counts[9] > 0 and counts[10] > 0)

    async def _run_to_end(self):
        bench = self.bench
        await bench.bench.run_until(lambda: bench.core.state["step"] > self.last_step or bench.model.in_safe_state(),
                                    20 * self.steps + 4000, "the end of the scripted traffic")

    def _check_dump(self):
        bench = self.bench
        for (kind, register), step in self.dump.items():
            control = kind == "csr"
            expected = (self.csr if control else self.rf).get(register)
            reads = bench.reads_of(register, 0, bench.cycle, 0, control)
            seen = reads[-1][1] if reads else None
            if expected is not None:
                bench.check(f"final {'control register' if control else 'register'} {register}", hex(expected),
                            None if seen is None else hex(seen))

    async def run_doubles(self, rounds):
        bench = self.bench
        self.script()
        await bench.start(interval=0)
        causes = []
        for number in range(rounds):
            if number:
                await bench.reset()
                self.script()
            await bench.run(self.rng.randint(200, 400))
            channel = self.rng.choice(("pri", "chk"))

            # Take a file word only once its last write has retired, so that nothing overwrites the double
            settled = {f"u_irf.u_file.mem_r[{r}]" for (kind, r), step in self.last.items()
                       if kind == "rf" and step < bench.core.state["step"] - 2 * self.window - 4}
            settled |= {f"u_csr.u_file.mem_r[{r}]" for (kind, r), step in self.last.items()
                        if kind == "csr" and step < bench.core.state["step"] - 2 * self.window - 4}
            choices = [t for t in self.targets() if "tag" in t[0] or t[1] in settled]
            name, tail, width = self.rng.choice(choices)
            bits = tuple(self.rng.sample(range(width), 2))
            await bench.mid_cycle()
            flip(bench.dut, bench.path(channel, tail), bits)
            cycle = bench.cycle + 1
            self.log.info("covered stress: cycle %d, %s %s (%s) bits %s flipped", cycle, channel, name, tail, bits)
            if "word" in name:
                await bench.write(SCRUB_INTERVAL, 1)
            await bench.bench.run_until(bench.model.in_safe_state, 800, f"the escalation after the double in {tail}")
            await bench.run(8)
            status = await bench.read(STATUS)
            entry = await bench.last_entry()
            where = f"round {number}: {channel} {name} double in cycle {cycle}"
            bench.check(f"{where}: STATUS safe state and cause", (1, CAUSE_STORE), (status & 1, (status >> 8) & 7))
            structures = {"ring valid and tag": {RF_TAG}, "sparse-buffer valid and tag": {CSR_TAG},
                          "register-file word": {RF_WORD, SCRUB_READ}, "control-file word": {CSR_WORD, SCRUB_READ}}
            low = STORE_DOUBLE | (STORE_DOUBLE_CHK if channel == "chk" else 0)
            allowed = {f"{low | s:07b}" for s in structures[name]}
            bench.check(f"{where}: log entry escalation and cause", (1, CAUSE_STORE), (entry.escalate, entry.cause))
            bench.check(f"{where}: log covered-state bits [18:12] in", True, f"{entry.store:07b}" in allowed)
            causes.append((status >> 8) & 7)
        bench.cover("cause-7 escalations from covered-state doubles in tags and file words",
                    causes == [CAUSE_STORE] * rounds)


COVERED_STEPS = int(os.environ.get("COVERED_STEPS", "1500"))


@cocotb.test()
async def test_stress_covered_singles(dut):
    """Single upsets in random covered storage of random channels under register traffic: no escalation."""
    stress = CoveredStress(dut, run_seed(3), COVERED_STEPS)
    await stress.run_singles()
    stress.bench.finish()


@cocotb.test()
async def test_stress_covered_doubles(dut):
    """Two flipped bits in one covered codeword, on a separate seed, end each time in a cause-7 escalation."""
    stress = CoveredStress(dut, run_seed(4), 400)
    await stress.run_doubles(3)
    stress.bench.finish()
