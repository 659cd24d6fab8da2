"""Cycle model of the TCM checker, written from the interface specification.

The model predicts, for every cycle, the word and poison flag the primary
receives, the error report and the self-test result. Where the specification
leaves a value free the prediction is FREE and the testbench does not compare.
"""

from secded_model import DATA_MASK, decode

FREE = "free"
TCM_AGE = 2
SELFTEST_LATENCY = 3


class Entry:
    __slots__ = ("addr", "word", "poison", "born")

    def __init__(self, addr, word, poison, born):
        self.addr = addr
        self.word = word
        self.poison = poison
        self.born = born


class Inputs:
    __slots__ = ("req", "addr", "rb_valid", "rb_dist", "rdata", "st_valid", "st_flip", "restrobe")

    def __init__(self, req, addr, rb_valid, rb_dist, rdata, st_valid, st_flip, restrobe=False):
        self.req = req
        self.addr = addr
        self.rb_valid = rb_valid
        self.rb_dist = rb_dist
        self.rdata = rdata
        self.st_valid = st_valid
        self.st_flip = st_flip
        self.restrobe = restrobe


class Expect:
    """data: None (no word), FREE, or (word, poison).
    report: None (no report), FREE, or (double, addr, syndrome).
    selftest: None (no result) or the expected pass flag."""

    __slots__ = ("data", "source", "report", "selftest")

    def __init__(self, data, source, report, selftest):
        self.data = data
        self.source = source
        self.report = report
        self.selftest = selftest


class TcmModel:
    def __init__(self, window, entries=2):
        self.window = window
        self.entry_count = entries
        self.faulty = {}
        self.reset()

    def reset(self):
        self.t = 0
        self.requests = {}
        self.broadcasts = {}
        self.restrobes = set()
        self.codes = {}
        self.hits = {}
        self.delivered = {}
        self.history = {}
        self.entries = [None] * self.entry_count
        self.serve = 0
        self.selftests = {}
        self.last_selftest = False

    # Entry bookkeeping
    def live(self, entry, cycle):
        return entry is not None and entry.born + 1 <= cycle <= entry.born + self.window

    def live_entries(self, cycle):
        return [entry for entry in self.entries if self.live(entry, cycle)]

    def discarded(self, cycle):
        if cycle in self.restrobes:
            return True
        for broadcast, distance in self.broadcasts.items():
            if broadcast - distance <= cycle <= broadcast:
                return True
        return False

    def _allocate(self, addr, word, poison):
        """Place a new entry and return the live entry it replaces, if any."""
        t = self.t
        for index, entry in enumerate(self.entries):
            if not self.live(entry, t):
                self.entries[index] = Entry(addr, word, poison, t)
                return None
        oldest = min(range(self.entry_count), key=lambda index: self.entries[index].born)
        replaced = self.entries[oldest]
        self.entries[oldest] = Entry(addr, word, poison, t)
        return replaced

    # Self-test outcome of a healthy or a faulty decoder
    def selftest_pass(self, decoder, flip):
        weight = bin(flip).count("1")
        fault = self.faulty.get(decoder)
        if fault == "extra_flip":
            # Used with single flips only, which the extra flip turns into doubles
            return False
        return weight in (1, 2)

    def cycle(self, inputs):
        t = self.t
        if inputs.req:
            self.requests[t] = inputs.addr
        if inputs.rb_valid:
            self.broadcasts[t] = inputs.rb_dist
        if inputs.restrobe:
            assert (t - 1) in self.broadcasts and not inputs.rb_valid and not inputs.req
            self.restrobes.add(t)
        self.codes[t] = inputs.rdata

        # Word delivered in this cycle, none in a re-strobe, which delays the replay
        if inputs.restrobe:
            data, source = None, "restrobe"
        elif (t - 1) in self.restrobes:
            data = self.history.get(t - 2 - self.broadcasts[t - 2])
            source = "replay"
        elif (t - 1) in self.broadcasts:
            data = self.history.get(t - 1 - self.broadcasts[t - 1])
            source = "replay"
        elif (t - 1) in self.requests:
            hit = self.hits[t - 1]
            if hit is FREE:
                data, source = FREE, FREE
            elif hit is not None:
                data, source = hit, "hit"
            else:
                data, source = (inputs.rdata & DATA_MASK, False), "raw"
        else:
            data, source = None, None
        self.delivered[t] = (data, source)

        # Decode of the request two cycles back
        report = None
        request = t - 2
        if request in self.requests and (t - 1) in self.codes:
            result = decode(self.codes[t - 1])
            squashed = self.discarded(request)
            hit = self.hits.get(request)
            if result.error and not squashed:
                if hit is FREE:
                    report = FREE
                elif hit is None:
                    report = (result.double, self.requests[request], result.syndrome)

        # Record of the previous cycle, corrected where it came raw
        previous, previous_source = self.delivered.get(t - 1, (None, None))
        if previous_source == "raw":
            result = decode(self.codes[t - 1])
            if result.single:
                previous = (result.data, previous[1])
            elif result.double:
                previous = (previous[0], True)
        self.history[t - 1] = previous if previous is not FREE else None

        # Allocate, then compare the request of this cycle with the entries.
        # An entry replaced at the end of this cycle no longer counts as a hit.
        replaced = None
        if report is not None and report is not FREE:
            result = decode(self.codes[t - 1])
            replaced = self._allocate(self.requests[request], result.data, result.double)
        if inputs.req:
            matches = [
                entry
                for entry in self.live_entries(t)
                if entry.addr == inputs.addr and entry is not replaced and entry.born != t
            ]
            if not matches:
                self.hits[t] = None
            elif len({(entry.word, entry.poison) for entry in matches}) > 1:
                self.hits[t] = FREE
            else:
                self.hits[t] = (matches[0].word, matches[0].poison)

        # Self-test: the decoder that is idle in the next cycle is tested
        serve_next = self.serve ^ int(self.last_selftest)
        selftest = self.selftests.pop(t, None)
        if inputs.st_valid:
            expected = self.selftest_pass(1 - serve_next, inputs.st_flip)
            self.selftests[t + SELFTEST_LATENCY] = expected
        self.serve = serve_next
        self.last_selftest = bool(inputs.st_valid)

        self._prune()
        self.t += 1
        return Expect(data, source, report, selftest)

    def tested_decoder(self):
        """Decoder that a self-test requested in the current cycle would test."""
        return 1 - (self.serve ^ int(self.last_selftest))

    def _prune(self):
        horizon = self.t - 4 * self.window - 8
        if horizon <= 0 or self.t % 64:
            return
        for table in (self.requests, self.codes, self.hits, self.delivered, self.history):
            for key in [key for key in table if key < horizon]:
                del table[key]
        for key in [key for key in self.broadcasts if key < horizon]:
            del self.broadcasts[key]
        self.restrobes = {key for key in self.restrobes if key >= horizon}
