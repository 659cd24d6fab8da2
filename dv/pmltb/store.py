# Covered-state storage and upsets

from cocotb.triggers import ReadWrite, RisingEdge

from pmltb.core import read_int
from pmltb.held import flip, handle_at

CHANNELS = {"pri": "u_pri_chan", "chk": "u_chk_chan"}
TAG_WIDTH = {"rf": 5, "csr": 6}
TAG_CHECK_W = 5
SLICE_W = 72

# Shadow-ring banks of each build, as (count, width)
BANKS = {"large": (3, 384), "small": (1, 576)}

# Log entry field of the structure of a double
DOUBLE_CODES = {"rf": 0, "ring_tag": 1, "csr": 2, "sparse_tag": 3, "scrub": 4, "snapshot": 5}

COUNT_PRI_SINGLES = 0x090
COUNT_CHK_SINGLES = 0x094
SCRUB_INTERVAL = 0x080
SCRUB_PROGRESS = 0x084


def check_width(xlen):
    """Check bits of one register word: the (72,64) code or the extended Hamming code of 32 bits."""
    return 8 if xlen == 64 else 7


def codeword_bit(structure, params, field, index=0):
    """Bit number of a named field bit in the model's layout of a structure."""
    xlen = params["XLEN"]
    width = TAG_WIDTH["rf" if structure.startswith(("ring", "rf")) else "csr"]
    if structure.endswith("_tag"):
        return {"tag": index, "valid": width, "check": width + 1 + index}[field]
    return {"data": index, "check": xlen + index}[field]


class Store:
    """Paths of one top's covered state, with deposits that the reference model is told about."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.params = env.params
        self.build = env.build
        self.window = env.params["WINDOW"]
        self.xlen = env.params["XLEN"]
        self.deposits = []

    def _instance(self, channel):
        # The lead holds the primary role in split mode
        return getattr(self.env, "instances", CHANNELS)[channel]

    async def next_cycle(self):
        """Wait for the start of the next cycle, after its clock edge has settled, and return its number."""
        await RisingEdge(self.dut.i_clk)
        await ReadWrite()
        return self.env.cycle + 1

    def _read(self, path):
        value = read_int(handle_at(self.dut, path))
        if value is None:
            raise AssertionError(f"{path} holds X or Z bits")
        return value

    def slot(self, channel, unit, cycle, older):
        """Ring slot that holds the snapshot or the entries of cycle older, seen from cycle."""
        if not 0 < cycle - older <= self.window:
            raise ValueError(f"cycle {older} is outside the ring seen from cycle {cycle}")
        current = self._read(f"{self._instance(channel)}.{unit}.slot_r")
        return (current - (cycle - older)) % self.window

    def sparse_entry(self, channel, write):
        """Sparse-buffer entry that holds the write accepted in cycle write."""
        held = [e.cycle for e in self.env.ref.held_entries(channel, "csr")]
        head = self._read(f"{self._instance(channel)}.u_csr.head_r")
        return (head + held.index(write)) % self.params["CSR_SLOTS"]

    def _vector(self, path, index, width, bits):
        """Flip bits of element index, as an unpacked element or as a field of a packed vector."""
        try:
            handle = handle_at(self.dut, f"{path}[{index}]")
            if len(handle) == width:
                return [flip(self.dut, f"{path}[{index}]", bits)]
        except (AttributeError, IndexError, TypeError, ValueError):
            pass
        return [flip(self.dut, path, [index * width + bit for bit in bits])]

    def paths(self, channel, structure, location, cycle):
        """The flops of one location, as (path, element index or None, element width, bit offset, count)."""
        base = self._instance(channel)
        xlen = self.xlen
        checks = check_width(xlen)
        if structure == "snapshot":
            count, width = BANKS[self.build]
            slot = self.slot(channel, "u_shadow", cycle, location)
            return [(f"{base}.u_shadow.g_bank[{bank}].u_ring.mem_r[{slot}]", None, width, bank * width, width)
                    for bank in range(count)]
        if structure in ("ring", "ring_tag"):
            write, port = location
            slot = self.slot(channel, "u_irf", cycle, write)
            if structure == "ring_tag":
                width = TAG_WIDTH["rf"] + 1 + TAG_CHECK_W
                return [(f"{base}.u_irf.tag_code_r[{slot}]", port, width, 0, width)]
            return [(f"{base}.u_irf.g_port[{port}].u_data.mem_r[{slot}]", None, xlen, 0, xlen),
                    (f"{base}.u_irf.g_port[{port}].u_check.mem_r[{slot}]", None, checks, xlen, checks)]
        if structure in ("sparse", "sparse_tag"):
            entry = self.sparse_entry(channel, location)
            if structure == "sparse_tag":
                width = TAG_WIDTH["csr"] + 1 + TAG_CHECK_W
                return [(f"{base}.u_csr.tag_code_r[{entry}]", None, width, 0, width)]
            return [(f"{base}.u_csr.u_data.mem_r[{entry}]", None, xlen, 0, xlen),
                    (f"{base}.u_csr.u_check.mem_r[{entry}]", None, checks, xlen, checks)]
        if structure in ("rf_word", "csr_word"):
            unit = "u_irf" if structure == "rf_word" else "u_csr"
            if structure == "csr_word":
                return [(f"{base}.u_csr.u_file.mem_r[{location}]", None, xlen, 0, xlen),
                        (f"{base}.u_csr.u_file_check.mem_r[{location}]", None, checks, xlen, checks)]
            return [(f"{base}.{unit}.u_file.mem_r[{location}]", None, xlen + checks, 0, xlen + checks)]
        raise ValueError(f"no structure {structure}")

    def read(self, channel, structure, location, cycle):
        """Raw stored bits of one location in the model's layout."""
        value = 0
        for path, index, width, offset, count in self.paths(channel, structure, location, cycle):
            if index is None:
                part = self._read(path)
            else:
                try:
                    part = self._read(f"{path}[{index}]")
                except (AttributeError, IndexError, TypeError, ValueError):
                    part = self._read(path) >> (index * width)
            value |= (part & ((1 << count) - 1)) << offset
        return value

    def deposit(self, channel, structure, location, bits):
        """Flip stored bits now, at the start of the current cycle, and tell the reference model."""
        cycle = self.env.cycle + 1
        for path, index, width, offset, count in self.paths(channel, structure, location, cycle):
            local = [bit - offset for bit in bits if offset <= bit < offset + count]
            if not local:
                continue
            if index is None:
                flip(self.dut, path, local)
            else:
                self._vector(path, index, width, local)
        held = self.env.ref.upset(cycle, channel, structure, location, bits)
        self.deposits.append((cycle, channel, structure, location, tuple(bits)))
        self.env.log.info("cycle %d: %s %s %s bits %s flipped%s", cycle, channel, structure, location, list(bits),
                          "" if held else " (the model holds no word there)")
        return cycle
