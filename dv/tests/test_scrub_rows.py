"""Patrol scrub walk after SCRUB_ROWS moves away from the row it is in."""
import cocotb
from mch_tb.errlog import BANK_GROUPS, BANKS, COLUMNS, REG_SCRUB_ROWS, scrub_rows_word, walk_position
from test_scrub_log import LATE_PERIOD, bring_up, figure

# Each case scrubs a whole row of every subchannel at the shortest period,
# about 111,000 cycles, so the cases run at the small build only.
ROW_LINES = COLUMNS * BANK_GROUPS * BANKS


async def wait_walk_reads(env, tap, mark, count):
    """Until every subchannel has placed count scrub RDs since mark. The tap is
    polled every 500 cycles because scanning its list each cycle is too slow."""
    start = env.cycle
    while True:
        seen = [len(tap.since(mark, sub, "RD")) for sub in range(env.num_subch)]
        if min(seen) >= count:
            return
        assert env.cycle - start < 200 * count, \
            f"scrub RDs per subchannel {seen} after {env.cycle - start} cycles, waiting for {count}"
        await env.wait_cycles(500)


def check_walk(env, tap, mark, rows):
    """The scrub RDs of every subchannel since mark lie in the given rows, one
    row after the other, each from column 0 of bank group 0, bank 0 in walk
    order."""
    for sub in range(env.num_subch):
        reads = tap.since(mark, sub, "RD")
        index = 0
        for row, count in rows:
            for offset in range(count):
                expected = walk_position(offset, row, row)
                got = reads[index].location
                assert got == expected, \
                    f"scrub RD {index} of subchannel {sub} at {got}, expected {expected} (row {row}, line {offset})"
                index += 1


async def check_rows_moved(env, tap, log, rows, moved):
    """Start the walk over rows, rewrite SCRUB_ROWS to moved while the walk is
    in the first row, and check that the walk finishes that row and goes on
    at the new FIRST."""
    mark = tap.mark()
    start = env.cycle
    await log.start_scrub(LATE_PERIOD, *rows)
    await wait_walk_reads(env, tap, mark, 16)
    await env.write(REG_SCRUB_ROWS, scrub_rows_word(*moved))
    await wait_walk_reads(env, tap, mark, ROW_LINES + 2)
    await log.stop_scrub()
    check_walk(env, tap, mark, [(rows[0], ROW_LINES), (moved[0], 2)])
    return env.cycle - start


@cocotb.test()
async def test_scrub_rows_raised_past_walk(dut):
    """Rows 2 to 3 become 5 to 6 while the walk is in row 2, which then lies
    below FIRST. After row 2 the walk must go on at row 5, not row 3. The
    subchannels are idle and the period is 1, so each scrub starts as soon as
    the one before it ends."""
    env, tap, log = await bring_up(dut, refresh=False)
    cycles = await check_rows_moved(env, tap, log, (2, 3), (5, 6))
    figure(dut, "scrub_rows_raised_past_walk", cycles=cycles)
    await env.wait_cycles(400)
    await env.finish()


@cocotb.test()
async def test_scrub_rows_lowered_past_walk(dut):
    """Rows 5 to 6 become 1 to 3 while the walk is in row 5, which then lies
    above LAST. After row 5 the walk must go on at row 1."""
    env, tap, log = await bring_up(dut, refresh=False)
    cycles = await check_rows_moved(env, tap, log, (5, 6), (1, 3))
    figure(dut, "scrub_rows_lowered_past_walk", cycles=cycles)
    await env.wait_cycles(400)
    await env.finish()
