"""Directed top-level cases for faults that the other cases let through."""
import cocotb
from mch_tb.errlog import BANK_GROUPS, BANKS, COLUMNS, walk_position
from test_scrub_log import bring_up, walk_row

ROW_LINES = COLUMNS * BANK_GROUPS * BANKS


@cocotb.test()
async def test_scrub_walk_wraps_to_first_row(dut):
    """With SCRUB_ROWS.FIRST equal to LAST the walk covers that one row and
    then starts it again at column 0, bank group 0, bank 0. We check that
    every scrub RD of one pass and the first two of the next follow the walk."""
    env, tap, log = await bring_up(dut, refresh=False)
    sub = 0
    row = walk_row(env)
    wanted = ROW_LINES + 2

    mark = tap.mark()
    await log.start_scrub(1, row, row)
    start = env.cycle
    # The tap is polled every 2000 cycles because scanning its list each cycle is too slow
    while len(tap.since(mark, sub, "RD")) < wanted:
        assert env.cycle - start < 200 * wanted, \
            f"{len(tap.since(mark, sub, 'RD'))} scrub RDs on subchannel {sub} " \
            f"after {env.cycle - start} cycles"
        await env.wait_cycles(2000)
    await log.stop_scrub()

    reads = tap.since(mark, sub, "RD")[:wanted]
    for index, access in enumerate(reads):
        expected = walk_position(index, row, row)
        assert access.location == expected, \
            f"scrub RD {index} of subchannel {sub} at {access.location}, expected {expected}"
    await env.wait_cycles(400)
    await env.finish()
