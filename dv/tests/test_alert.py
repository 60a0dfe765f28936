"""Top-level tests of command parity alerts, replay and the failed subchannel."""

import math

import cocotb

from mch_tb import rs
from mch_tb.env import SHARED_GRANULE, MchEnv, WatchdogError
from mch_tb.errlog import (
    KIND_CORRECTED,
    REG_SCRUB_CTRL,
    REG_SCRUB_ROWS,
    SOURCE_SCRUB,
    LogReader,
    granule_row,
    scrub_rows_word,
)
from mch_tb.host_fields import LINE_BYTES, Op, Status
from mch_tb.model import (
    ALERT_COUNT_MAX,
    CTRL_INIT_START,
    CTRL_REFRESH_EN,
    IRQ_SUBCH_FAILED,
    REG_ALERT_COUNT,
    REG_CTRL,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_REFRESH_DEBT,
    REG_REPLAY_RETRY_LIMIT,
    REG_REPLAY_WINDOW,
    REG_STATUS,
    RETRY_LIMIT_RESET,
    TIMING_RESET,
    alert_count,
    subch_failed,
)
from mch_tb.phy_fields import Cmd
from test_top import (
    TARGET_LATENCY,
    Feeder,
    Recorder,
    first_cycles_after_reset,
    init_after_reset,
    random_request,
    some_hosts,
)

KIND_REPLAY = 3
SOURCE_COMMAND = 3
RESUME_BOUND = 400
STUCK_CYCLES = 256
RESET_GUARD = 128
DEFAULT_WINDOW = 16
BURST_CLOCKS = 8
COLUMN = (Cmd.RD, Cmd.WR)
BANK_COMMANDS = (Cmd.ACT, Cmd.RD, Cmd.WR, Cmd.PRE)
SCRUB_ROW_OFFSET = 40

# A late read return needs T_RTW raised with it, because T_RTW is what keeps
# a WR's beats off the bus until the read beats have passed. This keeps the
# two clocks of gap that the reset timing set leaves.
LATE_READ = {"T_CL": 100, "T_RTW": 100 + BURST_CLOCKS + 2 - TIMING_RESET["T_CWL"]}


async def start_env(dut):
    env = MchEnv(dut)
    env.window = DEFAULT_WINDOW
    env.retry_limit = RETRY_LIMIT_RESET
    await env.start()
    return env


async def bring_up(dut, window=None, retry_limit=None, **setup):
    env = await start_env(dut)
    await env.setup(**setup)
    if window is not None:
        await env.write(REG_REPLAY_WINDOW, window)
        env.window = window
    if retry_limit is not None:
        await env.write(REG_REPLAY_RETRY_LIMIT, retry_limit)
        env.retry_limit = max(retry_limit, 1)
    return env


# Lines and commands

def apart_from(env, lines):
    """A test that keeps new lines off the bank and column of lines, so that
    a column command names one line."""
    taken = {(env.location(a).bg, env.location(a).bank, env.location(a).col) for a in lines}
    return lambda place, found: (place.bg, place.bank, place.col) not in taken


def find_lines(env, sub, count, granule=None, where=None, start=0):
    """Lines of subchannel sub, optionally with a test on their location."""
    granule = SHARED_GRANULE if granule is None else granule
    found = []
    index = start
    while len(found) < count:
        addr = env.line_address(granule, index)
        place = env.location(addr)
        if place.sub == sub and (where is None or where(place, found)):
            found.append(addr)
        index += 1
        if index > start + 200000:
            raise ValueError(f"only {len(found)} of {count} lines found on subchannel {sub}")
    return found


def other_banks(env):
    """A test that keeps each new line in a bank of its own."""
    def test(place, found):
        return all((place.bg, place.bank) != (env.location(a).bg, env.location(a).bank) for a in found)
    return test


def touches(env, addr, command):
    place = env.location(addr)
    return command.cmd in COLUMN and (command.bg, command.bank, command.col) == (place.bg, place.bank, place.col)


def commands_of(dimm, kind=None, after=None):
    return [r for r in dimm.commands
            if (kind is None or r.command.cmd == kind) and (after is None or r.cycle > after)]


class AfterFirst:
    """Parity predicate: the first command after one that first accepts."""

    def __init__(self, first):
        self.first = first
        self.seen = False

    def __call__(self, command, cycle, slot):
        if not self.seen:
            self.seen = self.first(command)
            return False
        return True


def open_rows(records):
    """Rows open after records, as the controller drove them, dropped or not."""
    rows = {}
    for record in records:
        command = record.command
        if command.cmd == Cmd.ACT:
            rows[(command.bg, command.bank)] = command.row
        elif command.cmd == Cmd.PRE:
            rows.pop((command.bg, command.bank), None)
        elif command.cmd == Cmd.PREAB:
            rows.clear()
        elif command.cmd == Cmd.PRESB:
            for bg in range(8):
                rows.pop((bg, command.bank), None)
    return rows


def cycles(env, name):
    return math.ceil(env.timing[name] / 4)


# Recovery checks

def rise_of(dimm, fall):
    cycle = fall
    while dimm.alert_low(cycle):
        cycle += 1
        assert cycle - fall < 100000, f"the alert falling in cycle {fall} never rises"
    return cycle


def whole_cycle(env, record):
    """First cycle after the last beat of a RD driven as record."""
    return (record.clock + env.timing["T_CL"] + BURST_CLOCKS - 1) // 4 + 1


def unretired_at(env, sub, fall):
    """Commands still in the window of subchannel sub when its alert falls,
    for an alert with no recovery in the window before it."""
    dimm = env.dimms[sub]
    before = [r for r in dimm.commands if r.cycle <= fall + 2]

    # Retire in order, a RD once it is due and whole
    retire = 0
    unretired = []
    for record in before:
        retire = max(retire, record.cycle + env.window)
        if record.command.cmd == Cmd.RD:
            retire = max(retire, whole_cycle(env, record))
        if retire > fall:
            unretired = before[before.index(record):]
            break
    if unretired:
        opened = open_rows(before[:before.index(unretired[0])])
    else:
        opened = open_rows(before)
    return unretired, opened


def check_recovery(env, sub, fall, unretired, opened, until=None, gaps=None):
    """Check the commands that follow an alert of subchannel sub falling in
    cycle fall: the stop, the PREab, the reopening ACTs, the replay of
    unretired and the closing PREab. With until, only the commands up to that
    cycle are checked, as far as they go. gaps are the cycles from each
    unretired command to the next when they were last driven. Returns the
    replayed records and the closing PREab."""
    dimm = env.dimms[sub]
    rise = rise_of(dimm, fall)
    after = [r for r in dimm.commands if r.cycle > fall + 2 and (until is None or r.cycle <= until)]
    where = f"subchannel {sub}, alert falling in cycle {fall} and rising in {rise}"
    assert after, f"{where}: nothing driven after the alert"

    # Stop and precharge
    first = after[0]
    assert first.command.cmd == Cmd.PREAB and first.slot == 0, \
        f"{where}: first command after cycle {fall + 2} is {first}, expected a PREab in slot 0"
    assert first.cycle >= rise, f"{where}: PREab in cycle {first.cycle} while the alert is low"
    reads = [r.clock for r in dimm.commands if r.command.cmd == Cmd.RD and r.cycle <= fall + 2]
    if reads:
        end = max(reads) + env.timing["T_CL"] + BURST_CLOCKS
        assert first.clock >= end, \
            f"{where}: PREab at DRAM clock {first.clock} before the last read beat at {end}"

    # Reopen
    wanted = sorted(opened.items())
    acts = after[1:1 + len(wanted)]
    got = [((r.command.bg, r.command.bank), r.command.row) for r in acts if r.command.cmd == Cmd.ACT]
    assert got == wanted and all(r.slot == 0 for r in acts), \
        f"{where}: reopening ACTs {[str(r) for r in acts]}, expected rows {wanted} in slot 0"
    step = math.ceil(max(env.timing["T_RRD_S"], env.timing["T_RRD_L"], env.timing["T_FAW"] / 4) / 4)
    wanted_cycles = [first.cycle + cycles(env, "T_RP") + step * index for index in range(len(acts))]
    assert [r.cycle for r in acts] == wanted_cycles, \
        f"{where}: reopening ACTs in cycles {[r.cycle for r in acts]}, expected {wanted_cycles}"

    # Replay
    count = len(unretired)
    replayed = after[1 + len(wanted):1 + len(wanted) + count]
    sent = [(r.command, r.slot) for r in replayed]
    expected = [(r.command, r.slot) for r in unretired]
    assert sent == expected[:len(sent)], (f"{where}: replay {[str(r) for r in replayed]}, "
                                          f"expected {[str(r) for r in unretired]}")
    if gaps is None:
        gaps = [b.cycle - a.cycle for a, b in zip(unretired, unretired[1:])]
    spacing = [b.cycle - a.cycle for a, b in zip(replayed, replayed[1:])]
    assert spacing == gaps[:len(spacing)], f"{where}: replay spacing {spacing}, last driven {gaps}"
    if until is not None:
        closing = after[1 + len(wanted) + count] if len(after) > 1 + len(wanted) + count else None
        return replayed, closing
    assert len(sent) == count, f"{where}: {len(sent)} of {count} commands replayed"
    for old, new in zip(unretired, replayed):
        ran = getattr(old, "ran", old.executed)
        if new.executed and ran and new.command.cmd in (Cmd.REFAB, Cmd.REFSB):
            dimm.count_repeated_refresh(new.command)
        new.ran = new.executed or ran

    # Close and resume
    closing = after[1 + len(wanted) + count] if len(after) > 1 + len(wanted) + count else None
    assert closing is not None and closing.command.cmd == Cmd.PREAB and closing.slot == 0, \
        f"{where}: {closing} after the replay, expected the closing PREab in slot 0"
    resume = closing.cycle + cycles(env, "T_RP")
    assert resume <= rise + RESUME_BOUND, \
        f"{where}: traffic can resume only in cycle {resume}, more than {RESUME_BOUND} after the rise"
    return replayed, closing


def check_isolated(env, sub, fall):
    unretired, opened = unretired_at(env, sub, fall)
    return check_recovery(env, sub, fall, unretired, opened)


def check_every_alert(env, sub):
    """Check every alert of sub that has no other alert near it. Returns the
    number checked."""
    dimm = env.dimms[sub]
    falls = dimm.alert_falls()
    margin = RESUME_BOUND + env.window + 100
    checked = 0
    for index, fall in enumerate(falls):
        before = falls[index - 1] if index else None
        after = falls[index + 1] if index + 1 < len(falls) else None
        if before is not None and fall - before < margin:
            continue
        if after is not None and after - fall < margin:
            continue
        check_isolated(env, sub, fall)
        checked += 1
    return checked


def expected_alert_count(dimm, since, up_to):
    count = 0
    for cycle in range(since, up_to + 1):
        if dimm.alert_low(cycle) and (cycle == since or not dimm.alert_low(cycle - 1)):
            count += 1
    return min(count, ALERT_COUNT_MAX)


async def check_alert_counts(env):
    """ALERT_COUNT against the pulses that the DIMM models drove since the
    last reset."""
    since = env.reset_release_cycle
    word = await env.read(REG_ALERT_COUNT)
    read_cycle = env.cycle - 3
    for sub, dimm in enumerate(env.dimms):
        expected = expected_alert_count(dimm, since, read_cycle)
        assert alert_count(word, sub) == expected, \
            f"ALERT_COUNT of subchannel {sub} reads {alert_count(word, sub)}, expected {expected}"


async def wait_failed(env, sub, limit):
    """Read STATUS until SUBCH_FAILED[sub] is set. Returns the cycle of that
    read as the DIMM models count."""
    start = env.cycle
    while True:
        status = await env.read(REG_STATUS)
        if subch_failed(status, sub):
            return env.cycle
        if env.cycle - start > limit:
            raise WatchdogError(f"STATUS 0x{status:08x}: SUBCH_FAILED[{sub}] not set {limit} cycles "
                                f"after cycle {start}")


async def wait_for_fall(env, sub, limit=3000, after=None):
    """Wait for the next alert of sub and return its first low cycle."""
    dimm = env.dimms[sub]

    def fallen():
        return [f for f in dimm.alert_falls(dimm.cycle) if after is None or f > after]

    await env.wait_for(lambda: fallen(), limit, f"an alert on subchannel {sub}")
    fall = fallen()[0]

    # Commands of the next two cycles still belong to the window
    await env.wait_for(lambda: dimm.cycle > fall + 2, 10, "the end of the stop")
    return fall


async def recovered(env, sub, fall):
    """Wait for the closing PREab of the recovery from the alert falling in
    fall and for its window to pass."""
    dimm = env.dimms[sub]
    rise = rise_of(dimm, fall)
    await env.wait_for(lambda: len(commands_of(dimm, Cmd.PREAB, fall + 2)) >= 2, rise - dimm.cycle + RESUME_BOUND,
                       f"the end of the recovery of subchannel {sub} from the alert of cycle {fall}")
    await env.wait_cycles(env.window + cycles(env, "T_RP") + 4)


def served_reads(recorder, since, subs, env):
    return [r for r in recorder.since(since) if r.opcode == Op.READ and env.model.map.sub(r.addr) in subs]


async def finish(env):
    await env.drain()
    await check_alert_counts(env)
    await env.finish()


# Registers

@cocotb.test()
async def test_alert_registers(dut):
    """Reset values and writable bits of REPLAY_RETRY_LIMIT and ALERT_COUNT,
    and the alert bits of STATUS and IRQ_STATUS clear after reset."""
    env = await start_env(dut)
    registers = env.model.registers
    for offset in sorted(registers.alert_table):
        value = await env.read(offset)
        assert value == registers.reset_value(offset), \
            f"0x{offset:04x} reads 0x{value:08x} after reset, expected 0x{registers.reset_value(offset):08x}"
        written = env.rng.getrandbits(32)
        await env.write(offset, written)
        value = await env.read(offset)
        if registers.access(offset) == "RO":
            assert value == registers.reset_value(offset), f"write to read-only 0x{offset:04x} changed it"
        else:
            assert value == written & registers.writable(offset), \
                f"0x{offset:04x}: wrote 0x{written:08x}, read 0x{value:08x}"
    status = await env.read(REG_STATUS)
    assert not any(subch_failed(status, sub) for sub in range(env.num_subch)), f"STATUS 0x{status:08x}"
    assert not await env.read(REG_IRQ_STATUS) & IRQ_SUBCH_FAILED
    await env.write(REG_REPLAY_RETRY_LIMIT, RETRY_LIMIT_RESET)
    await env.setup()
    await finish(env)


# Replay of the specification's example and its neighbours

@cocotb.test()
async def test_alert_replay_sequence(dut):
    """A RD of X, an ACT to Y's bank with the parity error and the RD of Y."""
    env = await bring_up(dut, refresh=False)
    sub = 1
    x_line, y_line = find_lines(env, sub, 2, where=other_banks(env))
    for addr in (x_line, y_line):
        env.preload(addr)
    env.request(0, Op.READ, x_line)
    await env.drain()

    y_place = env.location(y_line)
    env.dimms[sub].inject_parity_error(
        lambda command, cycle, slot: command.cmd == Cmd.ACT and (command.bg, command.bank) == (y_place.bg, y_place.bank))
    env.request(0, Op.READ, x_line)
    env.request(1 % env.num_hosts, Op.READ, y_line)
    fall = await wait_for_fall(env, sub)
    await env.drain()

    replayed, _ = check_isolated(env, sub, fall)
    assert any(r.command.cmd == Cmd.ACT for r in replayed), "the faulty ACT was not replayed"
    assert env.dimms[sub].dropped(), "the DIMM model dropped nothing"
    await finish(env)


@cocotb.test()
async def test_alert_two_column_retirements(dut):
    """Two reads a cycle or two apart with the parity error on the second.
    Both fall due while the subchannel recovers and retire one a cycle after
    the resume, and each is answered once."""
    env = await bring_up(dut, refresh=False)
    sub = 1
    lines = find_lines(env, sub, 4, where=other_banks(env))
    for addr in lines:
        env.preload(addr)
    for addr in lines:
        env.request(0, Op.READ, addr)
    await env.drain()

    reads = {"count": 0}

    def second_read(command, cycle, slot):
        if command.cmd == Cmd.RD:
            reads["count"] += 1
            return reads["count"] == 2
        return False

    env.dimms[sub].inject_parity_error(second_read)
    for index, addr in enumerate(lines):
        env.request(index % env.num_hosts, Op.READ, addr)
    fall = await wait_for_fall(env, sub)
    await env.drain()

    unretired, opened = unretired_at(env, sub, fall)
    column = [r for r in unretired if r.command.cmd in COLUMN]
    assert len(column) >= 2, f"only {len(column)} column commands in the window at the alert"
    check_recovery(env, sub, fall, unretired, opened)
    for addr in lines:
        env.request(0, Op.READ, addr)
    await finish(env)


@cocotb.test()
async def test_alert_spurious(dut):
    """An alert pulse with nothing in the window: PREab, the ACTs to the open
    banks, the closing PREab, and traffic goes on."""
    env = await bring_up(dut, refresh=False)
    sub = 1
    lines = find_lines(env, sub, 6, where=other_banks(env))
    for addr in lines:
        env.preload(addr)
        env.request(0, Op.READ, addr)
    await env.drain()
    await env.wait_cycles(3 * env.window)

    env.dimms[sub].hold_alert(env.cycle + 2, 16)
    fall = await wait_for_fall(env, sub)
    await env.wait_cycles(40)
    for addr in lines:
        env.request(1 % env.num_hosts, Op.READ, addr)
    await env.drain()
    unretired, opened = unretired_at(env, sub, fall)
    assert not unretired, f"the window was not empty: {[str(r) for r in unretired]}"
    check_recovery(env, sub, fall, unretired, opened)
    await finish(env)


async def alert_at_retirement(dut, offset):
    """A RD of X, then an alert pulse offset cycles after it is driven."""
    env = await bring_up(dut, refresh=False)
    sub = 1
    line = find_lines(env, sub, 1)[0]
    env.preload(line)
    dimm = env.dimms[sub]
    mark = len(dimm.commands)
    env.request(0, Op.READ, line)
    await env.wait_for(lambda: any(touches(env, line, r.command) for r in dimm.commands[mark:]), 500,
                       "the RD of X")
    read = next(r for r in dimm.commands[mark:] if touches(env, line, r.command))
    fall = read.cycle + offset
    assert fall > dimm.cycle, "the RD was seen too late to place the alert"
    dimm.hold_alert(fall, 16)
    await env.drain()
    await recovered(env, sub, fall)

    replayed, _ = check_isolated(env, sub, fall)
    again = any(touches(env, line, r.command) for r in replayed)
    assert again == (offset < env.window), \
        f"alert {offset} cycles after the RD with REPLAY_WINDOW {env.window}: RD replayed {again}"
    env.request(0, Op.READ, line)
    await finish(env)


@cocotb.test()
async def test_alert_just_before_retirement(dut):
    """The alert falls in the last cycle before the RD retires, so the RD is
    replayed."""
    await alert_at_retirement(dut, DEFAULT_WINDOW - 1)


@cocotb.test()
async def test_alert_just_after_retirement(dut):
    """The alert falls in the cycle in which the RD retires, so it stays
    retired and is not replayed."""
    await alert_at_retirement(dut, DEFAULT_WINDOW)


@cocotb.test()
async def test_alert_during_replay(dut):
    """A second parity error on the second replayed command. The replay starts
    again at the oldest unretired command and every request is answered once."""
    env = await bring_up(dut, refresh=False)
    sub = 1
    dimm = env.dimms[sub]
    lines = find_lines(env, sub, 6, where=other_banks(env))
    for addr in lines:
        env.preload(addr)
    dimm.inject_parity_error(lambda command, cycle, slot: command.cmd == Cmd.RD)
    for index, addr in enumerate(lines):
        env.request(index % env.num_hosts, Op.READ, addr)
    first_fall = await wait_for_fall(env, sub)
    unretired, opened = unretired_at(env, sub, first_fall)
    assert len(unretired) >= 2, f"only {len(unretired)} commands in the window"

    # Second error on the second replayed command
    state = {"after": None}

    def second_replayed(command, cycle, slot):
        if cycle <= first_fall + 2:
            return False
        if state["after"] is None:
            state["after"] = 0
        state["after"] += 1
        return state["after"] == 1 + 1 + len(opened) + 1

    dimm.inject_parity_error(second_replayed)
    second_fall = await wait_for_fall(env, sub, after=first_fall)
    await env.drain()

    replayed, closing = check_recovery(env, sub, first_fall, unretired, opened, until=second_fall + 2)
    assert len(replayed) >= 2, f"only {len(replayed)} commands replayed before the second alert"
    again = replayed + unretired[len(replayed):]
    gaps = [b.cycle - a.cycle for a, b in zip(unretired, unretired[1:])]
    if closing is not None and len(replayed) == len(unretired):
        again.append(closing)
        gaps.append(closing.cycle - replayed[-1].cycle)
    check_recovery(env, sub, second_fall, again, opened, gaps=gaps)
    for addr in lines:
        env.request(0, Op.READ, addr)
    await finish(env)


# Ordering

async def read_then_write(dut, opcode):
    env = await bring_up(dut, refresh=False)
    sub = 1
    dimm = env.dimms[sub]
    line = find_lines(env, sub, 1)[0]
    old = env.preload(line)
    dimm.inject_parity_error(AfterFirst(lambda command: touches(env, line, command) and command.cmd == Cmd.RD))
    mark = len(dimm.commands)
    read = env.request(0, Op.READ, line)
    mask = env.rng.getrandbits(LINE_BYTES) if opcode == Op.WRITE_PARTIAL else None
    write = env.request(0, opcode, line, byte_en=mask) if mask is not None else env.request(0, opcode, line)
    fall = await wait_for_fall(env, sub)
    await env.drain()
    await recovered(env, sub, fall)
    await env.wait_for(lambda: any(r.command.cmd == Cmd.WR and touches(env, line, r.command)
                                   for r in dimm.commands[mark:]), 2000, "the WR of X")

    assert read.status == Status.OK and read.line == old, "R did not return the old line"
    records = dimm.commands[mark:]
    reads = [r for r in records if r.command.cmd == Cmd.RD and touches(env, line, r.command)]
    writes = [r for r in records if r.command.cmd == Cmd.WR and touches(env, line, r.command)]
    assert reads and writes, "no RD or no WR of X seen"
    first_write = writes[0].cycle
    host_reads = [r for r in reads if r.cycle < first_write]
    assert first_write - host_reads[-1].cycle >= env.window, \
        f"WR of X in cycle {first_write}, {first_write - host_reads[-1].cycle} cycles after the last RD " \
        f"of X, REPLAY_WINDOW {env.window}"
    check_isolated(env, sub, fall)
    assert write.status == Status.OK
    env.request(1 % env.num_hosts, Op.READ, line)
    await finish(env)


@cocotb.test()
async def test_alert_read_before_write(dut):
    """R-2: read R of X, then a full write W of X, with the parity error on the
    command after R's RD. R returns the old line and a later read sees W."""
    await read_then_write(dut, Op.WRITE)


@cocotb.test()
async def test_alert_read_before_partial_write(dut):
    """R-2 with W a partial write."""
    await read_then_write(dut, Op.WRITE_PARTIAL)


async def alert_after_read(dut, opcodes, timing=None, window=None, width=None, reuse_slots=False):
    """For each opcode, a request to a line of its own whose RD (the merge RD
    of a partial write) is followed by a command with a parity error."""
    env = await bring_up(dut, refresh=False, timing=timing, window=window)
    sub = 1
    dimm = env.dimms[sub]
    targets = find_lines(env, sub, len(opcodes), where=other_banks(env))
    others = find_lines(env, sub, 40, start=5000, where=apart_from(env, targets))
    for addr in targets + others:
        env.preload(addr)

    for opcode, line in zip(opcodes, targets):
        dimm.inject_parity_error(AfterFirst(lambda command, line=line: touches(env, line, command)
                                            and command.cmd == Cmd.RD), width=width)
        if opcode == Op.WRITE_PARTIAL:
            env.request(0, opcode, line, byte_en=env.rng.getrandbits(LINE_BYTES))
        else:
            env.request(0, opcode, line)
        env.request(0, Op.READ, others[-1])
        fall = await wait_for_fall(env, sub)
        if reuse_slots:
            await env.wait_for(lambda: commands_of(dimm, Cmd.PREAB, fall + 2), 1000, "the recovery PREab")
            for index, addr in enumerate(others):
                env.request(index % env.num_hosts, Op.READ, addr)
        await env.drain()
        await recovered(env, sub, fall)
        check_isolated(env, sub, fall)
        env.request(1 % env.num_hosts, Op.READ, line)
        await env.drain()
    await finish(env)


@cocotb.test()
async def test_alert_merge_and_scrub_reads(dut):
    """Parity error on the merge RD of a partial write, then on the command
    after it, and the same for a scrub RD that finds a single-bit error. The
    merged lines are right and not poisoned, a dropped RD logs nothing, and
    the scrub writes back only corrected lines."""
    env = await bring_up(dut, refresh=False)
    sub = 1
    dimm = env.dimms[sub]
    lines = find_lines(env, sub, 2, where=other_banks(env))
    for addr in lines:
        env.preload(addr)
    is_merge = [lambda command, addr=addr: touches(env, addr, command) and command.cmd == Cmd.RD
                for addr in lines]
    dimm.inject_parity_error(lambda command, cycle, slot: is_merge[0](command))
    env.request(0, Op.WRITE_PARTIAL, lines[0], byte_en=env.rng.getrandbits(LINE_BYTES))
    first = await wait_for_fall(env, sub)
    await env.drain()
    await recovered(env, sub, first)

    dimm.inject_parity_error(AfterFirst(is_merge[1]))
    env.request(0, Op.WRITE_PARTIAL, lines[1], byte_en=env.rng.getrandbits(LINE_BYTES))
    second = await wait_for_fall(env, sub, after=first)
    await env.drain()
    await recovered(env, sub, second)
    for fall in (first, second):
        check_isolated(env, sub, fall)
    for addr in lines:
        env.request(1 % env.num_hosts, Op.READ, addr)
    await env.drain()
    log = LogReader(env)
    records, lost = await log.record_status()
    assert records == 0 and lost == 0, f"{records} records after alerts on merge reads"

    # Scrub reads, with a single-bit error on the next RD that runs
    row = granule_row(env.model.map.selects, SHARED_GRANULE, SCRUB_ROW_OFFSET)
    await env.write(REG_SCRUB_ROWS, scrub_rows_word(row, row))
    dimm.inject_single_bit(3, 5, 1)
    dimm.inject_parity_error(lambda command, cycle, slot: command.cmd == Cmd.RD)
    await env.write(REG_SCRUB_CTRL, 1)
    third = await wait_for_fall(env, sub, after=second)
    await recovered(env, sub, third)
    dimm.inject_single_bit(6, 2, 0)
    dimm.inject_parity_error(AfterFirst(lambda command: command.cmd == Cmd.RD))
    fourth = await wait_for_fall(env, sub, after=third)
    await recovered(env, sub, fourth)
    await env.write(REG_SCRUB_CTRL, 0)
    await env.wait_cycles(200)
    for fall in (third, fourth):
        check_isolated(env, sub, fall)
    for location, burst in dimm.storage.items():
        status = rs.decode_burst(burst).status
        assert status == rs.LineStatus.CLEAN, f"DRAM line at {location} decodes {status.name}"
    found = await log.pop_all()
    assert sorted((r.kind, r.source, r.sub, r.chip) for r in found) == \
        [(KIND_CORRECTED, SOURCE_SCRUB, sub, 3), (KIND_CORRECTED, SOURCE_SCRUB, sub, 6)], \
        f"records {[str(r) for r in found]}"
    await finish(env)


@cocotb.test()
async def test_alert_replayed_read_retires_first(dut):
    """T_CL at 100 (T_RTW raised to match) and REPLAY_WINDOW at 12, so a RD
    falls due long before its line arrives and retires only once it is whole.
    Parity error on the command after a RD of X, so the RD of X is still in
    the window and is replayed with the dropped commands. Reads of other
    lines right after the resume then reuse the return slots, and the same
    is done with the merge RD of a partial write. Every read and the merged
    line are right."""
    await alert_after_read(dut, (Op.READ, Op.WRITE_PARTIAL), timing=LATE_READ, window=12, reuse_slots=True)


@cocotb.test()
async def test_alert_line_in_flight(dut):
    """T_CL at 100 and a pulse of 3 cycles, parity error on the command after
    a merge RD, so the alert ends while the line is still on its way. The
    PREab comes after its last beat and the merged line is right."""
    await alert_after_read(dut, (Op.WRITE_PARTIAL,), timing=LATE_READ, width=3)


@cocotb.test()
async def test_alert_mid_write_drain(dut):
    """Parity error on a WR during a write drain, with two writes of one line
    in the window. DRAM ends with the younger write."""
    env = await bring_up(dut, refresh=False)
    sub = 1
    dimm = env.dimms[sub]
    hosts = some_hosts(env, 4)
    target = find_lines(env, sub, 1)[0]
    fill = find_lines(env, sub, env.queue_depth, start=3000, where=apart_from(env, [target]))
    readers = find_lines(env, sub, 8, start=9000, where=apart_from(env, [target]))
    for addr in [target] + fill + readers:
        env.preload(addr)

    # The second WR of the target line gets the error, with the first still
    # in the window.
    place = env.location(target)
    target_writes = {"seen": 0}

    def second_target_write(command, cycle, slot):
        if command.cmd == Cmd.WR and (command.bg, command.bank, command.col) == (place.bg, place.bank, place.col):
            target_writes["seen"] += 1
            return target_writes["seen"] == 2
        return False

    dimm.inject_parity_error(second_target_write)
    for index, addr in enumerate(fill[: env.queue_depth // 2]):
        env.request(hosts[index % len(hosts)], Op.WRITE, addr)
    env.request(hosts[0], Op.WRITE, target)
    younger = env.request(hosts[0], Op.WRITE, target)
    for index, addr in enumerate(fill[env.queue_depth // 2:]):
        env.request(hosts[index % len(hosts)], Op.WRITE, addr)
    for index, addr in enumerate(readers):
        env.request(hosts[index % len(hosts)], Op.READ, addr)
    fall = await wait_for_fall(env, sub)
    await env.drain()

    writes = [r for r in dimm.commands if r.command.cmd == Cmd.WR and touches(env, target, r.command)]
    assert len(writes) >= 3, f"{len(writes)} WRs of the target line, expected two and a replay"
    check_isolated(env, sub, fall)
    read = env.request(hosts[1 % len(hosts)], Op.READ, target)
    await env.drain()
    assert read.line == younger.data, "the target line does not hold the younger write"
    await finish(env)


# Refresh

@cocotb.test()
async def test_alert_during_refresh(dut):
    """Parity error on a REFab, and an alert pulse while the next REFab runs.
    Both are replayed, and each refresh counts once against the debt."""
    env = await bring_up(dut, refresh=True, timing={"T_REFI": 1200})
    sub = 1
    dimm = env.dimms[sub]
    dimm.inject_parity_error(lambda command, cycle, slot: command.cmd == Cmd.REFAB)
    first = await wait_for_fall(env, sub, limit=1000)
    await recovered(env, sub, first)
    mark = len(dimm.commands)
    await env.wait_for(lambda: commands_of(dimm, Cmd.REFAB, dimm.commands[mark - 1].cycle), 1000, "the next REFab")
    refresh = commands_of(dimm, Cmd.REFAB, dimm.commands[mark - 1].cycle)[0]
    dimm.hold_alert(refresh.cycle + 4, 16)
    second = await wait_for_fall(env, sub, after=first)
    await recovered(env, sub, second)

    for fall in (first, second):
        check_isolated(env, sub, fall)
    hosts = some_hosts(env, 4)
    lines = find_lines(env, sub, 8)
    for index, addr in enumerate(lines):
        env.preload(addr)
        env.request(hosts[index % len(hosts)], Op.READ, addr)
    await finish(env)


@cocotb.test()
async def test_alert_debt_full(dut):
    """Reads keep the queue of one subchannel busy until its refresh debt is
    full (limit 2), then a parity error on a RD. No tick is lost and every
    read is right."""
    env = await bring_up(dut, refresh=True, timing={"T_REFI": 1800}, debt_limit=2)
    env.read_refresh_lost = True
    sub = 1
    hosts = some_hosts(env, 4)
    lines = {host: find_lines(env, sub, 8, granule=host) for host in hosts}
    for host in hosts:
        for addr in lines[host]:
            env.preload(addr)
    recorder = Recorder(env)
    feeder = Feeder(env, hosts, lambda h: env.request(h, Op.READ, env.rng.choice(lines[h])), depth=4)
    full = {"now": False}
    env.dimms[sub].inject_parity_error(lambda command, cycle, slot: full["now"] and command.cmd == Cmd.RD)
    start = env.cycle
    while True:
        word = await env.read(REG_REFRESH_DEBT)
        if word >> (4 * sub) & 0xF == 2:
            full["now"] = True
            break
        if env.cycle - start > 4 * 450:
            raise WatchdogError(f"REFRESH_DEBT 0x{word:x}: subchannel {sub} never reached its limit of 2")
    fall = await wait_for_fall(env, sub, limit=500)
    await recovered(env, sub, fall)
    feeder.stop()
    await env.drain()
    check_isolated(env, sub, fall)
    worst = max(r.latency for r in recorder.done)
    env.log.info(f"worst read latency {worst} cycles")
    await finish(env)


# Traffic

async def random_traffic(dut, width=None):
    # Refresh stays off. A refresh replayed after it ran is counted once only
    # where its recovery is checked, and alerts close together are not.
    env = await bring_up(dut, refresh=False)
    hosts = some_hosts(env)
    subs = [sub for sub in range(env.num_subch) if sub % 2 == 1]
    lines = [a for sub in range(env.num_subch) for a in find_lines(env, sub, 12, start=700 * sub)]
    for addr in lines:
        env.preload(addr)
    for sub in subs:
        env.dimms[sub].set_parity_rate(0.03, width=width, limit=3)
    env.link.set_backpressure(0.9)
    for _ in range(300):
        random_request(env, env.rng.choice(hosts), lines)
    await env.drain()
    await env.wait_cycles(RESUME_BOUND)
    falls = {sub: env.dimms[sub].alert_falls() for sub in subs}
    assert all(falls.values()), f"a subchannel saw no alert: {falls}"
    checked = sum(check_every_alert(env, sub) for sub in subs)
    env.log.info(f"alerts {falls}, {checked} checked one by one")
    for addr in lines:
        env.request(hosts[0], Op.READ, addr)
    await finish(env)


@cocotb.test()
async def test_alert_random_traffic(dut):
    """Random reads, writes and partial writes on every subchannel, with
    parity errors at random on the odd subchannels."""
    await random_traffic(dut)


@cocotb.test()
async def test_alert_short_pulse(dut):
    """The same with alert pulses of the minimum 3 cycles."""
    await random_traffic(dut, width=3)


# Failed subchannel

async def fail_subchannel(env, sub, stuck=False):
    """Make subchannel sub fail and return the cycle of the first STATUS read
    that shows it, and the alert's fall."""
    dimm = env.dimms[sub]
    env.model.may_fail(sub, env.cycle)
    if stuck:
        dimm.hold_alert(env.cycle + 1)
    else:
        dimm.inject_parity_error(count=env.retry_limit)
    fall = await wait_for_fall(env, sub)
    seen = await wait_failed(env, sub, STUCK_CYCLES + 2 * RESUME_BOUND * env.retry_limit)
    dimm.disarm_refresh_check()
    return seen, fall


def check_silent(env, sub, cycle):
    late = commands_of(env.dimms[sub], after=cycle)
    assert not late, f"failed subchannel {sub} drove {[str(r) for r in late[:4]]} after cycle {cycle}"


async def check_failure_report(env, sub, irq=True):
    status = await env.read(REG_IRQ_STATUS)
    assert status & IRQ_SUBCH_FAILED, f"IRQ_STATUS 0x{status:08x}: SUBCH_FAILED clear"
    if irq:
        assert int(env.dut.mc_cpu_irq_o.value) == 1, "mc_cpu_irq_o low with SUBCH_FAILED enabled"
    await env.write(REG_IRQ_STATUS, IRQ_SUBCH_FAILED)
    status = await env.read(REG_IRQ_STATUS)
    assert not status & IRQ_SUBCH_FAILED, f"IRQ_STATUS 0x{status:08x} after clearing SUBCH_FAILED"
    assert subch_failed(await env.read(REG_STATUS), sub), "STATUS.SUBCH_FAILED cleared"
    records = await LogReader(env).pop_all()
    replay = [r for r in records if r.kind == KIND_REPLAY]
    assert len(replay) == 1, f"{len(replay)} replay-failure records: {[str(r) for r in records]}"
    record = replay[0]
    assert (record.source, record.sub, record.chip, record.host) == (SOURCE_COMMAND, sub, 0, 0), \
        f"replay-failure record {record}"
    return record


async def failed_answers(env, sub, written):
    """Reads and writes to a failed subchannel, more than its queues hold."""
    hosts = some_hosts(env)
    lines = find_lines(env, sub, env.queue_depth + 16, start=20000)
    requests = []
    for index, addr in enumerate(lines + written):
        host = hosts[index % len(hosts)]
        opcode = Op.WRITE if index % 3 == 2 else Op.READ
        requests.append(env.request(host, opcode, addr))
    await env.drain()
    for request in requests:
        wanted = Status.ERROR if request.is_write else Status.POISON
        assert request.status == wanted, f"{request} answered {request.status} by a failed subchannel"
    return requests


@cocotb.test()
async def test_alert_retry_limit(dut):
    """REPLAY_RETRY_LIMIT at 2 and a parity error on every replay, so
    subchannel 1 fails while every host keeps reading from the others."""
    env = await bring_up(dut, refresh=True, retry_limit=2)
    await env.write(REG_IRQ_ENABLE, IRQ_SUBCH_FAILED)
    sub = 1
    others = [s for s in range(env.num_subch) if s != sub]
    hosts = some_hosts(env)
    written = find_lines(env, sub, 4, start=100)
    for addr in written:
        env.request(0, Op.WRITE, addr)
    await env.drain()
    queued = find_lines(env, sub, 8, start=400)
    serving = {h: [a for s in others for a in find_lines(env, s, 4, granule=h)] for h in hosts}
    for addrs in [queued] + list(serving.values()):
        for addr in addrs:
            env.preload(addr)

    recorder = Recorder(env)
    feeder = Feeder(env, hosts, lambda h: env.request(h, Op.READ, env.rng.choice(serving[h])), depth=2)
    await env.wait_cycles(100)
    before_start = env.cycle
    await env.wait_cycles(400)
    before = len(served_reads(recorder, before_start, others, env)) / (env.cycle - before_start)

    for index, addr in enumerate(queued):
        env.request(hosts[index % len(hosts)], Op.READ, addr)
    seen, fall = await fail_subchannel(env, sub)
    after_start = env.cycle
    await env.wait_cycles(400)
    after = len(served_reads(recorder, after_start, others, env)) / (env.cycle - after_start)
    feeder.stop()
    await env.drain()

    check_silent(env, sub, seen)
    record = await check_failure_report(env, sub)
    oldest = unretired_at(env, sub, fall)[0]
    if oldest and oldest[0].command.cmd in BANK_COMMANDS:
        place = (oldest[0].command.bg, oldest[0].command.bank)
        assert (record.bg, record.bank) == place, f"record {record}, oldest unretired {oldest[0]}"
    await failed_answers(env, sub, written)
    served = served_reads(recorder, before_start, others, env)
    worst = max(served, key=lambda r: r.latency)
    env.log.info(f"lines a cycle from the other subchannels {before:.3f} before, {after:.3f} after; "
                 f"worst latency {worst.latency}; record {record}")
    assert after >= 0.9 * before, f"other subchannels served {after:.3f} lines a cycle, {before:.3f} before"
    assert worst.latency < TARGET_LATENCY, f"{worst} took {worst.latency} cycles"
    await finish(env)


@cocotb.test()
async def test_alert_stuck(dut):
    """The alert stays low. After 256 cycles the subchannel fails as at the
    retry limit, and the other subchannels keep serving."""
    env = await bring_up(dut, refresh=True)
    sub = 1
    lines = find_lines(env, sub, 6)
    others = [a for s in range(env.num_subch) if s != sub for a in find_lines(env, s, 4)]
    for addr in lines + others:
        env.preload(addr)
    for index, addr in enumerate(lines):
        env.request(index % env.num_hosts, Op.READ, addr)
    seen, fall = await fail_subchannel(env, sub, stuck=True)
    assert seen >= fall + STUCK_CYCLES, f"SUBCH_FAILED seen in cycle {seen}, alert low since {fall}"
    for addr in others:
        env.request(0, Op.READ, addr)
    await env.drain()
    check_silent(env, sub, seen)
    await check_failure_report(env, sub, irq=False)
    await failed_answers(env, sub, lines[:2])
    await finish(env)


@cocotb.test()
async def test_alert_failed_merge_a4(dut):
    """A-4: the subchannel fails at its first alert (REPLAY_RETRY_LIMIT 0
    taken as 1) while reads wait for a dropped merge RD and others have their
    RD in the window. Every read leaves, POISON or with its right line."""
    env = await bring_up(dut, refresh=False, retry_limit=0)
    sub = 1
    dimm = env.dimms[sub]
    line = find_lines(env, sub, 1)[0]
    others = find_lines(env, sub, 6, start=3000, where=apart_from(env, [line]))
    for addr in [line] + others:
        env.preload(addr)
    env.model.may_fail(sub, env.cycle)
    dimm.inject_parity_error(lambda command, cycle, slot: touches(env, line, command) and command.cmd == Cmd.RD)
    env.request(0, Op.WRITE_PARTIAL, line, byte_en=env.rng.getrandbits(LINE_BYTES))
    waiting = [env.request(h % env.num_hosts, Op.READ, line) for h in range(1, 4)]
    for index, addr in enumerate(others):
        env.request(index % env.num_hosts, Op.READ, addr)
    await wait_for_fall(env, sub)
    seen = await wait_failed(env, sub, 2 * RESUME_BOUND)
    dimm.disarm_refresh_check()
    await env.drain()
    assert all(r.status in (Status.OK, Status.POISON) for r in waiting)
    check_silent(env, sub, seen)
    await failed_answers(env, sub, [line])
    await finish(env)


@cocotb.test()
async def test_alert_failed_forward_a5(dut):
    """A-5: a write of X waits in the queue when the subchannel fails. A read
    of X accepted after STATUS.SUBCH_FAILED reads set is POISON, never a
    forward, and a new write is answered ERROR."""
    env = await bring_up(dut, refresh=False, retry_limit=1)
    sub = 1
    dimm = env.dimms[sub]
    lines = find_lines(env, sub, 4)
    blockers = find_lines(env, sub, 12, start=3000)
    for addr in lines + blockers:
        env.preload(addr)
    for index, addr in enumerate(blockers):
        env.request(index % env.num_hosts, Op.READ, addr)
    for addr in lines:
        env.request(0, Op.WRITE, addr)
    seen, fall = await fail_subchannel(env, sub)
    await env.drain()
    reads = [env.request(1 % env.num_hosts, Op.READ, addr) for addr in lines]
    writes = [env.request(1 % env.num_hosts, Op.WRITE, addr) for addr in lines]
    await env.drain()
    for request in reads + writes:
        wanted = Status.ERROR if request.is_write else Status.POISON
        assert request.status == wanted, f"{request} answered {request.status} after the failure"
    check_silent(env, sub, seen)
    await finish(env)


def entry_text(entries, index):
    return [(cycle, slot, str(command)) for cycle, slot, command in entries[index:index + 1]]


@cocotb.test()
async def test_alert_other_channel_unaffected(dut):
    """Traffic on the other subchannels from hosts that use one port, and a
    stuck alert up to the failure of the last subchannel. The quiet
    subchannels drive the same commands in the same cycles as in a run with
    no alert."""
    env = await start_env(dut)
    failing = env.num_subch - 1
    quiet = [0, 1] if env.num_channels > 1 else [0]
    hosts = some_hosts(env, 8)
    runs = []
    for with_alert in (False, True):
        # Both runs start from the same state of the host side too
        env.rng.seed(1234)
        await env.reset()
        env.link.next_host = [0] * env.num_ports
        await env.setup(refresh=True)
        lines = {h: [a for s in quiet for a in find_lines(env, s, 4, granule=h)] for h in hosts}
        for addrs in lines.values():
            for addr in addrs:
                env.preload(addr)
        marks = [len(env.dimms[s].commands) for s in quiet]
        start = env.cycle
        if with_alert:
            env.model.may_fail(failing, env.cycle)
            env.dimms[failing].hold_alert(start + 50)
        feeder = Feeder(env, hosts, lambda h: env.request(h, Op.READ if env.rng.random() < 0.7 else Op.WRITE,
                                                          env.rng.choice(lines[h]), port=0), depth=2)
        for _ in range(6):
            status = await env.read(REG_STATUS)
            await env.wait_cycles(100)
        feeder.stop()
        await env.drain()
        runs.append([[(r.cycle - start, r.slot, r.command) for r in env.dimms[s].commands[mark:]
                      if r.cycle - start < 600] for s, mark in zip(quiet, marks)])
        env.dimms[failing].disarm_refresh_check()
    for index, sub in enumerate(quiet):
        plain, alerted = runs[0][index], runs[1][index]
        differ = next((i for i, (a, b) in enumerate(zip(plain, alerted)) if a != b), min(len(plain), len(alerted)))
        assert plain == alerted, (f"subchannel {sub} drove other commands with the alert: {len(plain)} against "
                                  f"{len(alerted)} commands, first difference at {differ}: "
                                  f"{entry_text(plain, differ)} against {entry_text(alerted, differ)}")
    assert subch_failed(status, failing), f"STATUS 0x{status:08x}: SUBCH_FAILED[{failing}] clear"
    env.dimms[failing].release_alert(env.cycle + 1)
    await finish(env)


# Init and reset

@cocotb.test()
async def test_alert_before_init(dut):
    """A-9: parity errors on an MRW of the init table and on its last entry.
    No recovery starts, INIT_DONE is set only after the alerts, and
    ALERT_COUNT counts them."""
    env = await start_env(dut)
    await env.default_extents()
    await env.program_init_table()
    mrw = {"count": 0}

    def second_mrw(command, cycle, slot):
        if command.cmd == Cmd.MRW:
            mrw["count"] += 1
            return mrw["count"] == 2
        return False

    env.dimms[0].inject_parity_error(second_mrw)
    last = env.num_subch - 1
    last_entry = {"count": 0}

    def last_init_entry(command, cycle, slot):
        last_entry["count"] += 1
        return last_entry["count"] == 6

    env.dimms[last].inject_parity_error(last_init_entry)
    await env.write(REG_CTRL, CTRL_INIT_START)
    done_seen = {}
    start = env.cycle
    while len(done_seen) < env.num_subch:
        status = await env.read(REG_STATUS)
        for sub in range(env.num_subch):
            if status >> sub & 1 and sub not in done_seen:
                done_seen[sub] = env.cycle
        if env.cycle - start > 3000:
            raise WatchdogError(f"STATUS 0x{status:08x}: INIT_DONE not set")
    await env.write(REG_CTRL, CTRL_REFRESH_EN)
    for sub in (0, last):
        falls = env.dimms[sub].alert_falls()
        assert len(falls) == 1, f"subchannel {sub}: alerts {falls}"
        assert done_seen[sub] > falls[0], \
            f"subchannel {sub}: INIT_DONE read set in cycle {done_seen[sub]}, alert fell in {falls[0]}"
        commands = [r.command.cmd for r in env.dimms[sub].commands]
        assert len(commands) == 6, f"subchannel {sub} drove {len(commands)} commands in init, expected the 6 entries"
    await check_alert_counts(env)

    hosts = some_hosts(env)
    lines = [a for s in range(env.num_subch) for a in find_lines(env, s, 6)]
    for addr in lines:
        env.preload(addr)
    for _ in range(120):
        random_request(env, env.rng.choice(hosts), lines)
    await finish(env)


@cocotb.test()
async def test_alert_reset_mid_replay(dut):
    """Reset during a replay, with the alert held low past the reset, and
    again in the failed state. Nothing from before a reset is answered, the
    alert state reads clear, the init table waits for the guard and the
    alert, and traffic runs normally, with a request in the first cycle
    after each reset."""
    env = await bring_up(dut, refresh=False)
    sub = 1
    dimm = env.dimms[sub]
    for model in env.dimms:
        model.keep_state_over_reset = True
    lines = find_lines(env, sub, 8, where=other_banks(env))
    for addr in lines:
        env.preload(addr)

    # Reset in the replay
    dimm.inject_parity_error(lambda command, cycle, slot: command.cmd == Cmd.RD)
    for index, addr in enumerate(lines):
        env.request(index % env.num_hosts, Op.READ, addr)
    fall = await wait_for_fall(env, sub)
    await env.wait_for(lambda: commands_of(dimm, Cmd.PREAB, fall + 2), 1000, "the recovery PREab")
    preab = commands_of(dimm, Cmd.PREAB, fall + 2)[0]
    await env.wait_cycles(cycles(env, "T_RP") + 2)
    assert dimm.cycle > preab.cycle
    mark = len(dimm.commands)
    await reset_with_alert_held(env, sub)
    check_init_after_reset(env, sub, mark)
    await check_alert_counts(env)
    await traffic_on(env, sub)

    # Reset in the failed state
    env.retry_limit = 1
    await env.write(REG_REPLAY_RETRY_LIMIT, 1)
    for index, addr in enumerate(lines):
        env.preload(addr)
        env.request(index % env.num_hosts, Op.READ, addr)
    await fail_subchannel(env, sub)
    mark = len(dimm.commands)
    await reset_with_alert_held(env, sub)
    status = await env.read(REG_STATUS)
    assert not subch_failed(status, sub), f"STATUS 0x{status:08x}: SUBCH_FAILED still set after reset"
    check_init_after_reset(env, sub, mark)
    await check_alert_counts(env)
    await traffic_on(env, sub)
    await finish(env)


async def reset_with_alert_held(env, sub):
    """Reset with the alert of sub low through the reset and for a while
    after it, then init, with a read in the first cycle."""
    dimm = env.dimms[sub]
    dimm.clear_parity_errors()
    dimm.hold_alert(env.cycle + 2, 150)
    read = await first_cycles_after_reset(env)
    env.window = DEFAULT_WINDOW
    env.retry_limit = RETRY_LIMIT_RESET
    await init_after_reset(env, read)


def check_init_after_reset(env, sub, mark):
    dimm = env.dimms[sub]
    release = env.reset_release_cycle
    records = dimm.commands[mark:]
    init = [r for r in records if r.cycle > release]
    assert init, "no command after the reset"
    first = init[0]
    assert first.command.cmd == Cmd.PREAB, f"first command after the reset is {first}"
    assert first.cycle >= release + RESET_GUARD, \
        f"init PREab {first.cycle - release} cycles after the reset, guard {RESET_GUARD}"
    assert not dimm.alert_low(first.cycle), f"init PREab in cycle {first.cycle} while the alert is low"
    assert all(r.executed for r in init), f"init commands dropped: {[str(r) for r in init if not r.executed]}"


async def traffic_on(env, sub):
    hosts = some_hosts(env)
    lines = find_lines(env, sub, 8, start=50000) + find_lines(env, 0, 4, start=50000)
    for addr in lines:
        env.preload(addr)
    for _ in range(40):
        random_request(env, env.rng.choice(hosts), lines)
    await env.drain()
