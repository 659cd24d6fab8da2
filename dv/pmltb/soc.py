# SoC-side agents

import logging
import os
import random
import warnings

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiSlave
from cocotbext.axi.axi_channels import (
    AxiARBus,
    AxiAWBus,
    AxiBBus,
    AxiBus,
    AxiRBus,
    AxiReadBus,
    AxiWBus,
    AxiWriteBus,
)

from pmltb.refmodel_boundary import (
    AR_FIELDS,
    AW_FIELDS,
    B_FIELDS,
    DATA_MASK,
    R_FIELDS,
    W_FIELDS,
    BoundaryModel,
    secded_encode,
)

TCM_BASE = 0x4000_0000
TCM_WORDS = 1 << 16
TCM_BYTES = TCM_WORDS * 8
COP_HALF_PERIOD_PS = 2000

# Egress signals that the SoC drives
SOC_DRIVEN = {"awready", "wready", "bid", "bresp", "bvalid", "arready", "rid", "rdata", "rresp", "rlast", "rvalid"}

# Ports sampled every cycle for the boundary model
SAMPLED = (
    ["i_rst_n", "o_pri_rollback_valid", "o_pri_rollback_distance", "o_pri_stall", "o_chk_stall",
     "o_safe_state_req", "o_pri_axi_awready", "o_pri_axi_wready", "o_pri_axi_arready",
     "i_pri_axi_awvalid", "i_pri_axi_wvalid", "i_pri_axi_arvalid",
     "i_pri_axi_bready", "i_pri_axi_rready", "i_pri_irq_ack",
     "o_m_axi_awvalid", "i_m_axi_awready", "o_m_axi_wvalid", "i_m_axi_wready",
     "o_m_axi_arvalid", "i_m_axi_arready", "i_m_axi_bvalid", "o_m_axi_bready",
     "i_m_axi_rvalid", "o_m_axi_rready", "i_irq_valid", "o_irq_ready", "i_irq_id",
     "i_pri_tcm_req", "i_pri_tcm_addr", "o_tcm_req", "o_tcm_addr", "i_tcm_rdata",
     "o_pri_tcm_data", "o_pri_tcm_poison", "o_pri_irq_valid", "o_pri_irq_id",
     "o_degrade_channel", "o_degrade_cause", "o_degrade_signature"]
    + ["i_pri_axi_" + f for f in AW_FIELDS + W_FIELDS + AR_FIELDS]
    + ["o_m_axi_" + f for f in AW_FIELDS + W_FIELDS + AR_FIELDS]
    + ["i_m_axi_" + f for f in B_FIELDS + R_FIELDS]
    + ["o_pri_axi_" + f for f in ("bvalid",) + B_FIELDS + ("rvalid",) + R_FIELDS]
    + ["o_chk_" + name for name in BoundaryModel.SKEWED]
)


def _value(handle):
    try:
        return int(handle.value)
    except ValueError:
        return -1


def _egress_channel(dut, bus_class, names):
    mapping = {name: ("i_m_axi_" if name in SOC_DRIVEN else "o_m_axi_") + name for name in names}
    cls = type(bus_class.__name__ + "Egress", (bus_class,), {"_signals": mapping, "_optional_signals": {}})
    return cls(dut, case_insensitive=False)


def egress_bus(dut):
    aw = _egress_channel(dut, AxiAWBus, AW_FIELDS + ("awvalid", "awready"))
    w = _egress_channel(dut, AxiWBus, W_FIELDS + ("wvalid", "wready"))
    b = _egress_channel(dut, AxiBBus, B_FIELDS + ("bvalid", "bready"))
    ar = _egress_channel(dut, AxiARBus, AR_FIELDS + ("arvalid", "arready"))
    r = _egress_channel(dut, AxiRBus, R_FIELDS + ("rvalid", "rready"))
    return AxiBus(AxiWriteBus(aw, w, b), AxiReadBus(ar, r))


class TcmMemory:
    """64-bit words stored with their check bits, with injected flips."""

    def __init__(self, rng):
        self.rng = rng
        self.words = {}
        self.flips = []
        self.reads = []
        self.writes = []

    def word(self, address):
        address &= TCM_WORDS - 1
        if address not in self.words:
            self.words[address] = self.rng.getrandbits(64)
        return self.words[address]

    def set_word(self, address, data, cycle=None):
        self.words[address & (TCM_WORDS - 1)] = data & DATA_MASK
        self.writes.append((cycle, address, data))

    def inject_flip(self, address=None, bits=(0,), persistent=False):
        """Flip codeword bits on the next read of address, or of any address when None."""
        mask = 0
        for bit in bits:
            mask |= 1 << bit
        self.flips.append({"address": address, "mask": mask, "persistent": persistent})

    def read(self, address, cycle):
        codeword = secded_encode(self.word(address))
        for flip in list(self.flips):
            if flip["address"] is None or flip["address"] == address:
                codeword ^= flip["mask"]
                if not flip["persistent"]:
                    self.flips.remove(flip)
                self.reads.append((cycle, address, "flipped", flip["mask"]))
                return codeword
        self.reads.append((cycle, address, "clean", 0))
        return codeword


class SocMemory:
    """AXI target: a TCM window over the TCM words, ordinary memory elsewhere."""

    def __init__(self, tcm, soc):
        self.tcm = tcm
        self.soc = soc
        self.bytes = {}

    def _tcm_word(self, address):
        return (address - TCM_BASE) >> 3

    async def write(self, address, data):
        for offset, byte in enumerate(data):
            here = address + offset
            if TCM_BASE <= here < TCM_BASE + TCM_BYTES:
                word_address = self._tcm_word(here)
                shift = 8 * (here & 7)
                word = self.tcm.word(word_address) & ~(0xFF << shift)
                self.tcm.set_word(word_address, word | (byte << shift), self.soc.cycle)
            else:
                self.bytes[here] = byte

    async def read(self, address, length):
        out = bytearray()
        for offset in range(length):
            here = address + offset
            if TCM_BASE <= here < TCM_BASE + TCM_BYTES:
                word = self.tcm.word(self._tcm_word(here))
                out.append((word >> (8 * (here & 7))) & 0xFF)
            else:
                out.append(self.bytes.get(here, (here * 37 + 11) & 0xFF))
        return bytes(out)


class SocModel:
    """The SoC around the block: egress subordinate, interrupt source, TCM and idle ports."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.log = logging.getLogger("cocotb.soc")
        seed = getattr(env, "seed", 1)
        self.rng = random.Random(f"soc-{seed}")
        self.params = dict(env.params)
        self.cycle = -1
        self.boundary = None
        ref = getattr(env, "ref", None)
        if ref is not None:
            self.boundary = getattr(ref, "boundary", None)

        # Backpressure as the chance of a pause per cycle
        self.backpressure = {"aw": 0.0, "w": 0.0, "ar": 0.0, "b": 0.0, "r": 0.0}
        self.irq_rate = 0.0
        self.irq_queue = []
        self.irq_sent = []
        self.idle_codewords = "random"
        self.cop_half_period_ps = COP_HALF_PERIOD_PS
        self.cop_odd_ps = 0
        self.cop_delay_ps = 0

        self.tcm = TcmMemory(random.Random(f"tcm-{seed}"))
        self.memory = SocMemory(self.tcm, self)
        self.handles = {name: getattr(dut, name) for name in SAMPLED}
        self.sample = None
        self.transfers = {"aw": [], "w": [], "b": [], "ar": [], "r": []}
        self.egress = None
        self.irq_pending = None
        self.tcm_pending = None
        self.started = False

    def set_roles(self, roles):
        """Sample the lead's ports under the primary's names, and the check channel's under the checker's."""
        others = [channel for channel in ("pri", "chk") if channel != roles.lead]
        names = {"pri": roles.lead, "chk": roles.check or others[0]}

        def port(name):
            for side in ("i_", "o_"):
                for role in ("pri", "chk"):
                    if name.startswith(f"{side}{role}_"):
                        return f"{side}{names[role]}_" + name[len(side) + len(role) + 1:]
            return name

        self.handles = {name: getattr(self.dut, port(name)) for name in SAMPLED}
        if self.boundary is not None:
            self.boundary.lead = roles.lead
            self.boundary.check = roles.check
            self.boundary.split = roles.split

    # Egress subordinate and idle ports
    async def start(self):
        if self.started:
            return
        self.started = True
        dut = self.dut
        dut.i_tcm_rdata.value = 0
        dut.i_irq_valid.value = 0
        dut.i_irq_id.value = 0
        self._idle_links()
        self._idle_apb()

        # Quieten the subordinate's banner and its per-burst log
        for name in ("cocotb.pml_top_large", "cocotb.pml_top_small"):
            logging.getLogger(name).setLevel(logging.WARNING)
            logging.getLogger(name + ".None").setLevel(logging.WARNING)
        warnings.filterwarnings("ignore", category=DeprecationWarning, module=r"cocotbext\.axi")
        self.egress = AxiSlave(egress_bus(dut), dut.i_clk, dut.i_rst_n, target=self.memory,
                               reset_active_level=False)
        for channel in (self.egress.write_if.aw_channel, self.egress.write_if.w_channel,
                        self.egress.read_if.ar_channel):
            channel.queue_occupancy_limit = 64
        channels = {"aw": self.egress.write_if.aw_channel, "w": self.egress.write_if.w_channel,
                    "b": self.egress.write_if.b_channel, "ar": self.egress.read_if.ar_channel,
                    "r": self.egress.read_if.r_channel}
        for name, channel in channels.items():
            channel.set_pause_generator(self._pauses(name))

        cocotb.start_soon(self._cop_clocks())
        cocotb.start_soon(self._cop_resets())

    def _pauses(self, name):
        while True:
            chance = self.backpressure[name]
            yield chance >= 1.0 or (chance > 0.0 and self.rng.random() < chance)

    def set_backpressure(self, chance=None, **channels):
        if chance is not None:
            for name in self.backpressure:
                self.backpressure[name] = chance
        for name, value in channels.items():
            self.backpressure[name] = value

    def stall_egress(self, stalled=True, channels=("aw", "w", "ar")):
        for name in channels:
            self.backpressure[name] = 1.0 if stalled else 0.0

    def _idle_links(self):
        ports = self.params["COP_PORTS"]
        dut = self.dut
        dut.i_cop_clk.value = 0
        dut.i_cop_rst_n.value = 0
        dut.i_cop_req_ready.value = 0
        dut.i_cop_rsp_valid.value = 0
        dut.i_cop_rsp_data.value = 0
        dut.i_cop_rollback_valid.value = 0
        dut.i_cop_rollback_distance.value = 0
        self.cop_mask = (1 << ports) - 1

    def _idle_apb(self):
        dut = self.dut
        for name in ("i_apb_psel", "i_apb_penable", "i_apb_pwrite", "i_apb_paddr", "i_apb_pwdata",
                     "i_apb_pstrb", "i_apb_pprot"):
            getattr(dut, name).value = 0

    def set_cop_period(self, period_ps):
        self.cop_half_period_ps, self.cop_odd_ps = divmod(period_ps, 2)

    def delay_cop_clock(self, delay_ps):
        self.cop_delay_ps += delay_ps

    async def _cop_clocks(self):
        # Run every port clock in phase, at 250 MHz unless a test changes them.
        # An odd period and a requested delay both go into the next low phase.
        level = 0
        while True:
            wait = self.cop_half_period_ps
            if not level:
                wait += self.cop_odd_ps + self.cop_delay_ps
                self.cop_delay_ps = 0
            await Timer(wait, "ps")
            level ^= 1
            self.dut.i_cop_clk.value = self.cop_mask if level else 0

    async def _cop_resets(self):
        await Timer(8 * 2 * COP_HALF_PERIOD_PS, "ps")
        self.dut.i_cop_rst_n.value = self.cop_mask

    # Interrupt source
    def send_irq(self, identifier):
        self.irq_queue.append(identifier & 0xFF)

    def _drive_irq(self, sample):
        if self.irq_pending is not None and sample["i_irq_valid"] == 1 and sample["o_irq_ready"] == 1:
            self.irq_sent.append((self.cycle, self.irq_pending))
            self.irq_pending = None
        if self.irq_pending is None:
            if not self.irq_queue and self.irq_rate > 0.0 and self.rng.random() < self.irq_rate:
                self.irq_queue.append(self.rng.getrandbits(8))
            if self.irq_queue:
                self.irq_pending = self.irq_queue.pop(0)
        self.dut.i_irq_valid.value = 0 if self.irq_pending is None else 1
        self.dut.i_irq_id.value = 0 if self.irq_pending is None else self.irq_pending

    # TCM read port
    def inject_flip(self, address=None, bits=(0,), persistent=False):
        self.tcm.inject_flip(address, bits, persistent)

    def _drive_tcm(self, sample):
        if sample["o_tcm_req"] == 1:
            codeword = self.tcm.read(sample["o_tcm_addr"], self.cycle)
        elif self.idle_codewords == "random":
            codeword = self.rng.getrandbits(72)
        else:
            codeword = 0
        self.dut.i_tcm_rdata.value = codeword

    # Per-cycle work, called right after the rising edge that ends the cycle
    def on_cycle(self, cycle):
        self.cycle = cycle
        sample = {name: _value(handle) for name, handle in self.handles.items()}
        self.sample = sample
        self._record(cycle, sample)
        self._drive_tcm(sample)
        self._drive_irq(sample)
        if self.boundary is not None and cycle >= 0:
            self.boundary.step(cycle, sample)

    # Every egress transfer with its cycle
    def _record(self, cycle, s):
        for name, valid, ready, prefix, names in (
                ("aw", "o_m_axi_awvalid", "i_m_axi_awready", "o_m_axi_", AW_FIELDS),
                ("w", "o_m_axi_wvalid", "i_m_axi_wready", "o_m_axi_", W_FIELDS),
                ("b", "i_m_axi_bvalid", "o_m_axi_bready", "i_m_axi_", B_FIELDS),
                ("ar", "o_m_axi_arvalid", "i_m_axi_arready", "o_m_axi_", AR_FIELDS),
                ("r", "i_m_axi_rvalid", "o_m_axi_rready", "i_m_axi_", R_FIELDS)):
            if s[valid] == 1 and s[ready] == 1:
                self.transfers[name].append((cycle, tuple(s[prefix + f] for f in names)))

    def on_reset(self):
        self.irq_pending = None
        if self.boundary is not None:
            self.boundary.reset()

    # Register access for diagnosis
    async def apb_read(self, address):
        """Read one register; run it beside the cycle loop, it takes two cycles."""
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_apb_paddr.value = address
        dut.i_apb_pwrite.value = 0
        dut.i_apb_psel.value = 1
        dut.i_apb_penable.value = 0
        await FallingEdge(dut.i_clk)
        dut.i_apb_penable.value = 1
        while True:
            await RisingEdge(dut.i_clk)
            if _value(dut.o_apb_pready) == 1:
                data, error = _value(dut.o_apb_prdata), _value(dut.o_apb_pslverr)
                break
        await FallingEdge(dut.i_clk)
        dut.i_apb_psel.value = 0
        dut.i_apb_penable.value = 0
        return data, error

    async def apb_write(self, address, data):
        """Write one register; run it beside the cycle loop, it takes two cycles."""
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_apb_paddr.value = address
        dut.i_apb_pwdata.value = data
        dut.i_apb_pstrb.value = 0xF
        dut.i_apb_pwrite.value = 1
        dut.i_apb_psel.value = 1
        dut.i_apb_penable.value = 0
        await FallingEdge(dut.i_clk)
        dut.i_apb_penable.value = 1
        while True:
            await RisingEdge(dut.i_clk)
            if _value(dut.o_apb_pready) == 1:
                error = _value(dut.o_apb_pslverr)
                break
        await FallingEdge(dut.i_clk)
        dut.i_apb_psel.value = 0
        dut.i_apb_penable.value = 0
        dut.i_apb_pwrite.value = 0
        return error

    def tcm_axi_address(self, word_address):
        return TCM_BASE + 8 * word_address


# Core-side ports that a channel drives
CORE_INPUTS = (
    "rf_wr_valid", "rf_wr_addr", "rf_wr_data", "rf_rd_addr", "csr_wr_valid", "csr_wr_addr",
    "csr_wr_data", "csr_rd_addr", "state",
    "axi_awvalid", "axi_awid", "axi_awaddr", "axi_awlen", "axi_awsize", "axi_awburst", "axi_awlock",
    "axi_awcache", "axi_awprot", "axi_awqos", "axi_wvalid", "axi_wdata", "axi_wstrb", "axi_wlast",
    "axi_bready", "axi_arvalid", "axi_arid", "axi_araddr", "axi_arlen", "axi_arsize", "axi_arburst",
    "axi_arlock", "axi_arcache", "axi_arprot", "axi_arqos", "axi_rready",
    "tcm_req", "tcm_addr", "irq_ack", "cop_req_valid", "cop_req_data", "cop_rsp_ready",
)

# Primary ports the scripted core reads back
CORE_OUTPUTS = (
    "o_pri_stall", "o_pri_rollback_valid", "o_pri_rollback_distance",
    "o_pri_axi_awready", "o_pri_axi_wready", "o_pri_axi_arready",
    "o_pri_axi_bvalid", "o_pri_axi_bid", "o_pri_axi_bresp",
    "o_pri_axi_rvalid", "o_pri_axi_rid", "o_pri_axi_rdata", "o_pri_axi_rresp", "o_pri_axi_rlast",
    "o_pri_irq_valid", "o_pri_irq_id", "o_pri_tcm_data", "o_pri_tcm_poison", "i_rst_n",
)

# Checker ports that decide what the checker's state flops hold
CHECKER_OUTPUTS = ("o_chk_stall", "o_chk_restore_valid", "o_chk_restore_state")


def _chance(seed, stream, step, probability):
    if callable(probability):
        return bool(probability(step))
    if probability >= 1.0:
        return True
    if probability <= 0.0:
        return False
    return random.Random(f"{seed}-{stream}-{step}").random() < probability


class CoreProgram:
    """Operation lists that the scripted core works through in order."""

    def __init__(self):
        self.aw = []
        self.w = []
        self.ar = []
        self.tcm = {}
        self.ready = {"r": 1.0, "b": 1.0, "irq": 1.0}

    def write(self, address, beats, at=0, ident=0, size=None, data_width=128):
        size = (data_width // 8 - 1).bit_length() if size is None else size
        self.aw.append({"at": at, "payload": (ident, address, len(beats) - 1, size, 1, 0, 0, 0, 0)})
        for index, (data, strobe) in enumerate(beats):
            self.w.append({"at": at, "payload": (data, strobe, int(index == len(beats) - 1))})

    def read(self, address, length, at=0, ident=0, size=None, data_width=128):
        size = (data_width // 8 - 1).bit_length() if size is None else size
        self.ar.append({"at": at, "payload": (ident, address, length - 1, size, 1, 0, 0, 0, 0)})

    def tcm_read(self, step, address):
        self.tcm[step] = address


class ScriptedCore:
    """A deterministic core on the primary port, copied to the checker two cycles later.

    Its state (program step and stream positions) is restored from its own
    snapshots on every broadcast, so the replay repeats the first pass.
    """

    def __init__(self, dut, params, seed, program=None):
        self.dut = dut
        self.params = params
        self.seed = seed
        self.program = program or CoreProgram()
        self.state = {"step": 0, "aw": 0, "w": 0, "ar": 0, "r": 0, "b": 0, "irq": 0}
        self.snapshots = {}
        self.driven = {}
        self.received = {"r": [], "b": [], "irq": []}
        self.faults = {}
        self.handles = {name: getattr(dut, name) for name in CORE_OUTPUTS + CHECKER_OUTPUTS}
        self.chk_state = 0
        self.primary = {name: getattr(dut, "i_pri_" + name) for name in CORE_INPUTS}
        self.checker = {name: getattr(dut, "i_chk_" + name) for name in CORE_INPUTS}
        self.written = {}
        self.idle = self._idle_values()

    def _idle_values(self):
        return {name: 0 for name in CORE_INPUTS}

    # Fault injection into the checker's copy
    def flip_checker(self, cycle, port, mask):
        self.faults.setdefault(cycle, []).append((port, mask))

    def state_fault(self, cycle):
        """Mismatch the state of primary cycle cycle: broadcast in cycle + 3 with C = 4."""
        self.flip_checker(cycle + 2, "state", 1 << (self.params["STATE_W"] - 1))

    def output_fault(self, cycle):
        """Mismatch the read addresses of primary cycle cycle: broadcast in cycle + 4 with C = 4."""
        self.flip_checker(cycle + 2, "rf_rd_addr", 1)

    # Outputs as a function of the state
    def _outputs(self):
        st = self.state
        prog = self.program
        out = dict(self.idle)
        step = st["step"]
        out["state"] = (step & 0xFFFF) | (st["aw"] << 16) | (st["w"] << 32) | (st["ar"] << 48) \
            | (st["r"] << 64) | (st["b"] << 80) | (st["irq"] << 96)
        if st["aw"] < len(prog.aw) and prog.aw[st["aw"]]["at"] <= step:
            out["axi_awvalid"] = 1
            for name, value in zip(AW_FIELDS, prog.aw[st["aw"]]["payload"]):
                out["axi_" + name] = value
        if st["w"] < len(prog.w) and prog.w[st["w"]]["at"] <= step:
            out["axi_wvalid"] = 1
            for name, value in zip(W_FIELDS, prog.w[st["w"]]["payload"]):
                out["axi_" + name] = value
        if st["ar"] < len(prog.ar) and prog.ar[st["ar"]]["at"] <= step:
            out["axi_arvalid"] = 1
            for name, value in zip(AR_FIELDS, prog.ar[st["ar"]]["payload"]):
                out["axi_" + name] = value
        if step in prog.tcm:
            out["tcm_req"] = 1
            out["tcm_addr"] = prog.tcm[step]
        out["axi_rready"] = int(_chance(self.seed, "r", step, prog.ready["r"]))
        out["axi_bready"] = int(_chance(self.seed, "b", step, prog.ready["b"]))
        out["irq_ack"] = int(_chance(self.seed, "irq", step, prog.ready["irq"]))
        out["rf_rd_addr"] = step & 0x1F
        return out

    def _drive(self, handles, values, key):
        cache = self.written.setdefault(key, {})
        for name, value in values.items():
            if cache.get(name) != value:
                handles[name].value = value
                cache[name] = value

    def start(self):
        self.outputs = self._outputs()
        self._drive(self.primary, self.outputs, "pri")
        self._drive(self.checker, self.idle, "chk")

    # Advance after the rising edge that ends cycle
    def step(self, cycle, sample=None):
        s = {name: _value(handle) for name, handle in self.handles.items()}
        presented = self.outputs
        self.snapshots[cycle] = dict(self.state)
        self.snapshots.pop(cycle - 64, None)
        self.driven[cycle] = presented
        self.driven.pop(cycle - 8, None)

        if s["i_rst_n"] != 1:
            self.state = {"step": 0, "aw": 0, "w": 0, "ar": 0, "r": 0, "b": 0, "irq": 0}
            self.received = {"r": [], "b": [], "irq": []}
        elif s["o_pri_rollback_valid"] == 1:
            target = cycle - s["o_pri_rollback_distance"]
            self.state = dict(self.snapshots.get(target, self.state))
            for name in self.received:
                del self.received[name][self.state[name]:]
        elif s["o_pri_stall"] != 1:
            st = dict(self.state)
            if presented["axi_awvalid"] and s["o_pri_axi_awready"] == 1:
                st["aw"] += 1
            if presented["axi_wvalid"] and s["o_pri_axi_wready"] == 1:
                st["w"] += 1
            if presented["axi_arvalid"] and s["o_pri_axi_arready"] == 1:
                st["ar"] += 1
            if presented["axi_rready"] and s["o_pri_axi_rvalid"] == 1:
                self.received["r"].append((s["o_pri_axi_rid"], s["o_pri_axi_rdata"], s["o_pri_axi_rresp"],
                                           s["o_pri_axi_rlast"]))
                st["r"] += 1
            if presented["axi_bready"] and s["o_pri_axi_bvalid"] == 1:
                self.received["b"].append((s["o_pri_axi_bid"], s["o_pri_axi_bresp"]))
                st["b"] += 1
            if presented["irq_ack"] and s["o_pri_irq_valid"] == 1:
                self.received["irq"].append((s["o_pri_irq_id"],))
                st["irq"] += 1
            st["step"] += 1
            self.state = st

        # Present the next cycle on the primary and the copy of cycle - 1 on the checker
        # The checker's state follows the core contract: it loads a restore and holds
        # while stalled, so the state it presents after a restore is the restored one.
        self.outputs = self._outputs()
        self._drive(self.primary, self.outputs, "pri")
        copy = dict(self.driven.get(cycle - 1, self.idle))
        if s["i_rst_n"] != 1:
            self.chk_state = copy["state"]
        elif s["o_chk_restore_valid"] == 1:
            self.chk_state = s["o_chk_restore_state"]
        elif s["o_chk_stall"] != 1:
            self.chk_state = copy["state"]
        copy["state"] = self.chk_state
        for port, mask in self.faults.pop(cycle + 1, []):
            copy[port] = copy[port] ^ mask
        self._drive(self.checker, copy, "chk")


BUILDS = {
    "large": {"XLEN": 64, "ISSUE": 2, "READ_PORTS": 4, "WINDOW": 8, "CSR_SLOTS": 2, "STATE_W": 1024,
              "AXI_DATA_W": 128, "COP_PORTS": 2, "RETRY_LIMIT": 2, "SAFE_TIMEOUT": 1024},
    "small": {"XLEN": 32, "ISSUE": 1, "READ_PORTS": 2, "WINDOW": 4, "CSR_SLOTS": 1, "STATE_W": 512,
              "AXI_DATA_W": 64, "COP_PORTS": 1, "RETRY_LIMIT": 2, "SAFE_TIMEOUT": 1024},
}


class BoundaryBench:
    """Clock, reset and the per-cycle loop around the scripted core and the SoC model."""

    def __init__(self, dut, build, seed, limit=20000, program=None):
        from types import SimpleNamespace
        self.dut = dut
        self.build = build
        self.seed = seed
        self.params = dict(BUILDS[build])
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.bench")
        self.log.setLevel(logging.INFO)
        self.ref = SimpleNamespace(boundary=BoundaryModel(self.params, logging.getLogger("cocotb.model")))
        self.model = self.ref.boundary
        self.soc = SocModel(dut, self)
        self.core = ScriptedCore(dut, self.params, seed, program)
        self.cycle = -1000
        self.edges = 0
        self.limit = limit
        self.hooks = []
        self.in_reset = True
        self.reset_edges = 0
        self.trace = bool(os.environ.get("PML_TRACE"))

    async def start(self):
        from cocotb.clock import Clock
        self.dut.i_rst_n.value = 0
        self.dut.i_mode_run.value = 0
        self.dut.i_mode_lead.value = 0
        if hasattr(self.dut, "i_third_state"):
            for name in CORE_INPUTS:
                getattr(self.dut, "i_third_" + name).value = 0
        self.core.start()
        cocotb.start_soon(Clock(self.dut.i_clk, 2500, "ps").start())
        await self.soc.start()
        await self.reset()

    async def reset(self, cycles=6):
        self.dut.i_rst_n.value = 0
        for _ in range(cycles):
            await self.tick()
        self.dut.i_rst_n.value = 1
        while self.cycle < 0:
            await self.tick()

    async def tick(self):
        await RisingEdge(self.dut.i_clk)
        self.edges += 1
        if self.edges > self.limit:
            raise AssertionError(f"watchdog: {self.limit} cycles exceeded")
        reset_pin = _value(self.dut.i_rst_n)
        stall = _value(self.dut.o_pri_stall)

        # Number the cycle that just ended
        if reset_pin != 1:
            if not self.in_reset:
                self.soc.on_reset()
            self.in_reset = True
            self.reset_edges += 1
            self.cycle = -1000
        elif self.in_reset and stall == 0:
            self.in_reset = False
            self.cycle = 0
        elif not self.in_reset:
            self.cycle += 1
        self._check_reset_outputs(reset_pin)

        self.soc.on_cycle(self.cycle if not self.in_reset else -1)
        if self.trace and not self.in_reset:
            self._trace()
        self.core.step(self.cycle)
        for hook in list(self.hooks):
            hook(self.cycle)

    def _check_reset_outputs(self, reset_pin):
        # Check readies and valids low once the synchronizer has passed the reset
        if reset_pin == 1:
            self.reset_edges = 0
            return
        if self.reset_edges < 3:
            return
        names = ("o_m_axi_awvalid", "o_m_axi_wvalid", "o_m_axi_arvalid", "o_m_axi_bready",
                 "o_m_axi_rready", "o_irq_ready", "o_pri_axi_awready", "o_pri_axi_wready",
                 "o_pri_axi_arready", "o_pri_axi_rvalid", "o_pri_axi_bvalid", "o_pri_irq_valid",
                 "o_tcm_req")
        for name in names:
            if _value(getattr(self.dut, name)) != 0:
                self.model.fail(self.edges, f"{name} during reset", 0, _value(getattr(self.dut, name)))
        stalls = ("o_pri_stall", "o_chk_stall") + (("o_third_stall",) if hasattr(self.dut, "o_third_stall") else ())
        for name in stalls:
            if _value(getattr(self.dut, name)) != 1:
                self.model.fail(self.edges, f"{name} during reset", 1, _value(getattr(self.dut, name)))

    def _trace(self):
        s = self.soc.sample
        parts = [f"{self.cycle:5d}"]
        if s["o_pri_rollback_valid"] == 1:
            parts.append(f"BC{s['o_pri_rollback_distance']}")
        if s["o_pri_stall"] == 1:
            parts.append("STALL")
        for name in ("aw", "w", "ar"):
            valid, ready = s[f"i_pri_axi_{name}valid"], s[f"o_pri_axi_{name}ready"]
            parts.append(f"core {name} {valid}{ready}")
        for name in ("aw", "w", "ar"):
            valid, ready = s[f"o_m_axi_{name}valid"], s[f"i_m_axi_{name}ready"]
            parts.append(f"egress {name} {valid}{ready}")
        for name, valid, ready in (("b", "i_m_axi_bvalid", "o_m_axi_bready"), ("r", "i_m_axi_rvalid", "o_m_axi_rready"),
                                   ("pri b", "o_pri_axi_bvalid", "i_pri_axi_bready"),
                                   ("pri r", "o_pri_axi_rvalid", "i_pri_axi_rready"),
                                   ("irq", "i_irq_valid", "o_irq_ready"), ("pri irq", "o_pri_irq_valid", "i_pri_irq_ack")):
            parts.append(f"{name} {s[valid]}{s[ready]}")
        if s["i_pri_tcm_req"] == 1:
            parts.append(f"tcm {s['i_pri_tcm_addr']:x}")
        parts.append(f"tcmdata {s['o_pri_tcm_data']:x}/{s['o_pri_tcm_poison']}")
        if s["o_safe_state_req"] == 1:
            parts.append("SAFE")
        self.log.info(" ".join(parts))

    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def run_until(self, condition, limit, what="condition"):
        for _ in range(limit):
            if condition():
                return
            await self.tick()
        if not condition():
            raise AssertionError(f"timed out after {limit} cycles waiting for {what}")

    def report(self, name):
        self.log.info("%s: %d cycles, %d broadcasts, %d model mismatches", name, self.edges,
                      len(self.model.broadcast_list), len(self.model.failures))


class FaultScheduler:
    """Seeded random faults spaced so that no rollback is a retry or escalates."""

    def __init__(self, bench, rng, spacing, until, kinds=("state", "output", "tcm")):
        self.bench = bench
        self.rng = rng
        self.spacing = spacing
        self.until = until
        self.kinds = kinds
        self.next = spacing
        self.pending = None
        self.injected = []
        bench.hooks.append(self.on_cycle)

    def on_cycle(self, cycle):
        bench = self.bench
        n = bench.params["WINDOW"]
        broadcasts = bench.model.broadcast_list
        last = broadcasts[-1][0] if broadcasts else -100
        if cycle < 0 or bench.model.in_safe_state():
            return

        # Wait for the pending fault to roll back, or give up on it
        if self.pending is not None:
            kind, since = self.pending
            consumed = kind != "tcm" or not bench.soc.tcm.flips
            if consumed and last >= since:
                self.pending = None
                self.next = cycle + self.rng.randint(self.spacing, 2 * self.spacing)
            elif cycle - since > 40 * n:
                bench.soc.tcm.flips.clear()
                self.pending = None
            return
        if cycle < self.next or cycle > self.until or cycle - last <= 2 * n + 8:
            return

        kind = self.rng.choice(self.kinds)
        if kind == "state":
            bench.core.state_fault(cycle + 1)
        elif kind == "output":
            bench.core.output_fault(cycle + 1)
        else:
            bits = self.rng.sample(range(72), self.rng.choice((1, 1, 2)))
            bench.soc.inject_flip(None, tuple(bits))
        self.injected.append((cycle, kind))
        self.pending = (kind, cycle)
