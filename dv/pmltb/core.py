# Deterministic channel model

import math

M16 = (1 << 16) - 1
M32 = (1 << 32) - 1
M64 = (1 << 64) - 1

REG_COUNT = 32
CSR_COUNT = 64
COP_REQ_W = 64

# State-list fields from bit 0 up, with the trace filling the rest of STATE_W
FIELDS = (
    ("mode", 2), ("phase", 4), ("pc", 20), ("dump", 7),
    ("op_lfsr", 32), ("data_lfsr", 32),
    ("aw_pending", 1), ("aw_id", 2), ("aw_offset", 16), ("aw_len", 2), ("aw_attr", 16),
    ("w_left", 3), ("w_seed", 32), ("b_pending", 4), ("b_acc", 16),
    ("ar_pending", 1), ("ar_id", 2), ("ar_offset", 16), ("ar_len", 2), ("ar_attr", 16),
    ("r_left", 6), ("r_hold", 1), ("r_count", 8), ("rd_acc", 32),
    ("tcm_addr", 16), ("tcm_dest", 5), ("tcm_acc", 32), ("tcm_poison", 8),
    ("irq_acc", 32), ("irq_count", 12),
)

MODE_RUN, MODE_DRAIN, MODE_DUMP, MODE_DONE = range(4)
DUMP_CYCLES = CSR_COUNT

KINDS = ("alu", "nop", "store", "load", "fence", "tcm",
         "csr_trap", "csr_ret", "csr_ctx", "csr_cfg", "csr_fp")

# Control-register bursts of trap entry, trap return, context switch and FP control
CSR_BURSTS = {
    "csr_trap": (0x20, 0x21, 0x22, 0x23),
    "csr_ret": (0x23, 0x20),
    "csr_ctx": (0x23, 0x20, 0x24, 0x25) + tuple(range(0x30, 0x38)),
    "csr_fp": (0x03,),
}

# Operation mixes, as the chance of each kind per operation
PROFILES = {
    "traffic": {"alu": 0.44, "nop": 0.10, "store": 0.10, "load": 0.10, "fence": 0.02, "tcm": 0.10,
                "csr_trap": 0.02, "csr_ret": 0.02, "csr_ctx": 0.004, "csr_cfg": 0.03, "csr_fp": 0.01},
    "quiet": {"alu": 0.70, "nop": 0.15, "tcm": 0.15},
    "noaxi": {"alu": 0.55, "nop": 0.10, "tcm": 0.15,
              "csr_trap": 0.03, "csr_ret": 0.03, "csr_ctx": 0.005, "csr_cfg": 0.04, "csr_fp": 0.02},
}

# Control-register write mix of the test plan, events per core cycle at 400 MHz
CSR_MIX = {"csr_trap": 60e3 / 400e6, "csr_ret": 60e3 / 400e6, "csr_ctx": 2e3 / 400e6,
           "csr_cfg": 4e3 / 400e6, "csr_fp": 20e3 / 400e6}
MIX_BACKGROUND = {"alu": 0.60, "nop": 0.12, "store": 0.08, "load": 0.08, "fence": 0.01, "tcm": 0.11}


def mix_write_rate():
    """Control-register writes per core cycle in the test plan's mix."""
    lengths = {kind: len(CSR_BURSTS.get(kind, (0,))) for kind in CSR_MIX}
    return sum(rate * lengths[kind] for kind, rate in CSR_MIX.items())


def mix_profile(speedup=1.0):
    profile = {kind: rate * speedup for kind, rate in CSR_MIX.items()}
    rest = 1.0 - sum(profile.values())
    total = sum(MIX_BACKGROUND.values())
    for kind, weight in MIX_BACKGROUND.items():
        profile[kind] = weight * rest / total
    return profile


def mix64(x):
    x &= M64
    x ^= x >> 33
    x = (x * 0xFF51AFD7ED558CCD) & M64
    x ^= x >> 33
    x = (x * 0xC4CEB9FE1A85EC53) & M64
    x ^= x >> 33
    return x


def lfsr32(x):
    # Step the Galois form of x^32 + x^22 + x^2 + x + 1. An all-zero value restarts it.
    x &= M32
    if x == 0:
        return 0x1D872B41
    return (x >> 1) ^ (0x80200003 if x & 1 else 0)


def rotl32(x, n):
    x &= M32
    return ((x << n) | (x >> (32 - n))) & M32


def expand(seed, index, width):
    out = 0
    for word in range((width + 63) // 64):
        out |= mix64((seed << 16) ^ (index << 8) ^ word ^ 0x9E3779B97F4A7C15) << (64 * word)
    return out & ((1 << width) - 1)


class Layout:
    """Bit positions of the state-list fields."""

    def __init__(self, state_w):
        self.fields = []
        offset = 0
        for name, width in FIELDS:
            self.fields.append((name, offset, (1 << width) - 1))
            offset += width
        if offset > state_w - 16:
            raise ValueError(f"state fields need {offset} bits, STATE_W is {state_w}")
        self.trace_offset = offset
        self.trace_w = state_w - offset
        self.trace_mask = (1 << self.trace_w) - 1
        self.state_w = state_w

    def unpack(self, value):
        s = {name: (value >> offset) & mask for name, offset, mask in self.fields}
        s["trace"] = (value >> self.trace_offset) & self.trace_mask
        return s

    def pack(self, s):
        value = 0
        for name, offset, mask in self.fields:
            value |= (s[name] & mask) << offset
        return value | ((s["trace"] & self.trace_mask) << self.trace_offset)

    def field_of(self, bit):
        if bit >= self.trace_offset:
            return "trace"
        for name, offset, mask in self.fields:
            if offset <= bit < offset + mask.bit_length():
                return name
        return "?"


class Inputs:
    """What the block presents to one channel in one cycle."""

    __slots__ = ("stall", "restore_valid", "restore_state", "rollback_valid", "rollback_distance",
                 "rf_rd_data", "csr_rd_data", "csr_wr_ready",
                 "awready", "wready", "bvalid", "bid", "bresp", "arready",
                 "rvalid", "rid", "rdata", "rresp", "rlast",
                 "tcm_data", "tcm_poison", "irq_valid", "irq_id",
                 "cop_req_ready", "cop_rsp_valid", "cop_rsp_data")

    def __init__(self, read_ports):
        for name in self.__slots__:
            setattr(self, name, 0)
        self.rf_rd_data = [0] * read_ports

    def skewed(self):
        return (self.awready, self.wready, self.bvalid, self.bid, self.bresp, self.arready,
                self.rvalid, self.rid, self.rdata, self.rresp, self.rlast,
                self.tcm_data, self.tcm_poison, self.irq_valid, self.irq_id, self.csr_wr_ready,
                self.cop_req_ready, self.cop_rsp_valid, self.cop_rsp_data)


SKEWED_NAMES = ("axi_awready", "axi_wready", "axi_bvalid", "axi_bid", "axi_bresp", "axi_arready",
                "axi_rvalid", "axi_rid", "axi_rdata", "axi_rresp", "axi_rlast",
                "tcm_data", "tcm_poison", "irq_valid", "irq_id", "csr_wr_ready",
                "cop_req_ready", "cop_rsp_valid", "cop_rsp_data")


class Outputs:
    """What one channel presents to the block in one cycle."""

    __slots__ = ("rf_wr", "csr_wr_valid", "csr_wr_addr", "csr_wr_data",
                 "awvalid", "aw", "wvalid", "wdata", "wstrb", "wlast", "bready",
                 "arvalid", "ar", "rready", "tcm_req", "tcm_addr", "irq_ack",
                 "cop_req_valid", "cop_req_data", "cop_rsp_ready")

    def __init__(self, issue):
        self.rf_wr = [(0, 0, 0)] * issue
        self.csr_wr_valid = self.csr_wr_addr = self.csr_wr_data = 0
        self.awvalid = self.wvalid = self.wdata = self.wstrb = self.wlast = 0
        self.aw = (0,) * 9
        self.ar = (0,) * 9
        self.bready = self.arvalid = self.rready = 0
        self.tcm_req = self.tcm_addr = self.irq_ack = 0
        self.cop_req_valid = self.cop_req_data = self.cop_rsp_ready = 0


AXI_REQ_FIELDS = ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos")


def groups_of(out, read_addr, csr_rd_addr):
    """Comparator groups of one cycle, with each payload shown only while its valid is high."""
    rf = tuple((v, a, d) if v else (0, None, None) for v, a, d in out.rf_wr)
    csr = (1, out.csr_wr_addr, out.csr_wr_data) if out.csr_wr_valid else (0, None, None)
    axi = ((1,) + out.aw if out.awvalid else (0,),
           (1, out.wdata, out.wstrb, out.wlast) if out.wvalid else (0,),
           (1,) + out.ar if out.arvalid else (0,),
           out.bready, out.rready)
    tcm = (1, out.tcm_addr) if out.tcm_req else (0, None)
    return {
        "rf_write": rf,
        "csr_write": csr,
        "axi": axi,
        "tcm": tcm,
        "irq": (out.irq_ack,),
        "cop": (out.cop_req_valid, out.cop_req_data if out.cop_req_valid else None, out.cop_rsp_ready),
        "read_addr": (tuple(read_addr), csr_rd_addr),
    }


class CoreModel:
    """The pure next-state and output function of the pseudo-core."""

    def __init__(self, params, seed, program_ops=1200, profile="traffic", script=None, boot=None,
                 read_base=0x0000_0000, write_base=0x0001_0000, region=0x1_0000, tcm_words=1024,
                 **_ignored):
        self.params = params
        self.seed = seed
        self.xlen = params["XLEN"]
        self.xmask = (1 << self.xlen) - 1
        self.issue = params["ISSUE"]
        self.read_ports = params["READ_PORTS"]
        self.data_w = params["AXI_DATA_W"]
        self.beat_bytes = self.data_w // 8
        self.size_code = int(math.log2(self.beat_bytes))
        self.cop_ports = params["COP_PORTS"]
        self.layout = Layout(params["STATE_W"])
        self.program_ops = program_ops
        self.script = dict(script or {})
        self.boot = dict(boot or {})
        self.read_base = read_base
        self.write_base = write_base
        self.burst_bytes = 4 * self.beat_bytes
        self.offset_mask = max(region // self.burst_bytes - 1, 0)
        self.tcm_mask = tcm_words - 1
        self.set_profile(profile)
        self.faults = {}

    def set_profile(self, profile):
        if isinstance(profile, str):
            profile = PROFILES[profile] if profile != "mix" else mix_profile()
        total = sum(profile.values())
        self.thresholds = []
        edge = 0.0
        for kind in KINDS:
            edge += profile.get(kind, 0.0) / total
            self.thresholds.append((int(edge * (1 << 32)), kind))
        self.profile = dict(profile)

    # Build the state after reset
    def initial(self):
        s = {name: 0 for name, _, _ in self.layout.fields}
        s["op_lfsr"] = lfsr32(mix64(self.seed * 2 + 1) & M32)
        s["data_lfsr"] = lfsr32(mix64(self.seed * 2 + 2) & M32)
        s["trace"] = mix64(self.seed ^ 0xC0DE) & self.layout.trace_mask
        s.update(self.boot)
        return self.layout.pack(s)

    # Decode the operation at the program point
    def decode(self, s):
        h = mix64((s["op_lfsr"] << 20) ^ s["pc"] ^ 0x5EED_0000_0000)
        pick = h & M32
        kind = KINDS[-1]
        for edge, name in self.thresholds:
            if pick < edge:
                kind = name
                break
        op = {"kind": kind, "h": h >> 32}
        forced = self.script.get(s["pc"])
        if forced is not None:
            op.update(forced)
        return op

    def read_addresses(self, s):
        rp = self.read_ports
        mode = s["mode"]
        if mode == MODE_DUMP:
            d = s["dump"]
            return [(d * rp + p) & 31 for p in range(rp)], d & 63
        if mode == MODE_DONE:
            return [0] * rp, 0
        op = self.decode(s)
        h = op["h"] ^ (s["phase"] * 0x9E37)
        addrs = [(h >> (5 * p)) & 31 for p in range(rp)]
        for p, addr in enumerate(op.get("srcs", ())):
            if p < rp:
                addrs[p] = addr
        return addrs, op.get("csr_src", (h >> 24) & 63)

    def _dest(self, h, shift):
        # A small hot set gives rewrites of one register within the window
        if (h >> shift) & 3 == 0:
            return 1 + ((h >> (shift + 2)) & 3)
        return (h >> (shift + 2)) & 31

    def _engines_idle(self, s):
        return not (s["aw_pending"] or s["w_left"] or s["b_pending"] or s["ar_pending"] or s["r_left"])

    def _aw_payload(self, s, base, offset, length, ident, attr):
        addr = (base + (offset & self.offset_mask) * self.burst_bytes) & M32
        return (ident, addr, length, attr & 7, (attr >> 3) & 3, 0, (attr >> 5) & 15, (attr >> 9) & 7,
                (attr >> 12) & 15)

    def _attr(self, h):
        return self.size_code | (1 << 3) | (((h >> 6) & 15) << 5) | (((h >> 10) & 7) << 9) | (((h >> 13) & 15) << 12)

    def step(self, state, inp, reads, csr_read, pc_faults=None):
        """Return (outputs, next state) for one unstalled cycle."""
        lay = self.layout
        s = lay.unpack(state)
        n = dict(s)
        out = Outputs(self.issue)
        xm = self.xmask
        result = None
        done = False

        # Run the write, response and interrupt engines
        if s["aw_pending"]:
            out.awvalid = 1
            out.aw = self._aw_payload(s, self.write_base, s["aw_offset"], s["aw_len"], s["aw_id"], s["aw_attr"])
        aw_hs = out.awvalid and inp.awready
        if aw_hs:
            n["aw_pending"] = 0

        if s["w_left"]:
            beat = (s["aw_len"] + 1 - s["w_left"]) & 3
            out.wvalid = 1
            out.wdata = expand(s["w_seed"], beat, self.data_w)
            strobes = (1 << self.beat_bytes) - 1
            if s["w_seed"] & 7 == 0:
                strobes &= expand(s["w_seed"] ^ 0xA5, beat, self.beat_bytes) | 1
            out.wstrb = strobes
            out.wlast = 1 if s["w_left"] == 1 else 0
        w_hs = out.wvalid and inp.wready
        if w_hs:
            n["w_left"] = s["w_left"] - 1

        out.bready = 1 if s["b_pending"] else 0
        if out.bready and inp.bvalid:
            n["b_pending"] = s["b_pending"] - 1
            n["b_acc"] = (s["b_acc"] + (mix64((inp.bid << 2) | inp.bresp | 0x100) & M16)) & M16

        if s["ar_pending"]:
            out.arvalid = 1
            out.ar = self._aw_payload(s, self.read_base, s["ar_offset"], s["ar_len"], s["ar_id"], s["ar_attr"])
        ar_hs = out.arvalid and inp.arready
        if ar_hs:
            n["ar_pending"] = 0

        out.rready = 1 if (s["r_left"] and not s["r_hold"]) else 0
        if out.rready and inp.rvalid:
            n["r_left"] = s["r_left"] - 1
            beat = mix64(inp.rdata ^ (inp.rid << 70) ^ (inp.rresp << 74) ^ (inp.rlast << 76)
                         ^ (inp.rdata >> 64))
            n["rd_acc"] = (s["rd_acc"] + (beat & M32)) & M32
            n["r_count"] = (s["r_count"] + 1) & 0xFF
            n["r_hold"] = 1 if (n["r_count"] & 3) == 0 else 0
        else:
            n["r_hold"] = 0

        out.irq_ack = 1 if inp.irq_valid else 0
        if inp.irq_valid:
            n["irq_acc"] = rotl32(s["irq_acc"], 1) ^ inp.irq_id ^ (s["irq_count"] << 8)
            n["irq_count"] = (s["irq_count"] + 1) & 0xFFF

        # Run the main engine
        mode = s["mode"]
        if mode == MODE_RUN and s["pc"] >= self.program_ops:
            mode = n["mode"] = MODE_DRAIN
        if mode == MODE_DRAIN:
            if self._engines_idle(s):
                n["mode"] = MODE_DUMP
                n["dump"] = 0
        elif mode == MODE_DUMP:
            if s["dump"] >= DUMP_CYCLES - 1:
                n["mode"] = MODE_DONE
            else:
                n["dump"] = s["dump"] + 1
        elif mode == MODE_RUN:
            op = self.decode(s)
            kind = op["kind"]
            h = op["h"]
            if kind == "alu":
                a = reads[0]
                b = reads[1 % len(reads)]
                c = reads[2 % len(reads)]
                d = reads[3 % len(reads)]
                r0 = mix64(a ^ rotl32(b & M32, 7) ^ (csr_read << 3) ^ s["data_lfsr"] ^ (s["pc"] << 40)) & xm
                if pc_faults and s["pc"] in pc_faults:
                    r0 ^= 1 << (pc_faults[s["pc"]] % self.xlen)
                dest0 = op.get("dest0", self._dest(h, 0))
                writes = [(1, dest0, r0)]
                if self.issue > 1:
                    second = op.get("dest1", "auto")
                    if second == "auto":
                        second = None if (h >> 8) & 3 == 0 else (dest0 if (h >> 10) & 7 == 0 else self._dest(h, 12))
                    if second is not None:
                        writes.append((1, second, mix64(r0 ^ c ^ (d << 1)) & xm))
                    else:
                        writes.append((0, 0, 0))
                out.rf_wr = writes
                n["data_lfsr"] = lfsr32(s["data_lfsr"])
                result = r0
                done = True
            elif kind == "nop":
                result = s["pc"]
                done = True
            elif kind == "store":
                aw_free = not s["aw_pending"] or aw_hs
                w_free = s["w_left"] == 0 or (s["w_left"] == 1 and w_hs)
                if aw_free and w_free and n["b_pending"] < 15:
                    length = (h >> 4) & 3
                    n["aw_pending"] = 1
                    n["aw_id"] = (h >> 2) & 3
                    n["aw_offset"] = (h >> 17) & M16
                    n["aw_len"] = length
                    n["aw_attr"] = self._attr(h)
                    n["w_left"] = length + 1
                    n["w_seed"] = mix64(reads[0] ^ (reads[1 % len(reads)] << 1) ^ s["data_lfsr"]) & M32
                    n["b_pending"] = n["b_pending"] + 1
                    n["data_lfsr"] = lfsr32(s["data_lfsr"])
                    result = n["w_seed"]
                    done = True
            elif kind == "load":
                ar_free = not s["ar_pending"] or ar_hs
                length = (h >> 4) & 3
                if ar_free and n["r_left"] + length + 1 <= 63:
                    n["ar_pending"] = 1
                    n["ar_id"] = (h >> 2) & 3
                    n["ar_offset"] = (h >> 17) & M16
                    n["ar_len"] = length
                    n["ar_attr"] = self._attr(h)
                    n["r_left"] = n["r_left"] + length + 1
                    result = h
                    done = True
            elif kind == "fence":
                if self._engines_idle(s):
                    value = (s["rd_acc"] | (s["b_acc"] << 32) | (s["tcm_acc"] << 48)) & xm
                    out.rf_wr = [(1, self._dest(h, 0), value)] + [(0, 0, 0)] * (self.issue - 1)
                    result = value
                    done = True
            elif kind == "tcm":
                if s["phase"] == 0:
                    out.tcm_req = 1
                    out.tcm_addr = (h >> 8) & self.tcm_mask
                    n["tcm_addr"] = out.tcm_addr
                    n["tcm_dest"] = (h >> 20) & 31
                    n["phase"] = 1
                else:
                    if inp.tcm_poison:
                        value = 0
                        n["tcm_poison"] = (s["tcm_poison"] + 1) & 0xFF
                        n["tcm_acc"] = s["tcm_acc"] ^ 0x5A5A5A5A
                    else:
                        value = inp.tcm_data & xm
                        n["tcm_acc"] = rotl32(s["tcm_acc"], 3) ^ (inp.tcm_data & M32) ^ (inp.tcm_data >> 32)
                    out.rf_wr = [(1, s["tcm_dest"], value)] + [(0, 0, 0)] * (self.issue - 1)
                    result = value ^ s["tcm_addr"]
                    done = True
            else:
                burst = CSR_BURSTS.get(kind)
                if burst is None:
                    burst = (op.get("csr_addr", (h >> 40) & 63),)
                index = min(s["phase"], len(burst) - 1)
                out.csr_wr_valid = 1
                out.csr_wr_addr = burst[index]
                out.csr_wr_data = mix64((s["pc"] << 8) ^ index ^ (s["data_lfsr"] << 20) ^ reads[0]) & xm
                if inp.csr_wr_ready:
                    if index + 1 >= len(burst):
                        n["data_lfsr"] = lfsr32(s["data_lfsr"])
                        result = out.csr_wr_data
                        done = True
                    else:
                        n["phase"] = index + 1

        if done:
            n["pc"] = (s["pc"] + 1) & 0xFFFFF
            n["phase"] = 0
            n["op_lfsr"] = lfsr32(s["op_lfsr"])
            n["trace"] = ((s["trace"] << 16) | (mix64(result ^ s["pc"]) & M16)) & lay.trace_mask

        return out, lay.pack(n)


def read_int(handle):
    """Integer value of a signal, or None while any bit is X or Z."""
    try:
        return int(handle._handle.get_signal_val_binstr(), 2)
    except (AttributeError, TypeError):
        value = handle.value
        return int(value) if value.is_resolvable else None
    except ValueError:
        return None


def write_int(handle, width, value):
    """Deposit a value at once; a channel drives only from its own mid-cycle step."""
    try:
        if width <= 32:
            handle._handle.set_signal_val_int(0, value)
        else:
            handle._handle.set_signal_val_binstr(0, format(value, f"0{width}b"))
    except AttributeError:
        handle.value = value


class CycleView:
    """One channel's cycle as the reference model sees it."""

    __slots__ = ("cycle", "channel", "stall", "rollback_valid", "rollback_distance", "restore_valid",
                 "restore_state", "state", "rf_rd_addr", "rf_rd_data", "csr_rd_addr", "csr_rd_data",
                 "csr_wr_ready", "rf_writes", "csr_write", "groups", "skewed", "unknown", "pc", "restore_flip")


class ChannelCore:
    """The channel model wired to one channel's ports."""

    def __init__(self, dut, prefix, params, seed, **options):
        self.dut = dut
        self.prefix = prefix
        self.params = params
        self.model = CoreModel(params, seed, **options)
        self.layout = self.model.layout
        self.read_ports = params["READ_PORTS"]
        self.issue = params["ISSUE"]
        self.cop_ports = params["COP_PORTS"]
        self._handles = {}
        self._widths = {}
        self._driven = {}
        self.log = []
        self.reset()

    def reset(self):
        self.state = self.model.initial()
        self.pending_output_flips = []
        self.pending_restore_flips = []
        self.pc_faults = {}
        self.dump_rf = {}
        self.dump_csr = {}
        self.view = None
        self._read_addr = None
        self.restores = 0
        self.tcm_consumed = []

    # Field access for tests
    @property
    def fields(self):
        return self.layout.unpack(self.state)

    @property
    def pc(self):
        return self.fields["pc"]

    @property
    def mode(self):
        return self.fields["mode"]

    @property
    def done(self):
        return self.fields["mode"] == MODE_DONE

    # Fault injection, stimulus only
    def inject_state_flip(self, bit):
        bit %= self.layout.state_w
        self.state ^= 1 << bit
        self.log.append(("state", bit, self.layout.field_of(bit)))

    def inject_output_flip(self, group, bit):
        self.pending_output_flips.append((group, bit))

    def inject_restore_flip(self, bit):
        self.pending_restore_flips.append(bit % self.layout.state_w)

    def inject_persistent(self, pc, bit):
        self.pc_faults[pc] = bit

    def _h(self, name):
        handle = self._handles.get(name)
        if handle is None:
            handle = self._handles[name] = getattr(self.dut, name)
        return handle

    def _drive(self, name, value):
        if self._driven.get(name) != value:
            self._driven[name] = value
            handle = self._h(name)
            width = self._widths.get(name)
            if width is None:
                width = self._widths[name] = len(handle)
            write_int(handle, width, value)

    def _read(self, name):
        value = read_int(self._h(name))
        if value is None:
            self._unknown.append(name)
            return 0
        return value

    def drive_idle(self):
        self._driven.clear()
        self.present(apply_flips=False)
        self._drive_outputs(Outputs(self.issue))

    # Drive the state list and read addresses early in the cycle
    def present(self, apply_flips=True):
        p = self.prefix
        s = self.layout.unpack(self.state)
        addrs, csr_addr = self.model.read_addresses(s)
        if apply_flips and read_int(self._h(f"o_{p}_stall")) == 0:
            for group, bit in [f for f in self.pending_output_flips if f[0] == "read_addr"]:
                self.pending_output_flips.remove((group, bit))
                slot = bit % (self.read_ports + 1)
                if slot < self.read_ports:
                    addrs[slot] ^= 1 << ((bit // (self.read_ports + 1)) % 5)
                else:
                    csr_addr ^= 1 << ((bit // (self.read_ports + 1)) % 6)
                self.log.append(("output", "read_addr", bit))
        self._read_addr = (addrs, csr_addr)
        self._drive(f"i_{p}_state", self.state)
        packed = 0
        for index, addr in enumerate(addrs):
            packed |= addr << (5 * index)
        self._drive(f"i_{p}_rf_rd_addr", packed)
        self._drive(f"i_{p}_csr_rd_addr", csr_addr)

    def sample(self):
        p = self.prefix
        self._unknown = []
        inp = Inputs(self.read_ports)
        inp.stall = self._read(f"o_{p}_stall")
        inp.restore_valid = self._read(f"o_{p}_restore_valid")
        inp.restore_state = self._read(f"o_{p}_restore_state") if inp.restore_valid else 0
        inp.rollback_valid = self._read(f"o_{p}_rollback_valid")
        inp.rollback_distance = self._read(f"o_{p}_rollback_distance")
        xlen = self.params["XLEN"]
        packed = self._read(f"o_{p}_rf_rd_data")
        inp.rf_rd_data = [(packed >> (xlen * i)) & ((1 << xlen) - 1) for i in range(self.read_ports)]
        inp.csr_rd_data = self._read(f"o_{p}_csr_rd_data")
        inp.csr_wr_ready = self._read(f"o_{p}_csr_wr_ready")
        for name in ("awready", "wready", "bvalid", "bid", "bresp", "arready", "rvalid", "rid", "rdata",
                     "rresp", "rlast"):
            setattr(inp, name, self._read(f"o_{p}_axi_{name}"))
        inp.tcm_data = self._read(f"o_{p}_tcm_data")
        inp.tcm_poison = self._read(f"o_{p}_tcm_poison")
        inp.irq_valid = self._read(f"o_{p}_irq_valid")
        inp.irq_id = self._read(f"o_{p}_irq_id")
        inp.cop_req_ready = self._read(f"o_{p}_cop_req_ready")
        inp.cop_rsp_valid = self._read(f"o_{p}_cop_rsp_valid")
        inp.cop_rsp_data = self._read(f"o_{p}_cop_rsp_data")
        return inp

    # Sample the block, compute and drive, in mid-cycle
    def respond(self, cycle):
        inp = self.sample()
        restore_flip = 0
        addrs, csr_addr = self._read_addr
        s = self.layout.unpack(self.state)
        out, next_state = self.model.step(self.state, inp, inp.rf_rd_data, inp.csr_rd_data, self.pc_faults)

        # Record each TCM word the program takes, for the golden run
        if s["mode"] == MODE_RUN and s["phase"] == 1 and not inp.stall and not inp.restore_valid \
                and s["pc"] < self.model.program_ops and self.model.decode(s)["kind"] == "tcm":
            self.tcm_consumed.append((cycle, inp.tcm_data, inp.tcm_poison))

        # Record the register and control-register dump
        if s["mode"] == MODE_DUMP and not inp.stall:
            for addr, value in zip(addrs, inp.rf_rd_data):
                self.dump_rf[addr] = value
            self.dump_csr[csr_addr] = inp.csr_rd_data

        # Flip one presented bit. The core itself keeps the right value.
        for group, bit in list(self.pending_output_flips):
            if group == "read_addr" or inp.stall:
                continue
            self.pending_output_flips.remove((group, bit))
            self.log.append(("output", group, self._flip_output(out, group, bit), cycle))

        self._drive_outputs(out)

        view = CycleView()
        view.cycle = cycle
        view.channel = self.prefix
        view.stall = inp.stall
        view.rollback_valid = inp.rollback_valid
        view.rollback_distance = inp.rollback_distance
        view.restore_valid = inp.restore_valid
        view.restore_state = inp.restore_state
        view.state = self.state
        view.pc = s["pc"]
        view.rf_rd_addr = addrs
        view.rf_rd_data = inp.rf_rd_data
        view.csr_rd_addr = csr_addr
        view.csr_rd_data = inp.csr_rd_data
        view.csr_wr_ready = inp.csr_wr_ready
        view.rf_writes = list(out.rf_wr)
        view.csr_write = (out.csr_wr_valid, out.csr_wr_addr, out.csr_wr_data)
        view.groups = groups_of(out, addrs, csr_addr)
        view.skewed = inp.skewed()
        view.unknown = self._unknown
        self.view = view

        # Next state: restore, hold or advance
        if inp.restore_valid:
            self.state = inp.restore_state
            self.restores += 1
            for bit in self.pending_restore_flips:
                restore_flip ^= 1 << bit
                self.log.append(("restore", bit, cycle))
            self.state ^= restore_flip
            self.pending_restore_flips = []
        elif not inp.stall:
            self.state = next_state
        view.restore_flip = restore_flip
        return view

    def _flip_output(self, out, group, bit):
        xlen = self.params["XLEN"]
        if group == "rf_write":
            live = [i for i, w in enumerate(out.rf_wr) if w[0]]
            if not live:
                out.rf_wr = [(1, bit % 32, 0)] + list(out.rf_wr[1:])
                return "rf_wr_valid[0]"
            port = live[bit % len(live)]
            v, a, d = out.rf_wr[port]
            if bit & 0x100:
                out.rf_wr[port] = (v, a ^ (1 << (bit % 5)), d)
                return f"rf_wr_addr[{port}]"
            out.rf_wr[port] = (v, a, d ^ (1 << (bit % xlen)))
            return f"rf_wr_data[{port}] bit {bit % xlen}"
        if group == "csr_write":
            if not out.csr_wr_valid:
                out.csr_wr_valid = 1
                out.csr_wr_addr = bit & 63
                return "csr_wr_valid"
            out.csr_wr_data ^= 1 << (bit % xlen)
            return f"csr_wr_data bit {bit % xlen}"
        if group == "axi":
            if out.awvalid:
                aw = list(out.aw)
                aw[1] ^= 1 << (4 + bit % 20)
                out.aw = tuple(aw)
                return "awaddr"
            if out.wvalid:
                out.wdata ^= 1 << (bit % self.params["AXI_DATA_W"])
                return "wdata"
            if out.arvalid:
                ar = list(out.ar)
                ar[1] ^= 1 << (4 + bit % 20)
                out.ar = tuple(ar)
                return "araddr"
            out.bready ^= 1
            return "bready"
        if group == "tcm":
            if out.tcm_req:
                out.tcm_addr ^= 1 << (bit % 16)
                return "tcm_addr"
            out.tcm_req = 1
            out.tcm_addr = bit & 0xFFFF
            return "tcm_req"
        if group == "irq":
            out.irq_ack ^= 1
            return "irq_ack"
        if group == "cop":
            out.cop_rsp_ready ^= 1 << (bit % self.cop_ports)
            return "cop_rsp_ready"
        raise ValueError(f"no output group {group}")

    def _drive_outputs(self, out):
        p = self.prefix
        xlen = self.params["XLEN"]
        valid = addr = data = 0
        for index, (v, a, d) in enumerate(out.rf_wr):
            valid |= (v & 1) << index
            addr |= (a & 31) << (5 * index)
            data |= (d & ((1 << xlen) - 1)) << (xlen * index)
        self._drive(f"i_{p}_rf_wr_valid", valid)
        self._drive(f"i_{p}_rf_wr_addr", addr)
        self._drive(f"i_{p}_rf_wr_data", data)
        self._drive(f"i_{p}_csr_wr_valid", out.csr_wr_valid)
        self._drive(f"i_{p}_csr_wr_addr", out.csr_wr_addr)
        self._drive(f"i_{p}_csr_wr_data", out.csr_wr_data)
        self._drive(f"i_{p}_axi_awvalid", out.awvalid)
        for name, value in zip(AXI_REQ_FIELDS, out.aw):
            self._drive(f"i_{p}_axi_aw{name}", value)
        self._drive(f"i_{p}_axi_wvalid", out.wvalid)
        self._drive(f"i_{p}_axi_wdata", out.wdata)
        self._drive(f"i_{p}_axi_wstrb", out.wstrb)
        self._drive(f"i_{p}_axi_wlast", out.wlast)
        self._drive(f"i_{p}_axi_bready", out.bready)
        self._drive(f"i_{p}_axi_arvalid", out.arvalid)
        for name, value in zip(AXI_REQ_FIELDS, out.ar):
            self._drive(f"i_{p}_axi_ar{name}", value)
        self._drive(f"i_{p}_axi_rready", out.rready)
        self._drive(f"i_{p}_tcm_req", out.tcm_req)
        self._drive(f"i_{p}_tcm_addr", out.tcm_addr)
        self._drive(f"i_{p}_irq_ack", out.irq_ack)
        self._drive(f"i_{p}_cop_req_valid", out.cop_req_valid)
        self._drive(f"i_{p}_cop_req_data", out.cop_req_data)
        self._drive(f"i_{p}_cop_rsp_ready", out.cop_rsp_ready)
