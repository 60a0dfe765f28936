"""Reference model of the chipkill code, RS(10,8) over GF(2^8)."""

import os
import sys
from dataclasses import dataclass
from enum import IntEnum

import numpy as np

from .phy_fields import NIBBLE_W, NUM_CHIPS


def _import_galois():
    # Under cocotb every module imported after start-up gets its asserts
    # rewritten, and numba then fails to compile galois's kernels. We import
    # galois with the rewriting hook set aside.
    hooks = [finder for finder in sys.meta_path if type(finder).__name__ == "AssertionRewritingHook"]
    for hook in hooks:
        sys.meta_path.remove(hook)
    try:
        import galois
    finally:
        sys.meta_path[:0] = hooks
    return galois


galois = _import_galois()


def _build_code():
    # galois checks the field's polynomial over GF(2) with a JIT-compiled
    # evaluation, and builds the code's generator with the field's compiled
    # ufuncs, about 2 and 12 CPU seconds of compiling. We build both with its
    # plain Python arithmetic, which gives the same elements, and only then
    # set the mode asked for, so a compiled ufunc is built on its first use.
    galois.GF(2, compile="python-calculate")
    field = galois.GF(2**8, compile="python-calculate")
    code = galois.ReedSolomon(255, 253, field=field)
    field.compile(os.environ.get("MCH_GALOIS_COMPILE", "auto"))
    return field, code


# The top-level tests encode a few hundred lines, where galois's compile on
# first use costs more CPU time than its plain Python arithmetic, so their
# test entries set MCH_GALOIS_COMPILE to python-calculate.
GF, RS = _build_code()
ALPHA = GF.primitive_element

DATA_CHIPS = 8
CODEWORDS = 8
BEATS_PER_BURST = 16
LINE_BYTES = 64
NIBBLE_MASK = (1 << NIBBLE_W) - 1


class LineStatus(IntEnum):
    CLEAN = 0
    CORRECTED = 1
    UNCORRECTABLE = 2
    POISON = 3


# Poisoned line, codeword k: chip 0, chip 8 and chip 9 symbols, other chips zero
POISON_SYMBOLS = (
    (0x01, 0x01, 0x01),
    (0x02, 0x02, 0x11),
    (0x01, 0x01, 0x18),
    (0x02, 0x02, 0x23),
    (0x01, 0x01, 0x16),
    (0x02, 0x02, 0x3B),
    (0x01, 0x01, 0x08),
    (0x02, 0x02, 0x2C),
)

# Chip i carries the coefficient of x^(9-i)
CHIP_POSITION = NUM_CHIPS - 1 - np.arange(NUM_CHIPS)
PARITY_CHECK = GF([[ALPHA ** int(j * p) for j in (1, 2)] for p in CHIP_POSITION])


@dataclass(frozen=True)
class Decoded:
    status: LineStatus
    line: bytes | None
    chip: int | None


# Line, symbols and bursts

def line_to_data(line):
    line = bytes(line)
    if len(line) != LINE_BYTES:
        raise ValueError("a line is 64 bytes")
    return np.frombuffer(line, dtype=np.uint8).reshape(CODEWORDS, DATA_CHIPS).copy()


def data_to_line(data):
    return np.asarray(data, dtype=np.uint8).reshape(LINE_BYTES).tobytes()


def encode_data(data):
    """Data symbols (..., 8, 8) to codewords (..., 8, 10)."""
    data = np.asarray(data, dtype=np.uint8)
    codewords = RS.encode(GF(data.reshape(-1, DATA_CHIPS)))
    return np.asarray(codewords, dtype=np.uint8).reshape(data.shape[:-1] + (NUM_CHIPS,))


def symbols_to_burst(symbols):
    burst = []
    for codeword in np.asarray(symbols, dtype=np.uint8):
        low = 0
        high = 0
        for chip, symbol in enumerate(codeword):
            low |= (int(symbol) & NIBBLE_MASK) << (chip * NIBBLE_W)
            high |= (int(symbol) >> NIBBLE_W) << (chip * NIBBLE_W)
        burst += [low, high]
    return burst


def burst_to_symbols(burst):
    burst = list(burst)
    if len(burst) != BEATS_PER_BURST:
        raise ValueError("a burst is 16 beats")
    symbols = np.zeros((CODEWORDS, NUM_CHIPS), dtype=np.uint8)
    for codeword in range(CODEWORDS):
        low = burst[2 * codeword]
        high = burst[2 * codeword + 1]
        for chip in range(NUM_CHIPS):
            shift = chip * NIBBLE_W
            symbols[codeword, chip] = ((low >> shift) & NIBBLE_MASK) | (
                ((high >> shift) & NIBBLE_MASK) << NIBBLE_W
            )
    return symbols


def encode_line(line):
    return symbols_to_burst(encode_data(line_to_data(line)))


def poison_symbols(table=None):
    table = np.asarray(POISON_SYMBOLS if table is None else table, dtype=np.uint8)
    symbols = np.zeros((CODEWORDS, NUM_CHIPS), dtype=np.uint8)
    symbols[:, 0] = table[:, 0]
    symbols[:, DATA_CHIPS:] = table[:, 1:]
    return symbols


def poison_burst(table=None):
    return symbols_to_burst(poison_symbols(table))


# Decoding

def syndromes(symbols):
    """Syndromes (S1, S2) = (c(alpha), c(alpha^2)) of codewords (..., 10)."""
    return np.asarray(GF(np.asarray(symbols, dtype=np.uint8)) @ PARITY_CHECK, dtype=np.uint8)


def decode_codewords(syndrome, failed_chip=None):
    """Per codeword: (ok, chip, error value) from syndromes (..., 2).

    ok is set when the syndrome is zero or explains exactly one error, chip is
    the chip of that error (-1 for none) and error the value to add back.
    """
    syndrome = np.asarray(syndrome, dtype=np.uint8)
    s1 = GF(syndrome[..., 0])
    s2 = GF(syndrome[..., 1])
    zero = (s1 == 0) & (s2 == 0)
    error = GF.Zeros(s1.shape)
    position = np.full(s1.shape, -1)

    if failed_chip is None:
        # Single error at x^p: S1 = e alpha^p, S2 = e alpha^2p
        both = (s1 != 0) & (s2 != 0)
        exponent = np.full(s1.shape, NUM_CHIPS)
        exponent[both] = np.log(s2[both] / s1[both])
        located = both & (exponent < NUM_CHIPS)
        position[located] = exponent[located]
        error[located] = s1[located] ** 2 / s2[located]
    else:
        # Erasure solved from S1, checked against S2
        failed_position = int(CHIP_POSITION[failed_chip])
        scale = ALPHA**failed_position
        located = (s1 != 0) & (s2 == s1 * scale)
        position[located] = failed_position
        error[located] = s1[located] / scale

    ok = zero | located
    chip = np.where(position >= 0, NUM_CHIPS - 1 - position, -1)
    return ok, chip, np.asarray(error, dtype=np.uint8)


def poison_syndromes(table=None):
    return syndromes(poison_symbols(table))


def decode_symbols(symbols, failed_chip=None, table=None):
    """Decode bursts given as symbols (N, 8, 10).

    Returns status (N,), data (N, 8, 8) and chip (N,). The data is corrected
    for CLEAN and CORRECTED lines and raw otherwise, and chip is -1 unless the
    line was corrected.
    """
    symbols = np.asarray(symbols, dtype=np.uint8)
    syndrome = syndromes(symbols)
    ok, chip, error = decode_codewords(syndrome, failed_chip)
    nonzero = syndrome.any(axis=-1)

    line_chip = chip.max(axis=-1)
    same_chip = ((chip == line_chip[:, None]) | ~nonzero).all(axis=-1)
    any_error = nonzero.any(axis=-1)
    corrected = any_error & ok.all(axis=-1) & same_chip

    status = np.full(symbols.shape[0], int(LineStatus.UNCORRECTABLE))
    status[~any_error] = LineStatus.CLEAN
    status[corrected] = LineStatus.CORRECTED
    poison = (syndrome == poison_syndromes(table)).all(axis=(-2, -1))
    status[poison] = LineStatus.POISON

    data = symbols[..., :DATA_CHIPS].copy()
    fix = corrected[:, None] & (chip >= 0) & (chip < DATA_CHIPS)
    line_index, codeword = np.nonzero(fix)
    data[line_index, codeword, chip[fix]] ^= error[fix]

    return status, data, np.where(corrected, line_chip, -1)


def decode_burst(burst, failed_chip=None, table=None):
    status, data, chip = decode_symbols(burst_to_symbols(burst)[None], failed_chip, table)
    status = LineStatus(int(status[0]))
    if status in (LineStatus.CLEAN, LineStatus.CORRECTED):
        line = data_to_line(data[0])
    else:
        line = None
    return Decoded(status, line, int(chip[0]) if chip[0] >= 0 else None)


# Fault injection on bursts

def _set_nibble(beat, chip, value):
    shift = chip * NIBBLE_W
    return (beat & ~(NIBBLE_MASK << shift)) | ((value & NIBBLE_MASK) << shift)


def check_chip(chip):
    if not 0 <= chip < NUM_CHIPS:
        raise ValueError(f"chip {chip} out of range")


def stuck_chip(burst, chip, value):
    check_chip(chip)
    if value not in (0, 1):
        raise ValueError("a chip sticks at 0 or 1")
    nibble = NIBBLE_MASK if value else 0
    return [_set_nibble(beat, chip, nibble) for beat in burst]


def random_chip(burst, chip, rng):
    check_chip(chip)
    return [_set_nibble(beat, chip, rng.getrandbits(NIBBLE_W)) for beat in burst]


def flip_bit(burst, chip, beat, bit):
    check_chip(chip)
    if not 0 <= bit < NIBBLE_W or not 0 <= beat < BEATS_PER_BURST:
        raise ValueError("bit 0 to 3 of beat 0 to 15")
    burst = list(burst)
    burst[beat] ^= 1 << (chip * NIBBLE_W + bit)
    return burst


def chip_error(burst, chip, errors):
    """Add error symbol errors[k] to the symbol of chip in codeword k."""
    check_chip(chip)
    burst = list(burst)
    shift = chip * NIBBLE_W
    for codeword, error in enumerate(errors):
        burst[2 * codeword] ^= (error & NIBBLE_MASK) << shift
        burst[2 * codeword + 1] ^= (error >> NIBBLE_W) << shift
    return burst


def random_errors(rng):
    return [rng.randrange(1, 256) for _ in range(CODEWORDS)]


def two_chip_error(burst, chip_a, chip_b, rng):
    """Both chips corrupt every codeword with random nonzero error values."""
    if chip_a == chip_b:
        raise ValueError("two distinct chips")
    burst = chip_error(burst, chip_a, random_errors(rng))
    return chip_error(burst, chip_b, random_errors(rng))
