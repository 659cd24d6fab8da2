"""Transaction-level models of the core, the coordinator and a coprocessor
for one coprocessor link.

The core and the coprocessor are deterministic functions of their own state,
so a rollback that restores an earlier state replays the same transactions.
Every request word carries its index, and a response is an invertible
function of its request, so each side checks order and content on its own.
"""

import copy

MASK64 = (1 << 64) - 1
LOST = MASK64
RSP_KEY = 0x5A5A_A5A5_0F0F_F0F0


def _hash32(value):
    value = (value * 0x9E3779B1 + 0x7F4A7C15) & 0xFFFFFFFF
    value ^= value >> 15
    value = (value * 0x2C1B3C6D) & 0xFFFFFFFF
    return value ^ (value >> 12)


def request_word(index):
    return ((index & 0xFFFFFFFF) << 32) | _hash32(index)


def request_index(word):
    index = word >> 32
    assert word & 0xFFFFFFFF == _hash32(index), f"corrupt request word {word:#018x}"
    return index


def response_word(request):
    return request ^ RSP_KEY


def response_index(word):
    return request_index(word ^ RSP_KEY)


class CoreModel:
    """The primary's side of one link: requests out, responses in."""

    def __init__(self, rng, max_outstanding=4, request_rate=0.6, ready_rate=0.7):
        self.rng = rng
        self.max_outstanding = max_outstanding
        self.request_rate = request_rate
        self.ready_rate = ready_rate
        self.sending = True
        self.allow_lost = False
        self.lost = 0
        self.delivered = 0
        self.reset()

    def reset(self):
        self.next_request = 0
        self.next_response = 0
        self.history = {}
        self.trace = []

    def note(self, text):
        self.trace.append(text)
        del self.trace[:-40]

    @property
    def outstanding(self):
        return self.next_request - self.next_response

    def begin(self, cycle):
        """Record the state at the start of a cycle and choose its outputs."""
        self.history[cycle] = (self.next_request, self.next_response)
        self.history.pop(cycle - 64, None)
        valid = (
            self.sending
            and self.outstanding < self.max_outstanding
            and self.rng.random() < self.request_rate
        )
        ready = self.rng.random() < self.ready_rate
        return valid, request_word(self.next_request), ready

    def request_taken(self):
        self.next_request += 1

    def response_taken(self, word):
        assert self.outstanding > 0, f"response {word:#018x} with nothing outstanding"
        if word == LOST:
            assert self.allow_lost, "lost-link response while the link is up"
            self.lost += 1
        else:
            index = response_index(word)
            assert index == self.next_response, (
                f"response for request {index}, expected {self.next_response}; "
                + " | ".join(self.trace[-30:])
            )
        self.next_response += 1
        self.delivered += 1

    def roll_back(self, cycle, distance):
        self.next_request, self.next_response = self.history[cycle - distance]


class Coordinator:
    """Hub decisions: injected rollbacks and link reports, one cycle later."""

    def __init__(self, window):
        self.window = window
        self.broadcasts = []
        self.planned = {}
        self.distances = []
        self.escalations = []
        self.reports = []
        self.broadcast_count = 0
        self.dropped = 0

    def discarded(self, cycle):
        return any(k - c <= cycle <= k for k, c in self.broadcasts)

    def plan(self, cycle, distance):
        self.planned.setdefault(cycle, []).append(distance)

    def command(self, cycle):
        """The broadcast of this cycle, as (valid, distance).

        A planned distance whose target an earlier broadcast discarded is
        left out, because a discarded cycle is never a restore target.
        """
        choices = [c for c in self.planned.pop(cycle, []) if not self.discarded(cycle - c)]
        distance = max(choices, default=0)
        if distance:
            self.broadcast_count += 1
            self.broadcasts.append((cycle, distance))
            self.broadcasts = self.broadcasts[-32:]
            return True, distance
        return False, 0

    def report(self, cycle, age):
        target = cycle - age
        self.reports.append((cycle, age))
        if self.discarded(target):
            self.dropped += 1
            return
        distance = age + 1
        self.distances.append(distance)
        if distance > self.window:
            self.escalations.append((cycle, distance))
            return
        self.plan(cycle + 1, distance)


class CoprocessorModel:
    """A pipelined coprocessor that answers each request in order."""

    def __init__(self, rng, reach, latency=2, depth=4, ready_rate=0.7, valid_rate=0.8):
        self.rng = rng
        self.reach = reach
        self.latency = latency
        self.depth = depth
        self.ready_rate = ready_rate
        self.valid_rate = valid_rate
        self.rollback_rate = 0.0
        self.rollback_after_send = False
        self.reset()

    def reset(self):
        self.state = {"expect": None, "pending": []}
        self.history = {}
        self.taken = 0
        self.answered = 0
        self.commanded = []
        self.own = []
        self.last_send = None
        self.trace = []
        self.holes = []

    def note(self, text):
        self.trace.append(text)
        del self.trace[:-40]

    def begin(self, cycle):
        self.history[cycle] = copy.deepcopy(self.state)
        self.history.pop(cycle - 64, None)
        pending = self.state["pending"]
        ready = len(pending) < self.depth and self.rng.random() < self.ready_rate
        answer = bool(pending) and pending[0][1] <= 0 and self.rng.random() < self.valid_rate
        word = response_word(pending[0][0]) if pending else 0
        rollback = 0
        if self.rollback_rate and cycle - self.reach in self.history:
            if self.rollback_after_send:
                if self.last_send is not None and cycle - self.last_send == self.reach:
                    if self.rng.random() < self.rollback_rate:
                        rollback = self.reach
            elif self.rng.random() < self.rollback_rate:
                rollback = self.rng.randint(1, self.reach)
        # A cycle discarded by an earlier rollback is never a restore target
        if rollback and self.is_hole(cycle - rollback):
            rollback = 0
        return ready, answer, word, rollback

    def is_hole(self, cycle):
        return any(k - c <= cycle <= k for k, c in self.holes)

    def step(self, cycle, took_request, request, sent_response, own, commanded):
        """Close a cycle: a rollback discards its handshakes."""
        if took_request or sent_response or own or commanded:
            self.note(f"{cycle}: take {request_index(request) if took_request else '-'} "
                      f"send {sent_response} own {own} commanded {commanded} "
                      f"expect {self.state['expect']}")
        if own or commanded:
            distance = max(own, commanded)
            assert not self.is_hole(cycle - distance), (
                f"rollback of {distance} in cycle {cycle} targets a discarded cycle")
            self.holes.append((cycle, distance))
            del self.holes[:-16]
            if commanded:
                self.commanded.append(commanded)
            if own:
                self.own.append(own)
            self.state = copy.deepcopy(self.history[cycle - distance])
            return
        pending = self.state["pending"]
        if sent_response:
            pending.pop(0)
            self.answered += 1
            self.last_send = cycle
        for entry in pending:
            entry[1] -= 1
        if took_request:
            index = request_index(request)
            expect = self.state["expect"]
            assert expect is None or index == expect, (
                f"coprocessor took request {index}, expected {expect}; "
                + " | ".join(self.trace[-20:])
            )
            self.state["expect"] = index + 1
            pending.append([request, self.latency])
            self.taken += 1
