"""Rows closed unused by a forced refresh on the small build, over the
refresh modes, debt limits and T_REFI settings."""

import cocotb

from mch_tb.env import GRANULE_LINES
from mch_tb.host_fields import LINE_BYTES, Op
from mch_tb.model import MAP_COL, MAP_ROW, REG_HOST_CAP
from mch_tb.phy_fields import SLOTS_PER_CYCLE
from test_alert import bring_up
from test_timing_rules import (
    fault_trace,
    forced_refresh_rows,
    forced_refresh_unused_rows,
    idle_unused_rows,
    row_text,
    verdict_counts,
)
from test_top import Feeder, figure

# The small build's usual 16 ticks would run past 12,000 cycles at 3,200
# nCK, so the streams are cut to this many cycles (9 ticks at 3,200 nCK)
STREAM_CYCLES = 7200
SMALL_TICKS = 16


async def unused_rows(dut, same_bank, debt_limit, refi):
    ticks = min(SMALL_TICKS, STREAM_CYCLES * SLOTS_PER_CYCLE // refi)
    await forced_refresh_unused_rows(dut, same_bank=same_bank, debt_limit=debt_limit, refi=refi, ticks=ticks)


# The case name sets the start state, so these names must not change.

@cocotb.test()
async def test_unused_rows_all_bank_limit_1_refi_1600_a(dut):
    """REFab at a debt limit of 1 with T_REFI at 1,600 nCK."""
    await unused_rows(dut, same_bank=False, debt_limit=1, refi=1600)


@cocotb.test()
async def test_unused_rows_all_bank_limit_1_refi_1600_b(dut):
    """As above, from another start state."""
    await unused_rows(dut, same_bank=False, debt_limit=1, refi=1600)


@cocotb.test()
async def test_unused_rows_all_bank_limit_1_refi_1600_c(dut):
    """As above, from another start state."""
    await unused_rows(dut, same_bank=False, debt_limit=1, refi=1600)


@cocotb.test()
async def test_unused_rows_all_bank_limit_1_refi_3200_a(dut):
    """REFab at a debt limit of 1 with T_REFI at 3,200 nCK."""
    await unused_rows(dut, same_bank=False, debt_limit=1, refi=3200)


@cocotb.test()
async def test_unused_rows_all_bank_limit_1_refi_3200_b(dut):
    """As above, from another start state."""
    await unused_rows(dut, same_bank=False, debt_limit=1, refi=3200)


@cocotb.test()
async def test_unused_rows_all_bank_limit_1_refi_3200_c(dut):
    """As above, from another start state."""
    await unused_rows(dut, same_bank=False, debt_limit=1, refi=3200)


@cocotb.test()
async def test_unused_rows_all_bank_limit_2_refi_1600_a(dut):
    """REFab at a debt limit of 2 with T_REFI at 1,600 nCK."""
    await unused_rows(dut, same_bank=False, debt_limit=2, refi=1600)


@cocotb.test()
async def test_unused_rows_all_bank_limit_2_refi_1600_b(dut):
    """As above, from another start state."""
    await unused_rows(dut, same_bank=False, debt_limit=2, refi=1600)


@cocotb.test()
async def test_unused_rows_all_bank_limit_2_refi_1600_c(dut):
    """As above, from another start state."""
    await unused_rows(dut, same_bank=False, debt_limit=2, refi=1600)


@cocotb.test()
async def test_unused_rows_all_bank_limit_2_refi_3200_a(dut):
    """REFab at a debt limit of 2 with T_REFI at 3,200 nCK."""
    await unused_rows(dut, same_bank=False, debt_limit=2, refi=3200)


@cocotb.test()
async def test_unused_rows_all_bank_limit_2_refi_3200_b(dut):
    """As above, from another start state."""
    await unused_rows(dut, same_bank=False, debt_limit=2, refi=3200)


@cocotb.test()
async def test_unused_rows_all_bank_limit_2_refi_3200_c(dut):
    """As above, from another start state."""
    await unused_rows(dut, same_bank=False, debt_limit=2, refi=3200)


@cocotb.test()
async def test_unused_rows_same_bank_limit_1_refi_1600_a(dut):
    """Rounds of REFsb at a debt limit of 1 with T_REFI at 1,600 nCK."""
    await unused_rows(dut, same_bank=True, debt_limit=1, refi=1600)


@cocotb.test()
async def test_unused_rows_same_bank_limit_1_refi_1600_b(dut):
    """As above, from another start state."""
    await unused_rows(dut, same_bank=True, debt_limit=1, refi=1600)


@cocotb.test()
async def test_unused_rows_same_bank_limit_1_refi_1600_c(dut):
    """As above, from another start state."""
    await unused_rows(dut, same_bank=True, debt_limit=1, refi=1600)


@cocotb.test()
async def test_unused_rows_same_bank_limit_1_refi_3200_a(dut):
    """Rounds of REFsb at a debt limit of 1 with T_REFI at 3,200 nCK."""
    await unused_rows(dut, same_bank=True, debt_limit=1, refi=3200)


@cocotb.test()
async def test_unused_rows_same_bank_limit_1_refi_3200_b(dut):
    """As above, from another start state."""
    await unused_rows(dut, same_bank=True, debt_limit=1, refi=3200)


@cocotb.test()
async def test_unused_rows_same_bank_limit_1_refi_3200_c(dut):
    """As above, from another start state."""
    await unused_rows(dut, same_bank=True, debt_limit=1, refi=3200)


@cocotb.test()
async def test_unused_rows_same_bank_limit_2_refi_1600_a(dut):
    """Rounds of REFsb at a debt limit of 2 with T_REFI at 1,600 nCK."""
    await unused_rows(dut, same_bank=True, debt_limit=2, refi=1600)


@cocotb.test()
async def test_unused_rows_same_bank_limit_2_refi_1600_b(dut):
    """As above, from another start state."""
    await unused_rows(dut, same_bank=True, debt_limit=2, refi=1600)


@cocotb.test()
async def test_unused_rows_same_bank_limit_2_refi_1600_c(dut):
    """As above, from another start state."""
    await unused_rows(dut, same_bank=True, debt_limit=2, refi=1600)


@cocotb.test()
async def test_unused_rows_same_bank_limit_2_refi_3200_a(dut):
    """Rounds of REFsb at a debt limit of 2 with T_REFI at 3,200 nCK."""
    await unused_rows(dut, same_bank=True, debt_limit=2, refi=3200)


@cocotb.test()
async def test_unused_rows_same_bank_limit_2_refi_3200_b(dut):
    """As above, from another start state."""
    await unused_rows(dut, same_bank=True, debt_limit=2, refi=3200)


@cocotb.test()
async def test_unused_rows_same_bank_limit_2_refi_3200_c(dut):
    """As above, from another start state."""
    await unused_rows(dut, same_bank=True, debt_limit=2, refi=3200)


# Settings between the two T_REFI values above, one start state each

@cocotb.test()
async def test_unused_rows_all_bank_limit_1_refi_2000(dut):
    """REFab at a debt limit of 1 with T_REFI at 2,000 nCK."""
    await unused_rows(dut, same_bank=False, debt_limit=1, refi=2000)


@cocotb.test()
async def test_unused_rows_all_bank_limit_2_refi_2000(dut):
    """REFab at a debt limit of 2 with T_REFI at 2,000 nCK."""
    await unused_rows(dut, same_bank=False, debt_limit=2, refi=2000)


@cocotb.test()
async def test_unused_rows_same_bank_limit_1_refi_2000(dut):
    """Rounds of REFsb at a debt limit of 1 with T_REFI at 2,000 nCK."""
    await unused_rows(dut, same_bank=True, debt_limit=1, refi=2000)


@cocotb.test()
async def test_unused_rows_same_bank_limit_2_refi_2000(dut):
    """Rounds of REFsb at a debt limit of 2 with T_REFI at 2,000 nCK."""
    await unused_rows(dut, same_bank=True, debt_limit=2, refi=2000)


@cocotb.test()
async def test_unused_rows_all_bank_limit_1_refi_2400(dut):
    """REFab at a debt limit of 1 with T_REFI at 2,400 nCK."""
    await unused_rows(dut, same_bank=False, debt_limit=1, refi=2400)


@cocotb.test()
async def test_unused_rows_all_bank_limit_2_refi_2400(dut):
    """REFab at a debt limit of 2 with T_REFI at 2,400 nCK."""
    await unused_rows(dut, same_bank=False, debt_limit=2, refi=2400)


@cocotb.test()
async def test_unused_rows_same_bank_limit_1_refi_2400(dut):
    """Rounds of REFsb at a debt limit of 1 with T_REFI at 2,400 nCK."""
    await unused_rows(dut, same_bank=True, debt_limit=1, refi=2400)


@cocotb.test()
async def test_unused_rows_same_bank_limit_2_refi_2400(dut):
    """Rounds of REFsb at a debt limit of 2 with T_REFI at 2,400 nCK."""
    await unused_rows(dut, same_bank=True, debt_limit=2, refi=2400)


@cocotb.test()
async def test_unused_rows_all_bank_limit_1_refi_2800(dut):
    """REFab at a debt limit of 1 with T_REFI at 2,800 nCK."""
    await unused_rows(dut, same_bank=False, debt_limit=1, refi=2800)


@cocotb.test()
async def test_unused_rows_all_bank_limit_2_refi_2800(dut):
    """REFab at a debt limit of 2 with T_REFI at 2,800 nCK."""
    await unused_rows(dut, same_bank=False, debt_limit=2, refi=2800)


@cocotb.test()
async def test_unused_rows_same_bank_limit_1_refi_2800(dut):
    """Rounds of REFsb at a debt limit of 1 with T_REFI at 2,800 nCK."""
    await unused_rows(dut, same_bank=True, debt_limit=1, refi=2800)


@cocotb.test()
async def test_unused_rows_same_bank_limit_2_refi_2800(dut):
    """Rounds of REFsb at a debt limit of 2 with T_REFI at 2,800 nCK."""
    await unused_rows(dut, same_bank=True, debt_limit=2, refi=2800)


# Rows opened for WRs as the mode turns to reads

WRITE_ROWS_REFI = 2737
WRITE_ROWS_TICKS = 8
HOST_CAP = 8
ROW_BANKS = 4
ROWS_PER_BANK = 4
LINES_PER_ROW = 4


def set_bits(addr, positions, value):
    for bit, position in enumerate(positions):
        addr = addr & ~(1 << position) | (value >> bit & 1) << position
    return addr


def few_row_lines(env, host):
    """Lines of the host's granule in a few rows of a few banks."""
    selects = env.model.map.selects
    width = GRANULE_LINES.bit_length() - 1
    col_bits = [s for s in selects[MAP_COL:MAP_COL + 7] if s < width]
    row_bits = [s for s in selects[MAP_ROW:MAP_ROW + 16] if s < width]
    lines = []
    for _ in range(ROW_BANKS):
        base = env.rng.randrange(GRANULE_LINES)
        for _ in range(ROWS_PER_BANK):
            row_base = set_bits(base, row_bits, env.rng.getrandbits(len(row_bits)))
            for col in env.rng.sample(range(1 << len(col_bits)), LINES_PER_ROW):
                lines.append(env.line_address(host, set_bits(row_base, col_bits, col)))
    return lines


async def write_rows_as_mode_turns(dut):
    env = await bring_up(dut, refresh=True, same_bank=False, debt_limit=1, timing={"T_REFI": WRITE_ROWS_REFI})
    host = 0
    await env.write(REG_HOST_CAP + 4 * host, HOST_CAP | HOST_CAP << 8)
    tick_cycles = WRITE_ROWS_REFI // SLOTS_PER_CYCLE
    await env.wait_for(lambda: all(d.refreshes_done() >= 2 for d in env.dimms), 3 * tick_cycles,
                       "the first two refreshes")
    since = [d.cycle * SLOTS_PER_CYCLE for d in env.dimms]

    # Reads, full and partial writes
    lines = few_row_lines(env, host)
    for addr in lines:
        env.preload(addr)

    def make(host):
        roll = env.rng.random()
        addr = env.rng.choice(lines)
        if roll < 0.5:
            return env.request(host, Op.READ, addr)
        if roll < 0.75:
            return env.request(host, Op.WRITE, addr)
        return env.request(host, Op.WRITE_PARTIAL, addr, byte_en=env.rng.getrandbits(LINE_BYTES))

    feeder = Feeder(env, [host], make)
    await env.wait_cycles(WRITE_ROWS_TICKS * tick_cycles)
    feeder.stop()
    until = [d.cycle * SLOTS_PER_CYCLE for d in env.dimms]
    await env.drain()

    rows, ticks = forced_refresh_rows(env, since, until, WRITE_ROWS_REFI)
    counts = verdict_counts(env, rows)
    figure(dut, "forced_refresh_write_rows", refi=WRITE_ROWS_REFI, ticks=WRITE_ROWS_TICKS,
           refreshes="/".join(str(d.refreshes_done()) for d in env.dimms),
           faults=counts["fault"], excused=counts["excused"], closed_early=counts["closed early"],
           unjudged=counts["unjudged"],
           idle_rows="/".join(str(len(idle_unused_rows(d, mark))) for d, mark in zip(env.dimms, since)))
    for row in rows:
        env.log.info(f"{row['verdict']}: {row_text(row)}")
        if row["verdict"] == "fault":
            fault_trace(env, row)

    conflicts = ticks.conflicts()
    assert not conflicts, "the column stops and the forced closes give no tick for: " + "; ".join(
        f"subchannel {sub}, close in {close}: tick at least {low}, at most {high}"
        for sub, close, low, high in conflicts)
    faults = [row_text(row) for row in rows if row["verdict"] == "fault"]
    assert not faults, \
        f"{len(faults)} rows opened and closed by a forced refresh with no RD or WR, though no other " \
        "RD or WR kept their column command back: " + "; ".join(faults[:4])
    await env.finish()



# Start states that found such rows. The case name sets the start state, so
# these names must not change.

@cocotb.test()
async def test_write_rows_all_bank_refi_2737_h(dut):
    """One host's reads, full and partial writes to a few rows of a few
    banks, HOST_CAP 8 and REFab forced at every tick with T_REFI at 2,737
    nCK. No row is closed unused by a forced refresh unless other RDs and
    WRs kept its column command back."""
    await write_rows_as_mode_turns(dut)


@cocotb.test()
async def test_write_rows_all_bank_refi_2737_t(dut):
    """As above, from another start state."""
    await write_rows_as_mode_turns(dut)
