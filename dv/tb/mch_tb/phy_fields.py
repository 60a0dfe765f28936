"""Bit layout of the PHY interface structs of mch_pkg."""

from dataclasses import dataclass
from enum import IntEnum

SLOTS_PER_CYCLE = 4
BEATS_PER_CYCLE = 8
BEAT_W = 40
NUM_CHIPS = 10
NIBBLE_W = 4


class Cmd(IntEnum):
    NOP = 0
    ACT = 1
    RD = 2
    WR = 3
    PRE = 4
    PREAB = 5
    PRESB = 6
    REFAB = 7
    REFSB = 8
    RFMAB = 9
    RFMSB = 10
    MRW = 11


TWO_CLOCK_CMDS = frozenset({Cmd.ACT, Cmd.RD, Cmd.WR, Cmd.MRW})

# mch_dfi_cmd_t, first field most significant
CMD_FIELDS = (
    ("cmd", 4),
    ("rank", 1),
    ("bg", 3),
    ("bank", 2),
    ("row", 16),
    ("col", 7),
    ("mr_addr", 8),
    ("mr_op", 8),
)
CMD_W = sum(width for _, width in CMD_FIELDS)
SLOTS_W = SLOTS_PER_CYCLE * CMD_W
BEATS_W = BEATS_PER_CYCLE * BEAT_W


@dataclass(frozen=True)
class DfiCmd:
    cmd: int = Cmd.NOP
    rank: int = 0
    bg: int = 0
    bank: int = 0
    row: int = 0
    col: int = 0
    mr_addr: int = 0
    mr_op: int = 0

    @property
    def name(self):
        try:
            return Cmd(self.cmd).name
        except ValueError:
            return f"CMD{self.cmd}"

    def __str__(self):
        text = self.name
        if self.cmd in (Cmd.ACT, Cmd.RD, Cmd.WR, Cmd.PRE):
            text += f" bg{self.bg} bank{self.bank}"
        elif self.cmd in (Cmd.PRESB, Cmd.REFSB, Cmd.RFMSB):
            text += f" bank{self.bank}"
        if self.cmd == Cmd.ACT:
            text += f" row 0x{self.row:x}"
        elif self.cmd in (Cmd.RD, Cmd.WR):
            text += f" col {self.col}"
        elif self.cmd == Cmd.MRW:
            text += f" MR{self.mr_addr}=0x{self.mr_op:02x}"
        if self.rank:
            text += f" rank{self.rank}"
        return text


NOP = DfiCmd()


def pack_cmd(command):
    value = 0
    for name, width in CMD_FIELDS:
        field = int(getattr(command, name))
        if field >> width:
            raise ValueError(f"{name}={field} does not fit in {width} bits")
        value = (value << width) | field
    return value


def unpack_cmd(value):
    values = {}
    for name, width in reversed(CMD_FIELDS):
        values[name] = value & ((1 << width) - 1)
        value >>= width
    return DfiCmd(**values)


def pack_slots(commands):
    """Slot k of mch_dfi_slots_t sits in bits 49k+48:49k."""
    commands = list(commands) + [NOP] * (SLOTS_PER_CYCLE - len(commands))
    if len(commands) != SLOTS_PER_CYCLE:
        raise ValueError("a cycle has four slots")
    value = 0
    for slot, command in enumerate(commands):
        value |= pack_cmd(command) << (slot * CMD_W)
    return value


def unpack_slots(value):
    if not value:
        return [NOP] * SLOTS_PER_CYCLE
    mask = (1 << CMD_W) - 1
    return [unpack_cmd((value >> (slot * CMD_W)) & mask) for slot in range(SLOTS_PER_CYCLE)]


def pack_beats(beats):
    """Beat b of mch_dfi_beats_t sits in bits 40b+39:40b."""
    beats = list(beats)
    if len(beats) != BEATS_PER_CYCLE:
        raise ValueError("a cycle has eight beats")
    value = 0
    for index, beat in enumerate(beats):
        if beat >> BEAT_W:
            raise ValueError(f"beat {index} is wider than {BEAT_W} bits")
        value |= beat << (index * BEAT_W)
    return value


def unpack_beats(value):
    mask = (1 << BEAT_W) - 1
    return [(value >> (index * BEAT_W)) & mask for index in range(BEATS_PER_CYCLE)]


def get_element(vector, index, width):
    """Element index of a packed array whose element 0 is least significant."""
    return (vector >> (index * width)) & ((1 << width) - 1)


def set_element(vector, index, width, element):
    mask = ((1 << width) - 1) << (index * width)
    return (vector & ~mask) | ((element << (index * width)) & mask)

