# The voting-mode reference model driven by an ideal block

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from pmltb.core import CSR_COUNT, CoreModel, CycleView, Inputs, groups_of  # noqa: E402
from pmltb.env import BUILDS, DEFAULTS  # noqa: E402
from pmltb.modes import CHANNELS, Mode  # noqa: E402
from pmltb.refmodel_voting import VotingModel  # noqa: E402

PROFILE = {"alu": 0.75, "nop": 0.15, "csr_cfg": 0.1}


class IdealBlock:
    """Presents to every channel what the model expects, so that the model sees a block that follows it."""

    def __init__(self, mode, ops=400, seed=5, script=None):
        self.params = dict(BUILDS["large"])
        self.params.update(DEFAULTS)
        self.model = VotingModel(self.params, build="large")
        self.model.boundary = None
        self.model.set_mode(mode)
        self.model.reset()
        self.cores = {c: CoreModel(self.params, seed, program_ops=ops, profile=PROFILE, script=script)
                      for c in CHANNELS}
        self.states = {c: core.initial() for c, core in self.cores.items()}
        self.skewed = {}
        self.flips = {}
        self.output_flips = {}
        self.broadcasts = []
        self.lead_ports = []

    def step(self, t):
        model = self.model
        timeline = model.timeline
        mode = timeline.mode_at(t)
        distance = model.predicted.get(t)
        safe = model.safe_from is not None and t >= model.safe_from
        lead_inputs = None
        for channel in (mode.lead, mode.mid, mode.check):
            if channel is None:
                continue
            core = self.cores[channel]
            track = model.tracks[channel]
            state = self.states[channel] ^ self.flips.pop((channel, t), 0)
            self.states[channel] = state
            layout = core.layout
            addrs, csr_addr = core.read_addresses(layout.unpack(state))
            inp = Inputs(self.params["READ_PORTS"])
            inp.stall = int(safe or timeline.stalled(channel, t))
            if distance is not None:
                own = timeline.own_distance(channel, t, distance)
                if own is not None:
                    inp.rollback_valid = 1
                    inp.rollback_distance = own
                    inp.restore_valid = 1
                    inp.restore_state = track.states.get(t - own, state) if own else state
                    if own:
                        inp.restore_state ^= model._snapshot_mask(channel, t - own)
            skew = timeline.skew(channel, t)
            if skew == 0:
                accepted = [c for c in track.accepted if t - 8 + 1 <= c <= t - 1]
                inp.csr_wr_ready = int(len(accepted) < self.params["CSR_SLOTS"] and not inp.stall)
                inp.awready = inp.wready = inp.arready = 1
                lead_inputs = inp
                self.skewed[t] = inp
            else:
                earlier = self.skewed.get(t - skew)
                if earlier is not None:
                    for name in ("csr_wr_ready", "awready", "wready", "arready"):
                        setattr(inp, name, getattr(earlier, name))
            store = model.stores[channel]
            reads = [model._expected_read(t, channel, store.rf, track.rf[a], a) for a in addrs]
            reads = [0 if value is None else value for value in reads]
            inp.rf_rd_data = reads
            inp.csr_rd_data = model._expected_read(t, channel, store.csr, track.csr[csr_addr], csr_addr) or 0
            out, next_state = core.step(state, inp, reads, inp.csr_rd_data)
            flip = self.output_flips.pop((channel, t), None)
            if flip is not None and not inp.stall:
                out.rf_wr = [(1, flip, 0)] + list(out.rf_wr[1:])
            view = CycleView()
            view.cycle = t
            view.channel = channel
            view.stall = inp.stall
            view.rollback_valid = inp.rollback_valid
            view.rollback_distance = inp.rollback_distance
            view.restore_valid = inp.restore_valid
            view.restore_state = inp.restore_state
            view.state = state
            view.pc = layout.unpack(state)["pc"]
            view.rf_rd_addr = addrs
            view.rf_rd_data = reads
            view.csr_rd_addr = csr_addr
            view.csr_rd_data = inp.csr_rd_data
            view.csr_wr_ready = inp.csr_wr_ready
            view.rf_writes = list(out.rf_wr)
            view.csr_write = (out.csr_wr_valid, out.csr_wr_addr, out.csr_wr_data)
            view.groups = groups_of(out, addrs, csr_addr)
            view.skewed = inp.skewed()
            view.unknown = []
            view.restore_flip = 0
            model.observe_core_cycle(t, channel, view)
            if inp.restore_valid:
                self.states[channel] = inp.restore_state
            elif not inp.stall:
                self.states[channel] = next_state
        if lead_inputs is not None and lead_inputs.rollback_valid:
            distance = model.lead_distance(t, lead_inputs.rollback_distance)
            model.observe_broadcast(t, distance)
            self.broadcasts.append((t, distance))
            self.lead_ports.append((t, lead_inputs.rollback_distance))
        model.end_cycle(t, None)

    def run(self, first, last):
        for t in range(first, last):
            self.step(t)


def test_error_free_run():
    block = IdealBlock(Mode(CHANNELS, "pri"))
    block.run(0, 300)
    assert not block.model.failures, block.model.failures[:3]
    assert block.broadcasts == []
    assert block.model.stall_cycles == {"pri": 0, "chk": 1, "third": 2}


def test_state_flip_of_each_role():
    for lead in CHANNELS:
        for role, skew in (("lead", 0), ("mid", 1), ("check", 2)):
            mode = Mode(CHANNELS, lead)
            block = IdealBlock(mode)
            block.run(0, 60)
            channel = getattr(mode, role)
            block.flips[(channel, 60)] = 1 << 900
            block.run(60, 120)
            assert block.broadcasts[:1] == [(60 - skew + 3, 4)], (lead, role, block.broadcasts)
            assert not block.model.failures, block.model.failures[:3]
            assert block.model.odd_code(60 - skew + 2) == CHANNELS.index(channel) + 1


def test_output_flip_is_odd():
    mode = Mode(CHANNELS, "pri")
    block = IdealBlock(mode)
    block.run(0, 50)
    block.output_flips[("third", 52)] = 3
    block.run(50, 100)
    assert block.broadcasts[:1] == [(52 - 2 + 4, 4)], block.broadcasts
    assert block.model.odd_code(52 - 2 + 3) == 3
    assert not block.model.failures, block.model.failures[:3]


def test_stuck_output_degrades_the_odd_channel():
    for role in ("lead", "mid", "check"):
        mode = Mode(CHANNELS, "pri")
        block = IdealBlock(mode, ops=500)
        channel = getattr(mode, role)
        block.cores[channel].pc_faults = {}
        block.run(0, 40)
        pc = block.model.tracks[channel].views[39].pc + 10
        original = block.cores[channel].step

        def faulty(state, inp, reads, csr_read, pc_faults=None, core=block.cores[channel], pc=pc):
            return CoreModel.step(core, state, inp, reads, csr_read, {pc: 5})

        block.cores[channel].step = faulty
        block.run(40, 260)
        block.cores[channel].step = original
        model = block.model
        assert model.degradation is not None, (role, block.broadcasts, model.safe_from, model.safe_cause)
        assert model.degradation.channel == channel
        assert model.degradation.cause == 2
        assert model.safe_from is None
        assert not model.failures, model.failures[:3]
        after = model.timeline.mode_at(model.degradation.cycle)
        assert channel not in after.running and after.lockstep


def test_second_fault_escalates_after_the_fence():
    mode = Mode(CHANNELS, "pri")
    block = IdealBlock(mode, ops=700)
    block.run(0, 40)
    for channel, pc in (("third", 60), ("pri", 200)):
        core = block.cores[channel]

        def faulty(state, inp, reads, csr_read, pc_faults=None, core=core, pc=pc):
            return CoreModel.step(core, state, inp, reads, csr_read, {pc: 5})

        core.step = faulty
    block.run(40, 600)
    model = block.model
    assert model.degradation is not None and model.degradation.channel == "third"
    assert model.safe_from is not None
    record = model.classifier.record
    assert record is not None and record.cause == 2 and record.permanent == 1
    assert not model.failures, model.failures[:3]


def test_control_registers_track():
    block = IdealBlock(Mode(CHANNELS, "chk"))
    block.run(0, 200)
    for channel in CHANNELS:
        assert len(block.model.tracks[channel].csr) == CSR_COUNT
    assert not block.model.failures


def test_tap_parity_flip():
    block = IdealBlock(Mode(CHANNELS, "pri"))
    block.run(0, 50)
    block.model.parity_fault("tap1", 50)
    block.model.parity_fault("tap2", 51)
    block.run(50, 90)
    assert block.broadcasts == [(52, 3)]
    assert block.model.parity_signature(51) == (7 << 21)
    assert not block.model.failures, block.model.failures[:3]


def test_operand_parity_flip_names_no_channel():
    block = IdealBlock(Mode(CHANNELS, "pri"))
    block.run(0, 50)
    block.model.operand_flip("lead", 50, {"state"})
    block.model.parity_fault("lead", 50, {"state"})
    block.run(50, 90)
    assert block.broadcasts == [(51, 4)]
    assert block.model.odd_code(50) == 0
    assert not block.model.failures, block.model.failures[:3]


def test_stuck_parity_escalates_without_a_fence():
    block = IdealBlock(Mode(CHANNELS, "pri"))
    block.run(0, 50)
    for t in range(50, 120):
        block.model.parity_fault("tap2", t)
    block.run(50, 120)
    model = block.model
    record = model.classifier.record
    assert model.degradation is None
    assert record is not None and record.cause == 2 and record.suspect == 0
    assert record.signature >> 21 == 7
    assert not model.failures, model.failures[:3]


def single_read_script(ops, register=6, first=12, read=40):
    """Write one register early and read it in one operation only."""
    script = {first: {"kind": "alu", "dest0": register, "dest1": None}}
    for pc in range(first + 1, ops):
        sources = [register] * 4 if pc == read else [0] * 4
        script[pc] = {"kind": "alu", "dest0": 9, "dest1": None, "srcs": sources, "csr_src": 0}
    return script


def run_to_read(block, channel, read=40):
    """Run until the channel's next operation reads the register, and return that cycle."""
    t = 0
    while True:
        block.step(t)
        t += 1
        view = block.model.tracks[channel].views.get(t - 1)
        if view is not None and view.pc == read - 1 and not view.stall:
            return t


def test_double_in_a_word_read_on_consecutive_cycles_degrades():
    block = IdealBlock(Mode(CHANNELS, "pri"), ops=300, script=single_read_script(300, read=40) | {
        41: {"kind": "alu", "dest0": 9, "dest1": None, "srcs": [6] * 4, "csr_src": 0}})
    t = run_to_read(block, "pri")
    block.model.upset(t, "pri", "rf_word", 6, [2, 9])
    block.run(t, t + 8)
    degradation = block.model.degradation
    assert degradation is not None and degradation.channel == "pri" and degradation.cause == 7
    assert block.model.safe_from is None


def test_double_fences_the_lead_and_an_old_target_restores_by_the_old_skew():
    mode = Mode(CHANNELS, "pri")
    block = IdealBlock(mode, ops=300, script=single_read_script(300))
    t = run_to_read(block, "pri")
    model = block.model
    assert model.store_location("pri", "rf", 6, t) == ("rf_word", 6)
    model.upset(t, "pri", "rf_word", 6, [2, 9])
    block.run(t, t + 4)
    k = t + 2
    assert block.broadcasts == [(k, 2)], block.broadcasts
    assert model.degradation is not None and model.degradation.channel == "pri" and model.degradation.cause == 7
    assert k + 1 in model.timeline.voids

    # The check channel replays in k + 4; a state flip there is reported in k + 4 naming the lead void k + 1
    assert [w for w in range(k + 1, k + 6) if model.timeline.stalled("third", w)] == [k + 1, k + 2, k + 3]
    block.flips[("third", k + 4)] = 1 << 800
    block.run(t + 4, t + 20)
    assert block.broadcasts[1:2] == [(k + 5, 8)], block.broadcasts
    assert block.lead_ports[1] == (k + 5, 7)
    assert model.timeline.own_distance("chk", k + 5, 8) == 7
    assert model.timeline.own_distance("third", k + 5, 8) == 6
    assert model.safe_from is None
    assert not model.failures, model.failures[:3]


def test_check_fence_then_state_report_escalates_by_distance():
    mode = Mode(CHANNELS, "pri")
    block = IdealBlock(mode, ops=300, script=single_read_script(300))
    t = run_to_read(block, "third")
    model = block.model
    model.upset(t, "third", "rf_word", 6, [2, 9])
    block.run(t, t + 4)
    assert model.degradation is not None and model.degradation.channel == "third"
    k = model.degradation.cycle - 1
    first = next(w for w in range(k + 1, k + 6) if not model.timeline.stalled("chk", w))
    block.flips[("chk", first)] = 1 << 800
    block.run(t + 4, t + 30)
    assert model.safe_from == first + 1
    assert 1 in model.safe_codes


def test_lead_fenced_with_a_restrobe_due():
    mode = Mode(CHANNELS, "pri")
    block = IdealBlock(mode, ops=500)
    block.run(0, 40)
    model = block.model
    pc = model.tracks["pri"].views[39].pc + 10
    core = block.cores["pri"]
    core.step = lambda state, inp, reads, csr_read, pc_faults=None: CoreModel.step(core, state, inp, reads, csr_read,
                                                                                    {pc: 5})
    t = 40
    while not model.deferrals:
        block.step(t)
        t += 1
    k = max(model.deferrals)
    target = k - model.predicted[k]
    model.upset(t, "pri", "snapshot", target, [72 * 3 + 21])
    block.run(t, k + 12)
    assert model.degradation is not None and model.degradation.channel == "pri"
    assert k + 1 not in model.timeline.restrobes
    assert [w for w in range(k + 1, k + 6) if model.timeline.stalled("third", w)] == [k + 1, k + 2, k + 3]
    assert model.safe_from is None
    assert not model.failures, model.failures[:3]
