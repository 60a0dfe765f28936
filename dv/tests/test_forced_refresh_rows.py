"""Rows closed unused by a forced refresh on the small build, over the
refresh modes, debt limits and T_REFI settings."""

import cocotb

from test_timing_rules import forced_refresh_unused_rows

# At 3,200 nCK the small build's usual 16 ticks would run past 12,000
# cycles, so those cases stream for 9 ticks.
LONG_REFI_TICKS = 9


async def unused_rows(dut, same_bank, debt_limit, refi):
    await forced_refresh_unused_rows(dut, same_bank=same_bank, debt_limit=debt_limit, refi=refi,
                                     ticks=LONG_REFI_TICKS if refi > 1600 else None)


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
