"""Top-level tests of the patrol scrubber, the error log and the interrupt."""

import cocotb

from mch_tb import rs
from mch_tb.env import SHARED_GRANULE, MchEnv, WatchdogError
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
    record_matches,
    scrub_rows_word,
    unmapped_log_offsets,
    walk_position,
)
from mch_tb.host_fields import LINE_BYTES, Op, Status
from mch_tb.model import (
    REG_HOST_CREDITS,
    REG_ID,
    REG_POOL_EXTENT,
    REG_SCHED_AGE_CAP,
    REG_STATUS,
    STATUS_IDLE,
    TIMING_RESET,
    extent_word,
)

# Rows of the walk lie well inside a granule, away from the lines of other tests
WALK_ROW_OFFSET = 40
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
    for record, (location, finding) in zip(records, expected):
        assert record.sub == sub and record.location == location and record.source == SOURCE_SCRUB \
            and record.host == 0 and record_matches(record, finding), \
            f"record {record}, expected {location} {finding} from the scrub"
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


async def check_scrub_rate(dut, period):
    """2:1 read/write streams from every host, with the scrub off, at the
    period and off again. The scrub rate follows the period and the hosts
    keep their bandwidth."""
    env, tap, log = await bring_up(dut, refresh=False)
    hosts = hosts_of(env)
    granule_lines = 1 << 22
    read_at = {host: env.rng.randrange(granule_lines // 2) for host in hosts}
    write_at = {host: env.rng.randrange(granule_lines // 2, granule_lines - 8192) for host in hosts}
    issued = {host: 0 for host in hosts}
    served = []
    env.scoreboard.listeners.append(lambda request: served.append(request.response_cycle))

    def make(host):
        issued[host] += 1
        if issued[host] % 3 == 0:
            env.request(host, Op.WRITE, env.line_address(host, write_at[host]),
                        data=bytes([host]) * LINE_BYTES)
            write_at[host] += 1
        else:
            env.request(host, Op.READ, env.line_address(host, read_at[host]))
            read_at[host] += 1

    def feed(edge):
        for host in hosts:
            while len(env.link.queues[host]) < 6:
                make(host)

    window = 2500
    env.drive_hooks.append(feed)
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
    env.drive_hooks.remove(feed)
    for queue in env.link.queues:
        queue.clear()
    await log.stop_scrub()
    await env.drain()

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


# The two periods run as cases of their own, so that they can run side by side
@cocotb.test()
async def test_scrub_rate_period_64(dut):
    """Scrub rate and host bandwidth at the small scrub period."""
    await check_scrub_rate(dut, 64)


@cocotb.test()
async def test_scrub_rate_period_1024(dut):
    """Scrub rate and host bandwidth at the large scrub period."""
    await check_scrub_rate(dut, 1024)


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
            and record.chip == chip_of[addr], \
            f"record {index}: {record}, expected {access.location} {finding} from host " \
            f"{sorted(readers[addr])}"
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
        and record.location == access.location and record.chip == 7 \
        and record_matches(record, finding), f"merge record {record}, expected {finding}"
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
        and records[0].source == SOURCE_SCRUB, f"records after reset: {[str(r) for r in records]}"
    for addr in walked:
        env.request(hosts[0], Op.READ, addr)
    await env.finish()
