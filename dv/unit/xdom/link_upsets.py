"""Upsets in the link's stored entries, and a SECDED model of their check bits."""

import cocotb
from cocotb.triggers import FallingEdge, Timer

# Entry layouts of the specification's link storage table, as (low bit, width)
STREAM_FIELDS = {"payload": (0, 64), "payload check": (64, 8), "header": (72, 8),
                 "header check": (80, 5)}
CUT_FIELDS = {"cut": (0, 15), "cut check": (15, 6)}
LOG_FIELDS = {"payload": (0, 64), "payload check": (64, 8)}

# Codes of each layout, as (data low bit, data width, check low bit)
STREAM_CODES = ((0, 64, 64), (72, 8, 80))
CUT_CODES = ((0, 15, 15),)
LOG_CODES = ((0, 64, 64),)

CUT_ANSWERS = (1, 2)
CUT_ASKS = 0


def hamming_bits(width):
    bits = 1
    while (1 << bits) < width + bits + 1:
        bits += 1
    return bits


def check_width(width):
    return hamming_bits(width) + 1


def positions(width):
    """Hamming position of each data bit: every position from 3 that is not a power of two."""
    found = []
    position = 3
    while len(found) < width:
        if position & (position - 1):
            found.append(position)
        position += 1
    return found


def parity(value):
    return bin(value).count("1") & 1


def encode(data, width):
    hamming = 0
    for bit, position in enumerate(positions(width)):
        if data >> bit & 1:
            hamming ^= position
    return (parity(data) ^ parity(hamming)) << hamming_bits(width) | hamming


def decode(data, check, width):
    """Return the corrected data and one of clean, single or double."""
    bits = hamming_bits(width)
    syndrome = (check & ((1 << bits) - 1)) ^ (encode(data, width) & ((1 << bits) - 1))
    odd = parity(data) ^ parity(check)
    if not odd:
        return data, "clean" if syndrome == 0 else "double"
    if syndrome == 0 or syndrome & (syndrome - 1) == 0:
        return data, "single"
    table = positions(width)
    if syndrome in table:
        return data ^ (1 << table.index(syndrome)), "single"
    return data, "double"


def field(word, low, width):
    return word >> low & ((1 << width) - 1)


class Store:
    """One protected structure: its storage, pointers, layout and writing clock."""

    def __init__(self, name, ram, slots, fields, codes, clock, side, fifo=None, end=None):
        self.name = name
        self.ram = ram
        self.slots = slots
        self.fields = fields
        self.codes = codes
        self.clock = clock
        self.side = side
        self.fifo = fifo
        self.end = end
        self.last = None

    def word(self, slot):
        return int(self.ram[slot].value)

    def flip(self, slot, bits):
        mask = 0
        for bit in bits:
            mask |= 1 << bit
        self.ram[slot].value = self.word(slot) ^ mask

    def status(self, word):
        kinds = [decode(field(word, low, width), field(word, check, check_width(width)), width)[1]
                 for low, width, check in self.codes]
        for kind in ("double", "single"):
            if kind in kinds:
                return kind
        return "clean"

    def written(self):
        """Slot of an entry written since the last look, or None."""
        pointer = int(self.fifo.wr_bin_r.value)
        # A pointer cleared by a link down is no write
        fresh = self.last is not None and pointer == (self.last + 1) % (2 * self.slots)
        self.last = pointer
        return (pointer - 1) % self.slots if fresh else None

    def pending(self):
        """Slot of the re-delivery that the log presents in the next cycle, or None.

        The side loads that entry into its presentation register at the end of
        this cycle, so a flip made now is seen from the next cycle on.
        """
        if not int(self.end.i_up.value):
            return None
        head = int(self.end.head_nxt.value)
        tail = int(self.end.tail_nxt.value)
        return head % self.slots if head != tail else None


def stores(dut):
    window = int(dut.WINDOW.value)
    port_window = int(dut.PORT_WINDOW.value)
    return [
        Store("request FIFO", dut.u_req_fifo.u_ram.mem_r, 8, STREAM_FIELDS, STREAM_CODES,
              dut.i_clk, "port", fifo=dut.u_req_fifo),
        Store("response FIFO", dut.u_rsp_fifo.u_ram.mem_r, 8, STREAM_FIELDS, STREAM_CODES,
              dut.i_port_clk, "hub", fifo=dut.u_rsp_fifo),
        Store("request cut FIFO", dut.u_req_cut_fifo.u_ram.mem_r, 2, CUT_FIELDS, CUT_CODES,
              dut.i_clk, "port", fifo=dut.u_req_cut_fifo),
        Store("response cut FIFO", dut.u_rsp_cut_fifo.u_ram.mem_r, 2, CUT_FIELDS, CUT_CODES,
              dut.i_port_clk, "hub", fifo=dut.u_rsp_cut_fifo),
        Store("hub replay log", dut.u_hub.u_end.u_log.mem_r, window, LOG_FIELDS, LOG_CODES,
              dut.i_clk, "hub", end=dut.u_hub.u_end),
        Store("port replay log", dut.u_port.u_end.u_log.mem_r, port_window, LOG_FIELDS,
              LOG_CODES, dut.i_port_clk, "port", end=dut.u_port.u_end),
    ]


class Upsets:
    """Flips stored bits of entries that will be used, one or two per entry.

    A FIFO entry is flipped at the falling edge after its write, before the
    consumer can see its pointer. A replay-log entry is flipped in the cycle
    before its re-delivery is presented. Only clean entries are flipped, so
    one entry never collects a second single upset. Every fresh FIFO entry is
    checked against the encoder model first. Three or more bits in one field
    are drawn again until the model finds that they name no position.
    """

    def __init__(self, h, rate=0.3, count=1, only=None, classes=None, after=0):
        self.h = h
        self.rng = h.rng
        self.rate = rate
        self.count = count
        self.stores = [s for s in stores(h.dut) if only is None or s.name == only]
        self.classes = classes
        self.after = after
        self.turn = {}
        self.hits = {}
        self.flips = []
        self.encoded = 0
        self.active = True

    def start(self):
        for clock in {id(s.clock): s.clock for s in self.stores}.values():
            cocotb.start_soon(self._run(clock))

    async def _run(self, clock):
        mine = [s for s in self.stores if s.clock is clock]
        while self.h.running:
            await FallingEdge(clock)
            await Timer(50, unit="ps")
            for store in mine:
                self._visit(store)

    def _visit(self, store):
        slot = store.written() if store.fifo is not None else store.pending()
        if slot is None:
            return
        word = store.word(slot)
        if store.fifo is not None:
            self._check_encoding(store, word)
        if not self.active or self.h.core_cycle < self.after or self.rng.random() >= self.rate:
            return
        if store.status(word) != "clean":
            return
        names = self.classes or list(store.fields)
        name = names[self.turn.get(store.name, 0) % len(names)]
        self.turn[store.name] = self.turn.get(store.name, 0) + 1
        low, width = store.fields[name]
        bits = self._draw(store, word, low, width)
        store.flip(slot, bits)
        key = (store.name, name)
        self.hits[key] = self.hits.get(key, 0) + 1
        self.flips.append({"store": store, "slot": slot, "class": name, "bits": bits,
                           "word": word, "time": cocotb.utils.get_sim_time("ps"),
                           "cycle": self.h.core_cycle})
        if self.count > 1:
            self.active = False

    def _draw(self, store, word, low, width):
        for _ in range(1000):
            bits = [low + b for b in self.rng.sample(range(width), self.count)]
            flipped = word
            for bit in bits:
                flipped ^= 1 << bit
            if self.count < 3 or store.status(flipped) == "double":
                return bits
        raise AssertionError(f"{store.name}: no {self.count} flips that name no position")

    def _check_encoding(self, store, word):
        for low, width, check in store.codes:
            data = field(word, low, width)
            stored = field(word, check, check_width(width))
            assert stored == encode(data, width), (
                f"{store.name}: check bits {stored:#x} of {data:#x}, "
                f"model {encode(data, width):#x}")
        self.encoded += 1


class CoreWatch:
    """Samples the link's core-domain outputs once a core cycle, by rising-edge time."""

    def __init__(self, h):
        self.h = h
        self.rows = []

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.h.dut
        while self.h.running:
            await FallingEdge(dut.i_clk)
            await Timer(150, unit="ps")
            now = cocotb.utils.get_sim_time("ps")
            self.rows.append({
                "rise": now - 1250 - 150,
                "fault": int(dut.o_data_fault.value),
                "wait": int(dut.o_cut_wait.value),
                "rsp_valid": int(dut.o_rsp_valid.value),
                "req_taken": int(dut.i_req_valid.value) and int(dut.o_req_ready.value)
                and not int(dut.i_hold.value) and not int(dut.i_rollback_valid.value),
                "rollback": int(dut.i_rollback_distance.value)
                if int(dut.i_rollback_valid.value) else 0,
                "up": self.h.link_up(),
                "hub_up": int(dut.o_link_up.value),
            })

    def faults(self):
        return [row["rise"] for row in self.rows if row["fault"]]


def now_ps():
    return cocotb.utils.get_sim_time("ps")


class PresentWatch:
    """Checks every presented payload on both sides against the SECDED model.

    The hub's raw codeword is ``o_rsp_word``. The port has no such output, so
    its presentation register is read at the port end's ``o_deliver_word``.
    """

    def __init__(self, h):
        self.h = h
        self.presented = {"hub": 0, "port": 0}
        self.corrected = {"hub": 0, "port": 0}
        self.taken_corrected = 0
        self.bad = []

    def start(self):
        dut = self.h.dut
        cocotb.start_soon(self._run("hub", dut.i_clk, dut.o_rsp_valid, dut.o_rsp_word,
                                    dut.o_rsp_data))
        cocotb.start_soon(self._run("port", dut.i_port_clk, dut.o_cop_req_valid,
                                    dut.u_port.u_end.o_deliver_word, dut.o_cop_req_data))

    async def _run(self, side, clock, valid, word, data):
        while self.h.running:
            await FallingEdge(clock)
            await Timer(150, unit="ps")
            dut = self.h.dut
            flagged = side == "hub" and int(dut.o_rsp_corrected.value)
            if not int(valid.value) or not self.h.link_up():
                assert not flagged, f"hub flags a corrected response with none taken at {now_ps()} ps"
                continue
            raw = int(word.value)
            decoded, kind = decode(field(raw, 0, 64), field(raw, 64, 8), 64)
            self.presented[side] += 1

            # The hub flags exactly the corrected responses that the primary takes
            if side == "hub":
                taken = int(dut.i_rsp_ready.value) and not int(dut.i_rollback_valid.value) \
                    and not int(dut.i_hold.value)
                assert flagged == int(taken and kind == "single"), (
                    f"hub o_rsp_corrected {flagged} at {now_ps()} ps, taken {taken}, decode {kind}")
                self.taken_corrected += flagged
            now = cocotb.utils.get_sim_time("ps")
            if kind == "double":
                self.bad.append((side, now, raw))
                continue
            self.corrected[side] += kind == "single"
            assert int(data.value) == decoded, (
                f"{side} presents {int(data.value):#x} at {now} ps, model decodes {decoded:#x} "
                f"from {raw:#x}")
