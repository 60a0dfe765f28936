"""Top-level tests of STATUS.SCRUB_BUSY."""

import cocotb

from mch_tb import rs
from mch_tb.env import SHARED_GRANULE
from mch_tb.errlog import REG_SCRUB_CTRL, REG_SCRUB_PERIOD
from mch_tb.host_fields import Op
from mch_tb.model import REG_REPLAY_RETRY_LIMIT, REG_REPLAY_WINDOW, REG_STATUS, subch_failed
from mch_tb.phy_fields import Cmd
from test_scrub_log import (
    bring_up,
    dram_location,
    figure,
    hosts_of,
    other_lines,
    preload_corrupt,
    single_bit,
    stored,
    walk_line,
    walk_row,
)

STATUS_SCRUB_BUSY_SHIFT = 20
# A STATUS read returns what the registers held a cycle or two before its
# access phase, so samples this close to an edge of the expected interval are
# not judged. An interval in which the bit must hold can be as short as the
# replay window (16 cycles), so its edges get the smaller figure, to leave
# some back-to-back reads inside it.
SETTLE = 8
HELD_SETTLE = 4
# A host write accepted this long before a scrub RD has reached its queue
CANCEL_MARGIN = 24
# Our margin for an idle subchannel to release the scrub entry once its last
# command has retired. The specification gives no figure for it.
SCRUB_END_BOUND = 64


class BusyTrace:
    """Reads STATUS back to back and keeps the SCRUB_BUSY bits of each read
    with the cycle of its access phase."""

    def __init__(self, env):
        self.env = env
        self.samples = []
        self.failed_seen = {}
        self.running = True
        self.task = cocotb.start_soon(self._poll())

    async def _poll(self):
        while self.running:
            access = await self.env.apb.read(REG_STATUS)
            assert not access.slverr, "STATUS read answered with pslverr"
            self.samples.append((access.done_cycle, access.rdata >> STATUS_SCRUB_BUSY_SHIFT & 0xF))
            for sub in range(self.env.num_subch):
                if subch_failed(access.rdata, sub):
                    self.failed_seen.setdefault(sub, access.done_cycle)

    async def stop(self):
        self.running = False
        await self.task

    def between(self, sub, first, last):
        return [(cycle, bits >> sub & 1) for cycle, bits in self.samples if first <= cycle <= last]

    def busy_at(self, sub, cycle):
        earlier = [bits for at, bits in self.samples if at <= cycle]
        return bool(earlier and earlier[-1] >> sub & 1)


def check_held(trace, sub, first, last, what):
    """SCRUB_BUSY[sub] reads set at every sample from first to last."""
    samples = trace.between(sub, first + HELD_SETTLE, last - HELD_SETTLE)
    assert samples, f"no STATUS read between cycles {first} and {last} to check {what}"
    clear = [cycle for cycle, bit in samples if not bit]
    assert not clear, f"SCRUB_BUSY[{sub}] clear in cycles {clear[:4]} during {what} ({first} to {last})"


def check_clear(trace, sub, first, last, what):
    """SCRUB_BUSY[sub] reads clear at every sample from first to last."""
    samples = trace.between(sub, first, last)
    assert samples, f"no STATUS read between cycles {first} and {last} to check {what}"
    held = [cycle for cycle, bit in samples if bit]
    assert not held, f"SCRUB_BUSY[{sub}] still set in cycles {held[:4]} after {what}"


def column_commands(dimm, location, kind, since):
    """Cycles in which the DIMM saw a RD or WR of location, dropped or not."""
    bg, bank, _, col = location
    return [record.cycle for record in dimm.commands
            if record.cycle >= since and record.command.cmd == kind
            and (record.command.bg, record.command.bank, record.command.col) == (bg, bank, col)]


def walk_lines(env, sub, count):
    row = walk_row(env)
    return row, [walk_line(env, sub, row, index) for index in range(count)]


async def scrub_once(dut, corrupt):
    """Scrub a single line of the walk and return the trace and commands."""
    env, tap, log = await bring_up(dut, refresh=False)
    window = env.model.registers.reset_value(REG_REPLAY_WINDOW)
    sub = env.num_subch - 1
    period = 400
    row, lines = walk_lines(env, sub, 2)
    target = lines[0]
    if corrupt:
        data, _ = preload_corrupt(env, target, single_bit(4, 3, 1))
    else:
        data = env.preload(target)
    env.preload(lines[1])
    trace = BusyTrace(env)
    mark = tap.mark()
    await log.start_scrub(period, row, row)
    await env.wait_for(lambda: tap.since(mark, sub, "RD", dram_location(env, lines[1])),
                       2 * period + 1000, "the second scrub RD")
    await env.wait_cycles(40)
    await log.stop_scrub()
    await trace.stop()
    return env, tap, trace, sub, window, target, data, mark


# Endings

@cocotb.test()
async def test_scrub_busy_write_back(dut):
    """A corrected line is written back. SCRUB_BUSY is set from the scrub RD
    until the WR has retired, and clear from then on until the next scrub."""
    env, tap, trace, sub, window, target, data, mark = await scrub_once(dut, corrupt=True)
    location = dram_location(env, target)
    reads = [a.cycle for a in tap.since(mark, sub, "RD", location)]
    writes = [a.cycle for a in tap.since(mark, sub, "WR", location)]
    next_read = tap.since(mark, sub, "RD")[1].cycle
    figure(dut, "scrub_busy_write_back", rd=reads, wr=writes, window=window,
           reads_of_status=len(trace.samples))
    assert len(reads) == 1 and len(writes) == 1, f"scrub RDs {reads} and WRs {writes} of the corrected line"
    check_held(trace, sub, reads[0], writes[0] + window, "the write-back")
    check_clear(trace, sub, writes[0] + window + SCRUB_END_BOUND, next_read - 16, "the write-back retired")
    assert stored(env, target) == list(rs.encode_line(data)), "the corrected line was not written back"
    await env.finish()


@cocotb.test()
async def test_scrub_busy_clean(dut):
    """A clean line ends its scrub without a WR. SCRUB_BUSY is set from the
    RD until it has retired and then clears."""
    env, tap, trace, sub, window, target, _, mark = await scrub_once(dut, corrupt=False)
    location = dram_location(env, target)
    reads = [a.cycle for a in tap.since(mark, sub, "RD", location)]
    writes = tap.since(mark, sub, "WR")
    next_read = tap.since(mark, sub, "RD")[1].cycle
    figure(dut, "scrub_busy_clean", rd=reads, reads_of_status=len(trace.samples))
    assert len(reads) == 1 and not writes, f"scrub RDs {reads} and WRs {len(writes)} for a clean line"
    check_held(trace, sub, reads[0], reads[0] + window, "the scrub RD")
    check_clear(trace, sub, reads[0] + window + SCRUB_END_BOUND, next_read - 16, "a clean scrub")
    await env.finish()


def row_breaker(env, sub, location, granule=SHARED_GRANULE):
    """A line in the bank of location but in another row."""
    bg, bank, row, _ = location
    index = 0
    while True:
        addr = env.line_address(granule, index)
        where = env.location(addr)
        if (where.sub, where.bg, where.bank) == (sub, bg, bank) and where.row != row:
            return addr
        index += 1


@cocotb.test()
async def test_scrub_busy_cancelled(dut):
    """Before each scrub a host read opens another row of the walk's bank,
    and T_RCD is long, so every scrub RD waits for a PRE and an ACT after
    its placement. Host writes to the walk lines are swept across that
    wait, so that some arrive before the scrub exists, some between its
    placement and its RD and some after the RD. Whatever the ending,
    SCRUB_BUSY clears before the next scrub. A cancelled scrub writes
    nothing, so a line that sees only the host's WR, or no RD but the bit
    set, was cancelled, and at least one must be. A scrub whose host write
    came well before its RD must not write back."""
    env, tap, log = await bring_up(dut, refresh=False, timing={"T_RCD": 200})
    hosts = hosts_of(env)
    sub = 0
    period = 320
    offsets = list(range(-88, 96, 8))
    row, lines = walk_lines(env, sub, 1 + len(offsets))
    breaker = row_breaker(env, sub, dram_location(env, lines[0]))
    env.preload(breaker)
    for index, addr in enumerate(lines):
        if index == 0:
            env.preload(addr)
        else:
            preload_corrupt(env, addr, single_bit(index % 10, index % 16, index % 4))

    trace = BusyTrace(env)
    mark = tap.mark()
    await log.start_scrub(period, row, row)
    await env.wait_for(lambda: tap.since(mark, sub, "RD", dram_location(env, lines[0])), period + 1000,
                       "the first scrub RD")
    base = tap.since(mark, sub, "RD", dram_location(env, lines[0]))[0].cycle

    # Hosts take about this long from request to the queue
    lead = 12
    # The next scrub is placed about this long before its RD on a switched row
    next_placement = 70
    writes = {}
    for index, offset in enumerate(offsets, start=1):
        due = base + index * period
        await env.wait_for(lambda: env.cycle >= due - period // 2, 100000, "the breaking read")
        env.request(hosts[0], Op.READ, breaker)
        at = due + offset - lead
        await env.wait_for(lambda: env.cycle >= at - 24, 100000, "request time")
        writes[lines[index]] = env.request(hosts[index % len(hosts)], Op.WRITE, lines[index], not_before=at)
    await env.wait_for(lambda: env.cycle >= base + (len(offsets) + 1) * period + period // 2,
                       100000, "the last scrub")
    await log.stop_scrub()
    await env.wait_cycles(SCRUB_END_BOUND)
    await trace.stop()

    window = env.model.registers.reset_value(REG_REPLAY_WINDOW)
    endings = []
    timing = []
    late_write_backs = []
    for index, addr in enumerate(lines[1:], start=1):
        slot_start = base + index * period - period // 3
        next_start = base + (index + 1) * period - next_placement
        location = dram_location(env, addr)
        reads = [a.cycle for a in tap.since(mark, sub, "RD", location)]
        written = [a.cycle for a in tap.since(mark, sub, "WR", location)]
        write = writes[addr]
        rise = next((cycle for cycle, bit in trace.between(sub, slot_start, next_start) if bit), None)
        timing.append(f"{offsets[index - 1]}:{write.accept}:{rise}:{reads[0] if reads else None}:{len(written)}")
        # The scrub ends at its own last command, and the host WR may go much later
        if not reads:
            endings.append("cancelled" if rise is not None else "dropped")
            ended = write.response_cycle
        elif len(written) == 1:
            endings.append("cancelled")
            ended = max(write.response_cycle, reads[-1] + window)
        else:
            endings.append("written")
            ended = written[0] + window
            if write.accept < reads[0] - CANCEL_MARGIN:
                late_write_backs.append(offsets[index - 1])
        check_clear(trace, sub, ended + SCRUB_END_BOUND, next_start,
                    f"the scrub of walk line {index} (host write at offset {offsets[index - 1]})")
    figure(dut, "scrub_busy_cancelled", endings="/".join(endings), write_rise_rd_wrs=" ".join(timing))
    assert "cancelled" in endings, f"no scrub was cancelled by a host write: {endings}"
    assert not late_write_backs, \
        f"scrubs at offsets {late_write_backs} wrote back although the host write was accepted more " \
        f"than {CANCEL_MARGIN} cycles before the scrub RD"
    await env.finish()


@cocotb.test()
async def test_scrub_busy_failed_subchannel(dut):
    """A parity error on the scrub's RD and on every replay of it fails the
    subchannel with the scrub in progress. SCRUB_BUSY of that subchannel is
    clear once the write entries are flushed and stays clear, while another
    subchannel goes on scrubbing."""
    env, tap, log = await bring_up(dut, refresh=False)
    sub = env.num_subch - 1
    other = 0
    limit = 2
    await env.write(REG_REPLAY_RETRY_LIMIT, limit)
    period = 200
    row, lines = walk_lines(env, sub, 1)
    env.preload(lines[0])
    trace = BusyTrace(env)
    env.model.may_fail(sub, env.cycle)
    dimm = env.dimms[sub]
    dimm.inject_parity_error(lambda command, cycle, slot: command.cmd == Cmd.RD, count=limit)
    await log.start_scrub(period, row, row)
    await env.wait_for(lambda: sub in trace.failed_seen, 4000, f"STATUS.SUBCH_FAILED[{sub}]")
    seen = trace.failed_seen[sub]
    falls = dimm.alert_falls(seen)
    await env.wait_cycles(4 * period)
    await log.stop_scrub()
    await env.wait_cycles(SCRUB_END_BOUND)
    await trace.stop()

    reads = [a.cycle for a in tap.since(0, sub, "RD")]
    figure(dut, "scrub_busy_failed", alerts=falls, failed_seen=seen, scrub_rds=reads)
    assert len(falls) >= limit, f"alerts at {falls}, expected {limit} before the failure"
    assert any(bit for _, bit in trace.between(sub, falls[0], seen)), \
        f"SCRUB_BUSY[{sub}] never set between the first alert and the failure"
    check_clear(trace, sub, seen + env.queue_depth + 16 + SETTLE, env.cycle, "the failure flush")
    assert any(bit for _, bit in trace.between(other, seen, env.cycle)), \
        f"SCRUB_BUSY[{other}] never set after subchannel {sub} failed"
    await env.finish()


@cocotb.test()
async def test_scrub_busy_replayed_write_back(dut):
    """A parity error on the write-back WR of a corrected line. The WR is
    replayed, and SCRUB_BUSY stays set until the replayed WR has retired."""
    env, tap, log = await bring_up(dut, refresh=False)
    window = env.model.registers.reset_value(REG_REPLAY_WINDOW)
    sub = env.num_subch - 1
    period = 600
    row, lines = walk_lines(env, sub, 2)
    data, _ = preload_corrupt(env, lines[0], single_bit(7, 11, 2))
    env.preload(lines[1])
    dimm = env.dimms[sub]
    dimm.inject_parity_error(lambda command, cycle, slot: command.cmd == Cmd.WR)
    trace = BusyTrace(env)
    mark = tap.mark()
    since = env.cycle
    await log.start_scrub(period, row, row)
    await env.wait_for(lambda: tap.since(mark, sub, "RD", dram_location(env, lines[1])),
                       2 * period + 1000, "the second scrub RD")
    await env.wait_cycles(40)
    await log.stop_scrub()
    await trace.stop()

    location = dram_location(env, lines[0])
    driven = column_commands(dimm, location, Cmd.WR, since)
    executed = [a.cycle for a in tap.since(mark, sub, "WR", location)]
    reads = [a.cycle for a in tap.since(mark, sub, "RD", location)]
    next_read = tap.since(mark, sub, "RD", dram_location(env, lines[1]))[0].cycle
    figure(dut, "scrub_busy_replayed_wr", rd=reads, wr_driven=driven, wr_executed=executed,
           alerts=dimm.alert_falls(env.cycle))
    assert len(driven) >= 2, f"WRs of the corrected line driven in cycles {driven}, expected a replay"
    last = driven[-1]
    check_held(trace, sub, reads[0], last + window, "the replayed write-back")
    check_clear(trace, sub, last + window + SCRUB_END_BOUND, next_read - 16, "the replayed WR retired")
    assert stored(env, lines[0]) == list(rs.encode_line(data)), "the corrected line was not written back"
    await env.finish()


# Software sequence

@cocotb.test()
async def test_scrub_busy_disable_sequence(dut):
    """Under host reads, software clears SCRUB_CTRL.ENABLE and waits for
    SCRUB_BUSY to clear. From then on no scrub command reaches the DRAM and
    SCRUB_COUNT stands still. The period is then changed and the scrub
    enabled again, and its scrubs follow the new period on average."""
    env, tap, log = await bring_up(dut, refresh=False)
    hosts = hosts_of(env)
    sub = 0
    period = 64
    row = walk_row(env, SHARED_GRANULE)
    for index in range(0, 48, 5):
        preload_corrupt(env, walk_line(env, sub, row, index), single_bit(index % 10, index % 16, 1))
    readers = other_lines(env, sub, SHARED_GRANULE, 24, start=4096)
    for addr in readers:
        env.preload(addr)
    await log.start_scrub(period, row, row)
    for index in range(192):
        env.request(hosts[index % len(hosts)], Op.READ, readers[index % len(readers)])
    await env.wait_cycles(6 * period)

    # Disable under the reads and wait for the bit
    await env.write(REG_SCRUB_CTRL, 0)
    begin = env.cycle
    while True:
        access = await env.apb.read(REG_STATUS)
        if not access.rdata >> (STATUS_SCRUB_BUSY_SHIFT + sub) & 1:
            break
        assert env.cycle - begin < 2000, f"SCRUB_BUSY[{sub}] still set 2000 cycles after the disable"
    cleared = access.done_cycle
    count = (await log.scrub_counts())[sub]
    mark = tap.mark()
    await env.wait_cycles(4 * period)
    late = [a for a in tap.since(mark, sub) if a.location[2] == row]
    still = (await log.scrub_counts())[sub]
    assert not late, f"{len(late)} RD or WR of the walk row after SCRUB_BUSY cleared"
    assert still == count, f"SCRUB_COUNT[{sub}] moved from {count} to {still} with the scrub off"

    # New period
    slower = 3 * period // 2
    await env.write(REG_SCRUB_PERIOD, slower)
    mark = tap.mark()
    await env.write(REG_SCRUB_CTRL, 1)
    def scrub_reads():
        return [a.cycle for a in tap.since(mark, sub, "RD") if a.location[2] == row]

    await env.wait_for(lambda: len(scrub_reads()) >= 5, 8 * slower, "five scrubs")
    await log.stop_scrub()
    reads = scrub_reads()
    spacing = [b - a for a, b in zip(reads, reads[1:])]
    mean = (reads[-1] - reads[0]) / (len(reads) - 1)
    figure(dut, "scrub_disable_sequence", busy_cleared_after=cleared - begin, spacing=spacing)
    assert abs(mean - slower) <= 16, f"scrubs {spacing} cycles apart with period {slower}"
    await env.wait_cycles(SCRUB_END_BOUND)
    await env.finish()
