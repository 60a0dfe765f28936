"""Top-level tests of the patrol scrubber, the error log and the interrupt."""

import math

import cocotb

from mch_tb import cases, rs
from mch_tb.env import GRANULE_LINES, SHARED_GRANULE, MchEnv, WatchdogError
from mch_tb.errlog import (
    FAILED_VALID,
    IRQ_CHIP_FAILED,
    IRQ_RECORD,
    KIND_CORRECTED,
    KIND_UNCORRECTABLE,
    RECORD_DEPTH,
    REG_ERROR_THRESHOLD,
    REG_FAILED_CHIP,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_RECORD_INFO,
    REG_RECORD_POP,
    REG_SCRUB_COUNT,
    REG_SCRUB_CTRL,
    REG_SCRUB_PERIOD,
    REG_SCRUB_ROWS,
    SOURCE_HOST,
    SOURCE_MERGE,
    SOURCE_SCRUB,
    DramTap,
    LogReader,
    chip_errors_offset,
    dram_to_line,
    granule_row,
    log_registers,
    match_records,
    record_line,
    record_matches,
    scrub_rows_word,
    selected_bits,
    unmapped_log_offsets,
    walk_position,
)
from mch_tb.host_fields import LINE_BYTES, Op, Status
from mch_tb.model import (
    MAP_CHANNEL,
    MAP_COL,
    MAP_ROW,
    REG_HOST_CREDITS,
    REG_ID,
    REG_POOL_EXTENT,
    REG_SCHED_AGE_CAP,
    REG_STATUS,
    STATUS_IDLE,
    TIMING_RESET,
    AddressMap,
    extent_word,
    map_reset,
)
from mch_tb.phy_fields import Cmd
from test_alert import RESUME_BOUND, wait_failed
from test_alert import bring_up as bring_up_alert
from test_alert import finish as finish_alert
from test_rowhammer import (
    KIND_ROW_HAMMER,
    REG_RH_CLEAR_PERIOD,
    REG_RH_CTRL,
    REG_RH_EVENTS,
    REG_RH_LIMIT,
    RH_ENABLE,
    SOURCE_COMMAND,
    Hammer,
    hammer_rows,
)
from test_top import streaming_map

# Rows of the walk lie well inside a granule, away from the lines of other tests
WALK_ROW_OFFSET = 40
# At a period of 1 the next scrub is late as soon as the one before it ends,
# so a late scrub waits for its entry for a few cycles after every scrub
LATE_PERIOD = 1
# Record or counter of an event is in place this many cycles after its RD
LOG_LATENCY = 120


def figure(dut, name, **values):
    text = " ".join(f"{key}={value}" for key, value in values.items())
    dut._log.info(f"FIGURE {name}: {text}")


async def bring_up(dut, **setup):
    env = MchEnv(dut)
    await env.start()
    tap = DramTap(env)
    await env.setup(**setup)
    return env, tap, LogReader(env)


def hosts_of(env):
    return list(range(min(16, env.num_hosts)))


def irq_pin(env):
    return int(env.dut.mc_cpu_irq_o.value)


def walk_row(env, granule=0):
    return granule_row(env.model.map.selects, granule, WALK_ROW_OFFSET)


def walk_line(env, sub, row, index):
    """Line address of the index-th line that the walk of row reaches."""
    bg, bank, row, col = walk_position(index, row, row)
    addr = dram_to_line(env.model.map.selects, env.num_channels, sub, bg, bank, row, col)
    where = env.location(addr)
    assert (where.sub, where.bg, where.bank, where.row, where.col) == (sub, bg, bank, row, col), \
        f"address 0x{addr:x} maps to {where}, wanted subchannel {sub} {bg}/{bank}/{row}/{col}"
    return addr


def other_lines(env, sub, granule, count, start=0):
    """Lines of a subchannel off the walk rows."""
    found = []
    index = start
    avoid = walk_row(env, granule)
    while len(found) < count:
        addr = env.line_address(granule, index)
        where = env.location(addr)
        if where.sub == sub and where.row != avoid:
            found.append(addr)
        index += 1
    return found


def store(env, addr, burst):
    where = env.location(addr)
    env.dimms[where.sub].backdoor_write(where.bg, where.bank, where.row, where.col, burst)


def stored(env, addr):
    where = env.location(addr)
    return env.dimms[where.sub].backdoor_read(where.bg, where.bank, where.row, where.col)


def dram_location(env, addr):
    where = env.location(addr)
    return (where.bg, where.bank, where.row, where.col)


def preload_corrupt(env, addr, corrupt, uncorrectable=False):
    """Store a line with an error in the DRAM. The model knows the clean line,
    or that the line reads as POISON when the error cannot be corrected."""
    data = env.random_line()
    env.model.preload(addr, data, poisoned=uncorrectable)
    burst = corrupt(rs.encode_line(data))
    store(env, addr, burst)
    return data, burst


def single_bit(chip, beat, bit):
    return lambda burst: rs.flip_bit(burst, chip, beat, bit)


async def wait_scrub_read(env, tap, sub, location, mark, limit):
    await env.wait_for(lambda: tap.since(mark, sub, "RD", location), limit,
                       f"scrub RD of {location} on subchannel {sub}")
    return tap.since(mark, sub, "RD", location)[0]


async def wait_quiet(env, cycles=LOG_LATENCY):
    await env.drain()
    await env.wait_cycles(cycles)


# Registers

@cocotb.test()
async def test_log_registers(dut):
    """Reset values and access of the scrub, log and interrupt registers."""
    env = MchEnv(dut)
    await env.start()
    table = log_registers(env.num_subch)

    for offset, (reset, _, _) in sorted(table.items()):
        access = await env.apb.read(offset)
        assert not access.slverr, f"pslverr on 0x{offset:04x}"
        assert access.rdata == reset, \
            f"0x{offset:04x} reads 0x{access.rdata:08x} after reset, expected 0x{reset:08x}"

    for offset, (reset, writable, kind) in sorted(table.items()):
        if kind != "RW":
            continue
        if REG_FAILED_CHIP <= offset < REG_FAILED_CHIP + 16:
            value = env.rng.randrange(10) | env.rng.randrange(2) << 4 | env.rng.getrandbits(27) << 5
        elif offset == REG_SCRUB_ROWS:
            first = env.rng.randrange(0x8000)
            value = scrub_rows_word(first, first + env.rng.randrange(0x8000))
        else:
            value = env.rng.getrandbits(32)
        await env.write(offset, value)
        readback = await env.read(offset)
        assert readback == value & writable, \
            f"0x{offset:04x}: wrote 0x{value:08x}, read 0x{readback:08x}"
        await env.write(offset, reset)

    for offset, (reset, _, kind) in sorted(table.items()):
        if kind in ("RO", "WO", "W1C", "CLEAR"):
            await env.write(offset, 0xFFFFFFFF)
            readback = await env.read(offset)
            assert readback == reset, f"write to 0x{offset:04x} made it 0x{readback:08x}"
    assert irq_pin(env) == 0, "mc_cpu_irq_o high with IRQ_STATUS clear"

    await env.write(REG_IRQ_ENABLE, 0x3F)
    await env.wait_cycles(2)
    assert irq_pin(env) == 0, "mc_cpu_irq_o high with IRQ_STATUS clear and every source enabled"
    await env.write(REG_IRQ_ENABLE, 0)

    for offset in unmapped_log_offsets(env.num_subch):
        access = await env.apb.read(offset)
        assert access.slverr and access.rdata == 0, \
            f"read of unmapped 0x{offset:04x}: pslverr {access.slverr}, data 0x{access.rdata:08x}"
    env.scoreboard.raise_if_errors()


# Scrub

@cocotb.test()
async def test_scrub_write_back(dut):
    """The walk of one row meets clean lines, corrected lines, an uncorrectable
    line and a line that a host stored poisoned. Only the corrected lines are
    written, every corrected or uncorrectable line gives one record, and
    SCRUB_COUNT follows the period."""
    env, tap, log = await bring_up(dut, refresh=False)
    sub = env.num_subch - 1
    row = walk_row(env)
    period = 40
    lines = [walk_line(env, sub, row, index) for index in range(12)]
    data = {}
    corrupt = {}
    plan = {
        2: (single_bit(3, 5, 2), False),
        5: (single_bit(9, 14, 0), False),
        7: (lambda burst: rs.two_chip_error(burst, 1, 6, env.rng), True),
        10: (lambda burst: rs.random_chip(burst, 6, env.rng), False),
    }
    for index, addr in enumerate(lines):
        if index in plan:
            data[addr], corrupt[addr] = preload_corrupt(env, addr, *plan[index])
        elif index == 9:
            env.preload(addr, poisoned=True)
        else:
            data[addr] = env.preload(addr)
    poisoned = stored(env, lines[9])
    assert rs.decode_burst(corrupt[lines[10]]).status == rs.LineStatus.CORRECTED

    mark = tap.mark()
    await log.start_scrub(period, row, row)
    start = env.cycle
    last = await wait_scrub_read(env, tap, sub, dram_location(env, lines[-1]), mark,
                                 len(lines) * period + 2000)
    await env.wait_cycles(LOG_LATENCY)
    await log.stop_scrub()
    await env.wait_cycles(LOG_LATENCY)
    elapsed = last.cycle - start

    # DRAM contents
    for index, addr in enumerate(lines):
        if index == 7:
            assert stored(env, addr) == list(corrupt[addr]), "the uncorrectable line was changed"
        elif index == 9:
            assert stored(env, addr) == poisoned, "the poisoned line was changed"
        else:
            assert stored(env, addr) == list(rs.encode_line(data[addr])), \
                f"walk line {index} holds the wrong burst after its scrub"
    written = [a.location for a in tap.since(mark, sub, "WR")]
    wanted = sorted(dram_location(env, lines[index]) for index in (2, 5, 10))
    assert sorted(written) == wanted, f"scrub WRs to {sorted(written)}, expected {wanted}"

    # Records, in walk order
    reads = {a.location: a for a in tap.since(mark, sub, "RD")}
    records = await log.pop_all()
    expected = []
    for index in (2, 5, 7, 10):
        location = dram_location(env, lines[index])
        expected.append((location, reads[location].finding()))
    assert len(records) == len(expected), \
        f"{len(records)} records: {[str(r) for r in records]}, expected {len(expected)}"
    for record, index, (location, finding) in zip(records, (2, 5, 7, 10), expected):
        assert record.sub == sub and record.location == location and record.source == SOURCE_SCRUB \
            and record.host == 0 and record_matches(record, finding), \
            f"record {record}, expected {location} {finding} from the scrub"
        assert record.line == lines[index], f"record {record}, expected line 0x{lines[index]:x}"
    assert [r.kind for r in records] == [KIND_CORRECTED, KIND_CORRECTED, KIND_UNCORRECTABLE,
                                         KIND_CORRECTED]
    assert [r.chip for r in records] == [3, 9, 0, 6], [r.chip for r in records]

    counts = await log.chip_errors(sub)
    assert counts == [0, 0, 0, 1, 0, 0, 1, 0, 0, 1], f"CHIP_ERRORS[{sub}] {counts}"
    status = await env.read(REG_IRQ_STATUS)
    assert status & IRQ_RECORD, f"IRQ_STATUS 0x{status:02x} without RECORD"
    assert not status & IRQ_CHIP_FAILED
    assert irq_pin(env) == 0, "mc_cpu_irq_o high with IRQ_ENABLE clear"

    # Period and count
    scrub_reads = tap.since(mark, sub, "RD")
    spacing = [b.cycle - a.cycle for a, b in zip(scrub_reads, scrub_reads[1:])]
    counts = await log.scrub_counts()
    figure(dut, "scrub_walk", period=period, reads=len(scrub_reads), scrub_count=counts[sub],
           elapsed=elapsed, min_spacing=min(spacing), max_spacing=max(spacing))
    assert [a.location for a in scrub_reads] == \
        [walk_position(i, row, row) for i in range(len(scrub_reads))], "the walk is out of order"
    assert len(scrub_reads) <= counts[sub] <= len(scrub_reads) + 1, \
        f"SCRUB_COUNT[{sub}] {counts[sub]} after {len(scrub_reads)} scrub RDs"
    assert min(spacing) >= period - 16, f"scrubs {min(spacing)} cycles apart with period {period}"
    assert elapsed <= (len(lines) + 1) * period + 200, f"12 scrubs took {elapsed} cycles"
    for other in range(env.num_subch):
        others = tap.since(mark, other, "RD")
        assert len(others) <= counts[other] <= len(others) + 1 and counts[other] >= len(lines) - 1, \
            f"SCRUB_COUNT {counts} against {len(others)} RDs on subchannel {other}"

    for addr in lines:
        env.request(0, Op.READ, addr)
    await env.finish()


@cocotb.test()
async def test_scrub_same_line_race(dut):
    """A partial write and a read of one line meet the scrub of that line.
    Every line of the walk holds a stored single-bit error, so each scrub
    that is not dropped writes back, and the host requests are swept across
    the moment of the scrub in each arrival order that the ports allow."""
    env, tap, log = await bring_up(dut, refresh=False)
    # Every line holds an error in some chip, so with hardware marking on a
    # chip would be marked failed partway and later lines would read back
    # as uncorrectable, which is right but not what this test is about.
    await env.write(REG_ERROR_THRESHOLD, 0)
    hosts = hosts_of(env)
    sub = 0
    period = 48
    row = walk_row(env, SHARED_GRANULE)
    patterns = ["partial-read", "read-partial", "write-partial-read"]
    if env.num_ports > 1:
        patterns += ["same-cycle", "same-cycle-two-hosts"]
    offsets = list(range(-36, 40, 6))
    count = len(patterns) * len(offsets)
    lines = [walk_line(env, sub, row, index) for index in range(1 + count)]
    for index, addr in enumerate(lines):
        if index == 0:
            env.preload(addr)
        else:
            preload_corrupt(env, addr, single_bit(index % 10, index % 16, index % 4))

    mark = tap.mark()
    await log.start_scrub(period, row, row)
    first = await wait_scrub_read(env, tap, sub, dram_location(env, lines[0]), mark, period + 2000)
    base = first.cycle

    # Hosts take about this long from request to RD
    lead = 16
    schedule = []
    for index, addr in enumerate(lines[1:], start=1):
        pattern = patterns[(index - 1) % len(patterns)]
        offset = offsets[(index - 1) // len(patterns)]
        at = base + index * period + offset - lead
        host = hosts[index % len(hosts)]
        other = hosts[(index + 1) % len(hosts)]
        mask = env.rng.getrandbits(LINE_BYTES) | 1
        schedule.append((at, pattern, host, other, addr, mask))

    for at, pattern, host, other, addr, mask in schedule:
        await env.wait_for(lambda: env.cycle >= at - 24, 100000, "request time")
        if pattern == "partial-read":
            env.request(host, Op.WRITE_PARTIAL, addr, byte_en=mask, not_before=at)
            env.request(host, Op.READ, addr, not_before=at + 1)
        elif pattern == "read-partial":
            env.request(host, Op.READ, addr, not_before=at)
            env.request(host, Op.WRITE_PARTIAL, addr, byte_en=mask, not_before=at + 1)
        elif pattern == "write-partial-read":
            env.request(host, Op.WRITE, addr, not_before=at - 20)
            env.request(host, Op.WRITE_PARTIAL, addr, byte_en=mask, not_before=at)
            env.request(host, Op.READ, addr, not_before=at + 1)
        elif pattern == "same-cycle":
            env.request(host, Op.WRITE_PARTIAL, addr, byte_en=mask, port=0, not_before=at)
            env.request(host, Op.READ, addr, port=1, not_before=at)
        else:
            env.request(host, Op.READ, addr, port=0, not_before=at)
            env.request(other, Op.WRITE_PARTIAL, addr, byte_en=mask, port=1, not_before=at)
    await env.drain()
    await env.wait_cycles(2 * period)
    await log.stop_scrub()
    await env.wait_cycles(LOG_LATENCY)

    # The DRAM must hold exactly what the hosts wrote, merged on the corrected line
    for addr in lines:
        env.request(hosts[0], Op.READ, addr)
    await env.drain()
    idle_wait = env.cycle
    while not (await env.read(REG_STATUS)) & STATUS_IDLE:
        if env.cycle - idle_wait > 2000:
            raise WatchdogError("STATUS.IDLE not set 2,000 cycles after the read-back")
        await env.wait_cycles(16)
    wrong = []
    for addr in lines[1:]:
        line = env.model.expected_line(addr)
        assert line is not None, f"the model has no single value for line 0x{addr:x}"
        if stored(env, addr) != list(rs.encode_line(line)):
            wrong.append(hex(addr))
    accesses = {}
    for addr in lines[1:]:
        location = dram_location(env, addr)
        accesses[addr] = (len(tap.since(mark, sub, "RD", location)), len(tap.since(mark, sub, "WR", location)))
    figure(dut, "scrub_race", lines=count, rd_wr_per_line=sorted(set(accesses.values())))
    assert not wrong, f"{len(wrong)} lines hold the wrong burst in the DRAM: {wrong[:4]}"
    await env.finish()


def stream_hosts(env, hosts, starts=None, avoid_row=None):
    """2:1 read/write streams from every host, six requests deep. Each host
    streams from random lines of its own granule, from the read and write
    start lines that starts gives in that granule, or, where starts gives
    one line, from that line address as one stream with every third line
    written. No host line may fall in row avoid_row, whose RDs the caller
    counts. Returns the feed hook, already installed, and the list of
    response cycles."""
    granule_lines = 1 << 22
    shared = starts is not None and isinstance(starts[hosts[0]], int)
    if starts is None:
        read_at = {host: env.line_address(host, env.rng.randrange(granule_lines // 2)) for host in hosts}
        write_at = {host: env.line_address(host, env.rng.randrange(granule_lines // 2, granule_lines - 8192))
                    for host in hosts}
    elif shared:
        read_at = {host: starts[host] for host in hosts}
        write_at = read_at
    else:
        read_at = {host: env.line_address(host, starts[host][0]) for host in hosts}
        write_at = {host: env.line_address(host, starts[host][1]) for host in hosts}
    issued = {host: 0 for host in hosts}
    served = []
    env.scoreboard.listeners.append(lambda request: served.append(request.response_cycle))
    queues = env.link.queues
    fills = {host: bytes([host]) * LINE_BYTES for host in hosts}

    def make(host):
        issued[host] += 1
        addr = write_at[host] if issued[host] % 3 == 0 else read_at[host]
        if avoid_row is not None and env.location(addr).row == avoid_row:
            raise ValueError(f"host {host} line 0x{addr:x} falls in the counted row 0x{avoid_row:x}")
        if issued[host] % 3 == 0:
            env.request(host, Op.WRITE, write_at[host], data=fills[host])
            write_at[host] += 1
        else:
            env.request(host, Op.READ, read_at[host])
            read_at[host] += 1

    def feed(edge):
        for host in hosts:
            while len(queues[host]) < 6:
                make(host)

    env.drive_hooks.append(feed)
    return feed, served


async def stop_streams(env, feed, log):
    env.drive_hooks.remove(feed)
    for queue in env.link.queues:
        queue.clear()
    await log.stop_scrub()
    await env.drain()


async def check_scrub_rate(dut, period):
    """2:1 read/write streams from every host, with the scrub off, at the
    period and off again. The scrub rate follows the period and the hosts
    keep their bandwidth."""
    env, log = await bring_up_untapped(dut, refresh=False)
    feed, served = stream_hosts(env, hosts_of(env))
    window = 2500
    await env.wait_cycles(600)
    results = {}
    for name, scrub_period in (("off", None), ("on", period), ("off_again", None)):
        if scrub_period is None:
            await log.stop_scrub()
        else:
            await log.start_scrub(scrub_period, 0, 0xFFFF)
        await env.wait_cycles(100)
        before = await log.scrub_counts()
        start = env.cycle
        await env.wait_cycles(window)
        after = await log.scrub_counts()
        span = env.cycle - start
        lines = sum(1 for cycle in served if start <= cycle < start + window)
        results[name] = (lines / window, [(b - a) & 0xFFFFFFFF for a, b in zip(before, after)], span)
    await stop_streams(env, feed, log)

    baseline = (results["off"][0] + results["off_again"][0]) / 2
    noise = abs(results["off"][0] - results["off_again"][0]) / baseline
    figure(dut, f"scrub_bandwidth_period_{period}",
           **{f"{name}_lines_per_cycle": f"{value[0]:.3f}" for name, value in results.items()},
           noise=f"{noise:.3f}", scrubs="/".join(map(str, results["on"][1])))
    assert not any(results["off"][1]), f"scrubs counted before the scrub was on: {results['off'][1]}"
    age_cap = env.model.registers.reset_value(REG_SCHED_AGE_CAP)
    lines, counts, span = results["on"]
    most = span // period + 2
    least = max(span // (period + 2 * age_cap) - 1, 1)
    for sub, count in enumerate(counts):
        assert least <= count <= most, \
            f"{count} scrubs of subchannel {sub} in {span} cycles at period {period}, " \
            f"expected {least} to {most}"
    # One clean scrub takes a RD burst, two data cycles per period
    tolerance = 2 / period + 0.03
    assert lines >= baseline * (1 - tolerance) or not env.default_build, \
        f"hosts got {lines:.3f} lines per cycle at period {period}, {baseline:.3f} with " \
        f"the scrub off, tolerance {tolerance:.1%}"
    await env.finish()


async def bring_up_untapped(dut, **setup):
    """As bring_up, without the DRAM tap, for cases that judge only counts
    and responses."""
    env = MchEnv(dut)
    await env.start()
    await env.setup(**setup)
    return env, LogReader(env)


# The two periods run as cases of their own, so that they can run side by side
@cocotb.test()
async def test_scrub_rate_period_64(dut):
    """Scrub rate and host bandwidth at the small scrub period."""
    await check_scrub_rate(dut, 64)


@cocotb.test()
async def test_scrub_rate_period_1024(dut):
    """Scrub rate and host bandwidth at the large scrub period."""
    await check_scrub_rate(dut, 1024)


@cocotb.test()
async def test_scrub_period_under_load(dut):
    """The same streams with the scrub at period 64 and refresh off, counted
    as in the case with refresh on below. A placed scrub goes ahead of host
    requests, and a late one holds back the host requests of its subchannel
    until it is placed, so every subchannel must finish at least
    2,500 / 64 - 1 scrubs in every window of 2,500 cycles."""
    await scrub_every_window(dut, refresh=False)


@cocotb.test()
async def test_scrub_period_every_window_with_refresh(dut):
    """The same streams from a random start with the scrub at period 64 and
    refresh on. After the first 2,000 cycles, four windows of 2,500 cycles
    each must hold at least 2,500 / 64 - 1 scrub RDs on every subchannel.
    The walk stays in one row of the shared granule, which no stream
    touches, so its RDs are told apart at the PHY port."""
    await scrub_every_window(dut)


# Start states that gave the lowest windows on the default build. The case
# name sets the start state, so these names must not change.

@cocotb.test()
async def test_scrub_period_every_window_with_refresh_g(dut):
    """As above, from another start state."""
    await scrub_every_window(dut)


@cocotb.test()
async def test_scrub_period_every_window_with_refresh_l(dut):
    """As above, from another start state."""
    await scrub_every_window(dut)


# The streams of these two start at the lines of the lowest state found for
# each build, and the case name still sets the flop values at the start.

@cocotb.test()
async def test_scrub_period_every_window_with_refresh_worst(dut):
    """As above, from the stream start lines named scrub_period_worst."""
    await scrub_every_window(dut, starts="scrub_period_worst")


@cocotb.test()
async def test_scrub_period_under_load_worst(dut):
    """As above with refresh off, from the same stream start lines."""
    await scrub_every_window(dut, refresh=False, starts="scrub_period_worst")


async def scrub_every_window(dut, refresh=True, starts=None):
    env, tap, log = await bring_up(dut, refresh=refresh)
    period = 64
    window = 2500
    windows = 4
    least = math.ceil(window / period - 1)
    row = walk_row(env, SHARED_GRANULE)
    hosts = hosts_of(env)
    lines = None
    if starts is not None:
        state = cases.stream_starts(starts, build_name(env), len(hosts))
        lines = state.lines
        # Host h owns granules granules * h on, as in the run the state came from
        if state.granules > 1:
            for host in hosts:
                await env.set_extent(host, state.granules * host, state.granules * host + state.granules - 1, host)
    feed, _ = stream_hosts(env, hosts, lines, avoid_row=row)
    await log.start_scrub(period, row, row)
    begin = env.cycle + 2000
    await env.wait_cycles(2000)
    # Scrubs ended in each window, from SCRUB_COUNT read at its edges, as a
    # second figure beside the scrub RDs that the case judges
    ended = []
    before = await log.scrub_counts()
    for index in range(windows):
        await env.wait_cycles(begin + (index + 1) * window - env.cycle)
        after = await log.scrub_counts()
        ended.append([(b - a) & 0xFFFFFFFF for a, b in zip(before, after)])
        before = after
    debt = await env.refresh_debts()
    await stop_streams(env, feed, log)

    counts = [[0] * env.num_subch for _ in range(windows)]
    for access in tap.since(0, command="RD"):
        if access.location[2] != row or access.cycle < begin:
            continue
        index = (access.cycle - begin) // window
        if index < windows:
            counts[index][access.sub] += 1
    end = begin + windows * window
    refreshes = [sum(1 for record in dimm.commands if record.executed and begin <= record.cycle < end
                     and record.command.cmd in (Cmd.REFAB, Cmd.REFSB)) for dimm in env.dimms]
    worst = min(min(row_counts) for row_counts in counts)
    worst_ended = min(min(row_counts) for row_counts in ended)
    name = "scrub_every_window" if refresh else "scrub_period_under_load"
    figure(dut, name, period=period, window=window, least=least, refresh=int(refresh),
           starts=starts or "random", scrubs=" ".join("/".join(map(str, row_counts)) for row_counts in counts),
           worst=worst, ended=" ".join("/".join(map(str, row_counts)) for row_counts in ended),
           worst_ended=worst_ended, debt_at_end="/".join(map(str, debt)), refreshes_in_windows="/".join(map(str, refreshes)))
    short = [f"window {index} subchannel {sub}: {count}" for index, row_counts in enumerate(counts)
             for sub, count in enumerate(row_counts) if count < least]
    assert not short, f"scrub RDs below {least} per {window} cycles at period {period} with refresh " \
        f"{'on' if refresh else 'off'}: " + ", ".join(short)
    await env.finish()


def build_name(env):
    if env.default_build:
        return "default"
    if (env.num_hosts, env.num_channels, env.queue_depth) == (1, 1, 8):
        return "small"
    return f"{env.num_hosts}_hosts_{env.num_channels}_channels_depth_{env.queue_depth}"


# Late scrubs against disable and failure

async def stop_feed(env, feed):
    env.drive_hooks.remove(feed)
    for queue in env.link.queues:
        queue.clear()


@cocotb.test()
async def test_scrub_disable_while_late(dut):
    """2:1 streams from every host with the scrub at period 1, where a late
    scrub waits for its entry after every scrub. In each round software sets
    SCRUB_CTRL.ENABLE, clears it again after a random 24 to 87 cycles, and the
    streams stop. Every request sent so far must then be answered. A hold on
    host requests that outlived the dropped scrub would keep the subchannel's
    requests, and with them their hosts' credits, for good."""
    env, log = await bring_up_untapped(dut, refresh=False)
    await env.write(REG_SCRUB_PERIOD, LATE_PERIOD)
    await env.write(REG_SCRUB_ROWS, scrub_rows_word(0, 0xFFFF))
    rounds = 16 if env.default_build else 40
    before = await log.scrub_counts()
    feed, _ = stream_hosts(env, hosts_of(env))
    drains = []
    for index in range(rounds):
        if index:
            env.drive_hooks.append(feed)
        await env.write(REG_SCRUB_CTRL, 1)
        await env.wait_cycles(env.rng.randrange(24, 88))
        await env.write(REG_SCRUB_CTRL, 0)
        await stop_feed(env, feed)
        start = env.cycle
        await env.drain(2000)
        drains.append(env.cycle - start)
    after = await log.scrub_counts()
    counts = [(b - a) & 0xFFFFFFFF for a, b in zip(before, after)]
    figure(dut, "scrub_disable_while_late", rounds=rounds, scrubs="/".join(map(str, counts)),
           longest_drain=max(drains))
    assert all(counts), f"scrubs per subchannel {counts}: a subchannel never scrubbed"
    await env.finish()


@cocotb.test()
async def test_scrub_failed_while_late(dut):
    """2:1 streams from every host with the scrub at period 1 on every
    subchannel. The DIMM model gives one command of the last subchannel a
    parity error on every replay until the retry limit fails it, while
    traffic between the replays keeps scrubs ending and late scrubs waiting.
    The streams go on for 1,000 cycles after the failure is read. Every
    request must be answered, those of the failed subchannel POISON or
    ERROR, and the other subchannels must keep scrubbing."""
    env = await bring_up_alert(dut, refresh=False)
    log = LogReader(env)
    sub = env.num_subch - 1
    feed, served = stream_hosts(env, hosts_of(env))
    await log.start_scrub(LATE_PERIOD, 0, 0xFFFF)
    await env.wait_cycles(400)

    faulty = []

    def same_command(command, cycle, slot):
        if not faulty:
            faulty.append(command)
        return command == faulty[0]

    env.model.may_fail(sub, env.cycle)
    dimm = env.dimms[sub]
    dimm.inject_parity_error(same_command, count=env.retry_limit)
    bound = 2 * RESUME_BOUND * env.retry_limit + 800
    env.watchdog_limit = 2 * bound
    seen = await wait_failed(env, sub, bound)
    env.model.failure_read(sub, seen)
    dimm.disarm_refresh_check()
    scrubbed = await log.scrub_counts()
    answered = len(served)
    await env.wait_cycles(1000)
    after = await log.scrub_counts()
    answered_after = len(served) - answered
    await stop_streams(env, feed, log)

    runs = [r.cycle for r in dimm.commands if faulty and r.command == faulty[0]]
    figure(dut, "scrub_failed_while_late", failed_seen=seen, faulty_runs=len(runs),
           answered_after_failure=answered_after, scrubs_before="/".join(map(str, scrubbed)),
           scrubs_after="/".join(map(str, after)))
    assert len(runs) >= env.retry_limit, f"the faulty command ran {len(runs)} times, limit {env.retry_limit}"
    assert answered_after > 0, "no request answered in the 1,000 cycles after the failure"
    for other in range(env.num_subch):
        if other != sub:
            assert after[other] > scrubbed[other], f"subchannel {other} stopped scrubbing"
    await finish_alert(env)


@cocotb.test()
async def test_row_hammer_record_of_scrub(dut):
    """Row-hammer limit 1 and no host traffic, so the first ACT of each walk
    row, which a scrub places, makes the row hot. Every row-hammer record
    must name the walk row of its subchannel, with SOURCE 2 (scrub) and
    HOST 0."""
    env, tap, log = await bring_up(dut, refresh=False)
    await env.write(REG_RH_LIMIT, 1)
    await env.write(REG_RH_CLEAR_PERIOD, 0)
    await env.write(REG_RH_CTRL, RH_ENABLE)
    row = walk_row(env)
    for sub in range(env.num_subch):
        env.preload(walk_line(env, sub, row, 0))
        env.preload(walk_line(env, sub, row, 1))
    mark = tap.mark()
    await log.start_scrub(200, row, row)
    for sub in range(env.num_subch):
        await wait_scrub_read(env, tap, sub, dram_location(env, walk_line(env, sub, row, 0)), mark, 1000)
    await log.stop_scrub()
    await wait_quiet(env)

    records = await log.pop_all()
    hammer = [r for r in records if r.kind == KIND_ROW_HAMMER]
    figure(dut, "row_hammer_record_of_scrub", records=len(records),
           sources="/".join(str(r.source) for r in hammer))
    assert {r.sub for r in hammer} == set(range(env.num_subch)), \
        f"row-hammer records {[str(r) for r in hammer]}, expected one per subchannel"
    for record in hammer:
        assert record.row == row and record.host == 0, f"row-hammer record {record}, expected row {row} host 0"
        assert record.source == SOURCE_SCRUB, \
            f"row-hammer record {record} of a scrub's ACT gives source {record.source}, expected {SOURCE_SCRUB}"
    await env.finish()


# Error log

@cocotb.test()
async def test_chip_threshold(dut):
    """A stuck chip reached by host reads and scrubs is counted until the log
    marks it failed at ERROR_THRESHOLD. Reads then decode it as an erasure,
    and a second bad chip is reported as POISON."""
    env, tap, log = await bring_up(dut, refresh=False)
    hosts = hosts_of(env)
    sub = 0
    chip = 5
    threshold = 6
    period = 64
    row = walk_row(env, SHARED_GRANULE)
    walked = [walk_line(env, sub, row, index) for index in range(8)]
    others = other_lines(env, sub, SHARED_GRANULE, 8, start=4096)
    for addr in walked + others:
        env.preload(addr)
    await env.write(REG_ERROR_THRESHOLD, threshold)
    await env.write(REG_IRQ_ENABLE, IRQ_CHIP_FAILED)
    env.dimms[sub].inject_stuck_chip(chip, 1)
    mark = tap.mark()
    await log.start_scrub(period, row, row)

    # Host reads one at a time, the scrub runs beside them
    readers = {}
    history = []
    failed = None
    for index, addr in enumerate(others * 3):
        host = hosts[index % len(hosts)]
        readers.setdefault(addr, set()).add(host)
        request = env.request(host, Op.READ, addr)
        await env.wait_for(lambda: request.response_cycle is not None, 2000, "read answered")
        poll = env.cycle
        count = (await log.chip_errors(sub))[chip]
        events = [a for a, f in tap.events(mark, sub) if f.chip == chip]
        settled = [a for a in events if a.cycle < poll - LOG_LATENCY]
        history.append(count)
        failed = await log.failed_chip(sub)
        if failed is None:
            assert len(settled) <= count <= len(events), \
                f"CHIP_ERRORS[{sub}][{chip}] {count} with {len(events)} corrected RDs, " \
                f"{len(settled)} of them long done"
            assert count < threshold or len(settled) < threshold, \
                f"CHIP_ERRORS at {count}, threshold {threshold}, and no chip marked"
        else:
            break
        await env.wait_cycles(24)
    assert failed == chip, f"FAILED_CHIP[{sub}] names {failed}, expected chip {chip} marked"
    assert history == sorted(history), f"CHIP_ERRORS went down: {history}"
    marked_at = env.cycle
    status = await env.read(REG_IRQ_STATUS)
    assert status & IRQ_CHIP_FAILED, f"IRQ_STATUS 0x{status:02x} without CHIP_FAILED"
    await env.wait_cycles(2)
    assert irq_pin(env) == 1, "mc_cpu_irq_o low with CHIP_FAILED set and enabled"
    await wait_quiet(env)
    frozen = (await log.chip_errors(sub))[chip]
    corrected_before = len([a for a, f in tap.events(mark, sub) if f.chip == chip and a.cycle < marked_at])
    assert threshold <= frozen <= corrected_before, \
        f"CHIP_ERRORS {frozen} at the mark, threshold {threshold}, {corrected_before} corrected RDs"

    # Erasure mode: every line reads back correctly and nothing more is counted
    erased = tap.mark()
    for repeat in range(2):
        for index, addr in enumerate(walked + others):
            host = hosts[index % len(hosts)]
            readers.setdefault(addr, set()).add(host)
            env.request(host, Op.READ, addr)
    await wait_quiet(env)
    later = (await log.chip_errors(sub))[chip]
    assert later == frozen, f"CHIP_ERRORS moved from {frozen} to {later} in erasure mode"
    assert len(tap.since(erased, sub, "RD")) >= 2 * len(walked + others)

    # A second bad chip
    await log.stop_scrub()
    second = tap.mark()
    env.dimms[sub].inject_single_bit(2, 6, 1, every_read=True)
    env.model.fault_start(sub, env.cycle)
    reads = [env.request(hosts[0], Op.READ, addr) for addr in others]
    await wait_quiet(env)
    env.dimms[sub].clear_faults()
    env.model.fault_end(sub, env.cycle)
    good = [r for r in reads if r.status != Status.POISON]
    assert not good, f"{len(good)} reads with a second bad chip came back {good[0].status}"
    readers.update({addr: readers.get(addr, set()) | {hosts[0]} for addr in others})

    # Every record is one of the events, in order, and the rest were lost
    candidates = []
    for access in tap.since(mark, sub, "RD"):
        before = access.finding()
        after = access.finding(chip)
        if access.cycle < marked_at - LOG_LATENCY - 200:
            findings = {before}
        elif access.cycle > marked_at + 8:
            findings = {after}
        else:
            findings = {before, after}
        # The walk goes on past the preloaded lines into lines nobody wrote
        sources = {SOURCE_HOST}
        if access.location[2] == row:
            sources.add(SOURCE_SCRUB)
        hosts_read = set()
        for addr, who in readers.items():
            if dram_location(env, addr) == access.location:
                hosts_read |= who
        if findings != {None}:
            candidates.append((access, findings, sources, hosts_read))
    in_queue, lost = await log.record_status()
    records = await log.pop_all()
    definite = sum(1 for c in candidates if None not in c[1])
    figure(dut, "chip_threshold", chip_errors=frozen, records=len(records), lost=lost,
           events=f"{definite}..{len(candidates)}", second_chip_reads=len(reads),
           uncorrectable_events=len(tap.events(second, sub, failed_chip=chip)))
    assert len(records) == in_queue
    assert definite <= in_queue + lost <= len(candidates), \
        f"{in_queue} records and {lost} lost for {definite} to {len(candidates)} events"
    problems = match_records(records, candidates, {sub})
    assert not problems, "\n".join(problems[:5])
    await env.write(REG_FAILED_CHIP + 4 * sub, 0)
    await env.finish()


@cocotb.test()
async def test_chip_marked_with_reads_in_flight(dut):
    """A chip is marked failed while reads of it are in flight, first by
    software with hardware marking off and then by the threshold. Every read
    is corrected, and only hardware marking sets IRQ_STATUS.CHIP_FAILED."""
    env, tap, log = await bring_up(dut)
    hosts = hosts_of(env)
    t_cl = TIMING_RESET["T_CL"]

    # Software mark
    sub, chip = 0, 4
    await env.write(REG_ERROR_THRESHOLD, 0)
    lines = other_lines(env, sub, SHARED_GRANULE, 32, start=1024)
    for addr in lines:
        env.preload(addr)
    env.dimms[sub].inject_stuck_chip(chip, 0)
    mark = tap.mark()
    for repeat in range(3):
        for index, addr in enumerate(lines):
            env.request(hosts[index % len(hosts)], Op.READ, addr)
    await env.wait_cycles(60)
    in_flight = len(env.scoreboard.outstanding)
    assert in_flight, "no read in flight when FAILED_CHIP was written"
    access = await env.apb.write(REG_FAILED_CHIP + 4 * sub, FAILED_VALID | chip)
    written = access.done_cycle
    await wait_quiet(env)
    first_beat = [(a, (a.clock + t_cl) // 4) for a in tap.since(mark, sub, "RD")]
    old_mode = [a for a, beat in first_beat if beat < written - 3 and a.finding() is not None]
    unsure = [a for a, beat in first_beat if written - 3 <= beat <= written + 3
              and a.finding() is not None]
    count = (await log.chip_errors(sub))[chip]
    status = await env.read(REG_IRQ_STATUS)
    figure(dut, "software_mark", in_flight=in_flight, counted=count, old_mode=len(old_mode),
           unsure=len(unsure))
    assert len(old_mode) <= count <= len(old_mode) + len(unsure), \
        f"CHIP_ERRORS[{sub}][{chip}] {count}, {len(old_mode)} bursts began before the mark " \
        f"and {len(unsure)} around it"
    assert not status & IRQ_CHIP_FAILED, "a software mark set IRQ_STATUS.CHIP_FAILED"
    assert await log.failed_chip(sub) == chip

    # Threshold mark
    sub, chip, threshold = 1, 7, 20
    await env.write(REG_ERROR_THRESHOLD, threshold)
    await env.write(REG_IRQ_ENABLE, IRQ_CHIP_FAILED)
    lines = other_lines(env, sub, SHARED_GRANULE, 32, start=1024)
    for addr in lines:
        env.preload(addr)
    env.dimms[sub].inject_stuck_chip(chip, 1)
    mark = tap.mark()
    for repeat in range(3):
        for index, addr in enumerate(lines):
            env.request(hosts[index % len(hosts)], Op.READ, addr)
    await wait_quiet(env)
    corrected = [a for a, f in tap.events(mark, sub) if f.chip == chip]
    count = (await log.chip_errors(sub))[chip]
    failed = await log.failed_chip(sub)
    status = await env.read(REG_IRQ_STATUS)
    figure(dut, "threshold_mark", counted=count, corrected_rds=len(corrected), reads=3 * len(lines))
    assert failed == chip, f"FAILED_CHIP[{sub}] names {failed} after {count} corrected lines"
    assert threshold <= count < len(corrected), \
        f"CHIP_ERRORS {count} with threshold {threshold} and {len(corrected)} corrected RDs"
    assert status & IRQ_CHIP_FAILED, f"IRQ_STATUS 0x{status:02x} without CHIP_FAILED"
    assert irq_pin(env) == 1
    await env.write(REG_IRQ_STATUS, IRQ_CHIP_FAILED)
    await env.wait_cycles(2)
    assert not (await env.read(REG_IRQ_STATUS)) & IRQ_CHIP_FAILED, "W1C left CHIP_FAILED set"
    assert irq_pin(env) == 0, "mc_cpu_irq_o high after CHIP_FAILED was cleared"

    # A second chip in either subchannel gives POISON
    for target in (0, 1):
        env.dimms[target].inject_single_bit(2, 3, 1, every_read=True)
        env.model.fault_start(target, env.cycle)
    reads = [env.request(hosts[0], Op.READ, addr)
             for target in (0, 1) for addr in other_lines(env, target, SHARED_GRANULE, 8, start=1024)]
    await env.drain()
    for target in (0, 1):
        env.dimms[target].clear_faults()
        env.model.fault_end(target, env.cycle)
    good = [r for r in reads if r.status != Status.POISON]
    assert not good, f"{len(good)} of {len(reads)} reads with a second bad chip were not POISON"
    for target in (0, 1):
        await env.write(REG_FAILED_CHIP + 4 * target, 0)
    await env.finish()


@cocotb.test()
async def test_record_queue(dut):
    """More corrected reads than the record queue holds. The first 32 stay,
    the rest are counted as lost, and every record is checked field by field
    and popped. IRQ_STATUS.RECORD follows IRQ_ENABLE and is cleared by W1C."""
    env, tap, log = await bring_up(dut, refresh=False)
    hosts = hosts_of(env)
    sub = env.num_subch - 1
    await env.write(REG_ERROR_THRESHOLD, 0)
    lines = other_lines(env, sub, SHARED_GRANULE, 40, start=2048)
    chip_of = {}
    for index, addr in enumerate(lines):
        chip_of[addr] = index % rs.NUM_CHIPS
        preload_corrupt(env, addr, single_bit(index % rs.NUM_CHIPS, (3 * index) % 16, index % 4))
    mark = tap.mark()
    readers = {}
    for index, addr in enumerate(lines):
        host = hosts[index % len(hosts)]
        readers[addr] = {host}
        env.request(host, Op.READ, addr)
    await wait_quiet(env)

    events = tap.events(mark, sub)
    assert len(events) == len(lines), f"{len(events)} events at the DIMM for {len(lines)} reads"
    in_queue, lost = await log.record_status()
    overflow = await log.event_overflow()
    assert overflow == [0] * env.num_subch, f"EVENT_OVERFLOW {overflow} from one subchannel"
    assert (in_queue, lost) == (RECORD_DEPTH, len(lines) - RECORD_DEPTH), \
        f"RECORD_STATUS holds {in_queue} and lost {lost} after {len(lines)} events"
    counts = await log.chip_errors(sub)
    assert counts == [len(lines) // rs.NUM_CHIPS] * rs.NUM_CHIPS, f"CHIP_ERRORS[{sub}] {counts}"

    # Interrupt
    status = await env.read(REG_IRQ_STATUS)
    assert status & IRQ_RECORD, f"IRQ_STATUS 0x{status:02x} without RECORD"
    assert irq_pin(env) == 0, "mc_cpu_irq_o high with IRQ_ENABLE clear"
    await env.write(REG_IRQ_ENABLE, IRQ_RECORD)
    await env.wait_cycles(2)
    assert irq_pin(env) == 1, "mc_cpu_irq_o low with RECORD set and enabled"
    await env.write(REG_IRQ_STATUS, ~IRQ_RECORD & 0x3F)
    await env.wait_cycles(2)
    assert irq_pin(env) == 1 and (await env.read(REG_IRQ_STATUS)) & IRQ_RECORD, \
        "writing 0 to the RECORD bit cleared it"
    await env.write(REG_IRQ_STATUS, IRQ_RECORD)
    await env.wait_cycles(2)
    assert not (await env.read(REG_IRQ_STATUS)) & IRQ_RECORD, "W1C left RECORD set"
    assert irq_pin(env) == 0, "mc_cpu_irq_o high after RECORD was cleared"

    # Records in order, popped one at a time
    for index in range(RECORD_DEPTH):
        info, record = await log.head()
        access, finding = events[index]
        addr = next(a for a in lines if dram_location(env, a) == access.location)
        assert record is not None, f"queue empty after {index} pops"
        assert record.sub == sub and record.location == access.location \
            and record.source == SOURCE_HOST and record.host in readers[addr] \
            and record_matches(record, finding) and record.kind == KIND_CORRECTED \
            and record.chip == chip_of[addr] and record.line == addr, \
            f"record {index}: {record}, expected {access.location} {finding} from host " \
            f"{sorted(readers[addr])} for line 0x{addr:x}"
        await env.write(REG_RECORD_POP, 1)
        assert await log.record_status() == (RECORD_DEPTH - index - 1, len(lines) - RECORD_DEPTH)
    assert await env.read(REG_RECORD_INFO) == 0, "RECORD_INFO not 0 with the queue empty"
    await env.write(REG_RECORD_POP, 1)
    assert await log.record_status() == (0, len(lines) - RECORD_DEPTH), "pop of an empty queue"
    assert not (await env.read(REG_IRQ_STATUS)) & IRQ_RECORD

    # The old line of a partial write gives a record, which raises the interrupt again
    fresh = other_lines(env, sub, SHARED_GRANULE, 41, start=2048)[-1]
    preload_corrupt(env, fresh, single_bit(7, 2, 1))
    writer = hosts[-1]
    merge_mark = tap.mark()
    env.request(writer, Op.WRITE_PARTIAL, fresh, byte_en=0x00FF00FF00FF00FF)
    await wait_quiet(env)
    assert await log.record_status() == (1, len(lines) - RECORD_DEPTH)
    assert irq_pin(env) == 1, "a new record did not raise mc_cpu_irq_o"
    merges = tap.events(merge_mark, sub)
    assert len(merges) == 1, f"{len(merges)} events for one partial write"
    access, finding = merges[0]
    _, record = await log.head()
    assert record.source == SOURCE_MERGE and record.host == writer and record.sub == sub \
        and record.location == access.location and record.chip == 7 and record.line == fresh \
        and record_matches(record, finding), f"merge record {record}, expected {finding} for 0x{fresh:x}"
    await log.pop_all()
    env.request(writer, Op.READ, fresh)
    await env.write(REG_IRQ_STATUS, IRQ_RECORD)
    for chip in range(rs.NUM_CHIPS):
        await env.write(chip_errors_offset(sub, chip), env.rng.getrandbits(16))
    assert await log.chip_errors(sub) == [0] * rs.NUM_CHIPS, "a write did not clear CHIP_ERRORS"
    await env.finish()


@cocotb.test()
async def test_event_overflow(dut):
    """Every subchannel has a stuck chip and all hosts read back to back, so
    events arrive faster than the log takes them. Each event ends as a record,
    a lost record or an EVENT_OVERFLOW count."""
    env, tap, log = await bring_up(dut, refresh=False)
    hosts = hosts_of(env)
    await env.write(REG_ERROR_THRESHOLD, 0)
    per_host = max(96 // len(hosts), 24)
    lines = {host: [env.line_address(SHARED_GRANULE, 64 + len(hosts) * index + host)
                    for index in range(per_host)] for host in hosts}
    for host_lines in lines.values():
        for addr in host_lines:
            env.preload(addr)
    for dimm in env.dimms:
        dimm.inject_stuck_chip(3, 1)
    mark = tap.mark()
    for index in range(per_host):
        for host in hosts:
            env.request(host, Op.READ, lines[host][index])
    await wait_quiet(env)
    for dimm in env.dimms:
        dimm.clear_faults()

    events = tap.events(mark)
    in_queue, lost = await log.record_status()
    overflow = await log.event_overflow()
    per_sub = [sum(1 for a, _ in events if a.sub == sub) for sub in range(env.num_subch)]
    figure(dut, "event_overflow", events="/".join(map(str, per_sub)), records=in_queue, lost=lost,
           overflow="/".join(map(str, overflow)))
    assert max(per_sub) < 255, "too many events for the saturating counters"
    assert in_queue + lost + sum(overflow) == len(events), \
        f"{len(events)} events but {in_queue} records, {lost} lost and {sum(overflow)} dropped"
    for sub in range(env.num_subch):
        assert overflow[sub] <= per_sub[sub]
    counts = [(await log.chip_errors(sub))[3] for sub in range(env.num_subch)]
    assert counts == per_sub, f"CHIP_ERRORS of chip 3 {counts}, events {per_sub}"
    if env.default_build:
        assert sum(overflow) > 0, "no event found its FIFO full"
    readers = {}
    for host, host_lines in lines.items():
        for addr in host_lines:
            readers.setdefault((env.location(addr).sub, dram_location(env, addr)), set()).add(host)
    candidates = [(a, {f, None}, {SOURCE_HOST}, readers.get((a.sub, a.location), set()))
                  for a, f in events]
    records = await log.pop_all()
    problems = match_records(records, candidates)
    assert not problems, "\n".join(problems[:5])
    await env.finish()


# Reset

@cocotb.test()
async def test_scrub_reset_first_cycles(dut):
    """Reset lands between the scrub RD of a corrected line and its write-back,
    with host reads in flight. An APB read and a host read go out in the first
    cycles after reset, every log register is back at its reset value, and
    the walk starts again at column 0 of row FIRST."""
    env, tap, log = await bring_up(dut, refresh=False)
    hosts = hosts_of(env)
    sub = 0
    period = 32
    row = walk_row(env)
    walked = [walk_line(env, sub, row, index) for index in range(6)]
    data = {}
    for index, addr in enumerate(walked):
        if index == 3:
            data[addr], _ = preload_corrupt(env, addr, single_bit(8, 9, 3))
        else:
            data[addr] = env.preload(addr)
    traffic = other_lines(env, sub, SHARED_GRANULE, 16, start=8192)
    for addr in traffic:
        env.preload(addr)
    target = dram_location(env, walked[3])

    mark = tap.mark()
    await log.start_scrub(period, row, row)
    await env.wait_cycles(2 * period)
    for index in range(48):
        env.request(hosts[index % len(hosts)], Op.READ, traffic[index % len(traffic)])
    await wait_scrub_read(env, tap, sub, target, mark, 8 * period + 2000)
    assert env.scoreboard.outstanding, "no host read in flight at the reset"

    holder = {}

    def queue_first():
        holder["count"] = env.apb.submit(REG_SCRUB_COUNT + 4 * sub, False)
        holder["extent"] = env.apb.submit(REG_POOL_EXTENT + 4 * 16, True, extent_word(
            SHARED_GRANULE, SHARED_GRANULE, 0))
        holder["id"] = env.apb.submit(REG_ID, False)
        env.link.next_tag = [(tag + 0x8000) & 0xFFFF for tag in env.link.next_tag]

    await env.reset(8, before_release=queue_first)
    release = env.reset_release_cycle
    addr = env.line_address(SHARED_GRANULE, 91)
    read = env.request(0, Op.READ, addr, port=0)
    await holder["id"].done.wait()
    await env.wait_cycles(4 + env.model.registers.reset_value(REG_HOST_CREDITS))
    count = holder["count"]
    assert count.setup_cycle == release + 1 and count.done_cycle == release + 2, \
        f"first APB access set up {count.setup_cycle - release} and done " \
        f"{count.done_cycle - release} cycles after reset"
    assert not count.slverr and count.rdata == 0, \
        f"SCRUB_COUNT[{sub}] reads 0x{count.rdata:x} (pslverr {count.slverr}) after reset"
    assert not holder["extent"].slverr
    assert read.accept == release + 3, \
        f"first request accepted {read.accept - release} cycles after reset, expected 3"

    for offset, (reset, _, _) in sorted(log_registers(env.num_subch).items()):
        value = await env.read(offset)
        assert value == reset, f"0x{offset:04x} reads 0x{value:08x} after reset, expected 0x{reset:08x}"
    assert irq_pin(env) == 0

    # Init again, and the walk starts over
    await env.program_init_table()
    await env.run_init()
    await env.drain()
    # The extent is written after the first read was taken, so that read fails
    assert read.status == Status.ERROR, f"first read after reset answered {read.status}"
    await env.default_extents()
    env.preload(addr)
    second = env.request(0, Op.READ, addr, port=0)
    await env.drain()
    assert second.status == Status.OK, f"read after the extent write answered {second.status}"
    assert stored(env, walked[3]) in (list(rs.encode_line(data[walked[3]])),
                                      list(single_bit(8, 9, 3)(rs.encode_line(data[walked[3]])))), \
        "the line under scrub at the reset holds neither its old nor its corrected burst"
    again = tap.mark()
    await log.start_scrub(period, row, row)
    await wait_scrub_read(env, tap, sub, dram_location(env, walked[-1]), again, 8 * period + 2000)
    await env.wait_cycles(LOG_LATENCY)
    await log.stop_scrub()
    walk = [a.location for a in tap.since(again, sub, "RD")]
    assert walk[:len(walked)] == [dram_location(env, a) for a in walked], \
        f"the walk after reset went {walk[:len(walked)]}"
    assert stored(env, walked[3]) == list(rs.encode_line(data[walked[3]])), \
        "the corrected line was not written back after reset"
    records = await log.pop_all()
    assert len(records) == 1 and records[0].location == target and records[0].chip == 8 \
        and records[0].source == SOURCE_SCRUB and records[0].line == walked[3], \
        f"records after reset: {[str(r) for r in records]}, line 0x{walked[3]:x}"
    for addr in walked:
        env.request(hosts[0], Op.READ, addr)
    await env.finish()


# Line address of the records

def sparse_map(num_channels):
    """The reset map with row bit 0 on the line bit of column bit 0, column
    bit 1 on the line bit of row bit 1, and row bit 15 reading as zero. Line
    bits are then shared by two fields or selected by none. With one channel
    the channel field also names the line bit of column bit 2, which it must
    not take, because that field selects nothing there."""
    selects = list(map_reset(num_channels))
    selects[MAP_ROW] = selects[MAP_COL]
    selects[MAP_COL + 1] = selects[MAP_ROW + 1]
    selects[MAP_ROW + 15] = 63
    if num_channels == 1:
        selects[MAP_CHANNEL] = selects[MAP_COL + 2]
    return tuple(selects)


async def wait_idle(env, limit=2000):
    begin = env.cycle
    while not (await env.read(REG_STATUS)) & STATUS_IDLE:
        if env.cycle - begin > limit:
            raise WatchdogError(f"STATUS.IDLE not set {limit} cycles after the last response")
        await env.wait_cycles(16)


async def program_map_idle(env, selects):
    """MAP_SEL may change only while the controller is idle."""
    await env.drain()
    await wait_idle(env)
    await env.program_map(selects)


def spread_lines(env, granule, count, keep_mask):
    """Distinct lines of a granule, with only keep_mask bits of the offset
    set, in as many banks as the map gives the granule."""
    found = []
    seen = set()
    index = 0
    while len(found) < count:
        offset = (index * 0x2461) & keep_mask & (GRANULE_LINES - 1)
        index += 1
        addr = env.line_address(granule, offset)
        where = env.location(addr)
        key = (where.sub, where.bg, where.bank)
        if addr in found or key in seen and index < 4096:
            continue
        seen.add(key)
        found.append(addr)
    return found


async def read_corrupt(env, lines, hosts):
    """Store a single-bit error in every line and read each once. Returns
    the host of each line."""
    readers = {}
    for index, addr in enumerate(lines):
        preload_corrupt(env, addr, single_bit(index % rs.NUM_CHIPS, (5 * index) % 16, index % 4))
    for index, addr in enumerate(lines):
        readers[addr] = hosts[index % len(hosts)]
        env.request(readers[addr], Op.READ, addr)
    await wait_quiet(env)
    return readers


def check_host_records(env, records, readers, expected_line, amap=None):
    """Every line read gives one record that names its location under amap,
    its host and expected_line(line)."""
    amap = env.model.map if amap is None else amap
    by_location = {}
    for addr in readers:
        where = amap.decode(addr)
        by_location[(where.sub, (where.bg, where.bank, where.row, where.col))] = addr
    assert len(records) == len(readers), \
        f"{len(records)} records for {len(readers)} corrected reads: {[str(r) for r in records]}"
    for record in records:
        addr = by_location.get((record.sub, record.location))
        assert addr is not None, f"record {record} names no line that was read"
        assert record.source == SOURCE_HOST and record.kind == KIND_CORRECTED \
            and record.host == readers[addr] and record.line == expected_line(addr), \
            f"record {record}, expected host {readers[addr]} and line 0x{expected_line(addr):x} " \
            f"for a read of 0x{addr:x}"
        del by_location[(record.sub, record.location)]


@cocotb.test()
async def test_record_line_map_change(dut):
    """Corrected reads on every subchannel under the reset map leave records
    waiting in the queue while MAP_SEL is changed to the test plan's
    utilization map. Those records keep the lines of the reset map. Reads
    and a scrub walk under the new map then give the lines of the new map."""
    env, tap, log = await bring_up(dut, refresh=False)
    await env.write(REG_ERROR_THRESHOLD, 0)
    hosts = hosts_of(env)
    reset_selects = tuple(env.model.map.selects)
    first = spread_lines(env, SHARED_GRANULE, 8, GRANULE_LINES - 1)
    first_readers = await read_corrupt(env, first, hosts)
    waiting, lost = await log.record_status()
    assert (waiting, lost) == (len(first), 0), f"RECORD_STATUS {waiting} and {lost} lost"

    streaming = streaming_map(env.num_channels)
    await program_map_idle(env, streaming)
    moved = [addr for addr in first
             if record_line(streaming, env.num_channels, *dram_fields(reset_selects, env, addr)) != addr]
    assert moved, "the new map gives the waiting records the same lines, so the test cannot fail"

    second = spread_lines(env, SHARED_GRANULE, 12, GRANULE_LINES - 1)
    second_readers = await read_corrupt(env, second, hosts)
    sub = env.num_subch - 1
    row = walk_row(env)
    walked = [walk_line(env, sub, row, index) for index in range(4)]
    for index in (1, 3):
        preload_corrupt(env, walked[index], single_bit(2 * index, index, 1))
    mark = tap.mark()
    await log.start_scrub(40, row, row)
    await wait_scrub_read(env, tap, sub, dram_location(env, walked[-1]), mark, 4 * 40 + 2000)
    await env.wait_cycles(LOG_LATENCY)
    await log.stop_scrub()
    await env.wait_cycles(LOG_LATENCY)

    old = []
    for _ in range(len(first)):
        _, record = await log.head(selects=reset_selects)
        assert record is not None, f"queue empty after {len(old)} of the waiting records"
        old.append(record)
        await env.write(REG_RECORD_POP, 1)
    new = await log.pop_all()
    figure(dut, "record_line_map_change", waiting=len(old), moved_by_new_map=len(moved), after=len(new))
    check_host_records(env, old, first_readers, lambda addr: addr, AddressMap(env.num_channels, reset_selects))
    host_records = [r for r in new if r.source == SOURCE_HOST]
    scrub_records = [r for r in new if r.source == SOURCE_SCRUB]
    check_host_records(env, host_records, second_readers, lambda addr: addr)
    assert [(r.sub, r.line, r.host) for r in scrub_records] == [(sub, walked[1], 0), (sub, walked[3], 0)], \
        f"scrub records {[str(r) for r in scrub_records]}, expected lines 0x{walked[1]:x} and 0x{walked[3]:x}"
    await env.finish()


def dram_fields(selects, env, addr):
    """(subchannel, bg, bank, row, col) of a line under selects."""
    where = AddressMap(env.num_channels, selects).decode(addr)
    return where.sub, where.bg, where.bank, where.row, where.col


@cocotb.test()
async def test_record_line_sparse_map(dut):
    """Under a map where some line bits are selected by no field and others
    by two, host reads of lines with the unselected bits set give records
    whose line has those bits clear. The scrub then reads locations that no
    line reaches, where the two fields of a shared bit differ, and the
    lower field gives the bit."""
    env, tap, log = await bring_up(dut, refresh=False)
    await env.write(REG_ERROR_THRESHOLD, 0)
    hosts = hosts_of(env)
    selects = sparse_map(env.num_channels)
    await program_map_idle(env, selects)
    selected = selected_bits(selects, env.num_channels)
    unselected = [bit for bit in range(22) if not selected >> bit & 1]
    assert len(unselected) == 2, f"line bits {unselected} below the granule are selected by no field"

    # Host reads
    bases = spread_lines(env, SHARED_GRANULE, 16, selected)
    lines = []
    for index, addr in enumerate(bases):
        for position, bit in enumerate(unselected):
            if index >> position & 1:
                addr |= 1 << bit
        lines.append(addr)
    readers = await read_corrupt(env, lines, hosts)
    records = await log.pop_all()
    check_host_records(env, records, readers, lambda addr: addr & selected)
    assert sum(1 for addr in lines if addr & selected != addr) >= len(lines) // 2

    # Scrub of a row with bit 1 set and bit 0 clear, at columns 0, 1 and 5
    sub = env.num_subch - 1
    row = granule_row(selects, 0, 42)
    assert row & 3 == 2
    targets = [0, 1, 5]
    for index in targets:
        bg, bank, _, col = walk_position(index, row, row)
        burst = single_bit(3 + index, index, 2)(rs.encode_line(env.random_line()))
        env.dimms[sub].backdoor_write(bg, bank, row, col, burst)
    mark = tap.mark()
    await log.start_scrub(40, row, row)
    await wait_scrub_read(env, tap, sub, walk_position(6, row, row), mark, 7 * 40 + 2000)
    await env.wait_cycles(LOG_LATENCY)
    await log.stop_scrub()
    await env.wait_cycles(LOG_LATENCY)
    records = await log.pop_all()
    assert [(r.sub, r.source, r.location) for r in records] == \
        [(sub, SOURCE_SCRUB, walk_position(index, row, row)) for index in targets], \
        f"scrub records {[str(r) for r in records]}"
    walk_lines = {r.col: r.line for r in records}
    figure(dut, "record_line_sparse_map", host_records=len(lines),
           scrub_lines="/".join(f"0x{walk_lines[col]:x}" for col in targets))
    # Column 0: row bit 1 set and column bit 1 clear share a line bit, the row field wins
    assert walk_lines[0] >> selects[MAP_ROW + 1] & 1, f"column 0 record line 0x{walk_lines[0]:x}"
    # Column 1: row bit 0 clear and column bit 0 set share a line bit, the row field wins
    assert not walk_lines[1] >> selects[MAP_ROW] & 1, f"column 1 record line 0x{walk_lines[1]:x}"
    # Column 5: the line bit of column bit 2 is column bit 2, whatever the channel field names
    assert walk_lines[5] >> selects[MAP_COL + 2] & 1, f"column 5 record line 0x{walk_lines[5]:x}"
    for record in records:
        assert record.line & ~selected == 0, f"record {record} sets a line bit that no field selects"
    await env.finish()


# Row-hammer and read events at the log

def hot_activations(dimm, bank_id, rows, limit):
    """Cycles of the ACTs that made a row hot: the limit-th ACT of the row
    since it entered the table or since the RFM that released it. An RFM
    of the bank releases only the rows that are hot by then, and the others
    keep their ACTs."""
    bank = bank_id[1]
    since = dict.fromkeys(rows, 0)
    hot = []
    for record in dimm.commands:
        command = record.command
        if not record.executed:
            continue
        if command.cmd == Cmd.ACT and (command.bg, command.bank) == bank_id and command.row in rows:
            since[command.row] += 1
            if since[command.row] == limit:
                hot.append((record.cycle, command.row))
        elif command.cmd == Cmd.RFMAB or command.cmd == Cmd.RFMSB and command.bank == bank:
            for row, count in since.items():
                if count >= limit:
                    since[row] = 0
    return hot


@cocotb.test()
async def test_row_hammer_meets_read_events(dut):
    """One host reads two rows of one bank of subchannel 0 in turn with a
    row-hammer limit of 4, and every line of those rows holds a single-bit
    error. Each RD is a read event, and each row that becomes hot is a
    command event a few cycles from the read event of the RD before it.
    Every event must give one complete record, and none may be dropped or
    lost, because neither FIFO nor the queue fills."""
    env, tap, log = await bring_up(dut, refresh=False)
    await env.write(REG_ERROR_THRESHOLD, 0)
    limit = 4
    await env.write(REG_RH_LIMIT, limit)
    await env.write(REG_RH_CLEAR_PERIOD, 0)
    await env.write(REG_RH_CTRL, RH_ENABLE)
    host = hosts_of(env)[-1]
    bank_id, rows = hammer_rows(env, host)
    hammered = [addr for lines in rows.values() for addr in lines]
    for index, addr in enumerate(hammered):
        preload_corrupt(env, addr, single_bit(index % rs.NUM_CHIPS, (3 * index) % 16, index % 4))

    mark = tap.mark()
    hammer = Hammer(env, host, rows)
    begin = env.cycle
    while env.cycle - begin < 4000:
        hot = (await env.read(REG_RH_EVENTS)) & 0xFF
        if hot >= 4 or len(hammer.sent) >= 18:
            break
        await env.wait_cycles(20)
    hammer.stop()
    await wait_quiet(env)

    in_queue, lost = await log.record_status()
    overflow = await log.event_overflow()
    rh_events = (await env.read(REG_RH_EVENTS)) & 0xFF
    records = await log.pop_all()
    events = tap.events(mark, 0)
    hot = hot_activations(env.dimms[0], bank_id, rows, limit)
    t_cl = TIMING_RESET["T_CL"]
    data_cycles = [access.cycle + (t_cl + 8) // 4 for access, _ in events]
    gaps = [min(abs(cycle - act) for cycle in data_cycles) for act, _ in hot] if data_cycles else []
    figure(dut, "row_hammer_and_read_events", reads=len(hammer.sent), read_events=len(events),
           hot_rows=len(hot), rh_events=rh_events, records=len(records), lost=lost,
           overflow="/".join(map(str, overflow)), gap_to_nearest_read_data="/".join(map(str, gaps)))

    assert lost == 0 and overflow == [0] * env.num_subch, \
        f"{lost} records lost and EVENT_OVERFLOW {overflow} with room in every FIFO"
    assert len(records) == in_queue, f"{len(records)} records popped, RECORD_STATUS showed {in_queue}"
    read_records = [r for r in records if r.kind in (KIND_CORRECTED, KIND_UNCORRECTABLE)]
    hammer_records = [r for r in records if r.kind == KIND_ROW_HAMMER]
    assert len(read_records) + len(hammer_records) == len(records), \
        f"records of another kind: {[str(r) for r in records]}"

    # Read events, in order
    assert len(read_records) == len(events), f"{len(read_records)} read records for {len(events)} events"
    readers = {dram_location(env, addr): {host} for addr in hammered}
    candidates = [(access, {finding}, {SOURCE_HOST}, readers.get(access.location, set()))
                  for access, finding in events]
    problems = match_records(read_records, candidates, {0})
    assert not problems, "\n".join(problems[:5])
    for record in read_records:
        addr = next(a for a in hammered if dram_location(env, a) == record.location)
        assert record.line == addr, f"record {record}, expected line 0x{addr:x}"

    # Row-hammer events
    acts = [(r.cycle, r.command.row) for r in env.dimms[0].commands if r.executed
            and r.command.cmd == Cmd.ACT and (r.command.bg, r.command.bank) == bank_id]
    rfms = [(r.cycle, Cmd(r.command.cmd).name, r.command.bank) for r in env.dimms[0].commands
            if r.executed and r.command.cmd in (Cmd.RFMAB, Cmd.RFMSB)]
    assert len(hot) >= 2 and {row for _, row in hot} == set(rows), \
        f"the hammered rows became hot at {hot}, too few to test the log; ACTs {acts}, RFMs {rfms}, " \
        f"records {[str(r) for r in hammer_records]}"
    assert len(hammer_records) == rh_events == len(hot), \
        f"{len(hammer_records)} row-hammer records, RH_EVENTS {rh_events}, {len(hot)} ACTs made a row hot"
    bg, bank = bank_id
    for record in hammer_records:
        where = env.location(record.line)
        assert (record.sub, record.bg, record.bank, record.col) == (0, bg, bank, 0) \
            and record.row in rows and record.source == SOURCE_COMMAND and record.host == host \
            and (record.chip, record.codeword, record.s0, record.s1) == (0, 0, 0, 0), \
            f"row-hammer record {record}, expected bg {bg} bank {bank} rows {sorted(rows)} host {host}"
        assert (where.sub, where.bg, where.bank, where.row, where.col) == (0, bg, bank, record.row, 0), \
            f"row-hammer record {record}: its line maps to {where}"
    assert [r.row for r in hammer_records] == [row for _, row in hot], \
        f"row-hammer records for rows {[r.row for r in hammer_records]}, hot in the order {hot}"
    await env.finish()
