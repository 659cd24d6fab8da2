"""Unit test of the channel output bundle against field-by-field packing and group parity."""

import random

import cocotb
from cocotb.triggers import Timer

from lockstep_model import BUILDS, GROUPS, group_widths

SEED = 4409

ADDR_FIELDS = [("id", 4), ("addr", 32), ("len", 8), ("size", 3), ("burst", 2), ("lock", 1),
               ("cache", 4), ("prot", 3), ("qos", 4)]


class Packer:
    """Concatenates fields most significant first."""

    def __init__(self):
        self.value = 0
        self.width = 0

    def add(self, value, width):
        assert 0 <= value < (1 << width)
        self.value = (self.value << width) | value
        self.width += width


def pack_indexed(values, width):
    """Element p of a packed array sits at bits p * width."""
    return sum(v << (p * width) for p, v in enumerate(values))


def expected_groups(b, f):
    xlen, d = b["XLEN"], b["AXI_DATA_W"]
    out = {}

    rf = []
    for p in range(b["ISSUE"]):
        v = f["rf_wr_valid"][p]
        rf.append((v << (5 + xlen)) | ((f["rf_wr_addr"][p] << xlen | f["rf_wr_data"][p]) if v else 0))
    out["o_rf_write"] = pack_indexed(rf, 1 + 5 + xlen)

    v = f["csr_wr_valid"]
    out["o_csr_write"] = (v << (6 + xlen)) | ((f["csr_wr_addr"] << xlen | f["csr_wr_data"]) if v else 0)

    axi = Packer()
    for ch in ("aw", "w", "ar"):
        valid = f[f"axi_{ch}valid"]
        axi.add(valid, 1)
        if ch == "w":
            fields = [(f["axi_wdata"], d), (f["axi_wstrb"], d // 8), (f["axi_wlast"], 1)]
        else:
            fields = [(f[f"axi_{ch}{name}"], w) for name, w in ADDR_FIELDS]
        for value, width in fields:
            axi.add(value if valid else 0, width)
    axi.add(f["axi_bready"], 1)
    axi.add(f["axi_rready"], 1)
    out["o_axi"] = axi.value

    out["o_tcm"] = (f["tcm_req"] << 16) | (f["tcm_addr"] if f["tcm_req"] else 0)
    out["o_irq"] = f["irq_ack"]

    cop = []
    for p in range(b["COP_PORTS"]):
        v = f["cop_req_valid"][p]
        cop.append((v << 65) | ((f["cop_req_data"][p] << 1) if v else 0) | f["cop_rsp_ready"][p])
    out["o_cop"] = pack_indexed(cop, 66)

    out["o_read_addr"] = (pack_indexed(f["rf_rd_addr"], 5) << 6) | f["csr_rd_addr"]

    # Even parity of the state list and of each group as packed
    groups = [f["state"]] + [out[f"o_{g}"] for g in GROUPS[1:]]
    out["o_parity"] = sum((bin(value).count("1") & 1) << i for i, value in enumerate(groups))
    return out


def random_fields(rng, b, p_valid):
    def bit():
        return int(rng.random() < p_valid)

    r = rng.getrandbits
    xlen, d = b["XLEN"], b["AXI_DATA_W"]
    f = {
        "state": r(b["STATE_W"]),
        "rf_wr_valid": [bit() for _ in range(b["ISSUE"])],
        "rf_wr_addr": [r(5) for _ in range(b["ISSUE"])],
        "rf_wr_data": [r(xlen) for _ in range(b["ISSUE"])],
        "rf_rd_addr": [r(5) for _ in range(b["READ_PORTS"])],
        "csr_wr_valid": bit(), "csr_wr_addr": r(6), "csr_wr_data": r(xlen), "csr_rd_addr": r(6),
        "axi_awvalid": bit(), "axi_wvalid": bit(), "axi_arvalid": bit(),
        "axi_wdata": r(d), "axi_wstrb": r(d // 8), "axi_wlast": r(1),
        "axi_bready": r(1), "axi_rready": r(1),
        "tcm_req": bit(), "tcm_addr": r(16), "irq_ack": r(1),
        "cop_req_valid": [bit() for _ in range(b["COP_PORTS"])],
        "cop_req_data": [r(64) for _ in range(b["COP_PORTS"])],
        "cop_rsp_ready": [r(1) for _ in range(b["COP_PORTS"])],
    }
    for ch in ("aw", "ar"):
        for name, w in ADDR_FIELDS:
            f[f"axi_{ch}{name}"] = r(w)
    return f


def drive(dut, b, f):
    for name, value in f.items():
        if isinstance(value, list):
            width = {"rf_wr_addr": 5, "rf_wr_data": b["XLEN"], "rf_rd_addr": 5,
                     "cop_req_data": 64}.get(name, 1)
            value = pack_indexed(value, width)
        getattr(dut, f"i_{name}").value = value


@cocotb.test()
async def group_packing(dut):
    """Every group is packed in order, every payload is masked by its valid, and
    each group's parity bit is the parity of the group as packed."""
    build = BUILDS["large" if int(dut.XLEN.value) == 64 else "small"]
    widths = group_widths(build)
    ports = {"o_rf_write": "rf_write", "o_csr_write": "csr_write", "o_axi": "axi", "o_tcm": "tcm",
             "o_irq": "irq", "o_cop": "cop", "o_read_addr": "read_addr"}
    for port, group in ports.items():
        assert len(getattr(dut, port)) == widths[group], f"{port} width"
    rng = random.Random(SEED)
    for i in range(600):
        f = random_fields(rng, build, [0.0, 1.0, 0.5][i % 3])
        drive(dut, build, f)
        await Timer(1, unit="ns")
        want = expected_groups(build, f)
        for port, value in want.items():
            seen = int(getattr(dut, port).value)
            assert seen == value, f"vector {i} {port}: {seen:x} != {value:x}"
    dut._log.info("600 vectors packed and their parity taken as expected, XLEN %d",
                  build["XLEN"])
