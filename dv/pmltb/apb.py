# APB4 register access

import logging
from dataclasses import dataclass

import cocotb
from cocotb.triggers import Event, FallingEdge, ReadOnly, ReadWrite, RisingEdge
from cocotbext.apb import Apb4Bus, ApbHost

from pmltb.core import read_int

# Bus attributes and the top's port names
REQUIRED = {"psel": "i_apb_psel", "pwrite": "i_apb_pwrite", "paddr": "i_apb_paddr",
            "pwdata": "i_apb_pwdata", "pready": "o_apb_pready", "prdata": "o_apb_prdata"}
OPTIONAL = {"penable": "i_apb_penable", "pstrb": "i_apb_pstrb", "pprot": "i_apb_pprot",
            "pslverr": "o_apb_pslverr"}


@dataclass
class Transfer:
    """One completed APB transfer as seen at the ports."""

    cycle: object
    write: bool
    address: int
    wdata: int
    strobe: int
    rdata: object
    error: object
    waits: int

    def __str__(self):
        kind = f"write 0x{self.wdata:08x} strobe {self.strobe:04b}" if self.write else "read"
        data = "X" if self.rdata is None else f"0x{self.rdata:08x}"
        return (f"cycle {self.cycle}: {kind} at 0x{self.address:03x}, prdata {data}, pslverr {self.error}, "
                f"{self.waits} wait states")


class _Quiet(logging.Filter):
    def filter(self, record):
        return record.levelno >= logging.WARNING


# The host logs its banner at INFO from its constructor, before its level can be set
logging.getLogger("cocotb.apb_host").addFilter(_Quiet())


class ApbPort:
    """An ApbHost on the top's i_apb_/o_apb_ ports, with every transfer's result recorded.

    The host drives the bus. PSLVERR and PRDATA are taken by a watcher in the
    middle of each access phase, because the host raises an exception from its
    own task on an unexpected PSLVERR, which would end the test at the first one.
    """

    def __init__(self, dut, clock=None, cycle=None):
        self.dut = dut
        self.clock = clock if clock is not None else dut.i_clk
        self.cycle = cycle if cycle is not None else (lambda: None)
        bus = Apb4Bus(dut, signals=dict(REQUIRED), optional_signals=dict(OPTIONAL))
        self.host = ApbHost(bus, self.clock, seednum=0)
        self.host.pslverr_present = False
        self.transfers = []
        self.issued = 0
        self._done = Event()
        self._watcher = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.dut
        waits = 0
        while True:
            await FallingEdge(self.clock)
            await ReadOnly()
            if read_int(dut.i_apb_psel) != 1 or read_int(dut.i_apb_penable) != 1:
                continue
            if read_int(dut.o_apb_pready) != 1:
                waits += 1
                continue
            write = read_int(dut.i_apb_pwrite) == 1
            self.transfers.append(Transfer(
                cycle=self.cycle(), write=write, address=read_int(dut.i_apb_paddr),
                wdata=read_int(dut.i_apb_pwdata) if write else 0,
                strobe=read_int(dut.i_apb_pstrb) if write else 0,
                rdata=None if write else read_int(dut.o_apb_prdata),
                error=read_int(dut.o_apb_pslverr), waits=waits))
            waits = 0
            self._done.set()

    async def result(self, index):
        """Wait for transfer number index, counted from the first one."""
        while len(self.transfers) <= index:
            self._done.clear()
            await self._done.wait()
        self.host.queue_rx.clear()
        return self.transfers[index]

    # Queued access, its setup phase at the next rising edge
    def write_nowait(self, address, data, strobe=0xF):
        self.host.write_nowait(address, data & 0xFFFF_FFFF, strb=strobe)
        self.issued += 1
        return self.issued - 1

    def read_nowait(self, address):
        self.host.read_nowait(address)
        self.issued += 1
        return self.issued - 1

    # Access with the result of the transfer
    # Each returns just after the rising edge that ends the access phase, once
    # the host has released the bus, so that the next access starts a cycle later.
    async def read(self, address):
        transfer = await self.result(self.read_nowait(address))
        await self._next_cycle()
        return transfer

    async def write(self, address, data, strobe=0xF):
        transfer = await self.result(self.write_nowait(address, data, strobe))
        await self._next_cycle()
        return transfer

    async def _next_cycle(self):
        await RisingEdge(self.clock)
        await ReadWrite()
