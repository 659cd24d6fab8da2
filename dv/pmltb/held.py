# Held-field storage and upsets

import re

from pmltb.core import read_int

# Entry bit fields of each boundary structure, as (field, low bit, width), in AXI4 bit order
AXI_REQUEST = (("qos", 0, 4), ("prot", 4, 3), ("cache", 7, 4), ("lock", 11, 1), ("burst", 12, 2),
               ("size", 14, 3), ("len", 17, 8), ("addr", 25, 32), ("id", 57, 4))
LAYOUTS = {
    ("aw", "large"): AXI_REQUEST, ("aw", "small"): AXI_REQUEST,
    ("ar", "large"): AXI_REQUEST, ("ar", "small"): AXI_REQUEST,
    ("w", "large"): (("data", 0, 128), ("last", 128, 1), ("strb", 129, 16)),
    ("w", "small"): (("data", 0, 64), ("last", 64, 1), ("strb", 65, 8)),
    ("r", "large"): (("data", 0, 128), ("last", 128, 1), ("resp", 129, 2), ("id", 131, 4)),
    ("r", "small"): (("data", 0, 64), ("last", 64, 1), ("resp", 65, 2), ("id", 67, 4)),
    ("b", "large"): (("resp", 0, 2), ("id", 2, 4)), ("b", "small"): (("resp", 0, 2), ("id", 2, 4)),
    ("irq", "large"): (("id", 0, 8),), ("irq", "small"): (("id", 0, 8),),
    ("burst", "large"): (("len", 0, 8),), ("burst", "small"): (("len", 0, 8),),
}

# Payload order of the boundary model's entries
PAYLOAD = {
    "aw": ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos"),
    "ar": ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos"),
    "w": ("data", "strb", "last"),
    "r": ("id", "data", "resp", "last"),
    "b": ("id", "resp"),
    "irq": ("id",),
    "burst": ("len",),
}

# Storage of each structure below u_top, and the pointer that names its oldest entry
STORAGE = {
    "aw": ("u_commit.u_aw.u_ram.mem_r", "u_commit.u_aw.rd_ptr_r", {"large": 16, "small": 8}),
    "ar": ("u_commit.u_ar.u_ram.mem_r", "u_commit.u_ar.rd_ptr_r", {"large": 16, "small": 8}),
    "w": ("u_commit.u_w.u_ram.mem_r", "u_commit.u_w.rd_ptr_r", {"large": 16, "small": 8}),
    "burst": ("u_commit.u_burst.mem_r", "u_commit.burst_rd_ptr_r", {"large": 16, "small": 8}),
    "r": ("u_replay.u_r.u_ram.mem_r", "u_replay.u_r.deliver_ptr_r", {"large": 16, "small": 16}),
    "b": ("u_replay.u_b.u_ram.mem_r", "u_replay.u_b.deliver_ptr_r", {"large": 8, "small": 8}),
    "irq": ("u_replay.u_irq.u_ram.mem_r", "u_replay.u_irq.deliver_ptr_r", {"large": 4, "small": 4}),
}


def handle_at(dut, path):
    """Handle of a path below u_top, such as u_commit.u_aw.u_ram.mem_r[3] or g_link[0].u_xdom."""
    handle = dut.u_top
    for part in path.split("."):
        name, _, rest = part.partition("[")
        handle = getattr(handle, name)
        while rest:
            index, _, rest = rest.partition("]")
            handle = handle[int(index)]
            rest = rest.lstrip("[")
    return handle


# The control file keeps a word's data and check bits in two arrays, so that
# neither exceeds 4,096 bits. Tests name the word as u_csr.u_file.mem_r[a],
# laid out {check, data} like the register file's words.
JOINED = re.compile(r"^(.*u_csr)\.u_file\.mem_r\[(\d+)\]$")


def word_parts(dut, path):
    """The (path, low bit, width) parts of a stored word."""
    joined = JOINED.match(path)
    if not joined:
        return [(path, 0, None)]
    unit, row = joined.groups()
    data = f"{unit}.u_file.mem_r[{row}]"
    return [(data, 0, len(handle_at(dut, data))), (f"{unit}.u_file_check.mem_r[{row}]", None, None)]


def read_stored(dut, path):
    """A stored word as one value, None when any of it is unknown."""
    value = 0
    low = 0
    for part, _, width in word_parts(dut, path):
        handle = handle_at(dut, part)
        piece = read_int(handle)
        if piece is None:
            return None
        value |= piece << low
        low += len(handle) if width is None else width
    return value


def flip(dut, path, bits):
    """Flip stored bits in place and return the value before and after."""
    before = read_stored(dut, path)
    if before is None:
        raise AssertionError(f"{path} holds X or Z bits")
    mask = 0
    for bit in bits:
        mask |= 1 << bit
    after = before ^ mask
    low = 0
    for part, _, _ in word_parts(dut, path):
        handle = handle_at(dut, part)
        width = len(handle)
        piece = (after >> low) & ((1 << width) - 1)
        if (piece ^ (before >> low)) & ((1 << width) - 1):
            handle.value = piece
        low += width
    return before, after


def slot_of(dut, structure, build, behind=0):
    """Storage slot of the entry the given number of places behind the oldest one."""
    memory, pointer, slots = STORAGE[structure]
    base = read_int(handle_at(dut, pointer))
    if base is None:
        raise AssertionError(f"{pointer} holds X or Z bits")
    return (base + behind) % slots[build], f"{memory}[{(base + behind) % slots[build]}]"


def as_read(structure, build, payload, bits):
    """A boundary-model payload with the flipped bits of its fields left in, as an uncorrected read gives it."""
    layout = LAYOUTS[(structure, build)]
    values = dict(zip(PAYLOAD[structure], payload))
    for bit in bits:
        for name, low, width in layout:
            if low <= bit < low + width:
                values[name] ^= 1 << (bit - low)
    return tuple(values[name] for name in PAYLOAD[structure])


def describe(structure, build, bits):
    """Field names of the flipped bits, or check bits where no field holds them."""
    names = []
    for bit in bits:
        for name, low, width in LAYOUTS[(structure, build)]:
            if low <= bit < low + width:
                names.append(f"{name}[{bit - low}]")
                break
        else:
            names.append(f"check bit {bit}")
    return ", ".join(names)
