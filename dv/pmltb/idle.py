# Idle channels for long register runs

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

from pmltb.apb import ApbPort
from pmltb.core import read_int
from pmltb.env import BUILDS, CLOCK_PS, build_of
from pmltb.modes import build_channels, sampled
from pmltb.soc import COP_HALF_PERIOD_PS, CORE_INPUTS

# SoC-side inputs held at zero, and the egress readies held high
SOC_INPUTS = ("i_m_axi_bvalid", "i_m_axi_bid", "i_m_axi_bresp", "i_m_axi_rvalid", "i_m_axi_rid",
              "i_m_axi_rdata", "i_m_axi_rresp", "i_m_axi_rlast", "i_tcm_rdata", "i_irq_valid", "i_irq_id",
              "i_cop_clk", "i_cop_rst_n", "i_cop_req_ready", "i_cop_rsp_valid", "i_cop_rsp_data",
              "i_cop_rollback_valid", "i_cop_rollback_distance")
READIES = ("i_m_axi_awready", "i_m_axi_wready", "i_m_axi_arready")


class IdleBench:
    """Both channels present one constant state and nothing else, so the block never sees a mismatch.

    Little runs in Python from cycle to cycle: the port clocks, the APB watcher,
    and watchers that wake only when a rollback, a stall or the interrupt
    changes. A run of tens of thousands of cycles stays short.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.build = build_of(dut)
        self.params = dict(BUILDS[self.build])
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.tb")
        self.log.setLevel(logging.INFO)
        self.start_ps = None
        self.events = {"o_pri_rollback_valid": [], "o_pri_stall": [], "o_irq": []}
        self.apb = None

        # Tie the mode inputs to zero, which selects the default mode
        self.mode_inputs = (0, 0)
        self.mode = sampled(*self.mode_inputs, self.build)

    @property
    def cycle(self):
        if self.start_ps is None:
            return None
        return int((get_sim_time(unit="ps") - self.start_ps) // CLOCK_PS)

    async def start(self):
        dut = self.dut
        state = self.rng.getrandbits(self.params["STATE_W"])
        for prefix in build_channels(self.build):
            for name in CORE_INPUTS:
                getattr(dut, f"i_{prefix}_{name}").value = state if name == "state" else 0
        for name in SOC_INPUTS:
            getattr(dut, name).value = 0
        for name in READIES:
            getattr(dut, name).value = 1
        dut.i_mode_run.value, dut.i_mode_lead.value = self.mode_inputs
        dut.i_rst_n.value = 1
        dut.i_clk.value = 0
        self.apb = ApbPort(dut, cycle=lambda: self.cycle)

        # Assert reset with an edge before the first clock edge, then wait for the first cycle with the
        # primary's stall low
        await Timer(1, "ps")
        dut.i_rst_n.value = 0
        await Timer(CLOCK_PS // 2, "ps")
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_PS, unit="ps").start())
        cocotb.start_soon(self._ports())
        for _ in range(5):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        for _ in range(64):
            await FallingEdge(dut.i_clk)
            if read_int(dut.o_pri_stall) == 0:
                self.start_ps = get_sim_time(unit="ps") - CLOCK_PS // 2
                break
        assert self.start_ps is not None, "cycle 0 not reached within 64 cycles of reset release"
        for name in self.events:
            cocotb.start_soon(self._watch(name))
        self.log.info("%s build, idle channels, cycle 0 reached", self.build)

    async def _ports(self):
        # Run the port clocks and release the port resets after eight port cycles, as the SoC agents do
        mask = (1 << self.params["COP_PORTS"]) - 1
        level = 0
        edge = 0
        while True:
            await Timer(COP_HALF_PERIOD_PS, "ps")
            level ^= 1
            self.dut.i_cop_clk.value = mask if level else 0
            edge += 1
            if edge == 16:
                self.dut.i_cop_rst_n.value = mask

    async def _watch(self, name):
        handle = getattr(self.dut, name)
        while True:
            await RisingEdge(handle)
            self.events[name].append(self.cycle)

    async def run(self, cycles):
        for _ in range(cycles // 1024):
            await Timer(1024 * CLOCK_PS, "ps")
        if cycles % 1024:
            await Timer((cycles % 1024) * CLOCK_PS, "ps")

    async def read(self, address):
        return await self.apb.read(address)

    async def write(self, address, data, strobe=0xF):
        return await self.apb.write(address, data, strobe)
