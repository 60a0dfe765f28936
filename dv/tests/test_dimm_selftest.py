"""Self-test of the code reference and the DIMM model, without a simulator."""

import random
import re
import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))

from mch_tb import cases, rs  # noqa: E402
from mch_tb.dimm import DEFAULT_TIMING, DimmCore  # noqa: E402
from mch_tb.phy_fields import (  # noqa: E402
    CMD_W,
    NOP,
    TWO_CLOCK_CMDS,
    Cmd,
    DfiCmd,
    pack_beats,
    pack_cmd,
    pack_slots,
    unpack_beats,
    unpack_cmd,
    unpack_slots,
)

LineStatus = rs.LineStatus


def act(bg, bank, row=0x12):
    return DfiCmd(Cmd.ACT, bg=bg, bank=bank, row=row)


def rd(bg, bank, col=3):
    return DfiCmd(Cmd.RD, bg=bg, bank=bank, col=col)


def wr(bg, bank, col=3):
    return DfiCmd(Cmd.WR, bg=bg, bank=bank, col=col)


def pre(bg, bank):
    return DfiCmd(Cmd.PRE, bg=bg, bank=bank)


def cmd(code, bank=0):
    return DfiCmd(code, bank=bank)


def random_line(rng):
    return bytes(rng.getrandbits(8) for _ in range(rs.LINE_BYTES))


# Command streams

class Stream:
    """Commands at DRAM clocks, run through a DimmCore cycle by cycle."""

    def __init__(self, timing=None, powered=True):
        self.core = DimmCore(timing)
        self.core.powered = powered
        self.commands = {}
        self.write_bursts = {}

    def add(self, clock, command, burst=None):
        self.commands[clock] = command
        if burst is not None:
            self.write_bursts[clock] = burst
        return self

    def slots_valid(self):
        busy = set()
        for clock, command in self.commands.items():
            span = {clock, clock + 1} if command.cmd in TWO_CLOCK_CMDS else {clock}
            if command.cmd in TWO_CLOCK_CMDS and clock % 4 == 3:
                return False
            if span & busy:
                return False
            busy |= span
        return True

    def write_beats(self, drop=(), extra=()):
        """Beats the controller drives for every WR, keyed by (cycle, beat)."""
        beats = {}
        cwl = self.core.timing["T_CWL"]
        for clock, command in self.commands.items():
            if command.cmd != Cmd.WR:
                continue
            burst = self.write_bursts.get(clock, [clock * 16 + n for n in range(16)])
            for n, value in enumerate(burst):
                at = clock + cwl + n // 2
                place = (at // 4, 2 * (at % 4) + n % 2)
                if (clock, n) not in drop:
                    beats[place] = value
        for place in extra:
            beats[place] = 0x5A5A5A5A5A
        return beats

    def run(self, drop=(), extra=(), tail=40, refresh_arm_clock=None, refresh_limit=None):
        beats = self.write_beats(drop, extra)
        last = max(list(self.commands) + [cycle * 4 for cycle, _ in beats] + [0])
        reads = {}
        if refresh_arm_clock is not None:
            self.core.arm_refresh_check(refresh_arm_clock, refresh_limit)
        for cycle in range(last // 4 + tail):
            read, valid = self.core.read_beats(cycle)
            if valid:
                reads[cycle] = (read, valid)
            slots = [self.commands.get(4 * cycle + slot, NOP) for slot in range(4)]
            data = [beats.get((cycle, beat), 0) for beat in range(8)]
            enables = sum(1 << beat for beat in range(8) if (cycle, beat) in beats)
            self.core.observe(cycle, slots, data, enables)
        return reads


def rules_broken(core):
    return {match.group(1) for error in core.errors if (match := re.search(r": (T_[A-Z_]+):", error.message))}


def messages(core):
    return "\n".join(str(error) for error in core.errors)


def read_bursts(reads):
    """Gather returned beats into bursts in arrival order."""
    beats = []
    for cycle in sorted(reads):
        read, valid = reads[cycle]
        beats += [read[beat] for beat in range(8) if (valid >> beat) & 1]
    assert len(beats) % 16 == 0
    return [beats[index : index + 16] for index in range(0, len(beats), 16)]


# PHY fields

def test_cmd_pack_order():
    command = DfiCmd(Cmd.WR, rank=0, bg=5, bank=2, row=0xBEEF, col=0x55, mr_addr=0x12, mr_op=0x34)
    value = pack_cmd(command)
    assert value >> (CMD_W - 4) == Cmd.WR
    assert value & 0xFF == 0x34
    assert (value >> 8) & 0xFF == 0x12
    assert (value >> 16) & 0x7F == 0x55
    assert (value >> 23) & 0xFFFF == 0xBEEF
    assert (value >> 39) & 0x3 == 2
    assert (value >> 41) & 0x7 == 5
    assert unpack_cmd(value) == command


def test_slot_and_beat_order():
    slots = [DfiCmd(Cmd.ACT, bg=1), NOP, DfiCmd(Cmd.PRE, bg=3), DfiCmd(Cmd.REFAB)]
    value = pack_slots(slots)
    assert value >> (3 * CMD_W) == pack_cmd(slots[3])
    assert value & ((1 << CMD_W) - 1) == pack_cmd(slots[0])
    assert unpack_slots(value) == slots
    beats = [(index + 1) * 0x0101010101 for index in range(8)]
    value = pack_beats(beats)
    assert value & ((1 << 40) - 1) == beats[0]
    assert value >> (7 * 40) == beats[7]
    assert unpack_beats(value) == beats


# Code reference

def test_code_matches_specification():
    assert rs.GF.irreducible_poly == rs.galois.Poly.Degrees([8, 4, 3, 2, 0])
    assert int(rs.ALPHA) == 2
    x = rs.galois.Poly([1, 0], field=rs.GF)
    generator = (x - rs.GF(2)) * (x - rs.GF(2) ** 2)
    assert rs.RS.generator_poly == generator

    rng = np.random.default_rng(1)
    data = rng.integers(0, 256, (50, 8), dtype=np.uint8)
    codewords = rs.encode_data(data)
    assert (codewords[:, :8] == data).all()
    assert not rs.syndromes(codewords).any()
    for word in codewords:
        polynomial = rs.galois.Poly(rs.GF(word), field=rs.GF)
        assert polynomial % generator == rs.galois.Poly([0], field=rs.GF)


def test_line_layout():
    line = bytearray(64)
    line[9] = 0xA5
    burst = rs.encode_line(bytes(line))
    codeword = rs.encode_data(np.array([[0, 0xA5, 0, 0, 0, 0, 0, 0]], dtype=np.uint8))[0]
    assert burst[2] & 0xF0 == 0x50
    assert burst[3] & 0xF0 == 0xA0
    for chip in (8, 9):
        assert (burst[2] >> (4 * chip)) & 0xF == codeword[chip] & 0xF
        assert (burst[3] >> (4 * chip)) & 0xF == codeword[chip] >> 4
    assert all(burst[beat] == 0 for beat in range(16) if beat not in (2, 3))
    assert rs.burst_to_symbols(burst)[1, 1] == 0xA5


def test_clean_lines():
    rng = random.Random(2)
    for _ in range(50):
        line = random_line(rng)
        result = rs.decode_burst(rs.encode_line(line))
        assert result == rs.Decoded(LineStatus.CLEAN, line, None)
    zero = rs.decode_burst([0] * 16)
    assert zero.status == LineStatus.CLEAN and zero.line == bytes(64)


def test_every_error_value_at_every_chip():
    rng = random.Random(3)
    lines = []
    received = []
    for chip in range(10):
        for first in range(1, 256, 8):
            errors = [(first + step - 1) % 255 + 1 for step in range(8)]
            line = random_line(rng)
            bad = rs.chip_error(rs.encode_line(line), chip, errors)
            assert rs.decode_burst(bad) == rs.Decoded(LineStatus.CORRECTED, line, chip), (chip, errors)
            lines.append(line)
            received.append(rs.burst_to_symbols(bad))

    # galois decodes a sample on its own, two bursts per chip because it is slow
    sample = range(0, len(lines), 16)
    messages, fixed = rs.RS.decode(rs.GF(np.concatenate([received[index] for index in sample])), errors=True)
    assert (np.asarray(fixed) == 1).all()
    assert np.asarray(messages, dtype=np.uint8).tobytes() == b"".join(lines[index] for index in sample)


def test_single_bits():
    rng = random.Random(4)
    line = random_line(rng)
    clean = rs.encode_line(line)
    for chip in range(10):
        for beat in range(16):
            for bit in range(4):
                result = rs.decode_burst(rs.flip_bit(clean, chip, beat, bit))
                assert result == rs.Decoded(LineStatus.CORRECTED, line, chip)


def test_errors_in_several_codewords_of_one_chip():
    rng = random.Random(5)
    line = random_line(rng)
    clean = rs.encode_line(line)
    errors = [0, 7, 0, 0, 0x80, 0, 0, 1]
    assert rs.decode_burst(rs.chip_error(clean, 6, errors)) == rs.Decoded(LineStatus.CORRECTED, line, 6)


def test_single_errors_in_different_chips_are_uncorrectable():
    rng = random.Random(6)
    clean = rs.encode_line(random_line(rng))
    burst = rs.chip_error(clean, 2, [9, 0, 0, 0, 0, 0, 0, 0])
    burst = rs.chip_error(burst, 5, [0, 0, 0, 3, 0, 0, 0, 0])
    assert rs.decode_burst(burst).status == LineStatus.UNCORRECTABLE


def test_two_chip_errors_are_uncorrectable():
    rng = random.Random(7)
    for _ in range(500):
        chip_a, chip_b = rng.sample(range(10), 2)
        burst = rs.two_chip_error(rs.encode_line(random_line(rng)), chip_a, chip_b, rng)
        assert rs.decode_burst(burst).status == LineStatus.UNCORRECTABLE


def test_failed_chip_as_erasure():
    rng = random.Random(8)
    for failed in range(10):
        line = random_line(rng)
        clean = rs.encode_line(line)
        assert rs.decode_burst(clean, failed) == rs.Decoded(LineStatus.CLEAN, line, None)
        for value in (0, 1):
            stuck = rs.stuck_chip(clean, failed, value)
            expected = LineStatus.CLEAN if stuck == clean else LineStatus.CORRECTED
            result = rs.decode_burst(stuck, failed)
            assert result.status == expected and result.line == line
        garbage = rs.random_chip(clean, failed, rng)
        assert rs.decode_burst(garbage, failed).line == line

        # any error in a second chip of a codeword is caught
        other = (failed + 1 + rng.randrange(9)) % 10
        for codeword in range(8):
            errors = [0] * 8
            errors[codeword] = rng.randrange(1, 256)
            burst = rs.chip_error(rs.stuck_chip(clean, failed, 1), other, errors)
            assert rs.decode_burst(burst, failed).status == LineStatus.UNCORRECTABLE


def test_poison_line():
    burst = rs.poison_burst()
    symbols = rs.burst_to_symbols(burst)
    assert not symbols[:, 1:8].any()
    rows = [tuple(int(value) for value in (row[0], row[8], row[9])) for row in symbols]
    assert rows == list(rs.POISON_SYMBOLS)
    assert rs.decode_burst(burst).status == LineStatus.POISON
    for failed in range(10):
        assert rs.decode_burst(burst, failed).status == LineStatus.POISON


@pytest.mark.parametrize("chip", range(10))
@pytest.mark.parametrize("value", (0, 1))
def test_poison_stays_uncorrectable_with_a_stuck_chip(chip, value):
    burst = rs.stuck_chip(rs.poison_burst(), chip, value)
    for failed in (None, chip):
        status = rs.decode_burst(burst, failed).status
        assert status in (LineStatus.UNCORRECTABLE, LineStatus.POISON), (chip, value, failed, status)


# Timing checker

def aligned(build, start=200):
    """Place a case so that its last command is legal at both distances t - 1 and t."""
    for base in range(start, start + 8):
        streams = [build(base, delta) for delta in (-1, 0)]
        if all(stream.slots_valid() for stream in streams):
            return streams
    raise AssertionError("no slot alignment")


def stream_of(timing, *commands):
    stream = Stream(timing)
    for clock, command in commands:
        stream.add(clock, command)
    return stream


T = DEFAULT_TIMING
WTR_S = T["T_CWL"] + 8 + T["T_WTR_S"]
WTR_L = T["T_CWL"] + 8 + T["T_WTR_L"]
WRITE_RECOVERY = T["T_CWL"] + 8 + T["T_WR"]

# Each case is legal at delta 0 and breaks exactly one rule at delta -1
BREACHES = [
    ("RCD", "T_RCD", {}, lambda b, d: [(b, act(0, 0)), (b + 26 + d, rd(0, 0))]),
    ("RAS", "T_RAS", {}, lambda b, d: [(b, act(0, 0)), (b + 52 + d, pre(0, 0))]),
    ("RAS_PREAB", "T_RAS", {}, lambda b, d: [(b, act(0, 0)), (b + 52 + d, cmd(Cmd.PREAB))]),
    ("RP", "T_RP", {"T_RC": 40}, lambda b, d: [(b, act(0, 0)), (b + 52, pre(0, 0)), (b + 78 + d, act(0, 0))]),
    ("RP_REFAB", "T_RP", {}, lambda b, d: [(0, act(0, 0)), (b, pre(0, 0)), (b + 26 + d, cmd(Cmd.REFAB))]),
    ("RP_REFSB", "T_RP", {},
     lambda b, d: [(0, act(2, 1)), (b, cmd(Cmd.PRESB, 1)), (b + 26 + d, cmd(Cmd.REFSB, 1))]),
    ("RC", "T_RC", {"T_RP": 10}, lambda b, d: [(b, act(0, 0)), (b + 52, pre(0, 0)), (b + 78 + d, act(0, 0))]),
    ("RRD_S", "T_RRD_S", {}, lambda b, d: [(b, act(0, 0)), (b + 8 + d, act(1, 0))]),
    ("RRD_L", "T_RRD_L", {"T_RRD_L": 12}, lambda b, d: [(b, act(0, 0)), (b + 12 + d, act(0, 1))]),
    ("FAW", "T_FAW", {"T_RRD_S": 4},
     lambda b, d: [(b + 8 * g, act(g, 0)) for g in range(4)] + [(b + 32 + d, act(4, 0))]),
    ("CCD_S_RD", "T_CCD_S", {}, lambda b, d: [(0, act(0, 0)), (8, act(1, 0)), (b, rd(0, 0)), (b + 8 + d, rd(1, 0))]),
    ("CCD_S_WR", "T_CCD_S", {}, lambda b, d: [(0, act(0, 0)), (8, act(1, 0)), (b, wr(0, 0)), (b + 8 + d, wr(1, 0))]),
    ("CCD_L", "T_CCD_L", {"T_CCD_L": 12},
     lambda b, d: [(0, act(0, 0)), (8, act(0, 1)), (b, rd(0, 0)), (b + 12 + d, rd(0, 1))]),
    ("CCD_L_WR", "T_CCD_L_WR", {},
     lambda b, d: [(0, act(0, 0)), (8, act(0, 1)), (b, wr(0, 0)), (b + 32 + d, wr(0, 1))]),
    ("WTR_S", "T_WTR_S", {},
     lambda b, d: [(0, act(0, 0)), (8, act(1, 0)), (b, wr(0, 0)), (b + WTR_S + d, rd(1, 0))]),
    ("WTR_L", "T_WTR_L", {},
     lambda b, d: [(0, act(0, 0)), (8, act(0, 1)), (b, wr(0, 0)), (b + WTR_L + d, rd(0, 1))]),
    ("RTW", "T_RTW", {}, lambda b, d: [(0, act(0, 0)), (b, rd(0, 0)), (b + 12 + d, wr(0, 0))]),
    ("RTP", "T_RTP", {}, lambda b, d: [(0, act(0, 0)), (b, rd(0, 0)), (b + 12 + d, pre(0, 0))]),
    ("RTP_PRESB", "T_RTP", {}, lambda b, d: [(0, act(0, 0)), (b, rd(0, 0)), (b + 12 + d, cmd(Cmd.PRESB, 0))]),
    ("WR", "T_WR", {}, lambda b, d: [(0, act(0, 0)), (b, wr(0, 0)), (b + WRITE_RECOVERY + d, pre(0, 0))]),
    ("MRD", "T_MRD", {}, lambda b, d: [(b, DfiCmd(Cmd.MRW, mr_addr=4)), (b + 23 + d, act(0, 0))]),
    ("MRW", "T_MRW", {},
     lambda b, d: [(b, DfiCmd(Cmd.MRW, mr_addr=4)), (b + 8 + d, DfiCmd(Cmd.MRW, mr_addr=5))]),
    ("RFC", "T_RFC", {}, lambda b, d: [(b, cmd(Cmd.REFAB)), (b + 472 + d, act(0, 0))]),
    ("RFC_RFMAB", "T_RFC", {}, lambda b, d: [(b, cmd(Cmd.RFMAB)), (b + 472 + d, cmd(Cmd.PREAB))]),
    ("RFCSB", "T_RFCSB", {}, lambda b, d: [(b, cmd(Cmd.REFSB, 0)), (b + 208 + d, act(3, 0))]),
    ("RFCSB_REFSB", "T_RFCSB", {}, lambda b, d: [(b, cmd(Cmd.REFSB, 2)), (b + 208 + d, cmd(Cmd.REFSB, 2))]),
    ("REFSBRD", "T_REFSBRD", {}, lambda b, d: [(b, cmd(Cmd.REFSB, 0)), (b + 48 + d, act(0, 1))]),
    ("REFSBRD_REFSB", "T_REFSBRD", {}, lambda b, d: [(b, cmd(Cmd.REFSB, 0)), (b + 48 + d, cmd(Cmd.REFSB, 1))]),
]


@pytest.mark.parametrize("rule, overrides, build", [case[1:] for case in BREACHES], ids=[case[0] for case in BREACHES])
def test_each_timing_breach_is_caught(rule, overrides, build):
    breach, legal = aligned(lambda base, delta: stream_of(overrides, *build(base, delta)))
    breach.run()
    legal.run()
    assert legal.core.errors == [], messages(legal.core)
    assert rules_broken(breach.core) == {rule}, messages(breach.core)


def test_legal_stream_passes():
    stream = Stream()
    stream.add(0, DfiCmd(Cmd.MRW, mr_addr=2, mr_op=0x10))
    origin = 24
    for bg in range(8):
        stream.add(origin + 8 * bg, act(bg, bg % 4, row=0x100 + bg))
    reads = origin + 88
    writes = reads + 7 * 8 + 12
    reads_again = writes + 7 * 8 + WTR_S
    for bg in range(8):
        stream.add(reads + 8 * bg, rd(bg, bg % 4, col=bg))
        stream.add(writes + 8 * bg, wr(bg, bg % 4, col=bg))
        stream.add(reads_again + 8 * bg, rd(bg, bg % 4, col=bg))
    close = reads_again + 7 * 8 + 12
    stream.add(close, cmd(Cmd.PREAB))
    stream.add(close + 26, cmd(Cmd.REFAB))
    stream.add(close + 26 + 472, act(0, 0))
    assert stream.slots_valid()

    bursts = read_bursts(stream.run())
    assert stream.core.errors == [], messages(stream.core)
    written = stream.write_beats()
    assert bursts[:8] == [[0] * 16] * 8
    for bg in range(8):
        clock = writes + 8 * bg
        assert bursts[8 + bg] == [clock * 16 + n for n in range(16)]
        assert stream.core.backdoor_read(bg, bg % 4, 0x100 + bg, bg) == bursts[8 + bg]
    assert len(written) == 8 * 16
    stats = stream.core.stats
    assert (stats["ACT"], stats["RD"], stats["WR"], stats["PRE"], stats["REF"], stats["MRW"]) == (9, 16, 8, 1, 1, 1)
    assert stats["busy_clocks"] == 8 * 24


# State rules

@pytest.mark.parametrize(
    "commands, expected",
    [
        ([(0, rd(0, 0))], "to a closed bank"),
        ([(0, wr(1, 2))], "to a closed bank"),
        ([(0, act(0, 0)), (100, act(0, 0, row=7))], "to an open bank"),
        ([(0, act(3, 1)), (200, cmd(Cmd.REFAB))], "bg3 bank1 open"),
        ([(0, act(5, 2)), (200, cmd(Cmd.REFSB, 2))], "bg5 bank2 open"),
        ([(0, act(0, 0)), (1, pre(1, 1))], "in the second clock of ACT"),
        ([(3, act(0, 0))], "starts in slot 3"),
        ([(0, DfiCmd(Cmd.ACT, rank=1))], "to rank 1"),
        ([(0, DfiCmd(12))], "unknown command code 12"),
        ([(0, cmd(Cmd.PRESB, 1)), (2, pre(4, 1))], "shares bg4 bank1"),
    ],
)
def test_each_state_breach_is_caught(commands, expected):
    stream = stream_of({}, *commands)
    stream.run()
    assert len(stream.core.errors) == 1, messages(stream.core)
    assert expected in stream.core.errors[0].message


def test_refsb_needs_only_its_index_closed():
    stream = stream_of({}, (0, act(5, 1)), (200, cmd(Cmd.REFSB, 2)))
    stream.run()
    assert stream.core.errors == [], messages(stream.core)


def test_commands_before_init_complete():
    stream = Stream(powered=False).add(0, cmd(Cmd.PREAB))
    stream.run()
    assert "before init complete" in messages(stream.core)


# Data

@pytest.mark.parametrize("slot", (0, 1, 2))
def test_write_then_read_at_exact_beats(slot):
    rng = random.Random(10 + slot)
    burst = [rng.getrandbits(40) for _ in range(16)]
    write = 40 + slot
    read = write + WTR_L
    stream = Stream().add(0, act(6, 3, row=0x77)).add(write, wr(6, 3, col=9), burst).add(read, rd(6, 3, col=9))
    assert stream.slots_valid()
    reads = stream.run()
    assert stream.core.errors == [], messages(stream.core)
    assert stream.core.backdoor_read(6, 3, 0x77, 9) == burst

    start = read + T["T_CL"]
    expected = {}
    for n in range(16):
        at = start + n // 2
        expected.setdefault(at // 4, {})[2 * (at % 4) + n % 2] = burst[n]
    got = {cycle: {beat: read_data[beat] for beat in range(8) if (valid >> beat) & 1}
           for cycle, (read_data, valid) in reads.items()}
    assert got == expected


def test_never_written_reads_zero():
    stream = Stream().add(0, act(1, 1)).add(26, rd(1, 1, col=100))
    bursts = read_bursts(stream.run())
    assert bursts == [[0] * 16]
    assert rs.decode_burst(bursts[0]) == rs.Decoded(LineStatus.CLEAN, bytes(64), None)


def test_backdoor_write_is_read():
    rng = random.Random(11)
    line = random_line(rng)
    stream = Stream().add(0, act(2, 0, row=5)).add(26, rd(2, 0, col=1))
    stream.core.backdoor_write(2, 0, 5, 1, rs.encode_line(line))
    bursts = read_bursts(stream.run())
    assert rs.decode_burst(bursts[0]).line == line


def test_missing_write_beat():
    stream = Stream().add(0, act(0, 0)).add(26, wr(0, 0))
    stream.run(drop={(26, 11)})
    assert len(stream.core.errors) == 1
    assert "write beat 11 of WR bg0 bank0 col 3 at DRAM clock 26 missing" in stream.core.errors[0].message


def test_extra_write_beat():
    stream = Stream().add(0, act(0, 0)).add(26, wr(0, 0))
    stream.run(extra={(((26 + 24) // 4) + 4, 1)})
    assert len(stream.core.errors) == 1
    assert "enabled without a WR" in stream.core.errors[0].message


def test_data_bus_conflict():
    stream = stream_of({"T_RTW": 1}, (0, act(0, 0)), (40, rd(0, 0)), (42, wr(0, 0)))
    stream.run()
    assert "data bus conflict" in messages(stream.core)


# Faults on read data

def faulty_reads(setup, count=3, line=None):
    line = line or random_line(random.Random(12))
    stream = Stream().add(0, act(0, 0, row=1))
    for index in range(count):
        stream.add(26 + 8 * index, rd(0, 0, col=4))
    stream.core.backdoor_write(0, 0, 1, 4, rs.encode_line(line))
    setup(stream.core)
    bursts = read_bursts(stream.run())
    assert stream.core.errors == [], messages(stream.core)
    return line, [rs.decode_burst(burst) for burst in bursts], stream.core


def test_stuck_chip_and_heal():
    line, results, core = faulty_reads(lambda core: core.inject_stuck_chip(4, 1))
    assert all(result == rs.Decoded(LineStatus.CORRECTED, line, 4) for result in results)
    assert rs.decode_burst(core.backdoor_read(0, 0, 1, 4)).status == LineStatus.CLEAN

    def heal(core):
        core.inject_stuck_chip(4, 1)
        core.clear_faults()

    line, results, _ = faulty_reads(heal)
    assert all(result.status == LineStatus.CLEAN for result in results)


def test_single_bit_next_read_or_every_read():
    line, results, _ = faulty_reads(lambda core: core.inject_single_bit(7, 13, 2))
    assert [result.status for result in results] == [LineStatus.CORRECTED, LineStatus.CLEAN, LineStatus.CLEAN]
    assert results[0].chip == 7
    line, results, _ = faulty_reads(lambda core: core.inject_single_bit(7, 13, 2, every_read=True))
    assert all(result == rs.Decoded(LineStatus.CORRECTED, line, 7) for result in results)


def test_random_chip():
    line, results, _ = faulty_reads(lambda core: core.inject_random_chip(2), count=6)
    assert all(result.line == line and result.chip in (None, 2) for result in results)
    assert any(result.status == LineStatus.CORRECTED for result in results)


def test_two_chips():
    _, results, _ = faulty_reads(lambda core: core.inject_two_chips(1, 8))
    assert all(result.status == LineStatus.UNCORRECTABLE for result in results)


# Refresh rule

REFRESH_TIMING = cases.timing("dimm_refresh_rule")


@pytest.mark.parametrize("late", (0, 1))
def test_refresh_gap(late):
    limit = 2
    window = (limit + 1) * 200
    stream = stream_of(REFRESH_TIMING, (100, cmd(Cmd.REFAB)), (100 + window + late, cmd(Cmd.REFAB)))
    stream.run(refresh_arm_clock=0, refresh_limit=limit)
    if late:
        assert len(stream.core.errors) == 4, messages(stream.core)
        assert all("not refreshed since DRAM clock 100" in error.message for error in stream.core.errors)
    else:
        assert stream.core.errors == [], messages(stream.core)


def test_refresh_gap_same_bank():
    limit = 1
    window = (limit + 1) * 200
    commands = []
    for round_start in (0, window - 40):
        for index in range(4):
            if round_start and index == 3:
                continue
            commands.append((round_start + 10 * index, cmd(Cmd.REFSB, index)))
    stream = stream_of(REFRESH_TIMING, *commands)
    stream.run(refresh_arm_clock=0, refresh_limit=limit, tail=60)
    assert len(stream.core.errors) == 1, messages(stream.core)
    assert "bank index 3 not refreshed since DRAM clock 30" in stream.core.errors[0].message


def test_refresh_check_off_until_armed():
    stream = stream_of(REFRESH_TIMING, (0, cmd(Cmd.REFAB)))
    stream.run(tail=1000)
    assert stream.core.errors == []


# Rows opened for nothing

UNUSED_ROW_CASES = [
    ("refab_after_act", [(0, act(3, 1)), (60, pre(3, 1)), (100, cmd(Cmd.REFAB))], True),
    ("refab_after_read", [(0, act(3, 1)), (30, rd(3, 1)), (60, pre(3, 1)), (100, cmd(Cmd.REFAB))], False),
    ("refab_after_write", [(0, act(3, 1)), (30, wr(3, 1)), (120, pre(3, 1)), (160, cmd(Cmd.REFAB))], False),
    ("refsb_of_the_index", [(0, act(6, 2)), (60, cmd(Cmd.PRESB, 2)), (100, cmd(Cmd.REFSB, 2))], True),
    ("refsb_of_another_index", [(0, act(6, 2)), (100, cmd(Cmd.REFSB, 1))], False),
    ("rfm_between", [(0, act(3, 1)), (60, pre(3, 1)), (100, cmd(Cmd.RFMAB)), (600, cmd(Cmd.REFAB))], False),
    ("second_act_unused", [(0, act(3, 1)), (30, rd(3, 1)), (60, pre(3, 1)), (100, act(3, 1, row=0x13)),
                           (160, pre(3, 1)), (200, cmd(Cmd.REFAB))], True),
]


@pytest.mark.parametrize("commands, flagged", [case[1:] for case in UNUSED_ROW_CASES],
                         ids=[case[0] for case in UNUSED_ROW_CASES])
def test_unused_row_closed_by_refresh(commands, flagged):
    stream = stream_of({}, *commands)
    stream.core.arm_unused_row_check()
    stream.run()
    unused = [error for error in stream.core.errors if "with no RD or WR" in error.message]
    assert len(unused) == len(stream.core.errors), messages(stream.core)
    assert len(unused) == int(flagged), messages(stream.core)


def test_unused_row_check_off_until_armed():
    stream = stream_of({}, (0, act(3, 1)), (60, pre(3, 1)), (100, cmd(Cmd.REFAB)))
    stream.run()
    assert stream.core.errors == [], messages(stream.core)


# Refresh management

# Each case is legal at delta 0 and breaks exactly one rule at delta -1
RFM_BREACHES = [
    ("RFC_RFMAB_ACT", "T_RFC", {}, lambda b, d: [(b, cmd(Cmd.RFMAB)), (b + 472 + d, act(0, 0))]),
    ("RFCSB_RFMSB", "T_RFCSB", {}, lambda b, d: [(b, cmd(Cmd.RFMSB, 1)), (b + 208 + d, act(6, 1))]),
    ("RFCSB_REFSB_RFMSB", "T_RFCSB", {},
     lambda b, d: [(b, cmd(Cmd.REFSB, 2)), (b + 208 + d, cmd(Cmd.RFMSB, 2))]),
    ("REFSBRD_RFMSB", "T_REFSBRD", {}, lambda b, d: [(b, cmd(Cmd.RFMSB, 3)), (b + 48 + d, act(2, 0))]),
    ("RFCSB_RFMSB_RFMSB", "T_RFCSB", {},
     lambda b, d: [(b, cmd(Cmd.RFMSB, 1)), (b + 208 + d, cmd(Cmd.RFMSB, 1))]),
    ("REFSBRD_RFMSB_RFMSB", "T_REFSBRD", {},
     lambda b, d: [(b, cmd(Cmd.RFMSB, 3)), (b + 48 + d, cmd(Cmd.RFMSB, 0))]),
    ("RP_RFMAB", "T_RP", {}, lambda b, d: [(0, act(4, 2)), (b, pre(4, 2)), (b + 26 + d, cmd(Cmd.RFMAB))]),
    ("RP_RFMSB", "T_RP", {},
     lambda b, d: [(0, act(4, 2)), (b, cmd(Cmd.PRESB, 2)), (b + 26 + d, cmd(Cmd.RFMSB, 2))]),
]


@pytest.mark.parametrize("rule, overrides, build", [case[1:] for case in RFM_BREACHES],
                         ids=[case[0] for case in RFM_BREACHES])
def test_each_rfm_timing_breach_is_caught(rule, overrides, build):
    breach, legal = aligned(lambda base, delta: stream_of(overrides, *build(base, delta)))
    breach.run()
    legal.run()
    assert legal.core.errors == [], messages(legal.core)
    assert rules_broken(breach.core) == {rule}, messages(breach.core)


@pytest.mark.parametrize(
    "commands, expected",
    [
        ([(0, act(3, 1)), (200, cmd(Cmd.RFMAB))], "bg3 bank1 open"),
        ([(0, act(5, 2)), (200, cmd(Cmd.RFMSB, 2))], "bg5 bank2 open"),
    ],
)
def test_rfm_needs_its_banks_closed(commands, expected):
    stream = stream_of({}, *commands)
    stream.run()
    assert len(stream.core.errors) == 1, messages(stream.core)
    assert expected in stream.core.errors[0].message


def test_rfm_is_not_a_refresh():
    stream = stream_of(REFRESH_TIMING, (0, cmd(Cmd.RFMAB)), (100, cmd(Cmd.RFMSB, 1)))
    stream.run(refresh_arm_clock=0, refresh_limit=1, tail=200)
    assert stream.core.stats["RFM"] == 2 and stream.core.stats["REF"] == 0
    assert stream.core.refreshes_done() == 0
    assert len(stream.core.errors) == 4, messages(stream.core)
    assert all("not refreshed" in error.message for error in stream.core.errors)


RAA_TIMING = cases.timing("dimm_activation_counts")


def hammer(stream, clock, bg, bank, rows, count):
    """count ACT and PRE pairs to one bank at T_RC, cycling through rows."""
    for index in range(count):
        stream.add(clock, act(bg, bank, row=rows[index % len(rows)]))
        stream.add(clock + 20, pre(bg, bank))
        clock += 40
    return clock


def raa_stream(*steps, initial=4, maximum=6, decrement=2):
    """Steps are ("act", bg, bank, count) or a refresh command. Returns the
    core after the run, armed from clock 0."""
    stream = Stream(RAA_TIMING)
    clock = 0
    for step in steps:
        if isinstance(step, tuple):
            clock = hammer(stream, clock, step[1], step[2], [0x40, 0x41], step[3])
        else:
            stream.add(clock, step)
            clock += 80
    stream.core.arm_raa_check(initial, maximum, decrement)
    stream.run()
    return stream.core


def test_raa_maximum():
    assert raa_stream(("act", 2, 1, 6)).errors == []
    core = raa_stream(("act", 2, 1, 7))
    assert len(core.errors) == 1, messages(core)
    assert "rolling activation count of bg2 bank1 at 6, maximum 6" in core.errors[0].message
    assert core.raa[(2, 1)] == 7 and core.raa_highest == 7


@pytest.mark.parametrize(
    "refresh, expected",
    [
        (cmd(Cmd.REFAB), {(2, 1): 10, (5, 1): 1, (0, 0): 0}),
        (cmd(Cmd.REFSB, 1), {(2, 1): 10, (5, 1): 1, (0, 0): 1}),
        (cmd(Cmd.REFSB, 3), {(2, 1): 12, (5, 1): 3, (0, 0): 1}),
        (cmd(Cmd.RFMAB), {(2, 1): 8, (5, 1): 0, (0, 0): 0}),
        (cmd(Cmd.RFMSB, 1), {(2, 1): 8, (5, 1): 0, (0, 0): 1}),
    ],
    ids=["REFab", "REFsb", "REFsb_other_index", "RFMab", "RFMsb"],
)
def test_raa_lowered_by_refresh_and_rfm(refresh, expected):
    """Counts 6, 3 and 1 before the command, then six more ACTs to bg2 bank1."""
    core = raa_stream(("act", 2, 1, 6), ("act", 5, 1, 3), ("act", 0, 0, 1), refresh, ("act", 2, 1, 6),
                      initial=4, maximum=20, decrement=2)
    assert core.errors == [], messages(core)
    assert {key: core.raa[key] for key in expected} == expected


def test_raa_floor_and_rearm():
    core = raa_stream(("act", 1, 3, 2), cmd(Cmd.RFMAB), ("act", 1, 3, 6), initial=4, maximum=6, decrement=2)
    assert core.errors == [] and core.raa[(1, 3)] == 6, messages(core)
    core.arm_raa_check(4, 6, 2)
    assert core.raa[(1, 3)] == 0


def test_raa_unarmed_flags_nothing():
    stream = Stream(RAA_TIMING)
    hammer(stream, 0, 2, 1, [0x40], 12)
    stream.run()
    assert stream.core.errors == [] and not stream.core.raa_armed


def test_row_activations_between_rfms():
    stream = Stream(RAA_TIMING)
    clock = hammer(stream, 0, 3, 2, [0x10, 0x11], 10)
    stream.add(clock, cmd(Cmd.RFMSB, 1))
    clock = hammer(stream, clock + 80, 3, 2, [0x10, 0x11], 4)
    stream.add(clock, cmd(Cmd.RFMSB, 2))
    hammer(stream, clock + 80, 3, 2, [0x10], 3)
    stream.run()
    core = stream.core
    assert core.errors == [], messages(core)
    assert core.row_activations[(3, 2, 0x10)] == 5 + 2 + 3
    assert core.row_activations_since_rfm[(3, 2, 0x10)] == 3
    assert core.row_activations_peak[(3, 2, 0x10)] == 7
    assert core.rows_past(6) == {(3, 2, 0x10): 7, (3, 2, 0x11): 7}
    assert [(command, bank) for _, command, bank in core.rfm_log] == [(Cmd.RFMSB, 1), (Cmd.RFMSB, 2)]
# Command parity alerts

def alert_cycles(core, last_cycle):
    return [cycle for cycle in range(last_cycle) if core.alert_low(cycle)]


def dropped_text(core):
    return [(record.clock, str(record.command), record.cause) for record in core.dropped()]


def test_parity_error_on_an_act():
    x_row, y_row = 0x40, 0x41
    line_x, line_y = random_line(random.Random(20)), random_line(random.Random(21))
    stream = Stream()
    stream.add(0, act(0, 0, row=x_row))
    stream.add(400, rd(0, 0, col=1))
    stream.add(404, act(1, 0, row=y_row))
    stream.add(432, rd(1, 0, col=2))
    stream.add(508, cmd(Cmd.PREAB))
    stream.add(536, act(1, 0, row=y_row))
    stream.add(562, rd(1, 0, col=2))
    stream.core.backdoor_write(0, 0, x_row, 1, rs.encode_line(line_x))
    stream.core.backdoor_write(1, 0, y_row, 2, rs.encode_line(line_y))
    stream.core.inject_parity_error(lambda command, cycle, slot: command.cmd == Cmd.ACT, skip=1)
    bursts = read_bursts(stream.run())

    assert stream.core.errors == [], messages(stream.core)
    assert alert_cycles(stream.core, 200) == list(range(111, 127))
    assert stream.core.alert_falls() == [111]
    assert dropped_text(stream.core) == [(404, str(act(1, 0, row=y_row)), "parity"),
                                         (432, str(rd(1, 0, col=2)), "alert")]
    assert [rs.decode_burst(burst).line for burst in bursts] == [line_x, line_y]
    assert len(stream.core.executed()) == 5


def test_latency_follows_the_first_clock():
    for slot in range(3):
        stream = Stream().add(0, act(0, 0)).add(40 + slot, rd(0, 0))
        stream.core.inject_parity_error(lambda command, cycle, slot: command.cmd == Cmd.RD)
        stream.run()
        assert alert_cycles(stream.core, 100) == list(range(20, 36)), slot


def test_dropped_write_and_read_change_nothing():
    stream = Stream().add(0, act(2, 1, row=9)).add(40, wr(2, 1, col=5)).add(48, rd(2, 1, col=5))
    stream.add(200, rd(2, 1, col=5))
    stream.core.inject_parity_error(lambda command, cycle, slot: command.cmd == Cmd.WR)
    bursts = read_bursts(stream.run())
    assert stream.core.errors == [], messages(stream.core)
    assert stream.core.backdoor_read(2, 1, 9, 5) is None
    assert bursts == [[0] * 16]
    assert [record.cause for record in stream.core.dropped()] == ["parity", "alert"]


def test_dropped_precharge_leaves_the_bank_open():
    stream = Stream().add(0, act(0, 0)).add(100, pre(0, 0)).add(220, rd(0, 0)).add(300, act(0, 0))
    stream.core.inject_parity_error(lambda command, cycle, slot: command.cmd == Cmd.PRE)
    stream.run()
    assert [record.cause for record in stream.core.dropped()] == ["parity"]
    assert len(stream.core.errors) == 1, messages(stream.core)
    assert "to an open bank" in stream.core.errors[0].message


def test_dropped_commands_are_not_timing_checked():
    stream = Stream().add(0, act(0, 0)).add(40, rd(0, 0)).add(44, act(0, 0)).add(48, wr(3, 3))
    stream.core.inject_parity_error(lambda command, cycle, slot: command.cmd == Cmd.RD)
    stream.run()
    assert stream.core.errors == [], messages(stream.core)
    assert len(stream.core.dropped()) == 3


def test_executed_commands_after_the_alert_are_checked():
    stream = Stream().add(0, act(0, 0)).add(40, rd(0, 0)).add(144, act(0, 0))
    stream.core.inject_parity_error(lambda command, cycle, slot: command.cmd == Cmd.RD)
    stream.run()
    assert "to an open bank" in messages(stream.core)
    assert [record.clock for record in stream.core.dropped()] == [40]


@pytest.mark.parametrize("width", (3, 16, 40))
def test_pulse_width(width):
    stream = Stream().add(0, act(0, 0)).add(40, rd(0, 0)).add(40 + 4 * (width + 9), rd(0, 0))
    stream.add(40 + 4 * (width + 10), rd(0, 0))
    stream.core.inject_parity_error(lambda command, cycle, slot: command.cmd == Cmd.RD, width=width)
    stream.run()
    assert alert_cycles(stream.core, 200) == list(range(20, 20 + width))
    assert [record.clock for record in stream.core.dropped()] == [40, 40 + 4 * (width + 9)]


def test_pulse_shorter_than_three_cycles_is_refused():
    core = DimmCore()
    with pytest.raises(ValueError):
        core.inject_parity_error(width=2)
    with pytest.raises(ValueError):
        core.set_parity_rate(0.1, width=1)


def test_parity_error_while_the_alert_is_low_has_no_effect():
    stream = Stream().add(0, act(0, 0)).add(40, rd(0, 0)).add(80, rd(0, 0)).add(200, rd(0, 0))
    stream.core.inject_parity_error(lambda command, cycle, slot: command.cmd == Cmd.RD, count=2)
    stream.run()
    assert stream.core.alert_falls() == [20, 60]
    assert [(record.clock, record.cause) for record in stream.core.dropped()] == \
        [(40, "parity"), (80, "alert"), (200, "parity")]


def test_every_command_of_a_kind_and_skip():
    stream = Stream().add(0, act(0, 0))
    for index in range(4):
        stream.add(40 + 120 * index, rd(0, 0, col=index))
    stream.core.inject_parity_error(lambda command, cycle, slot: command.cmd == Cmd.RD, skip=1, count=2)
    stream.run()
    assert [record.command.col for record in stream.core.dropped()] == [1, 2]
    assert stream.core.parity_faults == []


def test_random_rate_with_a_limit():
    stream = Stream().add(0, act(0, 0))
    for index in range(6):
        stream.add(40 + 100 * index, rd(0, 0))
    stream.core.set_parity_rate(1.0, width=3, limit=2)
    stream.run()
    assert [(record.clock, record.cause) for record in stream.core.dropped()] == \
        [(0, "parity"), (40, "alert"), (140, "parity")]
    assert stream.core.alert_falls() == [10, 45]
    assert "to a closed bank" in messages(stream.core)


def test_random_rate_is_roughly_kept():
    stream = Stream().add(0, act(0, 0))
    for index in range(400):
        stream.add(40 + 100 * index, rd(0, 0))
    stream.core.set_parity_rate(0.25)
    stream.run()
    faulty = sum(1 for record in stream.core.dropped() if record.cause == "parity")
    assert 60 < faulty < 140


def test_held_alert_drops_everything_until_released():
    core = DimmCore()
    core.powered = True
    core.hold_alert(30)
    slots = [act(0, 0), NOP, NOP, NOP]
    for cycle in range(200):
        core.observe(cycle, slots if cycle in (10, 100, 180) else [NOP] * 4)
        if cycle == 150:
            core.release_alert(170)
    assert alert_cycles(core, 300) == list(range(30, 170))
    assert [(record.cycle, record.cause) for record in core.dropped()] == [(100, "alert")]
    assert "to an open bank" in messages(core)
    assert core.alert_falls() == [30]


def test_alert_falls_merges_touching_pulses():
    core = DimmCore()
    core.hold_alert(10, 5)
    core.hold_alert(15, 5)
    core.hold_alert(30, 3)
    assert core.alert_falls() == [10, 30]
    assert core.alert_falls(up_to=29) == [10]


def test_reset_keeping_state():
    for keep, expected in ((True, 1), (False, 0)):
        core = DimmCore()
        core.powered = True
        core.observe(0, [act(0, 0), NOP, NOP, NOP])
        core.reset(keep_state=keep)
        core.observe(30, [act(0, 0), NOP, NOP, NOP])
        assert len(core.errors) == expected, messages(core)


# Recovery checker of the top-level alert tests, on a hand-written recovery

def example_recovery(replay_shift=0):
    """The specification's example: RD of X, ACT of Y with the parity error,
    RD of Y, then the recovery as the controller should drive it."""
    sys.path.insert(0, str(Path(__file__).resolve().parent))
    import test_alert

    plan = {
        (10, 0): act(0, 0, row=5),
        (100, 0): rd(0, 0, col=1),
        (101, 0): act(1, 0, row=7),
        (108, 2): rd(1, 0, col=2),
        (127, 0): cmd(Cmd.PREAB),
        (134, 0): act(0, 0, row=5),
        (141, 0): rd(0, 0, col=1),
        (142, 0): act(1, 0, row=7),
        (149 + replay_shift, 2): rd(1, 0, col=2),
        (165, 0): cmd(Cmd.PREAB),
    }
    core = DimmCore()
    core.powered = True
    core.inject_parity_error(lambda command, cycle, slot: command.cmd == Cmd.ACT and command.bg == 1)
    for cycle in range(200):
        core.read_beats(cycle)
        core.observe(cycle, [plan.get((cycle, slot), NOP) for slot in range(4)])
    env = SimpleNamespace(dimms={1: core}, window=16, timing=dict(DEFAULT_TIMING))
    unretired, opened = test_alert.unretired_at(env, 1, 111)
    return core, lambda: test_alert.check_recovery(env, 1, 111, unretired, opened)


def test_recovery_checker_accepts_the_example():
    core, check = example_recovery()
    assert core.errors == [], messages(core)
    replayed, closing = check()
    assert [record.cycle for record in replayed] == [141, 142, 149] and closing.cycle == 165


def test_recovery_checker_rejects_a_changed_spacing():
    _, check = example_recovery(replay_shift=1)
    with pytest.raises(AssertionError, match="replay spacing"):
        check()


# Lost and slipped read beats

# Read beats start on a cycle boundary, so each half of a burst fills one cycle
READ_AT = 38

def two_reads(setup):
    """Two back-to-back RDs of two lines, with the beats per cycle as returned."""
    lines = [random_line(random.Random(30 + n)) for n in range(2)]
    stream = Stream().add(0, act(0, 0, row=1)).add(8, act(1, 0, row=2))
    stream.add(READ_AT, rd(0, 0, col=4)).add(READ_AT + 8, rd(1, 0, col=5))
    stream.core.backdoor_write(0, 0, 1, 4, rs.encode_line(lines[0]))
    stream.core.backdoor_write(1, 0, 2, 5, rs.encode_line(lines[1]))
    setup(stream.core)
    reads = stream.run()
    beats = {cycle: [read[beat] if (valid >> beat) & 1 else None for beat in range(8)]
             for cycle, (read, valid) in reads.items()}
    return lines, beats, stream.core


def expected_beats(lines):
    bursts = [rs.encode_line(line) for line in lines]
    first = (READ_AT + T["T_CL"]) // 4
    return {first + 2 * n + half: list(bursts[n][8 * half:8 * half + 8]) for n in range(2) for half in range(2)}


def test_reads_unharmed_without_a_fault():
    lines, beats, core = two_reads(lambda core: None)
    assert core.errors == [], messages(core)
    assert beats == expected_beats(lines)
    assert core.read_losses == []


@pytest.mark.parametrize("kind, missing", [("first", [0]), ("second", [1]), ("all", [0, 1])])
def test_lost_half_of_the_chosen_read(kind, missing):
    lines, beats, core = two_reads(lambda core: core.lose_read_beats(kind, skip=1))
    assert core.errors == [], messages(core)
    expected = expected_beats(lines)
    first = (READ_AT + T["T_CL"]) // 4
    for half in missing:
        del expected[first + 2 + half]
    assert beats == expected
    assert core.pending_reads == {}
    assert [(loss.cycle, loss.slot, loss.location, loss.kind) for loss in core.read_losses] == \
        [((READ_AT + 8) // 4, (READ_AT + 8) % 4, (1, 0, 2, 5), kind)]
    assert core.alert_falls() == []


def test_lost_beats_with_a_match_and_every_read():
    def setup(core):
        core.lose_read_beats("all", match=lambda command, cycle, slot: command.bg == 0, count=None)
    lines, beats, core = two_reads(setup)
    expected = expected_beats(lines)
    first = (READ_AT + T["T_CL"]) // 4
    del expected[first], expected[first + 1]
    assert beats == expected
    assert [loss.command.bg for loss in core.read_losses] == [0]
    assert core.read_faults, "a fault on every matching RD stays armed"
    core.clear_read_faults()
    assert core.read_faults == []


def test_slip_of_one_read_displaces_the_next_first_half():
    lines, beats, core = two_reads(lambda core: core.slip_reads())
    assert core.errors == [], messages(core)
    bursts = [rs.encode_line(line) for line in lines]
    first = (READ_AT + T["T_CL"]) // 4
    assert sorted(beats) == [first + 1, first + 2, first + 3]
    assert beats[first + 1] == list(bursts[0][:8])
    assert beats[first + 2] == list(bursts[0][8:])
    assert beats[first + 3] == list(bursts[1][8:])
    assert core.pending_reads == {} and core.slipped_beats == set()


def test_slip_of_two_reads_hands_a_half_to_the_next():
    lines, beats, core = two_reads(lambda core: core.slip_reads(count=2))
    assert core.errors == [], messages(core)
    bursts = [rs.encode_line(line) for line in lines]
    first = (READ_AT + T["T_CL"]) // 4
    assert sorted(beats) == [first + n for n in range(1, 5)]
    # Taken by time, the second line would be the first one's second half
    # and its own first half, and each half holds whole codewords
    taken = beats[first + 2] + beats[first + 3]
    assert rs.decode_burst(taken).status == LineStatus.CLEAN
    assert [loss.kind for loss in core.read_losses] == ["slip", "slip"]


def test_read_fault_kind_checked():
    core = DimmCore()
    with pytest.raises(ValueError):
        core.lose_read_beats("middle")
    with pytest.raises(ValueError):
        core.lose_read_beats("first", count=0)
