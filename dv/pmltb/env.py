# Top-level environment

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from pmltb.core import ChannelCore, read_int
from pmltb.modes import after_fence, build_channels, mode_of, sampled
from pmltb.refmodel import SOC_PORTS, RefModel

try:
    from pmltb.soc import SocModel
except ImportError:
    SocModel = None

BUILDS = {
    "large": {"XLEN": 64, "ISSUE": 2, "READ_PORTS": 4, "WINDOW": 8, "CSR_SLOTS": 2, "STATE_W": 1024,
              "AXI_DATA_W": 128, "COP_PORTS": 2},
    "small": {"XLEN": 32, "ISSUE": 1, "READ_PORTS": 2, "WINDOW": 4, "CSR_SLOTS": 1, "STATE_W": 512,
              "AXI_DATA_W": 64, "COP_PORTS": 1},
}
DEFAULTS = {"RETRY_LIMIT": 2, "SAFE_TIMEOUT": 1024}
CORE_OPTIONS = ("program_ops", "profile", "script", "boot", "read_base", "write_base", "region", "tcm_words")
CLOCK_PS = 2500

# Instance of each channel's covered state below u_top
CHANNEL_INSTANCES = {"pri": "u_pri_chan", "chk": "u_chk_chan", "third": "g_third.u_third_chan"}

# Outputs of a fenced channel, all low but the stall
FENCED_OUTPUTS = ("rf_rd_data", "csr_wr_ready", "csr_rd_data", "restore_valid", "restore_state", "rollback_valid",
                  "rollback_distance", "axi_awready", "axi_wready", "axi_bvalid", "axi_bid", "axi_bresp",
                  "axi_arready", "axi_rvalid", "axi_rid", "axi_rdata", "axi_rresp", "axi_rlast", "tcm_data",
                  "tcm_poison", "irq_valid", "irq_id", "cop_req_ready", "cop_rsp_valid", "cop_rsp_data")


class WatchdogError(AssertionError):
    pass


class Injection:
    """One injected fault, the broadcast the specification expects and the broadcasts seen."""

    def __init__(self, channel, kind, group, bit, cycle, broadcast, distance):
        self.channel = channel
        self.kind = kind
        self.group = group
        self.bit = bit
        self.cycle = cycle
        self.broadcast = broadcast
        self.distance = distance
        self.seen = None

    @property
    def ok(self):
        return self.seen == [(self.broadcast, self.distance)]

    def row(self):
        seen = ", ".join(f"k={k} C={c}" for k, c in self.seen) if self.seen else "none"
        return (f"{self.channel} {self.group:<9} cycle {self.cycle:5d}  expected k={self.broadcast} "
                f"C={self.distance}  seen {seen}")


class Fence:
    """Random values on every input of a fenced channel, and checks of what the block presents to it."""

    def __init__(self, dut, seed, prefix=None):
        from pmltb.soc import CORE_INPUTS
        self.dut = dut
        self.inputs = CORE_INPUTS
        self.rng = random.Random(f"fence-{seed}" if prefix in (None, "pri", "chk") else f"fence-{prefix}-{seed}")
        self.prefix = None
        self.handles = {}
        self.failures = []
        self.seen = {}
        self.cycles = 0
        self.degraded = False
        self.attach(prefix)

    def attach(self, prefix, degraded=False):
        self.prefix = prefix
        self.degraded = degraded
        if prefix is None:
            return
        dut = self.dut
        self.handles = {name: getattr(dut, f"i_{prefix}_{name}") for name in self.inputs}

        # A channel fenced by a degradation keeps returning what its files held at the fence
        skipped = ("rf_rd_data", "csr_rd_data") if degraded else ()
        self.outputs = {name: getattr(dut, f"o_{prefix}_{name}") for name in FENCED_OUTPUTS if name not in skipped}
        self.stall = getattr(dut, f"o_{prefix}_stall")

    def drive(self):
        for handle in self.handles.values():
            handle.value = self.rng.getrandbits(len(handle))

    def check(self, cycle):
        self.cycles += 1
        problems = []
        stall = read_int(self.stall)
        if stall != 1:
            problems.append(("stall", 1, stall))
        for name, handle in self.outputs.items():
            value = read_int(handle)
            if value != 0:
                problems.append((name, 0, "X" if value is None else hex(value)))
        for name, expected, seen in problems:
            # Keep the first two of each output so that one stuck field does not hide the others
            self.seen[name] = self.seen.get(name, 0) + 1
            if self.seen[name] <= 2:
                self.failures.append(f"cycle {cycle}: o_{self.prefix}_{name} of the fenced channel: "
                                     f"expected {expected}, seen {seen}")
        return not problems


class Fences:
    """The fenced channels of one run, each driven at random and checked."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = seed
        self.members = {}
        self.old_failures = []
        self.old_cycles = 0

    def attach(self, channels):
        for fence in self.members.values():
            self.old_failures += fence.failures
            self.old_cycles += fence.cycles
        self.members = {channel: Fence(self.dut, self.seed, channel) for channel in channels}

    def add(self, channel, degraded=True):
        self.members[channel] = Fence(self.dut, self.seed, channel)
        self.members[channel].attach(channel, degraded)

    @property
    def prefixes(self):
        return tuple(self.members)

    @property
    def failures(self):
        return self.old_failures + [text for fence in self.members.values() for text in fence.failures]

    @property
    def cycles(self):
        return self.old_cycles + max((fence.cycles for fence in self.members.values()), default=0)

    def drive(self):
        for fence in self.members.values():
            fence.drive()

    def check(self, cycle):
        return all([fence.check(cycle) for fence in self.members.values()])


class Env:
    """The channel models, the SoC agents and the reference model around one top."""

    def __init__(self, dut, build, seed, **options):
        self.dut = dut
        self.build = build
        self.seed = seed
        self.options = options
        self.params = dict(BUILDS[build])
        self.params.update(DEFAULTS)
        self.channels = build_channels(build)
        self._check_widths()
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.tb")
        self.log.setLevel(logging.INFO)
        self.cycle = None
        self.budget = options.get("budget", 20000)
        self.core_options = {name: options[name] for name in CORE_OPTIONS if name in options}
        if SocModel is None:
            self.core_options.setdefault("profile", "quiet")
        self.lockstep_ref = RefModel(self.params, log=self.log, core_options=self.core_options, seed=seed)
        self.voting_ref = None
        self.ref = self.lockstep_ref
        self.cores = {name: ChannelCore(dut, name, self.params, seed, **self.core_options) for name in self.channels}
        self.soc = SocModel(dut, self) if SocModel is not None else None
        self.fence = Fences(dut, seed)
        self.roles = mode_of(options.get("mode", "lockstep"))
        self.raw_mode = None
        self.mode = self.roles.name
        self.mode_history = []
        self._assign_roles()
        self.broadcasts = []
        self.resets = 0
        self._callbacks = []
        self._cycle_callbacks = []
        self._fence_callbacks = []
        self._started = False
        self._entering_reset = None
        self.cycle0_edge = None
        self._error = None

    # Roles: the lead takes the primary's conventions and the check channel the checker's
    def _assign_roles(self, degraded=None):
        roles = self.roles
        self.lead = roles.lead
        self.pri = self.cores[roles.lead]
        self.mid = self.cores[roles.mid] if roles.mid else None
        self.chk = self.cores[roles.check] if roles.check else None
        self.running = [core for core in (self.pri, self.mid, self.chk) if core is not None]
        self.fenced = roles.fenced(self.build)
        self.status_mode = roles.status(self.build)
        if degraded is None:
            self.fence.attach(self.fenced)
            self.ref = self._model(roles)
            self.ref.set_mode(roles)
        else:
            self.fence.add(degraded)
        if roles.voting or self.ref is self.voting_ref:
            # The voting model keys every channel by its physical name
            self.keys = {channel: channel for channel in roles.running}
            self.instances = dict(CHANNEL_INSTANCES)
        else:
            self.keys = {roles.lead: "pri"}
            if roles.check:
                self.keys[roles.check] = "chk"
            self.instances = {"pri": CHANNEL_INSTANCES[roles.lead],
                              "chk": CHANNEL_INSTANCES[roles.check or "chk"]}
        if self.soc is not None:
            self.soc.set_roles(roles)

    def _model(self, roles):
        if not roles.voting:
            return self.lockstep_ref
        if self.voting_ref is None:
            from pmltb.refmodel_voting import VotingModel
            self.voting_ref = VotingModel(self.params, log=self.log, core_options=self.core_options, seed=self.seed,
                                          boundary=self.lockstep_ref.boundary, build=self.build)
        return self.voting_ref

    def drive_mode(self, mode=None, raw=None):
        """Present the mode inputs, which the block takes while its core reset is low."""
        run, lead = raw if raw is not None else mode_of(mode or self.roles).inputs()
        self.dut.i_mode_run.value = run
        self.dut.i_mode_lead.value = lead

    @property
    def split(self):
        return self.roles.split

    @property
    def voting(self):
        return self.roles.voting

    def role_of(self, channel):
        """The core of a role name (pri or lead, mid, chk or check) or of a physical channel."""
        roles = {"pri": self.pri, "lead": self.pri, "mid": self.mid, "chk": self.chk, "check": self.chk}
        if channel in roles:
            return roles[channel]
        return self.cores[channel]

    def _check_widths(self):
        p = self.params
        dut = self.dut
        widths = {"i_pri_rf_wr_data": p["ISSUE"] * p["XLEN"], "i_pri_rf_rd_addr": p["READ_PORTS"] * 5,
                  "i_pri_state": p["STATE_W"], "i_pri_axi_wdata": p["AXI_DATA_W"],
                  "i_cop_clk": p["COP_PORTS"], "i_mode_run": 3, "i_mode_lead": 2}
        if "third" in self.channels:
            widths.update({"i_third_state": p["STATE_W"], "i_third_rf_wr_data": p["ISSUE"] * p["XLEN"]})
        for name, width in widths.items():
            if not hasattr(dut, name):
                raise ValueError(f"the {self.build} build has no port {name}")
            if len(getattr(dut, name)) != width:
                raise ValueError(f"{name} is {len(getattr(dut, name))} bits, the {self.build} build needs {width}")
        if "third" not in self.channels and hasattr(dut, "i_third_state"):
            raise ValueError(f"the {self.build} build has third-channel ports")

    # Start-up
    async def start(self):
        if self._started:
            return
        self._started = True
        dut = self.dut
        dut.i_clk.value = 0
        dut.i_rst_n.value = 1
        self.drive_mode(raw=self.raw_mode)
        for core in self.cores.values():
            core.drive_idle()
        if self.soc is not None:
            await self.soc.start()
        else:
            self._tie_soc()

        # Assert reset with a real edge before the first clock edge, so that the
        # asynchronous assertion and the SoC agents both see it.
        await Timer(1, "ps")
        dut.i_rst_n.value = 0
        await Timer(CLOCK_PS // 2, "ps")
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_PS, unit="ps").start())
        cocotb.start_soon(self._cores())
        cocotb.start_soon(self._monitor())
        self.log.info("%s build, seed %d, %s", self.build, self.seed,
                      "SoC agents attached" if self.soc is not None else "SoC ports tied off")

    def _tie_soc(self):
        dut = self.dut
        for name in ("i_m_axi_awready", "i_m_axi_wready", "i_m_axi_arready"):
            getattr(dut, name).value = 1
        for name in ("i_m_axi_bvalid", "i_m_axi_bid", "i_m_axi_bresp", "i_m_axi_rvalid", "i_m_axi_rid",
                     "i_m_axi_rdata", "i_m_axi_rresp", "i_m_axi_rlast", "i_tcm_rdata", "i_irq_valid",
                     "i_irq_id", "i_cop_clk", "i_cop_rst_n", "i_cop_req_ready", "i_cop_rsp_valid",
                     "i_cop_rsp_data", "i_cop_rollback_valid", "i_cop_rollback_distance", "i_apb_psel",
                     "i_apb_penable", "i_apb_pwrite", "i_apb_paddr", "i_apb_pwdata", "i_apb_pstrb",
                     "i_apb_pprot"):
            getattr(dut, name).value = 0

    async def reset(self, cycles=5, during=None, mode=None, raw=None):
        """Hold i_rst_n low, release it and wait for cycle 0, in a new mode if one is given.

        raw=(run, lead) presents those values on the mode inputs instead, and the run
        takes the mode that the sampling rules give. during(edge) runs at each rising
        edge before cycle 0, counting from 0 at the first edge after the assertion. The
        channel models are reset by edge 3, so stimulus for the first cycles is armed
        from there on.
        """
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        self.cycle = None
        self.resets += 1
        self._entering_reset = 0
        self.ref.reset()
        if raw is not None:
            self.roles = sampled(raw[0], raw[1], self.build)
        elif mode is not None:
            self.roles = mode_of(mode)
        self.raw_mode = raw
        self.mode = self.roles.name
        self.drive_mode(raw=raw)
        self._assign_roles()
        self.ref.reset()
        self.mode_history.append(self.mode)
        self.broadcasts = []
        if self.soc is not None:
            self.soc.on_reset()
        for edge in range(cycles):
            await RisingEdge(dut.i_clk)
            if during is not None:
                during(edge)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        edge = cycles
        while self.cycle is None:
            await RisingEdge(dut.i_clk)
            if self._error:
                raise self._error
            if self.cycle is None and during is not None:
                during(edge)
            edge += 1
            if edge > cycles + 64:
                raise WatchdogError("cycle 0 not reached within 64 cycles of reset release")

        # The rising edge after release that began cycle 0, counting from 1
        self.cycle0_edge = edge - cycles - 1
        self.log.info("reset %d released, cycle 0 reached, %s mode", self.resets, self.mode)

    # Drive state and read addresses early, and the rest once the reads settle
    async def _cores(self):
        dut = self.dut
        clk = dut.i_clk
        while True:
            await FallingEdge(clk)
            stall = getattr(dut, f"o_{self.lead}_stall").value
            if self.cycle is None:
                if dut.i_rst_n.value == 1 and stall.is_resolvable and int(stall) == 0:
                    self.cycle = 0
            else:
                self.cycle += 1
            if self._entering_reset is not None:
                await self._enter_reset()
                continue
            if self.cycle is None:
                for core in self.running:
                    core.present(apply_flips=False)
                self.fence.drive()
                continue
            if self.cycle > self.budget:
                self._error = WatchdogError(f"cycle budget of {self.budget} exceeded")
                raise self._error

            generation = self.resets
            running = list(self.running)
            for core in running:
                core.present()
            self.fence.drive()
            await Timer(1, "ps")

            # A reset asserted at this same edge wins over the cycle's work
            if self.resets != generation or self.cycle is None:
                continue
            cycle = self.cycle
            self.fence.check(cycle)
            lead = None
            for core in running:
                view = core.respond(cycle)
                self.ref.observe_core_cycle(cycle, self.keys[core.prefix], view)
                if core is self.pri:
                    lead = view
            if lead.rollback_valid:
                # Broadcasts are kept with C in the lead's timeline
                distance = self.ref.lead_distance(cycle, lead.rollback_distance)
                self.broadcasts.append((cycle, distance))
                self.ref.observe_broadcast(cycle, distance)
                for callback in self._callbacks:
                    callback(cycle, distance)

    async def _enter_reset(self):
        """Keep the channels running until the block's reset takes hold, then reset them.

        The channels share the core-domain reset, so they go into reset together with the
        block (every stall high), and at the latest three edges after the pin falls.
        """
        dut = self.dut
        stalled = all(read_int(getattr(dut, f"o_{name}_stall")) == 1 for name in self.channels)
        if stalled or self._entering_reset >= 3:
            self._entering_reset = None
            for core in self.cores.values():
                core.reset()
                core.drive_idle()
            return
        self._entering_reset += 1
        for core in self.cores.values():
            core.present(apply_flips=False)
        await Timer(1, "ps")
        for core in self.cores.values():
            core.respond(-1)

    # End each cycle with the SoC agents, then the reference model
    async def _monitor(self):
        clk = self.dut.i_clk
        while True:
            await RisingEdge(clk)
            cycle = self.cycle
            if self.soc is not None:
                self.soc.on_cycle(-1 if cycle is None else cycle)
                sample = self.soc.sample
            else:
                sample = self._sample(SOC_PORTS)
            if cycle is not None:
                self.ref.end_cycle(cycle, sample)
                self._take_fence(cycle)
                for callback in list(self._cycle_callbacks):
                    callback(cycle, sample)

    def _take_fence(self, cycle):
        """Take the roles left by a degradation that the model decided for the next cycle."""
        fence = getattr(self.ref, "fence_for", lambda t: None)(cycle + 1)
        if fence is None:
            return
        before = self.roles
        self.roles = after_fence(before, fence)
        self.mode = self.roles.name
        self._assign_roles(degraded=fence)
        self.log.info("degradation fences the %s channel from cycle %d, %s mode from then on", fence, cycle + 1,
                      self.mode)
        for callback in list(self._fence_callbacks):
            callback(cycle + 1, fence)

    def _sample(self, names):
        out = {}
        for name in names:
            value = read_int(getattr(self.dut, name))
            out[name] = -1 if value is None else value
        return out

    # Test helpers
    def on_rollback(self, callback):
        self._callbacks.append(callback)

    def at_cycle_end(self, callback):
        """Call callback(cycle, sample) at the rising edge that ends each cycle."""
        self._cycle_callbacks.append(callback)

    def set_core_option(self, name, value):
        """Change a program option of every channel and the golden run, for the next reset."""
        for model in (core.model for core in self.cores.values()):
            setattr(model, name, dict(value) if isinstance(value, dict) else value)
            if name == "profile":
                model.set_profile(value)
        for ref in (self.lockstep_ref, self.voting_ref):
            if ref is not None:
                ref.core_options[name] = value
        self.core_options[name] = value

    def on_fence(self, callback):
        """Call callback(cycle, channel) when a degradation fences a channel from that cycle on."""
        self._fence_callbacks.append(callback)

    def set_script(self, script):
        self.set_core_option("script", script)

    async def run(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.i_clk)
            if self._error:
                raise self._error

    async def run_until(self, predicate, limit, what="condition"):
        for _ in range(limit):
            if predicate():
                return
            await RisingEdge(self.dut.i_clk)
            if self._error:
                raise self._error
        raise WatchdogError(f"{what} not reached within {limit} cycles (cycle {self.cycle})")

    async def wait_cycle(self, cycle):
        await self.run_until(lambda: self.cycle is not None and self.cycle >= cycle, self.budget + 16,
                             f"cycle {cycle}")

    async def wait_pc(self, core, pc, limit=None):
        await self.run_until(lambda: core.pc >= pc, limit or self.budget, f"{core.prefix} pc {pc}")

    # Inject faults and expect their broadcasts
    def inject(self, channel, kind, group=None, bit=None):
        """Inject a fault into the next cycle of one channel; return what the specification expects.

        channel is a role (pri or lead, mid, chk or check) or, in voting mode, a physical channel.
        """
        core = self.role_of(channel)
        skew = self.roles.skew(core.prefix)
        cycle = self.cycle + 1
        if bit is None:
            bit = self.rng.randrange(self.params["STATE_W"] if kind == "state" else 1 << 12)

        # The group of the lead's cycle t is compared in t + 2, the state reported there and the outputs in
        # t + 3, and a channel of skew s works on the lead's cycle t in its own cycle t + s
        if kind == "state":
            core.inject_state_flip(bit)
            broadcast = cycle - skew + 3
            group = "state"
        else:
            core.inject_output_flip(group, bit)
            broadcast = cycle - skew + 4
        return Injection(channel, kind, group, bit, cycle, broadcast, 4)

    async def expect(self, injection, slack=0):
        """Run past the expected broadcast and record what the block did."""
        await self.wait_cycle(injection.broadcast + slack + 1)
        seen = [(k, c) for k, c in self.broadcasts if injection.cycle <= k <= injection.broadcast + slack]
        injection.seen = seen
        return injection

    async def quiet(self, cycles=None):
        """Wait until no broadcast has happened for the given number of cycles."""
        cycles = cycles or 2 * self.params["WINDOW"] + 6
        await self.run_until(lambda: not self.broadcasts or self.cycle - self.broadcasts[-1][0] >= cycles,
                             self.budget, "a quiet period")

    # APB4 read, set up in one cycle and completed in the next
    async def apb_read(self, address):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_apb_psel.value = 1
        dut.i_apb_penable.value = 0
        dut.i_apb_pwrite.value = 0
        dut.i_apb_paddr.value = address
        await FallingEdge(dut.i_clk)
        dut.i_apb_penable.value = 1
        for _ in range(16):
            await Timer(1, "ps")
            if read_int(dut.o_apb_pready) == 1:
                break
            await FallingEdge(dut.i_clk)
        data = read_int(dut.o_apb_prdata)
        error = read_int(dut.o_apb_pslverr)
        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_apb_psel.value = 0
        dut.i_apb_penable.value = 0
        return data, error

    async def finish(self, settle=None, check=True):
        """Run the running channels to the end of their program and compare with the golden run."""
        await self.run_until(lambda: all(core.done for core in self.running), self.budget,
                             "the running channels at the end of the program")
        await self.run(settle if settle is not None else 2 * self.params["WINDOW"] + 8)
        if self.ref is self.voting_ref:
            golden = self.ref.check_final({core.prefix: core for core in self.running})
        else:
            golden = self.ref.check_final(self.pri, self.chk)
        self.log.info("end of program at cycle %d, golden run %d cycles, %d rollbacks", self.cycle,
                      golden.cycles, len(self.broadcasts))
        if self.ref.boundary is not None:
            self.ref.boundary.finish()
        if check:
            self.check()
        return golden

    def check(self):
        self.ref.check_clean()
        if self.fence.failures:
            raise AssertionError("fenced channel:\n  " + "\n  ".join(self.fence.failures))

    def summary(self):
        ref = self.ref
        return {"cycles": ref.cycles, "broadcasts": list(self.broadcasts),
                "throttle": dict(ref.throttle), "csr_writes": dict(ref.csr_writes), "stall": dict(ref.stall_cycles)}


def build_of(dut):
    """Build name from the top level, pml_top_large or pml_top_small."""
    return dut._name.rsplit("_", 1)[-1]


async def make_env(dut, seed, **options):
    env = Env(dut, build_of(dut), seed, **options)
    await env.start()
    await env.reset()
    return env
