"""Top-level tests of read bursts that lose beats or slip, with no alert."""

import cocotb

from mch_tb.errlog import (
    IRQ_PHY_ERROR,
    KIND_PHY_DATA,
    KIND_REPLAY_FAILURE,
    REG_SCRUB_CTRL,
    REG_SCRUB_PERIOD,
    REG_SCRUB_ROWS,
    LogReader,
    dram_to_line,
    granule_row,
    scrub_rows_word,
    walk_position,
)
from mch_tb.env import SHARED_GRANULE
from mch_tb.host_fields import LINE_BYTES, Op, Status
from mch_tb.model import (
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_REPLAY_WINDOW,
    REG_STATUS,
    STATUS_PHY_ERROR_SHIFT,
    TIMING_RESET,
    subch_failed,
)
from mch_tb.phy_fields import Cmd
from test_alert import (
    BURST_CLOCKS,
    STUCK_CYCLES,
    RESUME_BOUND,
    bring_up,
    check_alert_counts,
    check_silent,
    find_lines,
    other_banks,
    touches,
    wait_failed,
)
from test_top import Feeder, figure, some_hosts, wait_idle

SUB = 0
SCRUB_ROW_OFFSET = 44
LOST_PART = {"first": "first half", "second": "second half", "all": "whole burst"}


def reads_of(env, addr, sub=SUB):
    return [r for r in env.dimms[sub].commands if r.command.cmd == Cmd.RD and touches(env, addr, r.command)]


def is_read_of(env, addr):
    return lambda command, cycle, slot: command.cmd == Cmd.RD and touches(env, addr, command)


async def wait_losses(env, count, limit=3000, sub=SUB):
    dimm = env.dimms[sub]
    await env.wait_for(lambda: len(dimm.read_losses) >= count, limit, f"{count} RDs with lost beats")


async def check_phy_error(env, losses, sub=SUB):
    """STATUS.PHY_ERROR of sub alone, its interrupt and the pin, and a record
    of kind 4 naming sub and the DRAM address of a RD that lost its beats."""
    status = await env.read(REG_STATUS)
    assert status >> STATUS_PHY_ERROR_SHIFT & 0xF == 1 << sub, f"STATUS 0x{status:08x}"
    irq = await env.read(REG_IRQ_STATUS)
    assert irq & IRQ_PHY_ERROR, f"IRQ_STATUS 0x{irq:08x} without PHY_ERROR"
    assert int(env.dut.mc_cpu_irq_o.value) == 1, "mc_cpu_irq_o low with PHY_ERROR enabled"

    records = await LogReader(env).pop_all()
    found = [r for r in records if r.kind == KIND_PHY_DATA]
    places = {loss.location for loss in losses}
    assert found, f"no PHY data error record among {[str(r) for r in records]}"
    for record in found:
        assert record.sub == sub and record.location in places, \
            f"record {record}, lost beats at {sorted(places)} of subchannel {sub}"

    await env.write(REG_IRQ_STATUS, IRQ_PHY_ERROR)
    irq = await env.read(REG_IRQ_STATUS)
    assert not irq & IRQ_PHY_ERROR, f"IRQ_STATUS 0x{irq:08x} after clearing PHY_ERROR"
    return records


async def same_bank_and_line(env, addr, sub=SUB):
    """Writes, partial writes and reads to the line and to other rows of its
    bank, then a last read of the line that must return the last write."""
    place = env.location(addr)
    neighbours = find_lines(env, sub, 3, start=env.rng.randrange(20000, 40000),
                            where=lambda p, found: (p.bg, p.bank) == (place.bg, place.bank) and p.row != place.row)
    for line in neighbours:
        env.preload(line)
    hosts = some_hosts(env)
    sequence = [(Op.WRITE, addr), (Op.READ, neighbours[0]), (Op.WRITE_PARTIAL, addr), (Op.READ, addr),
                (Op.WRITE, neighbours[1]), (Op.READ, neighbours[2]), (Op.WRITE_PARTIAL, addr)]
    requests = []
    for index, (opcode, line) in enumerate(sequence):
        byte_en = env.rng.getrandbits(LINE_BYTES) if opcode == Op.WRITE_PARTIAL else None
        host = hosts[index % len(hosts)]
        if byte_en is None:
            requests.append(env.request(host, opcode, line))
        else:
            requests.append(env.request(host, opcode, line, byte_en=byte_en))
    await env.drain()
    last = env.request(hosts[-1], Op.READ, addr)
    await env.drain()
    return requests, last


async def finish_with_phy_error(env):
    """The end checks of the other top-level tests, less the clear PHY_ERROR."""
    await env.drain()
    await check_alert_counts(env)
    await wait_idle(env)
    await env.finish(check_idle=False)


# One lost RD

async def host_read_target(env):
    addr = find_lines(env, SUB, 1)[0]
    env.preload(addr)
    return addr, lambda: env.request(0, Op.READ, addr)


async def merge_read_target(env):
    addr = find_lines(env, SUB, 1, start=500)[0]
    env.preload(addr)
    return addr, lambda: env.request(0, Op.WRITE_PARTIAL, addr, byte_en=env.rng.getrandbits(LINE_BYTES))


def first_beat_error(env, loss):
    """Cycle E of the first beat error of a lost burst: the cycle of the last
    expected beat of its first half that misses beats."""
    last_beat = 3 if loss.kind in ("first", "all") else BURST_CLOCKS - 1
    return (loss.cycle * 4 + loss.slot + env.timing["T_CL"] + last_beat) // 4


def check_recovery_start(env, loss):
    """With no alert, the recovery starts as an alert first low in cycle
    A = E + REPLAY_WINDOW + 1 would. Normal traffic is driven up to A + 2 at
    the latest and not after, and the PREab waits for A + 1."""
    dimm = env.dimms[SUB]
    start = first_beat_error(env, loss) + env.window + 1
    preab = next(r for r in dimm.commands if r.cycle > loss.cycle and r.command.cmd == Cmd.PREAB)
    before = [r.cycle for r in dimm.commands if loss.cycle < r.cycle < preab.cycle]
    assert preab.cycle >= start + 1, f"recovery PREab in cycle {preab.cycle}, the beat error starts it in {start}"
    assert max(before) <= start + 2, \
        f"commands driven up to cycle {max(before)} before the PREab, the recovery starts in {start}"
    assert max(before) >= start - 1, \
        f"the last command before the PREab went out in cycle {max(before)}, the recovery starts in {start}"
    return start, max(before)


async def lose_one_read(dut, half, source, busy=False):
    env = await bring_up(dut, refresh=False)
    await env.write(REG_IRQ_ENABLE, IRQ_PHY_ERROR)
    dimm = env.dimms[SUB]

    if source == "scrub":
        # The walk's first lines are stored, so the scrub reads real data
        selects = env.model.map.selects
        row = granule_row(selects, SHARED_GRANULE, SCRUB_ROW_OFFSET)
        for index in range(4):
            env.preload(dram_to_line(selects, env.num_channels, SUB, *walk_position(index, row, row)))
        dimm.lose_read_beats(half)
        await env.write(REG_SCRUB_PERIOD, 64)
        await env.write(REG_SCRUB_ROWS, scrub_rows_word(row, row))
        await env.write(REG_SCRUB_CTRL, 1)
        await wait_losses(env, 1)
        await env.write(REG_SCRUB_CTRL, 0)
        addr = dram_to_line(selects, env.num_channels, SUB, *dimm.read_losses[0].location)
    else:
        addr, send = await (host_read_target(env) if source == "host" else merge_read_target(env))
        feeder = None
        if busy:
            # Reads of other banks keep commands going out until the
            # recovery stops them
            place = env.location(addr)
            others = find_lines(env, SUB, 24, start=5000,
                                where=lambda p, found: (p.bg, p.bank) != (place.bg, place.bank))
            for line in others:
                env.preload(line)
            feeder = Feeder(env, some_hosts(env), lambda host: env.request(host, Op.READ, env.rng.choice(others)),
                            depth=2)
            await env.wait_cycles(50)
        dimm.lose_read_beats(half, is_read_of(env, addr))
        first = send()
        await wait_losses(env, 1)
        if feeder is not None:
            await env.wait_cycles(env.window + RESUME_BOUND)
            feeder.stop()
        await env.drain()
        if source == "host":
            assert first.status == Status.OK, f"{first} answered {first.status} after a recovery"

    await env.wait_cycles(RESUME_BOUND)
    loss = dimm.read_losses[0]
    replayed = [r for r in reads_of(env, addr) if r.cycle > loss.cycle]
    assert replayed, f"the RD of cycle {loss.cycle} that lost its {LOST_PART[half]} was never driven again"
    assert dimm.alert_falls() == [], "the DIMM model raised an alert"
    if busy:
        start, last = check_recovery_start(env, loss)
        figure(dut, "lost_beats_start", beat_error=first_beat_error(env, loss), recovery_start=start,
               last_command=last)
    await check_phy_error(env, [loss])

    requests, last = await same_bank_and_line(env, addr)
    assert last.status == Status.OK, f"last read of the line answered {last.status}"
    await finish_with_phy_error(env)


@cocotb.test()
async def test_lost_first_half_host_read(dut):
    """A host read whose RD returns only its second half, while other hosts
    keep reading other banks. Commands go out until REPLAY_WINDOW + 3 cycles
    after the beat error and none after, until the recovery's PREab."""
    await lose_one_read(dut, "first", "host", busy=True)


@cocotb.test()
async def test_lost_second_half_host_read(dut):
    """A host read whose RD returns only its first half."""
    await lose_one_read(dut, "second", "host")


@cocotb.test()
async def test_lost_burst_host_read(dut):
    """A host read whose RD returns nothing."""
    await lose_one_read(dut, "all", "host")


@cocotb.test()
async def test_lost_first_half_merge_read(dut):
    """The merge RD of a partial write returns only its second half."""
    await lose_one_read(dut, "first", "merge")


@cocotb.test()
async def test_lost_second_half_merge_read(dut):
    """The merge RD of a partial write returns only its first half."""
    await lose_one_read(dut, "second", "merge")


@cocotb.test()
async def test_lost_burst_merge_read(dut):
    """The merge RD of a partial write returns nothing."""
    await lose_one_read(dut, "all", "merge")


@cocotb.test()
async def test_lost_first_half_scrub_read(dut):
    """A scrub RD returns only its second half."""
    await lose_one_read(dut, "first", "scrub")


@cocotb.test()
async def test_lost_second_half_scrub_read(dut):
    """A scrub RD returns only its first half."""
    await lose_one_read(dut, "second", "scrub")


@cocotb.test()
async def test_lost_burst_scrub_read(dut):
    """A scrub RD returns nothing."""
    await lose_one_read(dut, "all", "scrub")


# Slip

@cocotb.test()
async def test_slip_two_hosts(dut):
    """Two RDs of two hosts driven back to back both come one cycle late,
    so taken by time the second line would be the first line's second half
    and its own first half. Each host gets its own line or POISON."""
    env = await bring_up(dut, refresh=False)
    await env.write(REG_IRQ_ENABLE, IRQ_PHY_ERROR)
    dimm = env.dimms[SUB]
    hosts = some_hosts(env)
    first_host, second_host = (hosts[3], hosts[7]) if len(hosts) > 7 else (hosts[0], hosts[-1])
    lines = find_lines(env, SUB, 2, start=1000, where=lambda p, found: all(
        env.location(a).bg != p.bg for a in found))
    data = [env.preload(addr) for addr in lines]

    # Open both rows first, so that the next two RDs are row hits
    for addr in lines:
        env.request(first_host, Op.READ, addr)
    await env.drain()

    slipped = lambda command, cycle, slot: command.cmd == Cmd.RD and any(touches(env, a, command) for a in lines)
    dimm.slip_reads(slipped, count=2)
    env.model.fault_start(SUB, env.cycle)
    reads = [env.request(first_host, Op.READ, lines[0]), env.request(second_host, Op.READ, lines[1])]
    await wait_losses(env, 2)
    await env.drain()
    env.model.fault_end(SUB, env.cycle)

    losses = dimm.read_losses
    gap = losses[1].cycle * 4 + losses[1].slot - (losses[0].cycle * 4 + losses[0].slot)
    assert gap == BURST_CLOCKS, f"the slipped RDs were {gap} nCK apart, not back to back"
    for request, own, other in ((reads[0], data[0], data[1]), (reads[1], data[1], data[0])):
        if request.status == Status.OK:
            assert request.line == own, f"{request} returned another line"
        else:
            assert request.status == Status.POISON, f"{request} answered {request.status}"
        assert request.line != other or own == other, f"{request} received the other host's line"

    await env.wait_cycles(RESUME_BOUND)
    await check_phy_error(env, losses)
    for addr in lines:
        _, last = await same_bank_and_line(env, addr)
        assert last.status == Status.OK, f"last read of 0x{addr:x} answered {last.status}"
    await finish_with_phy_error(env)


# Retry limit

@cocotb.test()
async def test_lost_beats_reach_retry_limit(dut):
    """Every run of the RD of one line loses its whole burst, so the replays
    reach REPLAY_RETRY_LIMIT and the subchannel fails. The read of the line
    and every later request of the subchannel are answered POISON or ERROR."""
    env = await bring_up(dut, refresh=True)
    await env.write(REG_IRQ_ENABLE, IRQ_PHY_ERROR)
    dimm = env.dimms[SUB]
    addr = find_lines(env, SUB, 1, start=2000)[0]
    others = find_lines(env, SUB, 6, start=3000, where=other_banks(env))
    for line in [addr] + others:
        env.preload(line)

    env.model.may_fail(SUB, env.cycle)
    dimm.lose_read_beats("all", is_read_of(env, addr), count=None)
    lost = env.request(0, Op.READ, addr)
    for index, line in enumerate(others):
        env.request(index % env.num_hosts, Op.READ, line)
    seen = await wait_failed(env, SUB, STUCK_CYCLES + 2 * RESUME_BOUND * env.retry_limit)
    env.model.failure_read(SUB, seen)
    dimm.disarm_refresh_check()
    await env.drain()
    assert lost.status == Status.POISON, f"{lost} answered {lost.status} by the failed subchannel"
    runs = len(reads_of(env, addr))
    assert runs == env.retry_limit, f"the RD of the lost line ran {runs} times, limit {env.retry_limit}"
    dimm.clear_read_faults()

    records = await check_phy_error(env, dimm.read_losses)
    assert any(r.kind == KIND_REPLAY_FAILURE and r.sub == SUB for r in records), \
        f"no replay-failure record among {[str(r) for r in records]}"
    requests, last = await same_bank_and_line(env, addr)
    for request in requests + [last]:
        wanted = Status.ERROR if request.is_write else Status.POISON
        assert request.status == wanted, f"{request} answered {request.status} by a failed subchannel"
    check_silent(env, SUB, seen)
    await finish_with_phy_error(env)


# Short window, long read return

@cocotb.test()
async def test_short_window_long_read(dut):
    """REPLAY_WINDOW at its shortest, 12, and T_CL at the largest value that
    its register holds, so every RD falls due long before its line arrives
    and retires only once it is whole. Reads, writes and partial writes,
    none poisoned, to a few lines of one subchannel, then a read of every
    line, all return their right data, none POISON, PHY_ERROR stays clear
    and the subchannel does not fail."""
    cl = 1023
    timing = {"T_CL": cl, "T_RTW": cl + BURST_CLOCKS + 2 - TIMING_RESET["T_CWL"]}
    env = await bring_up(dut, refresh=False, timing=timing, window=12)
    assert (await env.read(REG_REPLAY_WINDOW)) == 12
    hosts = some_hosts(env, 8)
    lines = {host: find_lines(env, SUB, 4, granule=host, start=100) for host in hosts}
    for host_lines in lines.values():
        for addr in host_lines:
            env.preload(addr)
    # No poisoned writes, so that any POISON is the design's
    for _ in range(60):
        host = env.rng.choice(hosts)
        addr = env.rng.choice(lines[host])
        roll = env.rng.random()
        if roll < 0.5:
            env.request(host, Op.READ, addr)
        elif roll < 0.75:
            env.request(host, Op.WRITE, addr)
        else:
            env.request(host, Op.WRITE_PARTIAL, addr, byte_en=env.rng.getrandbits(LINE_BYTES))
    await env.drain(limit=20000)
    reads = []
    for host, host_lines in lines.items():
        for addr in host_lines:
            reads.append(env.request(host, Op.READ, addr))
    await env.drain(limit=20000)
    poisoned = [r for r in reads if r.status != Status.OK]
    assert not poisoned, f"{len(poisoned)} reads not OK, first {poisoned[0]}"
    status = await env.read(REG_STATUS)
    assert not status >> STATUS_PHY_ERROR_SHIFT & 0xF, f"STATUS 0x{status:08x}: PHY_ERROR set"
    assert not subch_failed(status, SUB)
    await env.finish()
