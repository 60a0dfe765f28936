"""Rows closed unused by a forced refresh on the small build, over the
refresh modes, debt limits and T_REFI settings."""

import cocotb

from mch_tb.phy_fields import SLOTS_PER_CYCLE
from test_timing_rules import forced_refresh_unused_rows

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
