"""Top-level tests of row-hammer tracking and refresh management."""

import cocotb

from mch_tb.env import MchEnv
from mch_tb.errlog import IRQ_ROW_HAMMER, REG_IRQ_STATUS, LogReader
from mch_tb.host_fields import Op
from mch_tb.phy_fields import Cmd
from test_top import TARGET_LATENCY, TARGET_SHARE, Feeder, Recorder, random_request, spread_lines

REG_RH_CTRL = 0x00D0
REG_RH_LIMIT = 0x00D4
REG_RH_CLEAR_PERIOD = 0x00D8
REG_RAA_THRESHOLDS = 0x00DC
REG_RAA_REF_DECREMENT = 0x00E0
REG_RH_EVENTS = 0x00E4
RH_ENABLE = 1 << 0
RH_RFM_ALL_BANK = 1 << 1
IRQ_DEFINED = 0x3F

KIND_ROW_HAMMER = 2
SOURCE_COMMAND = 3
RAA_RESET = (32, 96, 16)
SEARCH_LINES = 1 << 20


def figure(dut, name, **values):
    text = " ".join(f"{key}={value}" for key, value in values.items())
    dut._log.info(f"FIGURE {name}: {text}")


class Problems(list):
    """Failures kept until the end of a test, so that one run reports every
    check that failed, the register writes included."""

    def check(self, condition, text):
        if not condition:
            self.append(text)

    def raise_if_any(self):
        assert not self, "\n".join(self)


async def write_register(env, problems, offset, value):
    access = await env.apb.write(offset, value)
    if access.slverr:
        problems.append(f"APB write of 0x{value:x} to 0x{offset:04x} answered with pslverr")
    else:
        env.model.register_write(offset, value, access.done_cycle)


async def read_register(env, problems, offset):
    access = await env.apb.read(offset)
    if access.slverr:
        problems.append(f"APB read of 0x{offset:04x} answered with pslverr")
        return 0
    return access.rdata


async def bring_up(dut, limit, raa=RAA_RESET, all_bank=False, **setup):
    """Reset, init and turn row-hammer tracking on with limit and the RAA
    thresholds (initial, maximum, decrement). Tables are never cleared, so a
    row's ACTs between RFMs are bounded by the limit alone."""
    env = MchEnv(dut)
    await env.start()
    await env.setup(**setup)
    problems = Problems()
    initial, maximum, decrement = raa
    await write_register(env, problems, REG_RH_LIMIT, limit)
    await write_register(env, problems, REG_RH_CLEAR_PERIOD, 0)
    await write_register(env, problems, REG_RAA_THRESHOLDS, initial | maximum << 16)
    await write_register(env, problems, REG_RAA_REF_DECREMENT, decrement)
    await write_register(env, problems, REG_RH_CTRL, RH_ENABLE | (RH_RFM_ALL_BANK if all_bank else 0))
    for dimm in env.dimms:
        dimm.arm_raa_check(*raa)
    return env, problems


async def finish(env, problems):
    """End of test: the environment's own checks, then every problem kept."""
    try:
        await env.finish()
    except AssertionError as error:
        problems.append(str(error))
    problems.raise_if_any()


def hammer_rows(env, host, sub=0, lines_per_row=4):
    """Two rows of one bank of subchannel sub in the host's granule, with a
    few lines of each."""
    rows = {}
    for index in range(SEARCH_LINES):
        addr = env.line_address(host, index)
        where = env.location(addr)
        if where.sub != sub:
            continue
        bank_rows = rows.setdefault((where.bg, where.bank), {})
        bank_rows.setdefault(where.row, []).append(addr)
        full = [row for row, lines in bank_rows.items() if len(lines) >= lines_per_row]
        if len(full) >= 2:
            bg, bank = where.bg, where.bank
            return (bg, bank), {row: bank_rows[row][:lines_per_row] for row in full[:2]}
    raise AssertionError(f"no two rows of one bank of subchannel {sub} in granule {host}")


def reader_lines(env, host, bank_index, start=4096):
    """The host's lines in order, only those of one bank index."""
    index = start
    while True:
        addr = env.line_address(host, index)
        if env.location(addr).bank == bank_index:
            yield addr
        index += 1


class Hammer:
    """Keeps one read outstanding to each of two rows of one bank, so the
    rows take turns and every read needs an ACT."""

    def __init__(self, env, host, rows):
        self.env = env
        self.host = host
        self.rows = rows
        self.turn = {row: 0 for row in rows}
        self.requests = {row: None for row in rows}
        self.sent = []
        self.active = True
        env.drive_hooks.append(self)

    def __call__(self, edge):
        if not self.active:
            return
        for row, lines in self.rows.items():
            request = self.requests[row]
            if request is None or request.response_cycle is not None:
                self.turn[row] += 1
                self.requests[row] = self.env.request(self.host, Op.READ, lines[self.turn[row] % len(lines)])
                self.sent.append(self.requests[row])

    def stop(self):
        self.active = False


class Streams:
    """Sequential reads from each host's own granule at a fixed rate."""

    def __init__(self, env, hosts, lines_per_cycle, start=4096):
        self.env = env
        self.hosts = hosts
        self.period = len(hosts) / lines_per_cycle
        self.position = {host: start + env.rng.randrange(1024) for host in hosts}
        self.next_time = {host: float(env.cycle) + env.rng.random() * self.period for host in hosts}
        self.requests = []
        env.drive_hooks.append(self)

    def __call__(self, edge):
        for host in self.hosts:
            while self.next_time[host] <= edge:
                self.next_time[host] += self.period
                self.position[host] += 1
                addr = self.env.line_address(host, self.position[host])
                self.requests.append(self.env.request(host, Op.READ, addr))

    def stop(self):
        self.env.drive_hooks.remove(self)


def check_hammered_rows(env, problems, bank_id, rows, limit):
    """The rows got more ACTs than the limit in all, never more than the
    limit between two RFMs of their bank, and RFMs of the bank reached the DIMM."""
    dimm = env.dimms[0]
    bg, bank = bank_id
    totals = {row: dimm.row_activations[(bg, bank, row)] for row in rows}
    peaks = {row: dimm.row_activations_peak[(bg, bank, row)] for row in rows}
    rfms = [entry for entry in dimm.rfm_log if entry[1] == Cmd.RFMAB or entry[2] == bank]
    problems.check(all(total > 2 * limit for total in totals.values()),
                   f"hammered rows got only {totals} ACTs, too few to test the limit {limit}")
    problems.check(all(peak <= limit for peak in peaks.values()),
                   f"hammered rows got {peaks} ACTs between RFMs, limit {limit}")
    problems.check(len(rfms) > 0, f"no RFM of bg{bg} bank{bank} reached the DIMM")
    return totals, peaks, len(rfms)


async def check_records(env, problems, host, bank_id, rows):
    """Every record is a row-hammer record, those of the hammered rows name
    the hammering host, RH_EVENTS of subchannel 0 counts at least the
    records of subchannel 0, and the interrupt bit is set. A streaming row
    may get hot too, so records of other rows are allowed. The reader
    checks each record's line address against its DRAM address, and under
    the reset map that line must lead back to the hot row at column 0."""
    log = LogReader(env, problems)
    _, lost = await log.record_status()
    records = await log.pop_all()
    events = await read_register(env, problems, REG_RH_EVENTS)
    status = await env.read(REG_IRQ_STATUS)
    bg, bank = bank_id
    hammered = [record for record in records
                if (record.sub, record.bg, record.bank) == (0, bg, bank) and record.row in rows]
    problems.check(hammered, f"no row-hammer record of the hammered rows in {len(records)} records")
    for record in records:
        problems.check(record.kind == KIND_ROW_HAMMER and record.source == SOURCE_COMMAND
                       and record.col == 0 and record.chip == 0 and record.codeword == 0
                       and record.s0 == 0 and record.s1 == 0,
                       f"record {record}, expected a row-hammer record: kind 2, source 3 and zeros")
        where = env.location(record.line)
        problems.check((where.sub, where.bg, where.bank, where.row, where.col)
                       == (record.sub, record.bg, record.bank, record.row, record.col),
                       f"record {record}: its line address maps to {where}")
    for record in hammered:
        problems.check(record.host == host, f"record {record} of a hammered row, expected host {host}")
    of_sub = sum(1 for record in records if record.sub == 0)
    problems.check(lost or events & 0xFF >= of_sub,
                   f"RH_EVENTS 0x{events:08x} below the {of_sub} records of subchannel 0")
    problems.check(status & IRQ_ROW_HAMMER, f"IRQ_STATUS 0x{status:02x} without ROW_HAMMER")
    problems.check(status & ~IRQ_DEFINED == 0, f"IRQ_STATUS 0x{status:08x} has bits above 5 set")
    return len(hammered), events & 0xFF, status


@cocotb.test()
async def test_one_host_hammers_one_row(dut):
    """One host reads two rows of one bank in turn, so each of its reads is
    an ACT, while the other hosts stream at their share of 80% of the data
    buses. With one host, that host also streams, at 40% of the data buses
    so that its hammering reads still get through its own request queue.
    The limit of 8 is above the few ACTs that a streamed row gets, so only
    the hammered rows are held."""
    limit = 8
    env, problems = await bring_up(dut, limit=limit)
    hosts = list(range(env.num_hosts))
    hog = hosts[-1]
    streamers = [host for host in hosts if host != hog] or [hog]
    bank_id, rows = hammer_rows(env, hog)
    recorder = Recorder(env)

    capacity = 0.5 * env.num_subch
    load = 0.8 * capacity * len(streamers) / len(hosts) if len(hosts) > 1 else 0.4 * capacity
    streams = Streams(env, streamers, load)
    hammer = Hammer(env, hog, rows)
    env.watchdog_limit = 5000
    await env.wait_cycles(200)
    start = env.cycle
    await env.wait_cycles(1200)
    end = env.cycle
    streams.stop()
    hammer.stop()
    await env.drain()

    stream_ids = set(map(id, streams.requests))
    served = [r for r in recorder.done if id(r) in stream_ids and start <= r.response_cycle < end]
    total = sum(1 for r in recorder.done if start <= r.response_cycle < end)
    share = {host: sum(1 for r in served if r.host == host) / (total / len(hosts)) for host in streamers}
    slowest = max((r for r in recorder.done if id(r) in stream_ids), key=lambda r: r.latency)
    totals, peaks, rfms = check_hammered_rows(env, problems, bank_id, rows, limit)
    records, events, status = await check_records(env, problems, hog, bank_id, rows)
    figure(dut, "rowhammer_one_row", hammer_acts=sum(totals.values()), peak_between_rfms=max(peaks.values()),
           rfms=rfms, records=records, rh_events=events, irq_status=f"0x{status:02x}", min_share=f"{min(share.values()):.3f}",
           worst_stream_latency=slowest.latency)
    if len(hosts) > 1:
        problems.check(min(share.values()) >= TARGET_SHARE,
                       f"a streaming host got {min(share.values()):.1%} of its weighted bandwidth: {share}")
    problems.check(slowest.latency < TARGET_LATENCY,
                   f"worst streaming read latency {slowest.latency} cycles, target {TARGET_LATENCY}: "
                   f"{slowest} answered in cycle {slowest.response_cycle}")
    await finish(env, problems)


@cocotb.test()
async def test_raa_rfm_random_traffic(dut):
    """Random reads and writes from every host over many rows, with low RAA
    thresholds and the row limit out of reach, so the RFMs come from the
    rolling counts. No ACT may reach a bank at the maximum."""
    raa = (16, 32, 8)
    one_channel = len(dut.host_mc_req_valid_i) == 1
    env, problems = await bring_up(dut, limit=4096, raa=raa, all_bank=one_channel)
    hosts = list(range(env.num_hosts))
    lines = {host: spread_lines(env, host, 64, span=1 << 21) for host in hosts}
    feeder = Feeder(env, hosts, lambda host: random_request(env, host, lines[host]), depth=3)
    await env.wait_cycles(1200)
    feeder.stop()
    await env.drain()

    rfms = sum(len(dimm.rfm_log) for dimm in env.dimms)
    acts = sum(dimm.stats["ACT"] for dimm in env.dimms)
    highest = max(dimm.raa_highest for dimm in env.dimms)
    figure(dut, "raa_random", acts=acts, rfms=rfms, highest_raa=highest, answered=env.scoreboard.answered)
    problems.check(rfms > 0, f"no RFM in {acts} ACTs with RAA thresholds {raa}")
    problems.check(highest >= raa[0], f"no bank reached the initial threshold {raa[0]}, highest {highest}")
    await finish(env, problems)


@cocotb.test()
async def test_hammer_with_full_refresh_debt(dut):
    """One host hammers while sequential reads from a few other hosts keep
    the queues busy until the refresh debt is full, then a burst of reads
    from all hosts meets the forced refresh, the paying back of the debt and
    the RFMs. Every read but the hammering ones must be answered within the
    latency target. A few hosts are enough to postpone refreshes, and they
    keep the run short at the default build."""
    limit = 8
    refi = 1200
    env, problems = await bring_up(dut, limit=limit, timing={"T_REFI": refi}, debt_limit=8)
    hosts = list(range(env.num_hosts))
    hog = hosts[-1]
    readers = [host for host in hosts if host != hog] or [hog]
    bank_id, rows = hammer_rows(env, hog)
    lines = {host: spread_lines(env, host, 16) for host in readers}
    recorder = Recorder(env)
    # Each reader walks its own lines in order within one bank index that
    # no other reader and not the hammer uses. Readers that met in a bank
    # would reopen each other's rows past the limit.
    indices = [index for index in range(4) if index != bank_id[1]]
    walkers = readers[:len(indices)]
    walk = {host: reader_lines(env, host, index) for host, index in zip(walkers, indices)}
    feeder = Feeder(env, walkers, lambda host: env.request(host, Op.READ, next(walk[host])), depth=4)
    hammer = Hammer(env, hog, rows)
    env.watchdog_limit = 5000

    highest = 0
    end = env.cycle + (8 + 2) * refi // 4
    while env.cycle < end:
        debts = await env.refresh_debts()
        highest = max(highest, debts[0])
        if highest == 8:
            break
    feeder.stop()
    burst_start = env.cycle
    for host in readers:
        for addr in lines[host][:8]:
            env.request(host, Op.READ, addr)
    await env.wait_cycles(400)
    hammer.stop()
    await env.drain()

    hammering = set(map(id, hammer.sent))
    reads = [r for r in recorder.done if id(r) not in hammering]
    slowest = max(reads, key=lambda r: r.latency)
    burst_worst = max((r.latency for r in reads if r.accept >= burst_start), default=0)
    totals, peaks, rfms = check_hammered_rows(env, problems, bank_id, rows, limit)
    figure(dut, "rowhammer_debt", highest_debt=highest, worst_latency=slowest.latency,
           burst_worst_latency=burst_worst, hammer_acts=sum(totals.values()), rfms=rfms)
    problems.check(highest == 8, f"the refresh debt of subchannel 0 reached only {highest} of 8")
    problems.check(slowest.latency < TARGET_LATENCY,
                   f"worst read latency {slowest.latency} cycles, target {TARGET_LATENCY}: {slowest} "
                   f"answered in cycle {slowest.response_cycle}")
    await finish(env, problems)

