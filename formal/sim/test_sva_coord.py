"""Random error reports into the rollback coordinator with its properties
bound in."""

import random

import cocotb

from sva_bench import Run, start

SKEW_FENCED = 3
STORE_SNAPSHOT = 5
SIG_SOURCES = (2, 3, 6)


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= int(value) << (index * width)
    return word


class Roles:
    """Skews of the running channels, changed by a fence as the roles unit does."""

    def __init__(self, channels, rng):
        self.channels = channels
        self.rng = rng
        self.pick()

    def pick(self):
        self.skew = [SKEW_FENCED] * self.channels
        if self.channels == 3 and self.rng.random() < 0.6:
            lead = self.rng.randrange(3)
            for step in range(3):
                self.skew[(lead + step) % 3] = step
        else:
            pair = self.rng.sample(range(self.channels), 2)
            self.skew[pair[0]] = 0
            self.skew[pair[1]] = 2
        self.voting = self.channels == 3 and SKEW_FENCED not in self.skew

    def fence(self, channel):
        """Fence a channel and return True when it led."""
        was = self.skew[channel]
        mid = self.skew.index(1)
        self.skew[channel] = SKEW_FENCED
        if was != 1:
            self.skew[mid] = was
        self.voting = False
        return was == 0

    def running(self):
        return [c for c in range(self.channels) if self.skew[c] != SKEW_FENCED]


@cocotb.test()
async def random_reports(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    window = int(dut.WINDOW.value)
    ports = int(dut.LINK_PORTS.value)
    channels = int(dut.CHANNELS.value)
    run = Run(dut, f"coordinator, window {window}, {ports} link ports, {channels} channels")
    roles = Roles(channels, rng)

    # Idle inputs before reset ends
    for port in ("i_cmp_state_valid", "i_cmp_output_valid", "i_cmp_groups", "i_odd_valid",
                 "i_odd_channel", "i_parity_tap1", "i_parity_tap2", "i_parity_state",
                 "i_parity_output", "i_tcm_valid", "i_tcm_age", "i_tcm_addr", "i_link_valid",
                 "i_link_age", "i_store_report", "i_store_tag", "i_store_double", "i_store_where",
                 "i_store_signature", "i_repair_written", "i_restore_fail", "i_restrobe",
                 "i_overflow", "i_data_fault", "i_lead_restrobe", "i_link_wait", "i_egress_idle"):
        getattr(dut, port).value = 0
    dut.i_skew.value = pack(roles.skew, 2)
    dut.i_voting.value = int(roles.voting)
    dut.i_degrade_enable.value = 1
    dut.i_retry_limit.value = 2
    dut.i_safe_timeout.value = rng.randrange(24)
    await start(dut)

    reset_left = 0
    wait_left = 0
    restrobe_due = False
    broadcasts = [False, False, False]
    early = 0
    stuck = None
    async for cycle in run.cycles():
        broadcast = bool(int(dut.o_rollback_valid.value))

        # Take the new roles from the cycle after a fence, with the lead void
        void = False
        if int(dut.o_degrade_valid.value) and not reset_left:
            void = roles.fence(int(dut.o_degrade_channel.value) - 1) and not broadcast
            run.count("fences")
        dut.i_skew.value = pack(roles.skew, 2)
        dut.i_voting.value = int(roles.voting)

        # Re-strobe now and then in the cycle after a broadcast, never beside one
        running = roles.running()
        restrobes = [0] * channels
        if restrobe_due and not broadcast:
            for c in running:
                restrobes[c] = int(rng.random() < 0.4)
        lead = roles.skew.index(0)
        dut.i_restrobe.value = pack(restrobes, 1)
        dut.i_lead_restrobe.value = int(restrobes[lead] or void)

        # Fail a restore check now and then two or three cycles after a broadcast
        checkable = broadcasts[1] or broadcasts[2]
        snapshot = broadcasts[0]
        broadcasts = [broadcast, broadcasts[0], broadcasts[1]]
        fails = [0] * channels
        for c in running:
            fails[c] = int(checkable and rng.random() < 0.04)
        dut.i_restore_fail.value = pack(fails, 1)
        restrobe_due = broadcast and rng.random() < 0.3
        if reset_left:
            reset_left -= 1
            dut.i_rst_n.value = int(reset_left == 0)
            restrobe_due = False
            dut.i_restrobe.value = 0
            dut.i_lead_restrobe.value = 0
            dut.i_restore_fail.value = 0
            if reset_left:
                continue
            # Crowd covered-state reports into cycles 0 to 2, where a report
            # can name a cycle before cycle 0
            early = 3
        elif int(dut.o_safe_state.value) and rng.random() < 1 / 40:
            dut.i_rst_n.value = 0
            dut.i_safe_timeout.value = rng.randrange(24)
            dut.i_degrade_enable.value = int(rng.random() < 0.9)
            roles.pick()
            dut.i_skew.value = pack(roles.skew, 2)
            dut.i_voting.value = int(roles.voting)
            reset_left = 2
            stuck = None
            run.count("resets")
            continue
        if broadcast:
            run.count("broadcasts")
            if int(dut.o_retry_count.value):
                run.count("retries")
            # Hold the window for a link that answers slowly
            if rng.random() < 0.5:
                wait_left = rng.randint(1, 3 * window)
        dut.i_link_wait.value = int(wait_left > 0 or rng.random() < 0.01)
        wait_left = max(wait_left - 1, 0)
        if rng.random() < 0.002:
            dut.i_retry_limit.value = rng.choice((0, 1, 2, 3, 15))
        if int(dut.o_escalate_valid.value):
            run.count("escalations")

        # Reports are rare, so that most rollbacks are not retries
        cmp_output = rng.random() < 0.01
        dut.i_cmp_state_valid.value = int(rng.random() < 0.01)
        dut.i_cmp_output_valid.value = int(cmp_output)
        dut.i_cmp_groups.value = rng.choice((1, 4))
        odd = rng.choice((0, 1, 2, 3)) if roles.voting else 0
        dut.i_odd_valid.value = int(odd != 0)
        dut.i_odd_channel.value = odd
        parity = roles.voting and rng.random() < 0.01
        dut.i_parity_tap1.value = int(parity and rng.random() < 0.3)
        dut.i_parity_tap2.value = int(parity and rng.random() < 0.3)
        dut.i_parity_state.value = rng.randrange(8) if parity and rng.random() < 0.3 else 0
        dut.i_parity_output.value = rng.randrange(1 << 21) if parity and rng.random() < 0.3 else 0
        dut.i_tcm_valid.value = int(rng.random() < 0.01)
        dut.i_tcm_age.value = rng.choice((2, 2, 2, rng.randrange(window + 2)))
        dut.i_tcm_addr.value = rng.choice((0x10, 0x7F3))
        link_valid = 0
        link_age = 0
        for port in range(ports):
            link_valid |= int(rng.random() < 0.005) << port
            link_age |= rng.randrange(window + 1) << (5 * port)
        dut.i_link_valid.value = link_valid
        dut.i_link_age.value = link_age
        dut.i_data_fault.value = int(rng.random() < 0.0005)

        # Covered-state reports of the running channels, with a stuck word now and then
        if stuck is None and rng.random() < 0.005:
            stuck = rng.randrange(channels)
        rate = 0.3 if early else 0.005
        reports = [0] * channels
        tags = [0] * channels
        doubles = [0] * channels
        wheres = [0] * channels
        sigs = [0] * channels
        repairs = [0] * channels
        overflows = [0] * channels
        for c in running:
            reports[c] = int(rng.random() < rate or (c == stuck and rng.random() < 0.2))
            tags[c] = int(reports[c] and rng.random() < 0.5)
            sigs[c] = (SIG_SOURCES[c] << 21) | rng.choice((0x105, 0x3, 0x207))
            repairs[c] = int(rng.random() < 0.1)
            overflows[c] = int(rng.random() < 0.0002)
            if rng.random() < (0.002 if roles.voting else 0.0002):
                doubles[c] = 1
                wheres[c] = rng.choice((0, 1, 2, 3, 4) + ((STORE_SNAPSHOT,) if snapshot else ()))
        if early and any(reports):
            run.count("covered-state reports in cycles 0 to 2")
        early = max(early - 1, 0)
        if any(doubles) and roles.voting:
            run.count("doubles in voting mode")
        dut.i_store_report.value = pack(reports, 1)
        dut.i_store_tag.value = pack(tags, 1)
        dut.i_store_double.value = pack(doubles, 1)
        dut.i_store_where.value = pack(wheres, 3)
        dut.i_store_signature.value = pack(sigs, 24)
        dut.i_repair_written.value = pack(repairs, 1)
        dut.i_overflow.value = pack(overflows, 1)
        dut.i_egress_idle.value = int(rng.random() < 0.2)
