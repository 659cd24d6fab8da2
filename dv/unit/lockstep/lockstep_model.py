"""Cycle model of the skew line and the comparator voter."""

from dataclasses import dataclass, field

GROUPS = ["state", "rf_write", "csr_write", "axi", "tcm", "irq", "cop", "read_addr"]
OUTPUT_GROUPS = GROUPS[1:]

# Channel codes
CHAN_NONE, CHAN_PRI, CHAN_CHK, CHAN_THIRD = 0, 1, 2, 3

# Operands in the order of the parity outputs, and trees by their voting pair
LEAD, MID, CHECK = 0, 1, 2
LEAD_CHECK, LEAD_MID, MID_CHECK = 0, 1, 2
PAIR_OPERANDS = {LEAD_CHECK: (LEAD, CHECK), LEAD_MID: (LEAD, MID), MID_CHECK: (MID, CHECK)}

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
    "large": dict(CHANNELS=3, XLEN=64, ISSUE=2, READ_PORTS=4, WINDOW=8, STATE_W=1024,
                  AXI_DATA_W=128, COP_PORTS=2),
    "small": dict(CHANNELS=2, XLEN=32, ISSUE=1, READ_PORTS=2, WINDOW=4, STATE_W=512,
                  AXI_DATA_W=64, COP_PORTS=1),
}

# Skew-line fields that delay-stage parity covers
PARITY_FIELDS = ["cop_rsp_valid", "cop_req_ready", "irq_valid", "tcm_poison", "tcm_held",
                 "tcm_code", "rvalid", "bvalid", "arready", "wready", "awready", "csr_wr_ready"]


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


def skew_parity_mask(b):
    mask = 0
    for name, (low, width) in skew_fields(b).items():
        if name in PARITY_FIELDS:
            mask |= ((1 << width) - 1) << low
    return mask


def parity(value):
    return bin(value).count("1") & 1


def group_parity(values):
    """Even parity of each group, bit i for group i."""
    return sum(parity(values[g]) << i for i, g in enumerate(GROUPS))


def zero_values():
    return {g: 0 for g in GROUPS}


@dataclass(frozen=True)
class Roles:
    """Channel codes of the three roles, CHAN_NONE for an empty one."""

    lead: int = CHAN_PRI
    mid: int = CHAN_NONE
    check: int = CHAN_CHK

    @property
    def voting(self):
        return self.mid != CHAN_NONE

    @property
    def split(self):
        return self.check == CHAN_NONE

    def code(self, role):
        return (self.lead, self.mid, self.check)[role]

    def skew(self, code):
        """Skew of a physical channel's code, or None when it has no role."""
        for role, skew in ((LEAD, 0), (MID, 1), (CHECK, 2)):
            if self.code(role) == code:
                return skew
        return None

    def pack(self, channels):
        """roles_t: fenced, check, mid, lead, running from the top."""
        running = 0
        for code in (self.lead, self.mid, self.check):
            if code:
                running |= 1 << (code - 1)
        fenced = ((1 << channels) - 1) & ~running
        return (fenced << 9) | (self.check << 7) | (self.mid << 5) | (self.lead << 3) | running


def voting_roles(lead):
    """Roles of voting mode with the given lead code: mid and check follow it."""
    mid = lead % 3 + 1
    return Roles(lead=lead, mid=mid, check=mid % 3 + 1)


@dataclass
class Cycle:
    """Inputs presented in one cycle, and what a test plants in the stages."""

    rst_n: int = 1
    rb_valid: int = 0
    rb_dist: int = 0
    roles: Roles = field(default_factory=Roles)
    valid: list = field(default_factory=list)  # per physical channel
    inputs: int = 0  # the lead's presentations into the skew line
    ch: list = field(default_factory=list)  # per physical channel: group -> value
    parity: list = field(default_factory=list)  # per physical channel, 8 bits
    st_valid: int = 0
    st_tree: int = 0
    st_group: int = 0
    # Flips deposited into a stage in this cycle: skew_d1, skew_d2, skew_d1_parity,
    # skew_d2_parity (ints), lead_d1, lead_d2, mid_d1 (group -> mask) and
    # lead_parity_d1, lead_parity_d2, mid_parity_d1 (ints)
    deposit: dict = field(default_factory=dict)
    # Flips forced onto a role select's output in this cycle: lead, mid, check
    # (group -> mask)
    force: dict = field(default_factory=dict)


def flipped(values, masks):
    return {g: values[g] ^ masks.get(g, 0) for g in GROUPS}


class View:
    """What each stage holds in one cycle, from the stage rules."""

    def __init__(self):
        self.select = {}  # role -> (values, parity) at the select's output
        self.lead_d1 = self.lead_d2 = self.mid_d1 = None
        self.tap1 = self.tap2 = 0
        self.tap1_parity = self.tap2_parity = 0


class LockstepModel:
    """The compare trees, the vote, delay-stage parity and the self-test walk."""

    def __init__(self, widths, channels=2, skew_mask=0):
        self.hist = []
        self.views = []
        self.widths = widths
        self.channels = channels
        self.skew_mask = skew_mask
        self.stuck = {}  # (tree, group, bit) -> value of a stuck XOR leaf
        self.memo = {}
        self.voting_reg = False
        self._reset_walk()

    def _reset_walk(self):
        self.walk_bit = {g: 0 for g in GROUPS}
        self.walk_tested = {g: set() for g in GROUPS}

    def voting(self, x):
        return self.channels > 2 and self._at(x).roles.voting

    # Stages
    def _select(self, cyc, role):
        code = cyc.roles.code(role)
        if role == MID and self.channels < 3:
            code = CHAN_NONE
        if code == CHAN_NONE or code > self.channels:
            values, par = zero_values(), 0
        else:
            values, par = cyc.ch[code - 1], cyc.parity[code - 1]
        name = ("lead", "mid", "check")[role]
        return flipped(values, cyc.force.get(name, {})), par

    def _view(self, cyc):
        prev = self.views[-1] if self.views else None
        before = self.hist[-1] if self.hist else None
        v = View()
        for role in (LEAD, MID, CHECK):
            v.select[role] = self._select(cyc, role)
        dep = cyc.deposit

        def stage(source, values_key, parity_key):
            if source is None:
                return None
            values, par = source
            return flipped(values, dep.get(values_key, {})), par ^ dep.get(parity_key, 0)

        if prev is not None:
            v.lead_d1 = stage(prev.select[LEAD], "lead_d1", "lead_parity_d1")
            v.lead_d2 = stage(prev.lead_d1, "lead_d2", "lead_parity_d2")
            v.mid_d1 = stage(prev.select[MID], "mid_d1", "mid_parity_d1")
            if self.channels < 3:
                v.mid_d1 = (zero_values(), 0)

        # The skew line loads the lead's inputs and clears in reset and split mode
        cleared = before is None or not before.rst_n or before.roles.split
        if not cleared:
            v.tap1 = before.inputs
            v.tap1_parity = parity(before.inputs & self.skew_mask)
            v.tap2 = prev.tap1
            v.tap2_parity = prev.tap1_parity
        v.tap1 ^= dep.get("skew_d1", 0)
        v.tap2 ^= dep.get("skew_d2", 0)
        v.tap1_parity ^= dep.get("skew_d1_parity", 0)
        v.tap2_parity ^= dep.get("skew_d2_parity", 0)
        return v

    def push(self, cyc):
        self.views.append(self._view(cyc))
        # Record the bits a self-test in this cycle flips, then step the walk
        cyc.walk = dict(self.walk_bit)
        if not cyc.rst_n:
            self._reset_walk()
            self.voting_reg = False
        else:
            voting = self.channels > 2 and cyc.roles.voting
            if self.voting_reg and not voting:
                self.walk_tested = {g: set() for g in GROUPS}
            if cyc.st_valid:
                g = GROUPS[cyc.st_group]
                if cyc.st_tree < self.channels:
                    self.walk_tested[g].add(cyc.st_tree)
                required = {0, 1, 2} if voting else {0, 1}
                if required <= self.walk_tested[g]:
                    self.walk_tested[g] = set()
                    self.walk_bit[g] = (self.walk_bit[g] + 1) % self.widths[g]
            self.voting_reg = voting
        self.hist.append(cyc)

    # History
    def _at(self, x):
        return self.hist[x] if x >= 0 else Cycle(rst_n=0)

    def _ok(self, x):
        return x >= 0 and bool(self.hist[x].rst_n)

    def _role_valid(self, x, role):
        if x < 0:
            return False
        cyc = self.hist[x]
        code = cyc.roles.code(role)
        if role == MID and self.channels < 3:
            return False
        return code != CHAN_NONE and code <= self.channels and bool(cyc.valid[code - 1])

    def _discarded(self, t, now):
        """Work of the lead's cycle t discarded by a broadcast in t .. now."""
        for k in range(t, now + 1):
            h = self._at(k)
            if h.rb_valid and k - h.rb_dist <= t:
                return True
        return False

    # Compare of cycle x, for the lead's cycle x - 2
    def _pairs(self, x):
        """State and output compare of each voting pair in cycle x."""
        key = ("pairs", x)
        if key in self.memo:
            return self.memo[key]
        lead_ok = self._ok(x - 1) and self._ok(x - 2) and self._role_valid(x - 2, LEAD)
        mid_ok = self._ok(x - 1) and self._role_valid(x - 1, MID)
        check_ok = self._role_valid(x, CHECK)
        voting = self.voting(x)
        state = {
            LEAD_CHECK: lead_ok and check_ok,
            LEAD_MID: voting and lead_ok and mid_ok,
            MID_CHECK: voting and lead_ok and mid_ok and check_ok,
        }
        kept = not self._discarded(x - 2, x)
        outputs = {p: state[p] and kept for p in state}
        self.memo[key] = (state, outputs)
        return state, outputs

    def _operands(self, x):
        v = self.views[x]
        return {LEAD: v.lead_d2, MID: v.mid_d1, CHECK: v.select[CHECK]}

    def _trees(self, x):
        """Operand roles and enables of each tree in cycle x."""
        state, outputs = self._pairs(x)
        if self.voting(x):
            return [(PAIR_OPERANDS[t], state[t], outputs[t]) for t in range(3)]
        trees = [((LEAD, CHECK), state[LEAD_CHECK], outputs[LEAD_CHECK])] * 2
        if self.channels > 2:
            trees.append(((MID, CHECK), False, False))
        return trees

    def _under_test(self, x, tree, group):
        cyc = self._at(x)
        return bool(cyc.st_valid) and cyc.st_tree == tree and GROUPS[cyc.st_group] == group

    def mismatch(self, x, tree, group):
        """Combinational mismatch of one tree and group in cycle x."""
        key = ("mis", x, tree, group)
        if key in self.memo:
            return self.memo[key]
        (first, second), _, _ = self._trees(x)[tree]
        ops = self._operands(x)
        diff = ops[first][0][group] ^ ops[second][0][group]
        if self._under_test(x, tree, group):
            diff ^= 1 << self._at(x).walk[group]
        for (t, g, bit), value in self.stuck.items():
            if t == tree and g == group:
                diff = diff | (1 << bit) if value else diff & ~(1 << bit)
        self.memo[key] = diff != 0
        return diff != 0

    def _hits(self, x):
        """Per tree and group: compared, differs, and counts for the report."""
        key = ("hits", x)
        if key in self.memo:
            return self.memo[key]
        cyc = self._at(x)
        trees = self._trees(x)
        hits = [[False] * len(GROUPS) for _ in trees]
        if self._ok(x):
            second_reports = bool(cyc.st_valid) and cyc.st_tree == 0
            for t, (_, state_on, outputs_on) in enumerate(trees):
                for i, g in enumerate(GROUPS):
                    on = state_on if g == "state" else outputs_on
                    if self.voting(x):
                        counts = not self._under_test(x, t, g)
                    else:
                        counts = t == (1 if second_reports else 0)
                    hits[t][i] = on and counts and self.mismatch(x, t, g)
        self.memo[key] = hits
        return hits

    def _report_groups(self, x):
        """o_report_groups of cycle x: the state of x and the outputs of x - 1."""
        groups = [any(h[0] for h in self._hits(x))]
        before = self._hits(x - 1) if self._ok(x - 1) else None
        for i in range(1, len(GROUPS)):
            groups.append(bool(before) and any(h[i] for h in before))
        return groups

    def _parity(self, x):
        """Parity errors found at each operand in the compare of cycle x."""
        key = ("par", x)
        if key in self.memo:
            return self.memo[key]
        result = {p: [False] * len(GROUPS) for p in (LEAD, MID, CHECK)}
        if self._ok(x) and self.voting(x):
            state, outputs = self._pairs(x)
            ops = self._operands(x)
            for operand in (LEAD, MID, CHECK):
                values, carried = ops[operand]
                error = group_parity(values) ^ carried
                pairs = [p for p, members in PAIR_OPERANDS.items() if operand in members]
                for i, g in enumerate(GROUPS):
                    part = any((state if g == "state" else outputs)[p] for p in pairs)
                    result[operand][i] = part and bool(error >> i & 1)
        self.memo[key] = result
        return result

    def _parity_outputs(self, x):
        """Parity outputs in cycle x: the state of x and registered output groups."""
        now = self._parity(x)
        before = self._parity(x - 1) if self._ok(x - 1) else None
        groups = {}
        for p in (LEAD, MID, CHECK):
            bits = [now[p][0]] + [bool(before) and before[p][i] for i in range(1, len(GROUPS))]
            groups[p] = bits
        return groups

    def _tap_parity(self, x):
        """Tap 1 and tap 2 parity errors found in cycle x, each only while the
        channel at the tap takes it: in voting mode, running and not stalled."""
        if not self._ok(x) or not self.voting(x):
            return False, False
        v = self.views[x]
        return (self._role_valid(x, MID) and parity(v.tap1 & self.skew_mask) != v.tap1_parity,
                self._role_valid(x, CHECK) and parity(v.tap2 & self.skew_mask) != v.tap2_parity)

    def _any_parity(self, x):
        tap1, tap2 = self._tap_parity(x - 1) if self._ok(x - 1) else (False, False)
        groups = self._parity_outputs(x)
        return tap1 or tap2 or any(any(bits) for bits in groups.values())

    def odd_channel(self, r):
        """Channel code that the report of cycle r names, from the Voter rules."""
        if not self.voting(r) or self._any_parity(r):
            return CHAN_NONE
        now = self._hits(r)
        before = self._hits(r - 1) if self._ok(r - 1) else None
        names = set()
        for i, g in enumerate(GROUPS):
            source, x = (now, r) if g == "state" else (before, r - 1)
            if not source:
                continue
            lc, lm, mc = source[LEAD_CHECK][i], source[LEAD_MID][i], source[MID_CHECK][i]
            if not (lc or lm or mc):
                continue
            if any(self._under_test(x, t, g) for t in range(3)):
                return CHAN_NONE
            if lm and lc and not mc:
                names.add(LEAD)
            elif lm and mc and not lc:
                names.add(MID)
            elif lc and mc and not lm:
                names.add(CHECK)
            else:
                return CHAN_NONE
        if len(names) != 1:
            return CHAN_NONE
        return self._at(r).roles.code(names.pop())

    def tree_fault(self, x):
        """A latent comparator fault seen in cycle x."""
        cyc = self._at(x)
        tested = GROUPS[cyc.st_group] if cyc.st_valid else None
        for g in GROUPS:
            if g == tested:
                continue
            if self.voting(x):
                if sum(self.mismatch(x, t, g) for t in range(3)) == 1:
                    return True
            elif not cyc.roles.split and self.mismatch(x, 0, g) != self.mismatch(x, 1, g):
                return True
        return False

    def expected(self):
        """Outputs in the newest cycle, or None while reset decides them."""
        c = len(self.hist) - 1
        now = self._at(c)
        if not now.rst_n:
            return None
        v = self.views[c]
        out = {"o_tap1": v.tap1, "o_tap2": v.tap2}

        groups = self._report_groups(c)
        out["o_report_state"] = int(groups[0])
        out["o_report_groups"] = sum(int(b) << i for i, b in enumerate(groups))
        out["o_report_output"] = int(any(groups[1:]))

        tap1, tap2 = self._tap_parity(c - 1) if self._ok(c - 1) else (False, False)
        out["o_parity_tap1"] = int(tap1)
        out["o_parity_tap2"] = int(tap2)
        parity_groups = self._parity_outputs(c)
        out["o_parity_state"] = sum(int(parity_groups[p][0]) << p for p in (LEAD, MID, CHECK))
        out["o_parity_output"] = sum(int(any(parity_groups[p][1:])) << p
                                     for p in (LEAD, MID, CHECK))
        out["o_parity_groups"] = sum(
            sum(int(b) << i for i, b in enumerate(parity_groups[p])) << (8 * p)
            for p in (LEAD, MID, CHECK))

        # The vote of the last report cycle
        r = c - 1
        report = self._ok(r) and any(self._report_groups(r))
        out["o_odd_valid"] = int(report)
        out["o_odd_channel"] = self.odd_channel(r) if report else CHAN_NONE

        # Self-test and tree disagreement of last cycle
        prev = self._at(r)
        tested = self._ok(r) and bool(prev.st_valid)
        out["o_selftest_done"] = int(tested)
        out["o_selftest_pass"] = 0
        out["o_tree_fault"] = 0
        if self._ok(r) and r >= 3:
            if tested:
                out["o_selftest_pass"] = int(
                    prev.st_tree < len(self._trees(r))
                    and self.mismatch(r, prev.st_tree, GROUPS[prev.st_group]))
            out["o_tree_fault"] = int(self.tree_fault(r))
        return out
