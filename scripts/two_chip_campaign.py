#!/usr/bin/env python3
"""Two-chip detection rate of the chipkill code, measured on the code reference."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "dv" / "tb"))

from mch_tb import cases, rs  # noqa: E402

TARGET = 0.999


def corrupt(symbols, rng):
    """Two distinct chips per burst, each adding a random nonzero error to every codeword."""
    count = symbols.shape[0]
    chip_a = rng.integers(0, rs.NUM_CHIPS, count)
    chip_b = (chip_a + rng.integers(1, rs.NUM_CHIPS, count)) % rs.NUM_CHIPS
    bursts = np.arange(count)[:, None]
    codewords = np.arange(rs.CODEWORDS)[None, :]
    errors = rng.integers(1, 256, (2, count, rs.CODEWORDS), dtype=np.uint8)
    symbols = symbols.copy()
    symbols[bursts, codewords, chip_a[:, None]] ^= errors[0]
    symbols[bursts, codewords, chip_b[:, None]] ^= errors[1]
    return symbols


def main():
    campaign = cases.faults("two_chip_model")
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bursts", type=int, default=campaign["bursts"])
    parser.add_argument("--seed", type=int, default=campaign["seed"])
    parser.add_argument("--batch", type=int, default=campaign["batch"])
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    counts = dict.fromkeys(rs.LineStatus, 0)
    done = 0
    while done < args.bursts:
        size = min(args.batch, args.bursts - done)
        data = rng.integers(0, 256, (size, rs.CODEWORDS, rs.DATA_CHIPS), dtype=np.uint8)
        status, _, _ = rs.decode_symbols(corrupt(rs.encode_data(data), rng))
        for value in rs.LineStatus:
            counts[value] += int((status == value).sum())
        done += size

    rate = counts[rs.LineStatus.UNCORRECTABLE] / args.bursts
    print(f"{'status':<16}{'bursts':>10}")
    for value in rs.LineStatus:
        print(f"{value.name:<16}{counts[value]:>10}")
    print(f"reported uncorrectable: {100 * rate:.4f}% of {args.bursts} (target {100 * TARGET:.1f}%)")
    return 0 if rate >= TARGET else 1


if __name__ == "__main__":
    sys.exit(main())
