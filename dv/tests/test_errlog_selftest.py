"""Self-test of the scrub and error log model."""

import asyncio
import random

import pytest

from mch_tb import cases, rs
from mch_tb.dimm import DimmCore
from mch_tb.errlog import (
    KIND_CORRECTED,
    KIND_UNCORRECTABLE,
    REG_RECORD_ADDR,
    REG_RECORD_INFO,
    REG_RECORD_LINE_HI,
    REG_RECORD_LINE_LO,
    SOURCE_HOST,
    SOURCE_SCRUB,
    DramAccess,
    DramTap,
    LogReader,
    Record,
    classify,
    dram_to_line,
    granule_row,
    match_records,
    record_line,
    record_matches,
    selected_bits,
    unpack_record,
    walk_position,
)
from mch_tb.model import MAP_BANK, MAP_COL, MAP_RESET, MAP_RESET_ONE_CHANNEL, MAP_ROW, AddressMap
from mch_tb.phy_fields import Cmd, DfiCmd

SINGLE_CHANNEL_MAP = cases.address_map("one_channel_select_34")
STREAMING_MAP = cases.address_map("streaming_two_channels")
STREAMING_MAP_ONE_CHANNEL = cases.address_map("streaming_one_channel")


def random_line(rng):
    return bytes(rng.getrandbits(8) for _ in range(64))


def test_walk_order():
    assert walk_position(0, 7, 9) == (0, 0, 7, 0)
    assert walk_position(127, 7, 9) == (0, 0, 7, 127)
    assert walk_position(128, 7, 9) == (1, 0, 7, 0)
    assert walk_position(1024, 7, 9) == (0, 1, 7, 0)
    assert walk_position(4095, 7, 9) == (7, 3, 7, 127)
    assert walk_position(4096, 7, 9) == (0, 0, 8, 0)
    assert walk_position(3 * 4096 + 5, 7, 9) == (0, 0, 7, 5)


@pytest.mark.parametrize("channels,selects", [(2, MAP_RESET), (1, SINGLE_CHANNEL_MAP)])
def test_map_inverse(channels, selects):
    rng = random.Random(3)
    amap = AddressMap(channels, selects)
    for _ in range(500):
        sub = rng.randrange(2 * channels)
        granule = rng.randrange(17)
        row = granule_row(selects, granule, rng.randrange(256))
        bg, bank, col = rng.randrange(8), rng.randrange(4), rng.randrange(128)
        addr = dram_to_line(selects, channels, sub, bg, bank, row, col)
        where = amap.decode(addr)
        assert (where.sub, where.bg, where.bank, where.row, where.col) == (sub, bg, bank, row, col)
        assert addr >> 22 == granule


@pytest.mark.parametrize("channels,selects", [
    (2, MAP_RESET), (1, MAP_RESET_ONE_CHANNEL), (2, STREAMING_MAP), (1, STREAMING_MAP_ONE_CHANNEL)])
def test_record_line_one_to_one(channels, selects):
    """On a one-to-one map the record's line is the line that was read."""
    rng = random.Random(17)
    amap = AddressMap(channels, selects)
    mask = selected_bits(selects, channels)
    assert mask == (1 << (30 if channels > 1 else 29)) - 1
    for _ in range(500):
        addr = rng.getrandbits(34) & mask
        where = amap.decode(addr)
        assert record_line(selects, channels, where.sub, where.bg, where.bank, where.row, where.col) == addr


def test_record_line_lowest_field():
    """Row bit 0 shares the line bit of column bit 0, so a location where the
    two differ takes the row bit. Row bit 15 reads as zero, and line bits 14
    and 29 are selected by nothing and read 0."""
    selects = list(MAP_RESET)
    selects[MAP_ROW] = 5
    selects[MAP_ROW + 15] = 63
    assert record_line(selects, 2, 0, 0, 0, 0, 0) == 0
    assert record_line(selects, 2, 0, 0, 0, 1, 0) == 1 << 5
    assert record_line(selects, 2, 0, 0, 0, 0, 1) == 0
    assert record_line(selects, 2, 3, 7, 3, 0xFFFF, 0x7F) == 0x1FFFFFFF & ~(1 << 14)

    # Bank bit 0 shares the line bit of row bit 0, and its field is the lower
    shared = list(MAP_RESET)
    shared[MAP_BANK] = 14
    assert record_line(shared, 2, 0, 0, 1, 0, 0) == 1 << 14
    assert record_line(shared, 2, 0, 0, 0, 1, 0) == 0
    assert record_line(shared, 2, 0, 0, 1, 1, 0) == 1 << 14

    # The channel and subchannel bits come from the subchannel number
    assert record_line(MAP_RESET, 2, 2, 0, 0, 0, 0) == 1
    assert record_line(MAP_RESET, 2, 1, 0, 0, 0, 0) == 2


def test_record_line_one_channel_ignores_channel_field():
    selects = list(MAP_RESET_ONE_CHANNEL)
    selects[0] = selects[MAP_COL]
    assert record_line(selects, 1, 1, 0, 0, 0, 1) == 1 | 1 << selects[MAP_COL]
    assert record_line(selects, 1, 1, 0, 0, 0, 0) == 1
    assert selected_bits(selects, 1) == selected_bits(MAP_RESET_ONE_CHANNEL, 1)


def test_classify():
    rng = random.Random(5)
    line = random_line(rng)
    clean = rs.encode_line(line)
    assert classify(clean) is None
    assert classify(rs.poison_burst()) is None

    burst = rs.flip_bit(clean, 6, 5, 2)
    finding = classify(burst)
    assert (finding.kind, finding.chip, finding.codeword) == (KIND_CORRECTED, 6, 2)
    syndrome = rs.syndromes(rs.burst_to_symbols(burst))
    assert (finding.s0, finding.s1) == tuple(int(v) for v in syndrome[2])

    # An error confined to the failed chip is no event, one elsewhere is uncorrectable
    assert classify(burst, failed_chip=6) is None
    finding = classify(burst, failed_chip=3)
    assert (finding.kind, finding.chip) == (KIND_UNCORRECTABLE, 0)

    finding = classify(rs.two_chip_error(clean, 1, 4, rng))
    assert (finding.kind, finding.chip, finding.codeword) == (KIND_UNCORRECTABLE, 0, 0)


def test_record_fields():
    info = 1 << 31 | 1 | 2 << 4 | 3 << 8 | 9 << 12 | 14 << 16 | 5 << 24
    addr = 0x45 | 0xBEEF << 7 | 2 << 23 | 6 << 25
    record = unpack_record(info, addr, 0xA55A)
    assert (record.kind, record.source, record.sub, record.chip, record.host, record.codeword) == \
        (1, 2, 3, 9, 14, 5)
    assert record.location == (6, 2, 0xBEEF, 0x45)
    assert (record.s0, record.s1) == (0x5A, 0xA5)
    assert record.line == 0
    assert unpack_record(info, addr, 0, 0x89ABCDEF, 0xFFFFFFFE).line == 0x289ABCDEF
    assert unpack_record(0, addr, 0) is None


def test_record_match_needs_every_field():
    rng = random.Random(9)
    burst = rs.flip_bit(rs.encode_line(random_line(rng)), 2, 0, 0)
    finding = classify(burst)
    info = 1 << 31 | finding.kind | finding.chip << 12 | finding.codeword << 24
    good = unpack_record(info, 0, finding.s0 | finding.s1 << 8)
    assert record_matches(good, finding)
    assert not record_matches(unpack_record(info, 0, finding.s0 ^ 1 | finding.s1 << 8), finding)
    assert not record_matches(unpack_record(info ^ 1 << 12, 0, finding.s0 | finding.s1 << 8), finding)


class _Env:
    cycle = 0


def test_tap_sees_reads_and_writes():
    dimm = DimmCore()
    dimm.index = 1
    dimm.powered = True
    env = _Env()
    env.dimms = [dimm]
    tap = DramTap(env)
    rng = random.Random(11)
    line = random_line(rng)
    dimm.backdoor_write(2, 1, 0x33, 9, rs.encode_line(line))
    dimm.inject_stuck_chip(4, 1)

    def slots(*commands):
        filled = list(commands) + [DfiCmd()] * (4 - len(commands))
        return filled

    dimm.observe(0, slots(DfiCmd(cmd=Cmd.ACT, bg=2, bank=1, row=0x33)))
    for cycle in range(1, 10):
        dimm.observe(cycle, slots())
    dimm.observe(10, slots(DfiCmd(cmd=Cmd.RD, bg=2, bank=1, col=9)))
    reads = tap.since(0, sub=1, command="RD")
    assert len(reads) == 1 and reads[0].location == (2, 1, 0x33, 9)
    assert rs.decode_burst(reads[0].burst).chip == 4
    assert [f.chip for _, f in tap.events(0, 1)] == [4]
    assert not dimm.errors


def _event(rng, sub, col, chip):
    burst = rs.flip_bit(rs.encode_line(random_line(rng)), chip, rng.randrange(16), rng.randrange(4))
    access = DramAccess(sub, "RD", 0, 0, (0, 0, 5, col), tuple(burst))
    return access, classify(burst)


def _record(access, finding, source=SOURCE_HOST, host=3):
    bg, bank, row, col = access.location
    return Record(finding.kind, source, access.sub, finding.chip, host, finding.codeword,
                  bg, bank, row, col, finding.s0, finding.s1)


def test_match_records_order_and_skips():
    rng = random.Random(13)
    events = [_event(rng, sub, col, col % 10) for col in range(6) for sub in (0, 1)]
    sure = [(a, {f}, {SOURCE_HOST}, {3}) for a, f in events]
    records = [_record(a, f) for a, f in events]

    # Subchannels interleave freely, each keeps its order, the tail may be lost
    mixed = [r for r in records if r.sub == 1] + [r for r in records if r.sub == 0][:4]
    assert match_records(mixed, sure) == []

    # A definite event cannot be skipped, one that may not be an event can
    missing = [r for r in records if r.sub == 0]
    del missing[2]
    assert match_records(missing, sure)
    maybe = [(a, {f, None}, {SOURCE_HOST}, {3}) for a, f in events]
    assert match_records(missing, maybe) == []

    # Wrong host, wrong syndrome, scrub with a host, unexpected subchannel
    access, finding = events[0]
    assert match_records([_record(access, finding, host=4)], sure)
    assert match_records([_record(access, finding, source=SOURCE_SCRUB, host=0)], sure)
    scrubbed = [(access, {finding}, {SOURCE_SCRUB}, set())]
    assert match_records([_record(access, finding, source=SOURCE_SCRUB, host=0)], scrubbed) == []
    assert match_records([_record(access, finding, source=SOURCE_SCRUB, host=2)], scrubbed)
    bad = _record(access, finding)
    bad = Record(**{**bad.__dict__, "s1": bad.s1 ^ 0x10})
    assert match_records([bad], sure)
    assert match_records([_record(access, finding)], sure, sub_filter={1})


class _Access:
    def __init__(self, rdata, slverr=False):
        self.rdata = rdata
        self.slverr = slverr


class _LogRegisters:
    """APB side of a log that holds at most one record."""

    def __init__(self, words, unmapped):
        self.words = words
        self.unmapped = set(unmapped)

    async def read(self, offset):
        if offset in self.unmapped:
            return _Access(0, True)
        return _Access(self.words.get(offset, 0))


class _LogEnv:
    num_channels = 2

    def __init__(self, words, unmapped=()):
        self.apb = _LogRegisters(words, unmapped)
        self.model = type("Model", (), {"map": AddressMap(2)})()

    async def read(self, offset):
        return (await self.apb.read(offset)).rdata


def _reader(words, unmapped=(), problems=None):
    return LogReader(_LogEnv(words, unmapped), problems)


def test_reader_checks_line_address():
    addr = 0x45 | 0x1234 << 7 | 2 << 23 | 6 << 25
    info = 1 << 31 | 3 << 8
    line = record_line(MAP_RESET, 2, 3, 6, 2, 0x1234, 0x45)
    words = {REG_RECORD_INFO: info, REG_RECORD_ADDR: addr, REG_RECORD_LINE_LO: line & 0xFFFFFFFF,
             REG_RECORD_LINE_HI: line >> 32}
    _, record = asyncio.run(_reader(words).head())
    assert record.line == line

    for wrong in ({REG_RECORD_LINE_LO: line ^ 1 << 7}, {REG_RECORD_LINE_HI: 4}):
        problems = []
        asyncio.run(_reader({**words, **wrong}, problems=problems).head())
        assert problems, f"no problem with {wrong}"
    with pytest.raises(AssertionError):
        asyncio.run(_reader(words, unmapped={REG_RECORD_LINE_LO}).head())

    # Another map in force at entry gives another line
    other = list(MAP_RESET)
    other[MAP_ROW], other[MAP_COL] = other[MAP_COL], other[MAP_ROW]
    with pytest.raises(AssertionError):
        asyncio.run(_reader(words).head(selects=other))

    # Empty queue
    problems = []
    asyncio.run(_reader({REG_RECORD_LINE_LO: 5}, problems=problems).head())
    assert problems
    problems = []
    assert asyncio.run(_reader({}, problems=problems).head())[1] is None and not problems
