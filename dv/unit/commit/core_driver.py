"""The primary's AXI manager as a stimulus source."""


class CoreDriver:
    """The primary's AXI manager: fixed streams, rewound on every rollback."""

    def __init__(self, rng, data_w, writes, reads, rate=0.7):
        self.rng = rng
        self.data_w = data_w
        self.rate = dict(rate) if isinstance(rate, dict) else {n: rate for n in ("aw", "w", "ar")}
        self.streams = {"aw": [], "w": [], "ar": []}
        for write in writes:
            self.streams["aw"].append(write["aw"])
            self.streams["w"].extend(write["w"])
        self.streams["ar"].extend(reads)
        self.index = {name: 0 for name in self.streams}
        self.attempt = {name: [0] * len(stream) for name, stream in self.streams.items()}
        self.taken_log = {name: [] for name in self.streams}
        self.held = {name: None for name in self.streams}
        self.stalled = False
        self.gate = {name: None for name in self.streams}

    def payload(self, name, index):
        base = self.streams[name][index]
        attempt = self.attempt[name][index]
        if name == "w":
            data, strb, last = base
            return (data ^ ((attempt & 0xFF) << (self.data_w - 8)), strb, last)
        fields = list(base)
        fields[8] = (fields[8] + attempt) & 0xF
        return tuple(fields)

    def final(self, name):
        return [self.payload(name, index) for index in range(len(self.streams[name]))]

    def done(self):
        return all(self.index[name] >= len(self.streams[name]) for name in self.streams)

    def offer(self):
        offers = {}
        for name in self.streams:
            if self.stalled:
                offers[name] = None
            elif self.held[name] is not None:
                offers[name] = self.held[name]
            elif self.index[name] < len(self.streams[name]):
                allowed = self.gate[name] is None or self.gate[name](self.index[name])
                if allowed and self.rng.random() < self.rate[name]:
                    offers[name] = self.payload(name, self.index[name])
                else:
                    offers[name] = None
            else:
                offers[name] = None
        return offers

    def after(self, cycle, offers, taken, rollback, distance):
        for name in self.streams:
            if taken[name]:
                self.taken_log[name].append((cycle, self.index[name]))
                self.index[name] += 1
                self.held[name] = None
            elif offers[name] is not None:
                self.held[name] = offers[name]
        if rollback:
            for name in self.streams:
                squashed = [index for taken_cycle, index in self.taken_log[name]
                            if taken_cycle >= cycle - distance]
                self.taken_log[name] = [(c, i) for c, i in self.taken_log[name]
                                        if c < cycle - distance]
                if squashed:
                    self.index[name] = min(squashed)
                    for index in squashed:
                        self.attempt[name][index] += 1
                self.held[name] = None


def random_writes(rng, data_w, count, max_len=7):
    writes = []
    strb_w = data_w // 8
    for _ in range(count):
        length = rng.randint(0, max_len)
        aw = (rng.randrange(16), rng.randrange(1 << 32) & ~0xF, length, 3, 1, 0,
              rng.randrange(16), rng.randrange(8), rng.randrange(16))
        beats = [(rng.getrandbits(data_w), rng.randrange(1, 1 << strb_w), int(beat == length))
                 for beat in range(length + 1)]
        writes.append({"aw": aw, "w": beats})
    return writes


def random_reads(rng, count, max_len=7):
    return [(rng.randrange(16), rng.randrange(1 << 32) & ~0xF, rng.randint(0, max_len), 3, 1, 0,
             rng.randrange(16), rng.randrange(8), rng.randrange(16)) for _ in range(count)]
