"""Cycle model of the TCM checker, written from the interface specification.

The model predicts, for every cycle, the word and poison flag the primary
receives, what goes onto the skew line, the held-word events, the error report
and the self-test result. History records and entries are kept as codewords
with three poison copies, as stored. Where the specification leaves a value
free the prediction is FREE and the testbench does not compare.
"""

from secded_model import DATA_MASK, decode, encode

FREE = "free"
TCM_AGE = 2
SELFTEST_LATENCY = 3
POISON_ALL = 0b111


def vote(copies):
    return bin(copies & POISON_ALL).count("1") >= 2


def stored_code(code):
    """Codeword as the serving decoder leaves it: a single corrected, a double as read."""
    result = decode(code)
    return code if result.double else encode(result.data)


def check_only(result):
    """A single whose syndrome names a check bit."""
    return result.single and bin(result.syndrome).count("1") == 1


class Held:
    """A held word: a history record or an entry, codeword and poison copies."""

    __slots__ = ("code", "copies")

    def __init__(self, code, copies):
        self.code = code
        self.copies = copies

    def key(self):
        return (self.code, self.copies)


class Entry:
    __slots__ = ("addr", "held", "born")

    def __init__(self, addr, held, born):
        self.addr = addr
        self.held = held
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
    skew: FREE or (codeword, held, poison copies).
    report: None (no report), FREE, or (double, addr, syndrome).
    check_single, corrected, fault: FREE or the expected flag.
    selftest: None (no result) or the expected pass flag."""

    __slots__ = ("data", "source", "skew", "report", "check_single", "corrected", "fault", "selftest")

    def __init__(self, data, source, skew, report, check_single, corrected, fault, selftest):
        self.data = data
        self.source = source
        self.skew = skew
        self.report = report
        self.check_single = check_single
        self.corrected = corrected
        self.fault = fault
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
        self.skew = {}
        self.history = {}
        self.fault_next = False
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

    def _allocate(self, addr, held):
        """Place a new entry and return the live entry it replaces, if any."""
        t = self.t
        for index, entry in enumerate(self.entries):
            if not self.live(entry, t):
                self.entries[index] = Entry(addr, held, t)
                return None
        oldest = min(range(self.entry_count), key=lambda index: self.entries[index].born)
        replaced = self.entries[oldest]
        self.entries[oldest] = Entry(addr, held, t)
        return replaced

    # Upsets of the stored words, applied as the testbench applies them to the design
    def upset_history(self, cycle, flip):
        record = self.history.get(cycle)
        assert isinstance(record, Held), f"no record of cycle {cycle}"
        word = (record.copies << 72 | record.code) ^ flip
        self.history[cycle] = Held(word & ((1 << 72) - 1), word >> 72)

    def upset_entry(self, addr, code_flip, copies_flip):
        matches = [entry for entry in self.live_entries(self.t) if entry.addr == addr]
        assert len(matches) == 1, f"{len(matches)} live entries for address {addr:#x}"
        held = matches[0].held
        matches[0].held = Held(held.code ^ code_flip, held.copies ^ copies_flip)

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

        # Word delivered in this cycle. A re-strobe shows the replayed word
        # without poison and delays its delivery by one cycle.
        present = not inputs.restrobe
        held = None
        if inputs.restrobe:
            held, source = self.history.get(t - 1 - self.broadcasts[t - 1]), "restrobe"
        elif (t - 1) in self.restrobes:
            held, source = self.history.get(t - 2 - self.broadcasts[t - 2]), "replay"
        elif (t - 1) in self.broadcasts:
            held, source = self.history.get(t - 1 - self.broadcasts[t - 1]), "replay"
        elif (t - 1) in self.requests:
            # The entry is read in the data cycle, upsets up to then included
            hit = self.hits[t - 1]
            held = hit.held if isinstance(hit, Entry) else hit
            source = "hit" if held is not None else "raw"
        else:
            source = None
        if held is FREE or (source in ("replay", "restrobe") and held is None):
            data, skew, corrected, fault = FREE, FREE, FREE, FREE
        elif held is not None:
            result = decode(held.code)
            poison = vote(held.copies) or result.double
            data = (result.data, poison) if present else None
            skew = (held.code, 1, held.copies if present else 0)
            corrected = present and result.single
            fault = present and result.double and not vote(held.copies)
        else:
            data = (inputs.rdata & DATA_MASK, False) if source == "raw" else None
            skew = (inputs.rdata, 0, 0)
            corrected, fault = False, False
        self.delivered[t] = (data, source)
        self.skew[t] = skew
        fault_now, self.fault_next = self.fault_next, fault

        # Decode of the request two cycles back. A check-bit single delivered
        # good data, so it is counted and neither reported nor kept.
        report = None
        check_single = False
        request = t - 2
        if request in self.requests and (t - 1) in self.codes:
            result = decode(self.codes[t - 1])
            squashed = self.discarded(request)
            hit = self.hits.get(request)
            if result.error and not squashed:
                if hit is FREE:
                    report, check_single = FREE, FREE
                elif hit is None and check_only(result):
                    check_single = True
                elif hit is None:
                    report = (result.double, self.requests[request], result.syndrome)

        # Record of the previous cycle: decoded when it came raw from a kept
        # request, else as delivered, and zero when it carried no word
        decoded = (request in self.requests and request not in self.broadcasts
                   and (t - 1) not in self.broadcasts and self.hits.get(request) is None)
        if inputs.restrobe:
            record = None
        elif decoded:
            code = self.codes[t - 1]
            record = Held(stored_code(code), POISON_ALL if decode(code).double else 0)
        else:
            before = self.skew.get(t - 1)
            carried = request in self.requests or (before is not FREE and before is not None and before[1])
            if before is FREE:
                record = None
            elif before is None or not carried:
                record = Held(0, 0)
            else:
                record = Held(before[0], before[2])
        self.history[t - 1] = record

        # Allocate, then compare the request of this cycle with the entries.
        # An entry replaced at the end of this cycle no longer counts as a hit.
        replaced = None
        if report is not None and report is not FREE:
            code = self.codes[t - 1]
            held = Held(stored_code(code), POISON_ALL if decode(code).double else 0)
            replaced = self._allocate(self.requests[request], held)
        if inputs.req:
            matches = [
                entry
                for entry in self.live_entries(t)
                if entry.addr == inputs.addr and entry is not replaced and entry.born != t
            ]
            if not matches:
                self.hits[t] = None
            elif len({entry.held.key() for entry in matches}) > 1:
                self.hits[t] = FREE
            else:
                self.hits[t] = matches[0]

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
        return Expect(data, source, skew, report, check_single, corrected, fault_now, selftest)

    def tested_decoder(self):
        """Decoder that a self-test requested in the current cycle would test."""
        return 1 - (self.serve ^ int(self.last_selftest))

    def _prune(self):
        horizon = self.t - 4 * self.window - 8
        if horizon <= 0 or self.t % 64:
            return
        for table in (self.requests, self.codes, self.hits, self.delivered, self.skew, self.history):
            for key in [key for key in table if key < horizon]:
                del table[key]
        for key in [key for key in self.broadcasts if key < horizon]:
            del self.broadcasts[key]
        self.restrobes = {key for key in self.restrobes if key >= horizon}
