"""Cycle model of the lockstep skew line and duplex comparator."""

from dataclasses import dataclass, field

GROUPS = ["state", "rf_write", "csr_write", "axi", "tcm", "irq", "cop", "read_addr"]
OUTPUT_GROUPS = GROUPS[1:]

# Field widths of one channel bundle
REG_ADDR_W = 5
CSR_ADDR_W = 6
AXI_ADDR_CH_W = 4 + 32 + 8 + 3 + 2 + 1 + 4 + 3 + 4
TCM_ADDR_W = 16
TCM_DATA_W = 64
TCM_CODE_W = 72
TCM_POISON_W = 3
R_FIELDS_W = 7
R_FIELDS_CHECK_W = 5
B_FIELDS_W = 6
B_CHECK_W = 5
IRQ_CHECK_W = 5
COP_RSP_CHECK_W = 8
IRQ_ID_W = 8
COP_REQ_W = 64
COP_RSP_W = 64

BUILDS = {
    "large": dict(XLEN=64, ISSUE=2, READ_PORTS=4, WINDOW=8, STATE_W=1024, AXI_DATA_W=128, COP_PORTS=2),
    "small": dict(XLEN=32, ISSUE=1, READ_PORTS=2, WINDOW=4, STATE_W=512, AXI_DATA_W=64, COP_PORTS=1),
}


def group_widths(b):
    d = b["AXI_DATA_W"]
    return {
        "state": b["STATE_W"],
        "rf_write": b["ISSUE"] * (1 + REG_ADDR_W + b["XLEN"]),
        "csr_write": 1 + CSR_ADDR_W + b["XLEN"],
        "axi": 2 * (1 + AXI_ADDR_CH_W) + (1 + d + d // 8 + 1) + 2,
        "tcm": 1 + TCM_ADDR_W,
        "irq": 1,
        "cop": b["COP_PORTS"] * (1 + COP_REQ_W + 1),
        "read_addr": b["READ_PORTS"] * REG_ADDR_W + CSR_ADDR_W,
    }


def skew_fields(b):
    """Skew-line fields from bit 0 up, as (name, low bit, width)."""
    ports = b["COP_PORTS"]
    r_word = (b["AXI_DATA_W"] // TCM_DATA_W) * TCM_CODE_W + R_FIELDS_W + R_FIELDS_CHECK_W
    widths = [
        ("cop_rsp_word", ports * (COP_RSP_W + COP_RSP_CHECK_W)),
        ("cop_rsp_valid", ports),
        ("cop_req_ready", ports),
        ("irq_word", IRQ_ID_W + IRQ_CHECK_W),
        ("irq_valid", 1),
        ("tcm_poison", TCM_POISON_W),
        ("tcm_held", 1),
        ("tcm_code", TCM_CODE_W),
        ("r_word", r_word),
        ("rvalid", 1),
        ("b_word", B_FIELDS_W + B_CHECK_W),
        ("bvalid", 1),
        ("arready", 1),
        ("wready", 1),
        ("awready", 1),
        ("csr_wr_ready", 1),
    ]
    fields = {}
    low = 0
    for name, width in widths:
        fields[name] = (low, width)
        low += width
    return fields


def skew_width(b):
    return sum(width for _, width in skew_fields(b).values())


@dataclass
class Cycle:
    """Inputs presented in one cycle."""

    rst_n: int = 1
    split: int = 0
    rb_valid: int = 0
    rb_dist: int = 0
    pri_valid: int = 1
    chk_valid: int = 1
    pri_inputs: int = 0
    pri: dict = field(default_factory=dict)  # group -> value
    chk: dict = field(default_factory=dict)
    st_valid: int = 0
    st_tree: int = 0
    st_group: int = 0


class LockstepModel:
    """Both compare trees, the walking self-test bit and optional stuck leaves."""

    TREES = 2

    def __init__(self, widths=None):
        self.hist = []
        self.widths = widths
        self.stuck = {}  # (tree, group, bit) -> value of a stuck XOR leaf
        self._reset_walk()

    def _reset_walk(self):
        self.walk_bit = {g: 0 for g in GROUPS}
        self.walk_tested = {g: set() for g in GROUPS}

    def push(self, cyc):
        # Record the bits a self-test in this cycle flips, then step the walk
        cyc.walk = dict(self.walk_bit)
        if not cyc.rst_n:
            self._reset_walk()
        elif cyc.st_valid:
            g = GROUPS[cyc.st_group]
            self.walk_tested[g].add(cyc.st_tree)
            if len(self.walk_tested[g]) == self.TREES:
                self.walk_tested[g] = set()
                self.walk_bit[g] = (self.walk_bit[g] + 1) % self.widths[g]
        self.hist.append(cyc)

    def _at(self, c):
        return self.hist[c] if c >= 0 else Cycle(rst_n=0)

    def _discarded(self, t, now):
        """Work of cycle t discarded by a broadcast in t .. now."""
        for k in range(t, now + 1):
            h = self._at(k)
            if h.rb_valid and k - h.rb_dist <= t:
                return True
        return False

    def _mismatch(self, x, tree, group):
        """Combinational mismatch of one tree and group in cycle x."""
        cyc = self._at(x)
        diff = self._at(x - 2).pri[group] ^ cyc.chk[group]
        if cyc.st_valid and cyc.st_tree == tree and GROUPS[cyc.st_group] == group:
            diff ^= 1 << cyc.walk[group]
        for (t, g, bit), value in self.stuck.items():
            if t == tree and g == group:
                diff = diff | (1 << bit) if value else diff & ~(1 << bit)
        return diff != 0

    def _report_tree(self, x):
        cyc = self._at(x)
        return 1 if cyc.st_valid and cyc.st_tree == 0 else 0

    def expected(self):
        """Outputs in the newest cycle, or None while reset decides them."""
        c = len(self.hist) - 1
        now = self._at(c)
        if not now.rst_n:
            return None
        out = {}
        in_reset = [not self._at(c - j).rst_n for j in range(4)]
        split = [self._at(c - j).split for j in range(2)]

        # Skew line, held clear in reset and in split mode
        cleared = in_reset[1] or in_reset[2] or self._at(c - 1).split or self._at(c - 2).split
        out["o_chk_inputs"] = 0 if cleared else self._at(c - 2).pri_inputs

        # State group, compared this cycle by the tree without a flip
        pri_t = self._at(c - 2)
        state = (not in_reset[1] and not in_reset[2] and pri_t.pri_valid and now.chk_valid
                 and not split[0] and self._mismatch(c, self._report_tree(c), "state"))
        groups = [int(bool(state))]

        # Output groups, compared last cycle
        prev = self._at(c - 1)
        pri_p = self._at(c - 3)
        ok = (not any(in_reset[1:]) and pri_p.pri_valid and prev.chk_valid and not split[1]
              and not self._discarded(c - 3, c - 1))
        tree = self._report_tree(c - 1)
        for g in OUTPUT_GROUPS:
            groups.append(int(bool(ok and self._mismatch(c - 1, tree, g))))
        out["o_report_state"] = groups[0]
        out["o_report_groups"] = sum(v << i for i, v in enumerate(groups))
        out["o_report_output"] = int(any(groups[1:]))

        # Self-test and tree disagreement of last cycle
        tested = prev.st_valid and not in_reset[1]
        out["o_selftest_done"] = int(tested)
        out["o_selftest_pass"] = 0
        out["o_tree_fault"] = 0
        if not in_reset[1] and c >= 3:
            if tested:
                g = GROUPS[prev.st_group]
                out["o_selftest_pass"] = int(self._mismatch(c - 1, prev.st_tree, g))
            for g in GROUPS if not split[1] else ():
                if tested and g == GROUPS[prev.st_group]:
                    continue
                if self._mismatch(c - 1, 0, g) != self._mismatch(c - 1, 1, g):
                    out["o_tree_fault"] = 1
        return out
