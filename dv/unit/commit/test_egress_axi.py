"""Commit and replay buffers against an AXI4 memory model, with rollbacks."""

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly
from cocotbext.axi import AxiBus, AxiRam

from core_driver import CoreDriver

CLOCK_PS = 2500
WRITE_BASE = 0x1000
READ_BASE = 0x8000
REGION = 0x1000


def pause(rng, rate):
    while True:
        yield rng.random() > rate


class EgressBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.window = int(dut.WINDOW.value)
        self.data_w = int(dut.AXI_DATA_W.value)
        self.lanes = self.data_w // 8
        self.size = self.lanes.bit_length() - 1
        self.cycle = 0
        self.rollback_rate = 0.0
        self.core_ready_rate = 0.6
        self.safe = False
        self.consumed = {"r": [], "b": []}
        self.egress_beats = 0
        self.egress_strobes = []

    async def start(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        for name in ("i_rollback_valid", "i_rollback_distance", "i_hold", "i_safe_state",
                     "i_axi_awvalid", "i_axi_wvalid", "i_axi_arvalid", "i_axi_rready",
                     "i_axi_bready"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_PS, unit="ps").start())
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.i_clk, dut.i_rst_n,
                          reset_active_level=False, size=1 << 16)
        logging.getLogger(f"cocotb.{dut._name}.m_axi").setLevel(logging.WARNING)
        rng = self.rng
        self.ram.write_if.aw_channel.set_pause_generator(pause(rng, 0.7))
        self.ram.write_if.w_channel.set_pause_generator(pause(rng, 0.7))
        self.ram.write_if.b_channel.set_pause_generator(pause(rng, 0.6))
        self.ram.read_if.ar_channel.set_pause_generator(pause(rng, 0.7))
        self.ram.read_if.r_channel.set_pause_generator(pause(rng, 0.6))
        self.preset = bytes(rng.getrandbits(8) for _ in range(2 * REGION))
        self.ram.write(WRITE_BASE, self.preset[:REGION])
        self.ram.write(READ_BASE, self.preset[REGION:])
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def program(self, writes, reads):
        rng = self.rng
        write_list = []
        for _ in range(writes):
            length = rng.randint(0, 7)
            addr = WRITE_BASE + rng.randrange(REGION // 128) * 128
            aw = (0, addr, length, self.size, 1, 0, 0, 0, 0)
            beats = [(rng.getrandbits(self.data_w), rng.randrange(1, 1 << self.lanes),
                      int(beat == length)) for beat in range(length + 1)]
            write_list.append({"aw": aw, "w": beats})
        read_list = []
        for _ in range(reads):
            length = rng.randint(0, 7)
            addr = READ_BASE + rng.randrange(REGION // 128) * 128
            read_list.append((0, addr, length, self.size, 1, 0, 0, 0, 0))
        return write_list, read_list

    async def step(self):
        dut = self.dut
        rng = self.rng
        await FallingEdge(dut.i_clk)
        cycle = self.cycle
        offers = self.driver.offer()
        rollback, distance = False, 0
        if not self.safe and rng.random() < self.rollback_rate:
            rollback, distance = True, rng.randint(1, self.window)
        core_ready = {name: rng.random() < self.core_ready_rate for name in ("r", "b")}

        dut.i_axi_awvalid.value = int(offers["aw"] is not None)
        if offers["aw"] is not None:
            (dut.i_axi_awid.value, dut.i_axi_awaddr.value, dut.i_axi_awlen.value,
             dut.i_axi_awsize.value, dut.i_axi_awburst.value) = offers["aw"][:5]
        dut.i_axi_arvalid.value = int(offers["ar"] is not None)
        if offers["ar"] is not None:
            (dut.i_axi_arid.value, dut.i_axi_araddr.value, dut.i_axi_arlen.value,
             dut.i_axi_arsize.value, dut.i_axi_arburst.value) = offers["ar"][:5]
        dut.i_axi_wvalid.value = int(offers["w"] is not None)
        if offers["w"] is not None:
            dut.i_axi_wdata.value, dut.i_axi_wstrb.value, dut.i_axi_wlast.value = offers["w"]
        dut.i_axi_rready.value = int(core_ready["r"])
        dut.i_axi_bready.value = int(core_ready["b"])
        dut.i_rollback_valid.value = int(rollback)
        dut.i_rollback_distance.value = distance
        dut.i_safe_state.value = int(self.safe)

        await ReadOnly()
        counted = not rollback and not self.safe
        taken = {}
        for name in ("aw", "w", "ar"):
            ready = int(getattr(dut, f"o_axi_{name}ready").value)
            taken[name] = offers[name] is not None and ready == 1 and counted
        if int(dut.o_axi_rvalid.value) and core_ready["r"] and counted:
            self.consumed["r"].append((cycle, (int(dut.o_axi_rid.value),
                                               int(dut.o_axi_rdata.value),
                                               int(dut.o_axi_rlast.value))))
        if int(dut.o_axi_bvalid.value) and core_ready["b"] and counted:
            self.consumed["b"].append((cycle, int(dut.o_axi_bresp.value)))
        if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
            self.egress_beats += 1
            self.egress_strobes.append(int(dut.m_axi_wstrb.value))
        if rollback:
            for name in ("r", "b"):
                self.consumed[name] = [item for item in self.consumed[name]
                                       if item[0] < cycle - distance]
        self.driver.after(cycle, offers, taken, rollback, distance)
        self.cycle += 1

    def expected_memory(self):
        memory = bytearray(self.preset[:REGION])
        beats = iter(self.driver.final("w"))
        for aw in self.driver.final("aw"):
            for beat in range(aw[2] + 1):
                data, strb, _ = next(beats)
                base = aw[1] - WRITE_BASE + beat * self.lanes
                raw = data.to_bytes(self.lanes, "little")
                for lane in range(self.lanes):
                    if strb >> lane & 1:
                        memory[base + lane] = raw[lane]
        return bytes(memory)

    def expected_reads(self):
        beats = []
        for ar in self.driver.final("ar"):
            for beat in range(ar[2] + 1):
                addr = ar[1] + beat * self.lanes
                raw = self.preset[REGION + addr - READ_BASE:REGION + addr - READ_BASE + self.lanes]
                beats.append((0, int.from_bytes(raw, "little"), int(beat == ar[2])))
        return beats


@cocotb.test()
async def test_memory_through_rollbacks(dut):
    """Writes reach memory and reads return once each through random rollbacks."""
    bench = EgressBench(dut, 201)
    await bench.start()
    writes, reads = bench.program(60, 60)
    bench.driver = CoreDriver(bench.rng, bench.data_w, writes, reads, rate=0.6)
    bench.rollback_rate = 0.05
    while not bench.driver.done():
        await bench.step()
        assert bench.cycle < 20000, "program did not finish"
    bench.rollback_rate = 0.0
    bench.core_ready_rate = 1.0
    expected_reads = bench.expected_reads()
    for _ in range(5000):
        if (len(bench.consumed["r"]) == len(expected_reads)
                and len(bench.consumed["b"]) == len(writes) and int(dut.o_idle.value)):
            break
        await bench.step()
    memory = bench.ram.read(WRITE_BASE, REGION)
    assert memory == bench.expected_memory(), "memory differs from the committed writes"
    reads_seen = [payload for _, payload in bench.consumed["r"]]
    assert reads_seen == expected_reads, "read data not delivered once each, in order"
    assert len(bench.consumed["b"]) == len(writes)
    assert int(dut.o_idle.value), "egress not idle after the program"
    dut._log.info("%d writes and %d reads (%d beats) committed in %d cycles", len(writes),
                  len(reads), len(expected_reads), bench.cycle)


@cocotb.test()
async def test_escalation_memory(dut):
    """Safe state in mid-burst: the memory model sees a complete burst and no pad data."""
    bench = EgressBench(dut, 211)
    await bench.start()
    rng = bench.rng
    addr = WRITE_BASE + 0x400
    beats = [(rng.getrandbits(bench.data_w), (1 << bench.lanes) - 1, int(beat == 7))
             for beat in range(8)]
    write = {"aw": (0, addr, 7, bench.size, 1, 0, 0, 0, 0), "w": beats}
    bench.driver = CoreDriver(rng, bench.data_w, [write], [], rate=1.0)
    while bench.egress_beats < 2:
        await bench.step()
    sent = bench.egress_beats
    bench.safe = True
    bench.driver.stalled = True
    for _ in range(300):
        await bench.step()
        if int(dut.o_idle.value):
            break
    assert int(dut.o_idle.value), "o_idle never rose"
    await bench.step()
    strobes = bench.egress_strobes
    data_beats = sum(1 for strobe in strobes if strobe)
    dut._log.info("escalated after %d beats; %d beats with data and %d pad beats in all",
                  sent, data_beats, len(strobes) - data_beats)
    assert len(strobes) == 8 and data_beats >= sent
    assert all(strobes[:data_beats]) and not any(strobes[data_beats:])

    # Beats before the pads carry data, and the pads leave memory as it was
    memory = bench.ram.read(addr, 8 * bench.lanes)
    lanes = bench.lanes
    for beat in range(8):
        word = memory[beat * lanes:(beat + 1) * lanes]
        if beat < data_beats:
            assert word == beats[beat][0].to_bytes(lanes, "little"), f"beat {beat} lost"
        else:
            assert word == bench.preset[0x400 + beat * lanes:0x400 + (beat + 1) * lanes], (
                f"pad beat {beat} changed memory")
