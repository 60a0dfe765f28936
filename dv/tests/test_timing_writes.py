"""Timing register writes while refresh, patrol scrub and alert recoveries keep the subchannels busy."""

import cocotb

from mch_tb import cases
from mch_tb.dimm import DimmCore
from mch_tb.env import SHARED_GRANULE
from mch_tb.errlog import REG_SCRUB_CTRL, REG_SCRUB_PERIOD
from mch_tb.host_fields import Op, Status
from mch_tb.model import (
    CTRL_INIT_START,
    CTRL_REFRESH_EN,
    REG_CTRL,
    REG_REPLAY_WINDOW,
    TIMING_RESET,
    timing_offset,
)
from mch_tb.phy_fields import Cmd
from test_alert import DEFAULT_WINDOW, bring_up, check_alert_counts, start_env, unretired_at, wait_for_fall
from test_rowhammer import REG_RAA_REF_DECREMENT, REG_RAA_THRESHOLDS, REG_RH_CTRL, RH_ENABLE, RH_RFM_ALL_BANK
from test_top import wait_idle

IDLE_VALUES = cases.timing("idle_rewrite_values")
RECOVERY_VALUES = cases.timing("recovery_rewrite_values")
RAISED = cases.timing("paired_rewrite_raised")
LOWERED = cases.timing("paired_rewrite_lowered")
REFRESH_PERIOD = cases.timing("refresh_rewrite")
# Refresh often enough for a trigger every few hundred cycles, and seldom
# enough that the rows of a read burst are still open at the next alert
RECOVERY_REFRESH = {"T_REFI": 1600}
SCRUB_PERIOD = 32
# Cycles from the trigger command to the setup phase of the first write
WRITE_DELAY = 1
TRIGGER_LIMIT = 1500
# Cycles that every subchannel runs on after a write before its errors are taken
SETTLE_CYCLES = 400
FAW_ACTS = 4
# A RD within this many cycles of its ACT, and a window long enough that the
# ACT is still unretired when the RD's alert comes
ACT_GAP = 10
LONG_WINDOW = 24
PRECHARGES = (Cmd.PRE, Cmd.PREAB, Cmd.PRESB)
REFRESHES = (Cmd.REFAB, Cmd.REFSB, Cmd.RFMAB, Cmd.RFMSB)
LAST_INIT_MRW = 5
# Refreshes leave the activation counts alone, so that every second scrub
# ACT to a bank asks for an RFM while the controller is idle. An INITIAL of 1
# would ask for one at every ACT, and the RFM would then keep the RD after
# the ACT from its bank.
RFM_INITIAL = 2
RFM_MAX = 96


# Triggered writes

class WriteAfter:
    """Sends timing writes back to back once find returns a command of sub,
    WRITE_DELAY cycles after it. find(records, start) looks at the commands
    driven since the object was made. Access phases are kept in the DIMM
    models' cycle numbers."""

    def __init__(self, env, sub, find, writes, delay=WRITE_DELAY):
        self.env = env
        self.dimm = env.dimms[sub]
        self.find = find
        self.writes = list(writes)
        self.delay = delay
        self.start = len(self.dimm.commands)
        self.trigger = None
        self.due = None
        self.accesses = []
        self.phases = []
        env.sample_hooks.append(self)
        env.apb.listeners.append(self._done)

    def __call__(self, edge):
        if self.accesses:
            return
        if self.trigger is None:
            self.trigger = self.find(self.dimm.commands, self.start)
            if self.trigger is None:
                return
            self.due = self.dimm.cycle + self.delay
        if self.dimm.cycle >= self.due:
            self.accesses = [self.env.apb.submit(timing_offset(name), True, value) for name, value in self.writes]

    def _done(self, access):
        if any(access is mine for mine in self.accesses):
            self.phases.append(self.dimm.cycle - 1)

    @property
    def first_new(self):
        """First cycle that every write acts in."""
        return self.phases[-1] + 2

    def describe(self):
        names = ", ".join(f"{name} {TIMING_RESET[name]} to {value}" for name, value in self.writes)
        phases = " and ".join(str(cycle) for cycle in self.phases)
        return f"{names} written in cycle {phases}, {self.trigger} just before"


async def write_after(env, sub, find, writes, what, delay=WRITE_DELAY, limit=TRIGGER_LIMIT):
    action = WriteAfter(env, sub, find, writes, delay)
    await env.wait_for(lambda: action.accesses, limit, f"{what} on subchannel {sub}")
    for access in action.accesses:
        await access.done.wait()
        assert not access.slverr, f"pslverr on the timing write to 0x{access.offset:04x}"
    return action


def first_executed(want):
    def find(records, start):
        for record in records[start:]:
            if record.executed and want(record):
                return record
        return None
    return find


def closing_precharge(dimm):
    """A PRE, PREsb or PREab that closed an open bank in the DIMM."""
    def want(record):
        if record.command.cmd not in PRECHARGES:
            return False
        return any(dimm.last.get(("CLOSE", key), (None,))[0] == record.clock
                   for key in DimmCore._banks_of(record.command))
    return want


def is_command(*codes):
    return lambda record: record.command.cmd in codes


# Lines and reads

def bank_lines(env, sub, granule=SHARED_GRANULE):
    """One line of sub in each bank, by (bank group, bank)."""
    found = {}
    index = 0
    while len(found) < 32:
        addr = env.line_address(granule, index)
        place = env.location(addr)
        if place.sub == sub:
            found.setdefault((place.bg, place.bank), addr)
        index += 1
        assert index < 1 << 16, f"only {len(found)} banks of subchannel {sub} found"
    return found


def other_row(env, lines, key, row):
    addr = lines[key]
    assert env.location(addr).row != row, f"line 0x{addr:x} is in the open row {row:#x} of bg{key[0]} bank{key[1]}"
    return addr


def spread(lines, avoid, count):
    """Lines of count banks, each in a bank group of its own where possible,
    none in the banks of avoid."""
    chosen = []
    for bank in range(4):
        for bg in range(8):
            if (bg, bank) not in avoid and len(chosen) < count:
                chosen.append(lines[(bg, bank)])
    return chosen


def send_reads(env, lines):
    for index, addr in enumerate(lines):
        env.preload(addr)
    return [env.request(index % env.num_hosts, Op.READ, addr) for index, addr in enumerate(lines)]


async def check_served(env, requests, after):
    """Reads sent after a timing write are answered OK; the scoreboard
    checks the lines."""
    await env.drain()
    for request in requests:
        assert request.status == Status.OK, f"{request} answered {Status(request.status).name} after {after}"


# Checks

def mark(env):
    return [len(dimm.errors) for dimm in env.dimms]


def errors_since(env, marks):
    return [str(error) for dimm, count in zip(env.dimms, marks) for error in dimm.errors[count:]]


def after(dimm, cycle, want=None):
    return [r for r in dimm.commands if r.executed and r.cycle >= cycle and (want is None or want(r))]


def still_running(action, name, value):
    """The new distance from the trigger reaches past the cycle in which the
    write acts, so a command placed by the old value can break it."""
    end = action.trigger.clock + value
    assert 4 * action.first_new < end, \
        f"{action.describe()}: {name} from DRAM clock {action.trigger.clock} ends at {end}, " \
        f"before cycle {action.first_new} (DRAM clock {4 * action.first_new}) in which the write acts"


async def restore(env, names):
    await wait_idle(env)
    for name in names:
        await env.write(timing_offset(name), TIMING_RESET[name])


async def start_scrub(env):
    await env.write(REG_SCRUB_PERIOD, SCRUB_PERIOD)
    await env.write(REG_SCRUB_CTRL, 1)


async def stop_scrub(env):
    await env.write(REG_SCRUB_CTRL, 0)
    await env.wait_cycles(200)


def raise_problems(env, problems):
    for problem in problems:
        env.log.error(problem)
    assert not problems, problems[0]


# Raised distances while scrub and refresh run

def idle_plan(env, sub, lines):
    """For each distance: what the write follows, the reads sent after it,
    and the commands after the write whose distance from the trigger it sets."""
    dimm = env.dimms[sub]

    def rp_reads(trigger):
        """Reads to banks that the trigger closed."""
        closed = DimmCore._banks_of(trigger.command)
        return spread(lines, set(lines) - closed, 4)

    def rp_pairs(trigger, first):
        closed = DimmCore._banks_of(trigger.command)
        return after(dimm, first, lambda r: r.command.cmd in (Cmd.ACT,) + REFRESHES
                     and DimmCore._banks_of(r.command) & closed)

    def same_bank(trigger):
        return (trigger.command.bg, trigger.command.bank)

    def rc_reads(trigger):
        return [other_row(env, lines, same_bank(trigger), trigger.command.row)]

    def rc_pairs(trigger, first):
        return after(dimm, first, lambda r: r.command.cmd == Cmd.ACT
                     and (r.command.bg, r.command.bank) == same_bank(trigger))

    def rrd_reads(trigger):
        return [lines[(bg, trigger.command.bank)] for bg in range(8) if bg != trigger.command.bg][:3]

    def rrd_pairs(trigger, first):
        return after(dimm, first, lambda r: r.command.cmd == Cmd.ACT and r.command.bg != trigger.command.bg)

    def faw_reads(trigger):
        return spread(lines, {same_bank(trigger)}, 6)

    def faw_pairs(trigger, first):
        acts = after(dimm, first, is_command(Cmd.ACT))
        return acts if len(acts) >= FAW_ACTS else []

    acts = first_executed(is_command(Cmd.ACT))
    return (
        ("T_RP", first_executed(closing_precharge(dimm)), rp_reads, rp_pairs),
        ("T_RC", acts, rc_reads, rc_pairs),
        ("T_RRD_S", acts, rrd_reads, rrd_pairs),
        ("T_FAW", acts, faw_reads, faw_pairs),
    )


async def scrub_refresh_writes(dut):
    env = await bring_up(dut, refresh=True, timing=REFRESH_PERIOD)
    await start_scrub(env)
    sub = 0
    lines = bank_lines(env, sub)
    problems = []
    for name, find, reads, pairs in idle_plan(env, sub, lines):
        await wait_idle(env)
        value = IDLE_VALUES[name]
        marks = mark(env)
        action = await write_after(env, sub, find, [(name, value)], f"a command that {name} starts from")
        assert (await env.read(timing_offset(name))) == value, f"{name} does not read back {value}"
        requests = send_reads(env, reads(action.trigger))
        await check_served(env, requests, action.describe())
        await env.wait_cycles(SETTLE_CYCLES)
        still_running(action, name, value)
        paired = pairs(action.trigger, action.first_new)
        assert paired, f"{action.describe()}: no command from cycle {action.first_new} on that {name} " \
                       f"sets apart from it, so the write was not tested"
        env.log.info(f"{action.describe()}; next governed command {paired[0]}")
        broken = errors_since(env, marks)
        if broken:
            problems.append(f"after {action.describe()}: " + "; ".join(broken[:3]))
        await restore(env, [name])
    await stop_scrub(env)
    raise_problems(env, problems)
    await env.finish()


@cocotb.test()
async def test_timing_write_scrub_refresh(dut):
    """With patrol scrub on and refresh every 800 nCK, T_RP is raised three
    cycles after a precharge that closed a bank, and T_RC, T_RRD_S and T_FAW
    three cycles after an ACT, each while the controller is idle. Reads to the
    trigger's bank, other bank groups or six banks follow the write. Every
    command from the second cycle after the access phase keeps the new
    distance, also from the trigger, and the reads come back right."""
    await scrub_refresh_writes(dut)


async def mode_register_write(dut):
    env = await start_env(dut)
    await env.default_extents()
    await env.program_init_table()
    sub = 0
    name = "T_MRD"
    value = IDLE_VALUES[name]
    marks = mark(env)

    def last_mrw(records, start):
        mrws = [r for r in records[start:] if r.executed and r.command.cmd == Cmd.MRW]
        return mrws[LAST_INIT_MRW - 1] if len(mrws) >= LAST_INIT_MRW else None

    await env.write(REG_CTRL, CTRL_INIT_START)
    action = await write_after(env, sub, last_mrw, [(name, value)], "the last MRW of the init table")
    lines = bank_lines(env, sub)
    requests = send_reads(env, spread(lines, set(), 4))
    await env.run_init(start=False)
    await env.write(REG_CTRL, CTRL_REFRESH_EN)
    for dimm in env.dimms:
        dimm.arm_refresh_check()
    await start_scrub(env)
    await check_served(env, requests, action.describe())
    await env.wait_cycles(SETTLE_CYCLES)

    still_running(action, name, value)
    for dimm in env.dimms:
        last = [r for r in dimm.commands if r.command.cmd == Cmd.MRW][-1]
        assert last.cycle < action.first_new, \
            f"subchannel {dimm.index}: its last MRW in cycle {last.cycle} is not before the write acts"
        following = after(dimm, last.cycle + 1)
        assert following, f"subchannel {dimm.index}: no command after its last MRW"
        env.log.info(f"subchannel {dimm.index}: last MRW in cycle {last.cycle}, next command {following[0]}")
    broken = errors_since(env, marks)
    assert not broken, f"after {action.describe()}: " + "; ".join(broken[:3])
    await stop_scrub(env)
    await restore(env, [name])
    await env.finish()


@cocotb.test()
async def test_timing_write_after_mode_register_write(dut):
    """T_MRD is raised from 23 to 400 nCK three cycles after the last MRW of
    the init table, with reads queued behind init and scrub turned on once
    INIT_DONE is set.
    The first command of every subchannel comes 400 nCK after its last MRW,
    and the reads come back right."""
    await mode_register_write(dut)


async def rfm_writes(dut):
    env = await bring_up(dut, refresh=True, timing=REFRESH_PERIOD)
    await env.write(REG_RAA_THRESHOLDS, RFM_INITIAL | RFM_MAX << 16)
    await env.write(REG_RAA_REF_DECREMENT, 0)
    await start_scrub(env)
    sub = 0
    dimm = env.dimms[sub]
    lines = bank_lines(env, sub)
    problems = []
    for mode, code, name in ((0, Cmd.RFMSB, "T_RFCSB"), (RH_RFM_ALL_BANK, Cmd.RFMAB, "T_RFC")):
        await wait_idle(env)
        await env.write(REG_RH_CTRL, RH_ENABLE | mode)
        await wait_idle(env)
        value = IDLE_VALUES[name]
        marks = mark(env)
        action = await write_after(env, sub, first_executed(is_command(code)), [(name, value)], f"an {code.name}")
        covered = DimmCore._banks_of(action.trigger.command)
        requests = send_reads(env, spread(lines, set(lines) - covered, 4))
        await check_served(env, requests, action.describe())
        await env.wait_cycles(SETTLE_CYCLES)
        still_running(action, name, value)
        paired = after(dimm, action.first_new, lambda r: r.command.cmd == Cmd.ACT
                       and (r.command.bg, r.command.bank) in covered)
        assert paired, f"{action.describe()}: no ACT to a bank of the {code.name} from cycle {action.first_new} on"
        env.log.info(f"{action.describe()}; next ACT to its banks {paired[0]}")
        broken = errors_since(env, marks)
        if broken:
            problems.append(f"after {action.describe()}: " + "; ".join(broken[:3]))
        await wait_idle(env)
        await env.write(REG_RH_CTRL, 0)
        await restore(env, [name])
    await stop_scrub(env)
    raise_problems(env, problems)
    await env.finish()


@cocotb.test()
async def test_timing_write_after_rfm(dut):
    """With RAA_THRESHOLDS.INITIAL at 2 and RAA_REF_DECREMENT at 0, every
    second scrub ACT to a bank brings an RFM while the controller is idle.
    T_RFCSB is raised from 208 to 400 nCK three cycles after an RFMsb, and
    T_RFC from 472 to 600 nCK after an RFMab, each followed by reads to the
    banks that the RFM covers. Their ACTs keep the
    new distance from the RFM, and the reads come back right."""
    await rfm_writes(dut)


# Writes during an alert recovery

def recovery_parts(env, sub, fall):
    """The records of the recovery from the alert falling in fall, found by
    order and content: the PREab, the reopening ACTs, the replayed commands
    and the closing PREab. Spacing is left to the DIMM model's timing check."""
    dimm = env.dimms[sub]
    unretired, opened = unretired_at(env, sub, fall)
    later = [r for r in dimm.commands if r.cycle > fall + 2]
    where = f"subchannel {sub}, alert falling in cycle {fall}"
    assert later and later[0].command.cmd == Cmd.PREAB, \
        f"{where}: first command after cycle {fall + 2} is {later[0] if later else None}, expected a PREab"
    wanted = sorted(opened.items())
    acts = later[1:1 + len(wanted)]
    got = [((r.command.bg, r.command.bank), r.command.row) for r in acts if r.command.cmd == Cmd.ACT]
    assert got == wanted, f"{where}: reopening ACTs {[str(r) for r in acts]}, expected rows {wanted}"
    start = 1 + len(wanted)
    replayed = later[start:start + len(unretired)]
    expected = [(r.command, r.slot) for r in unretired]
    assert [(r.command, r.slot) for r in replayed] == expected, \
        f"{where}: replay {[str(r) for r in replayed]}, expected {[str(r) for r in unretired]}"
    closing = later[start + len(unretired)] if len(later) > start + len(unretired) else None
    assert closing is not None and closing.command.cmd == Cmd.PREAB, \
        f"{where}: {closing} after the replay, expected the closing PREab"
    for old, new in zip(unretired, replayed):
        if new.executed and old.executed and new.command.cmd in (Cmd.REFAB, Cmd.REFSB):
            dimm.count_repeated_refresh(new.command)
    return later[0], acts, replayed, closing


def recovery_step(env, sub, since, step):
    """find for WriteAfter: the PREab of the first recovery after the DIMM
    cycle since, its first reopening ACT, or its first replayed command."""
    dimm = env.dimms[sub]

    def find(records, start):
        falls = [f for f in dimm.alert_falls(dimm.cycle) if f > since]
        if not falls:
            return None
        fall = falls[0]
        later = [r for r in records[start:] if r.cycle > fall + 2]
        if not later:
            return None
        if step == "precharge":
            return later[0]
        _, opened = unretired_at(env, sub, fall)
        index = 1 if step == "reopen" else 1 + len(opened)
        return later[index] if len(later) > index else None
    return find


def faulty_command(env, sub, code):
    """find for WriteAfter: the command of the parity error itself."""
    def find(records, start):
        for record in records[start:]:
            if record.cause == "parity" and record.command.cmd == code:
                return record
        return None
    return find


async def open_banks(env, sub, lines, count):
    """Reads to count banks of sub just after a REFab, so that their rows
    are still open when the next alert comes, then wait until the controller
    is idle."""
    dimm = env.dimms[sub]
    since = dimm.cycle
    await env.wait_for(lambda: after(dimm, since, is_command(Cmd.REFAB)), RECOVERY_REFRESH["T_REFI"],
                       f"a REFab of subchannel {sub}")
    requests = send_reads(env, spread(lines, set(), count))
    await check_served(env, requests, "the reads that open the banks")
    await wait_idle(env)


def parity_fault(dimm, code, after_act):
    """Parity predicate: the next command of kind code, and with after_act
    only a RD whose ACT came at most ACT_GAP cycles before it."""
    def match(command, cycle, slot):
        if command.cmd != code:
            return False
        if not after_act:
            return True
        return any(r.executed and r.command.cmd == Cmd.ACT and cycle - r.cycle <= ACT_GAP
                   and (r.command.bg, r.command.bank) == (command.bg, command.bank)
                   for r in dimm.commands[-8:-1])
    return match


RECOVERY_PLAN = (
    # step, command with the parity error, its ACT just before, banks opened first, window, writes
    ("precharge", Cmd.RD, False, 8, None, ("T_RP",)),
    ("reopen", Cmd.RD, False, 8, None, ("T_FAW",)),
    ("reopen", Cmd.RD, False, 8, None, ("T_RRD_S",)),
    ("replay", Cmd.ACT, False, 0, None, ("T_RCD",)),
    ("before", Cmd.ACT, False, 0, None, ("T_RCD", "T_RAS")),
    ("before", Cmd.RD, False, 0, None, ("T_RP", "T_RCD")),
    ("before", Cmd.RD, True, 0, LONG_WINDOW, ("T_RCD", "T_RAS")),
)


def recovery_tested(env, sub, action, step, parts):
    """The write came before the commands that it should govern."""
    precharge, acts, replayed, closing = parts
    first = action.first_new
    text = action.describe()
    if step == "precharge":
        assert acts and precharge.cycle < first <= acts[0].cycle, \
            f"{text}: PREab in cycle {precharge.cycle}, reopening ACTs {[str(r) for r in acts]}, " \
            f"write acting from cycle {first}"
    elif step == "reopen":
        assert len(acts) > FAW_ACTS and acts[0].cycle < first <= acts[FAW_ACTS].cycle, \
            f"{text}: reopening ACTs {[str(r) for r in acts]}, write acting from cycle {first}; " \
            f"more than {FAW_ACTS} wanted with the write before the fifth"
    else:
        dimm = env.dimms[sub]
        columns = []
        for act in [r for r in acts + replayed if r.command.cmd == Cmd.ACT]:
            key = (act.command.bg, act.command.bank)
            column = next((r for r in dimm.commands if r.executed and r.clock > act.clock
                           and r.command.cmd in (Cmd.RD, Cmd.WR) and (r.command.bg, r.command.bank) == key), None)
            if column is not None:
                columns.append(column)
        assert any(column.cycle >= first for column in columns), \
            f"{text}: no RD or WR from cycle {first} on follows an ACT of the recovery to its bank " \
            f"(reopening ACTs and replay {[str(r) for r in acts + replayed]})"
        if step == "before":
            fall = min(f for f in dimm.alert_falls() if f > action.trigger.cycle)
            assert action.phases[-1] < fall, f"{text}: the write came after the alert of cycle {fall}"


async def recovery_writes(dut):
    env = await bring_up(dut, refresh=True, timing=RECOVERY_REFRESH)
    await start_scrub(env)
    sub = 0
    dimm = env.dimms[sub]
    lines = bank_lines(env, sub)
    problems = []
    for step, code, after_act, banks, window, names in RECOVERY_PLAN:
        if banks:
            await open_banks(env, sub, lines, banks)
        else:
            await wait_idle(env)
        if window is not None:
            await env.write(REG_REPLAY_WINDOW, window)
            env.window = window
        since = dimm.cycle
        marks = mark(env)
        dimm.inject_parity_error(parity_fault(dimm, code, after_act))
        writes = [(name, RECOVERY_VALUES[name]) for name in names]
        if step == "before":
            find = faulty_command(env, sub, code)
            action = await write_after(env, sub, find, writes, f"a {code.name} with a parity error", delay=0)
        else:
            action = await write_after(env, sub, recovery_step(env, sub, since, step), writes,
                                       f"the {step} step of a recovery")
        fall = await wait_for_fall(env, sub, after=since)
        await env.wait_for(lambda: len([r for r in dimm.commands if r.cycle > fall + 2
                                        and r.command.cmd == Cmd.PREAB]) >= 2,
                           2000, f"the closing PREab of the recovery from cycle {fall}")
        parts = recovery_parts(env, sub, fall)
        requests = send_reads(env, spread(lines, set(), 4))
        await check_served(env, requests, action.describe())
        await env.wait_cycles(SETTLE_CYCLES)
        env.log.info(f"{step}: {action.describe()}; alert in cycle {fall}, PREab {parts[0]}, "
                     f"{len(parts[1])} reopening ACTs, replay {[str(r) for r in parts[2]]}, close {parts[3]}")
        recovery_tested(env, sub, action, step, parts)
        broken = errors_since(env, marks)
        if broken:
            problems.append(f"{step} step, after {action.describe()}: " + "; ".join(broken[:3]))
        await restore(env, names)
        if window is not None:
            await env.write(REG_REPLAY_WINDOW, DEFAULT_WINDOW)
            env.window = DEFAULT_WINDOW
    await stop_scrub(env)
    raise_problems(env, problems)
    await check_alert_counts(env)
    await env.finish()


@cocotb.test()
async def test_timing_write_alert_recovery(dut):
    """With scrub and refresh on and the controller idle, a parity error on a
    scrub RD or ACT starts a recovery. T_RP is raised just after its PREab,
    T_FAW or T_RRD_S just after its first reopening ACT (eight banks are
    open), T_RCD just after the replayed ACT, and T_RCD with T_RAS or T_RP a
    few cycles before the alert, while the window still holds the faulty ACT
    or RD driven before the write. In the last step REPLAY_WINDOW is 24, so
    the window holds both a scrub ACT and the faulty RD 7 cycles after it. Every command of the recovery from the second
    cycle after the access phase keeps the new distances, and reads after it
    come back right."""
    await recovery_writes(dut)


# Writes back to back

def paired_plan(env, sub, lines):
    """Two writes with access phases t and t + 2 after a command, with the
    reads sent after them and the commands whose distance they set."""
    dimm = env.dimms[sub]
    refab = first_executed(is_command(Cmd.REFAB))
    acts = first_executed(is_command(Cmd.ACT))

    def any_reads(trigger):
        return spread(lines, set(), 4)

    def after_refresh(trigger, first):
        return after(dimm, first)

    def same_bank_reads(trigger):
        return [other_row(env, lines, (trigger.command.bg, trigger.command.bank), trigger.command.row)]

    def same_bank(trigger, first):
        key = (trigger.command.bg, trigger.command.bank)
        return after(dimm, first, lambda r: r.command.cmd in (Cmd.ACT, Cmd.PRE, Cmd.PREAB)
                     and key in DimmCore._banks_of(r.command))

    return (
        (refab, [("T_RFC", RAISED["T_RFC"]), ("T_RP", LOWERED["T_RP"])], any_reads, after_refresh),
        (refab, [("T_RCD", LOWERED["T_RCD"]), ("T_RFC", RAISED["T_RFC"])], any_reads, after_refresh),
        (acts, [("T_RAS", RAISED["T_RAS"]), ("T_RC", RAISED["T_RC"])], same_bank_reads, same_bank),
        (refab, [("T_RFC", LOWERED["T_RFC"]), ("T_RP", LOWERED["T_RP"])], any_reads, after_refresh),
    )


async def paired_writes(dut):
    env = await bring_up(dut, refresh=True, timing=REFRESH_PERIOD)
    await start_scrub(env)
    sub = 0
    lines = bank_lines(env, sub)
    problems = []
    for find, writes, reads, pairs in paired_plan(env, sub, lines):
        await wait_idle(env)
        marks = mark(env)
        action = await write_after(env, sub, find, writes, "the command that the pair follows")
        assert len(action.phases) == 2 and action.phases[1] == action.phases[0] + 2, \
            f"{action.describe()}: access phases {action.phases}, two cycles apart wanted"
        for name, value in writes:
            assert (await env.read(timing_offset(name))) == value, f"{name} does not read back {value}"
        requests = send_reads(env, reads(action.trigger))
        await check_served(env, requests, action.describe())
        await env.wait_cycles(SETTLE_CYCLES)
        raised = [(name, value) for name, value in writes if value > TIMING_RESET[name]]
        for name, value in raised:
            still_running(action, name, value)
        paired = pairs(action.trigger, action.first_new)
        assert paired, f"{action.describe()}: no command from cycle {action.first_new} on that the writes govern"
        env.log.info(f"{action.describe()}; next governed command {paired[0]}")
        broken = errors_since(env, marks)
        if broken:
            problems.append(f"after {action.describe()}: " + "; ".join(broken[:3]))
        await restore(env, [name for name, _ in writes])
    await stop_scrub(env)
    raise_problems(env, problems)
    await env.finish()


@cocotb.test()
async def test_timing_write_back_to_back(dut):
    """Pairs of timing writes with access phases t and t + 2, with scrub and
    refresh running: T_RFC raised and T_RP lowered just after a REFab, T_RCD
    lowered and T_RFC raised, T_RAS and T_RC raised just after an ACT with a
    read to another row of its bank, and T_RFC and T_RP both lowered. No
    command comes closer than the value in force, and the reads after each
    pair come back right."""
    await paired_writes(dut)
