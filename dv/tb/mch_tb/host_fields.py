"""Bit layout of the host request and response structs of mch_pkg."""

from dataclasses import dataclass
from enum import IntEnum

HOST_W = 4
TAG_W = 16
ADDR_W = 34
LINE_BYTES = 64
LINE_W = 8 * LINE_BYTES
MASK_W = LINE_BYTES
FULL_MASK = (1 << MASK_W) - 1
INGRESS_SLOTS = 32
GRANULE_SHIFT = 22


class Op(IntEnum):
    READ = 0
    WRITE = 1
    WRITE_PARTIAL = 2
    RESERVED = 3


class Status(IntEnum):
    OK = 0
    POISON = 1
    ERROR = 2


# mch_req_t and mch_rsp_t, first field most significant
REQ_FIELDS = (("host", HOST_W), ("tag", TAG_W), ("addr", ADDR_W), ("opcode", 2), ("poison", 1))
RSP_FIELDS = (("host", HOST_W), ("tag", TAG_W), ("status", 2))
REQ_W = sum(width for _, width in REQ_FIELDS)
RSP_W = sum(width for _, width in RSP_FIELDS)


@dataclass(frozen=True)
class RspFields:
    host: int
    tag: int
    status: int

    def __str__(self):
        try:
            status = Status(self.status).name
        except ValueError:
            status = f"status{self.status}"
        return f"host {self.host} tag 0x{self.tag:04x} {status}"


def _pack(fields, values):
    word = 0
    for name, width in fields:
        field = int(values[name])
        if field < 0 or field >> width:
            raise ValueError(f"{name}={field} does not fit in {width} bits")
        word = (word << width) | field
    return word


def _unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def pack_req(host, tag, addr, opcode, poison=0):
    return _pack(
        REQ_FIELDS,
        {"host": host, "tag": tag, "addr": addr, "opcode": opcode, "poison": poison},
    )


def unpack_req(word):
    return _unpack(REQ_FIELDS, word)


def pack_rsp(host, tag, status):
    return _pack(RSP_FIELDS, {"host": host, "tag": tag, "status": status})


def unpack_rsp(word):
    return RspFields(**_unpack(RSP_FIELDS, word))


# Packed port arrays put element 0 in the least significant bits

def get_element(vector, index, width):
    return (vector >> (index * width)) & ((1 << width) - 1)


def join_elements(elements, width):
    vector = 0
    mask = (1 << width) - 1
    for index, element in enumerate(elements):
        vector |= (element & mask) << (index * width)
    return vector


# Lines travel with byte b in bits 8b+7:8b

def line_to_int(line):
    return int.from_bytes(bytes(line), "little")


def int_to_line(value):
    return value.to_bytes(LINE_BYTES, "little")


def merge_line(old, new, byte_en):
    if byte_en == FULL_MASK:
        return bytes(new)
    return bytes(new[b] if byte_en >> b & 1 else old[b] for b in range(LINE_BYTES))


def granule(addr):
    return addr >> GRANULE_SHIFT
