# Control outputs known after reset from an unknown start

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

CORE_PS = 2500
PORT_PS = 4000
RESET_CYCLES = 6
CHECK_CYCLES = 24

CHANNEL_CONTROLS = ("csr_wr_ready", "restore_valid", "rollback_valid", "stall", "axi_awready",
                    "axi_wready", "axi_arready", "axi_bvalid", "axi_rvalid", "irq_valid",
                    "cop_req_ready", "cop_rsp_valid")
SOC_CONTROLS = ("o_m_axi_awvalid", "o_m_axi_wvalid", "o_m_axi_arvalid", "o_m_axi_bready",
                "o_m_axi_rready", "o_tcm_req", "o_irq_ready", "o_cop_req_valid", "o_cop_rsp_ready",
                "o_cop_rollback_valid", "o_apb_pready", "o_irq", "o_safe_state_req")


def channels_of(dut):
    return ("pri", "chk", "third") if hasattr(dut, "o_third_stall") else ("pri", "chk")


def controls_of(dut):
    return tuple(f"o_{channel}_{name}" for channel in channels_of(dut) for name in CHANNEL_CONTROLS) \
        + SOC_CONTROLS


def unknown_controls(dut):
    return [f"{name}={getattr(dut, name).value}" for name in controls_of(dut)
            if not getattr(dut, name).value.is_resolvable]


async def toggle_ports(dut, width):
    ones = (1 << width) - 1
    while True:
        dut.i_cop_clk.value = 0
        await Timer(PORT_PS // 2, "ps")
        dut.i_cop_clk.value = ones
        await Timer(PORT_PS // 2, "ps")


@cocotb.test()
async def controls_known_after_reset(dut):
    """Every control output is known from reset release on, with all flops unknown at the start."""
    missing = [name for name in controls_of(dut) if not hasattr(dut, name)]
    assert not missing, f"ports not found: {', '.join(missing)}"

    # Drive every input low and hold both resets
    ports = len(dut.i_cop_clk)
    for handle in dut:
        name = handle._name
        if name.startswith("i_") and name != "i_cop_clk":
            handle.value = 0
    dut.i_clk.value = 0
    await Timer(1, "ps")
    start = unknown_controls(dut)
    dut._log.info("%d of %d control outputs unknown at time zero", len(start), len(controls_of(dut)))

    cocotb.start_soon(Clock(dut.i_clk, CORE_PS, unit="ps").start())
    cocotb.start_soon(toggle_ports(dut, ports))

    # Count the unknown outputs at each edge of the reset
    for edge in range(RESET_CYCLES):
        await FallingEdge(dut.i_clk)
        unknown = unknown_controls(dut)
        dut._log.info("reset edge %d: %d unknown", edge + 1, len(unknown))
    assert not unknown, f"unknown at the end of reset: {', '.join(unknown)}"
    running = [channel for channel in channels_of(dut) if int(getattr(dut, f"o_{channel}_stall").value) != 1]
    assert not running, f"stalls low in reset: {', '.join(running)}"

    # Release both resets and check every cycle after
    dut.i_rst_n.value = 1
    dut.i_cop_rst_n.value = (1 << ports) - 1
    first_run = None
    for cycle in range(CHECK_CYCLES):
        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        unknown = unknown_controls(dut)
        assert not unknown, f"unknown {cycle + 1} cycles after release: {', '.join(unknown)}"
        if first_run is None and int(dut.o_pri_stall.value) == 0:
            first_run = cycle + 1
    assert first_run is not None, f"the primary is still stalled {CHECK_CYCLES} cycles after release"
    dut._log.info("every control output known for %d cycles after release, primary running after %d",
                  CHECK_CYCLES, first_run)
