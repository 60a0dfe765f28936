"""Top-level test of the replay window's hold under a run of alerts."""

import math

import cocotb

from mch_tb.env import WatchdogError
from mch_tb.host_fields import LINE_BYTES, Op
from mch_tb.phy_fields import Cmd
from mch_tb.model import REG_REPLAY_RETRY_LIMIT, REG_REPLAY_WINDOW
from test_alert import BURST_CLOCKS, check_alert_counts, find_lines, open_rows, start_env, whole_cycle
from test_top import Feeder, figure, some_hosts

SUB = 0
WINDOW = 24
MOST_HELD = 61
HOLD_LEVEL = 56
HOLD_DELAY = 2
# Commands may still be driven in the two cycles after the alert is seen
STOP_CYCLES = 3
ALERTS = 8
RETRY_LIMIT = 15
ALERT_WIDTH = 16
AFTER_RESUME = 4
LINES = 64
REPLAY_SHOWN = 80
# Short row and write recovery timing, so that the replayed commands are not
# yet due at the resume and stay in the window while new traffic enters.
# A long read latency keeps every RD in the window until its burst is whole,
# some 50 cycles, so the window fills well past what REPLAY_WINDOW alone
# allows. T_RTW is raised with it to keep WR beats off the read bursts.
READ_LATENCY = 200
WRITE_LATENCY = 16
FAST_ROWS = {"T_RCD": 16, "T_RP": 16, "T_RAS": 32, "T_RC": 48, "T_RRD_S": 4, "T_RRD_L": 4, "T_FAW": 16, "T_RTP": 8,
             "T_WR": 8, "T_CWL": WRITE_LATENCY}

# The small build's queues hold 16 column commands, far fewer than the
# window. Its cases take the longest read latency, so that one RD holds the
# window for some 260 cycles, and same-bank refresh forced at every tick, so
# that PREsb, REFsb and the ACTs that reopen the banks fill it behind that RD.
# The debt limit is 8, because refreshes wait through every hold and
# recovery, and ticks keep adding to the debt meanwhile. A tick that finds
# the debt at 8 is lost and counted, as the specification allows.
SMALL_READ_LATENCY = 1023
CHURN = {"T_REFI": 128, "T_RFC": 64, "T_RFCSB": 32, "T_REFSBRD": 8}
CHURN_DEBT_LIMIT = 8


def fast_rows(read_latency):
    return dict(FAST_ROWS, T_CL=read_latency, T_RTW=read_latency + BURST_CLOCKS + 2 - WRITE_LATENCY)


ROW_STEP = 40000
HOLD_SEARCH = 2000


def mixed_request(env, host, addresses):
    """Mostly reads, so that the window fills with RDs rather than forwards."""
    roll = env.rng.random()
    addr = env.rng.choice(addresses)
    if roll < 0.7:
        return env.request(host, Op.READ, addr)
    if roll < 0.9:
        return env.request(host, Op.WRITE, addr)
    return env.request(host, Op.WRITE_PARTIAL, addr, byte_en=env.rng.getrandbits(LINE_BYTES))


class Entry:
    def __init__(self, env, record, index, closing=False):
        self.env = env
        self.command = record.command
        self.slot = record.slot
        self.closing = closing
        self.ran = False
        self.reruns = 0
        self.driven(record, index)

    def driven(self, record, index):
        self.last = record.cycle
        self.index = index
        if record.executed and self.ran and self.command.cmd in (Cmd.REFAB, Cmd.REFSB):
            self.reruns += 1
        self.ran = self.ran or record.executed

        # A dropped RD waits for its replay
        self.whole = 0
        if self.command.cmd == Cmd.RD:
            self.whole = whole_cycle(self.env, record) if record.executed else math.inf

    def matches(self, command, slot):
        return command == self.command and slot == self.slot


# Retirement rate of the Interface Specification, section Replay window
RETIRE_PER_CYCLE = 4


class WindowMonitor:
    """The replay window of one subchannel rebuilt from the commands that it
    drives and the alerts of its DIMM model, by the retirement rule of the
    Interface Specification, sections Replay window and Lost read beats. Each
    new command of normal traffic and each closing PREab enters, a replay
    refreshes its entry, and the oldest entries retire in order once due, a
    RD only once its burst is whole, at most four entries and one column
    command a cycle, except from the cycle after an alert until the resume."""

    def __init__(self, env, sub, start, window, rp_cycles):
        self.env = env
        self.sub = sub
        self.start = start
        self.window = window
        self.rp_cycles = rp_cycles

    def run(self, end):
        dimm = self.env.dimms[self.sub]
        by_cycle = {}
        for index, record in enumerate(dimm.commands):
            if self.start <= record.cycle <= end:
                by_cycle.setdefault(record.cycle, []).append((index, record))
        falls = set(dimm.alert_falls(end))
        entries = []
        mode = "normal"
        frozen = False
        restart = None
        resume = None
        pointer = 0
        reopen = []
        self.levels = {}
        self.problems = []
        self.resumes = []
        self.resume_cycles = []
        self.new_commands = []
        self.modes = []
        self.at_falls = {}
        self.backlog = {}
        self.every_entry = []

        for cycle in range(self.start, end + 1):
            if cycle in falls:
                restart = cycle + STOP_CYCLES
            if restart is not None and cycle >= restart:
                mode, pointer, restart = "stopped", 0, None
            if mode == "resume" and cycle >= resume:
                mode = "normal"
                frozen = False
                self.resumes.append(cycle)

            for index, record in sorted(by_cycle.get(cycle, []), key=lambda r: r[1].slot):
                command, slot = record.command, record.slot
                if mode == "normal":
                    entries.append(Entry(self.env, record, index))
                    self.every_entry.append(entries[-1])
                    self.new_commands.append(cycle)
                elif mode == "stopped":
                    if command.cmd == Cmd.PREAB and slot == 0:
                        # Banks open when the oldest entry was last driven,
                        # or left open by everything with an empty window
                        mode = "reopen"
                        reopen = sorted(open_rows(dimm.commands[:entries[0].index if entries else index]).items())
                    else:
                        self.problems.append(f"{record} while stopped")
                elif mode == "reopen" and reopen:
                    wanted = reopen.pop(0)
                    if command.cmd != Cmd.ACT or slot or ((command.bg, command.bank), command.row) != wanted:
                        oldest = f"{entries[0].command} last driven in cycle {entries[0].last}" if entries else "none"
                        self.problems.append(f"{record} where the reopening ACT of {wanted} was due, "
                                             f"oldest entry {oldest}, alerts {sorted(falls)[:3]}")
                elif pointer < len(entries) and entries[pointer].matches(command, slot):
                    entries[pointer].driven(record, index)
                    pointer += 1
                    mode = "replay"
                    if pointer == len(entries) and entries[-1].closing:
                        mode, resume = "resume", cycle + self.rp_cycles
                        self.resume_cycles.append(resume)
                elif pointer == len(entries) and command.cmd == Cmd.PREAB and slot == 0:
                    entries.append(Entry(self.env, record, index, closing=True))
                    mode, resume = "resume", cycle + self.rp_cycles
                    self.resume_cycles.append(resume)
                else:
                    held = ", ".join(f"{e.command} slot {e.slot} last {e.last}" for e in entries[pointer:pointer + 3])
                    self.problems.append(f"{record} in recovery mode {mode}, replay at {pointer} of "
                                         f"{len(entries)}, window from there: {held}")

            if not frozen and mode == "normal":
                column = False
                retired = 0
                while (entries and retired < RETIRE_PER_CYCLE and entries[0].last + self.window <= cycle
                       and entries[0].whole <= cycle):
                    is_column = entries[0].command.cmd in (Cmd.RD, Cmd.WR)
                    if is_column and column:
                        break
                    column = column or is_column
                    entries.pop(0)
                    retired += 1
            # Retirement stops from the cycle after the alert is first low
            if cycle in falls:
                frozen = True
                self.at_falls[cycle] = [(str(e.command), e.slot, e.last, e.whole) for e in entries]
            self.levels[cycle] = len(entries)
            self.backlog[cycle] = bool(entries) and entries[0].last + self.window <= cycle \
                and entries[0].whole <= cycle
            if not self.modes or self.modes[-1][1] != mode:
                self.modes.append((cycle, mode, len(entries)))
        return self

    def stall_breaches(self):
        """New commands driven in a cycle c + 2 although N(c) was over 56."""
        return [(cycle, self.levels.get(cycle - HOLD_DELAY, 0)) for cycle in self.new_commands
                if self.levels.get(cycle - HOLD_DELAY, 0) > HOLD_LEVEL]

    def holds(self):
        """Each hold as the cycle in which N first went over 56, the cycle in
        which it was back at 56, and the first new command after that."""
        found = []
        start = None
        for cycle in sorted(self.levels):
            if self.levels[cycle] > HOLD_LEVEL and start is None:
                start = cycle
            elif self.levels[cycle] <= HOLD_LEVEL and start is not None:
                after = next((c for c in self.new_commands if c > cycle), None)
                found.append((start, cycle, after))
                start = None
        return found


async def bring_up_for_hold(dut, read_latency):
    env = await start_env(dut)
    churn = 2 * env.queue_depth < HOLD_LEVEL
    timing = fast_rows(SMALL_READ_LATENCY if churn else read_latency)
    if churn:
        timing.update(CHURN)
    await env.setup(refresh=churn, same_bank=churn, timing=timing,
                    debt_limit=CHURN_DEBT_LIMIT if churn else None)
    env.read_refresh_lost = churn
    # Refreshes wait through every recovery and hold here, which the
    # specification allows, so the DIMM model's interval check stays off
    for dimm in env.dimms:
        dimm.disarm_refresh_check()
    await env.write(REG_REPLAY_WINDOW, WINDOW)
    env.window = WINDOW
    # Nothing may retire between two of these alerts, so the retry limit is
    # set above their number
    await env.write(REG_REPLAY_RETRY_LIMIT, RETRY_LIMIT)
    env.retry_limit = RETRY_LIMIT
    return env, churn


async def next_fall(env, dimm, start, rp_cycles, resume, in_hold):
    """The cycle for the next alert: AFTER_RESUME cycles after the resume,
    or with in_hold the first cycle after that in which the window is over
    56, if one comes within HOLD_SEARCH cycles."""
    fall = resume + AFTER_RESUME
    await env.wait_for(lambda: dimm.cycle >= fall - 1, 100, "the resume")
    if not in_hold:
        return fall
    while dimm.cycle < resume + AFTER_RESUME + HOLD_SEARCH:
        monitor = WindowMonitor(env, SUB, start, WINDOW, rp_cycles).run(dimm.cycle - 1)
        level = monitor.levels[dimm.cycle - 1]
        if level > HOLD_LEVEL:
            return dimm.cycle + 1
        # At most two commands enter a cycle, so the window cannot pass 56 sooner
        await env.wait_cycles(max(1, (HOLD_LEVEL + 1 - level) // 2))
    return dimm.cycle + 1


async def hold_under_alerts(dut, settled=False, alerts=ALERTS, read_latency=READ_LATENCY):
    env, churn = await bring_up_for_hold(dut, read_latency)
    # Wrong answers are collected rather than raised at once, so that the
    # window's levels are still reported with them
    env.scoreboard.fail_fast = False
    dimm = env.dimms[SUB]
    hosts = some_hosts(env)
    # Two rows per bank group and bank, so that rows are opened and closed
    lines = {host: find_lines(env, SUB, LINES // 2, granule=host) + find_lines(env, SUB, LINES // 2, granule=host,
                                                                            start=ROW_STEP)
             for host in hosts}
    for host_lines in lines.values():
        for addr in host_lines:
            env.preload(addr)
    rp_cycles = math.ceil(env.timing["T_RP"] / 4)
    start = env.cycle

    feeder = Feeder(env, hosts, lambda host: mixed_request(env, host, lines[host]), depth=4)
    await env.wait_cycles(200)
    fall = env.cycle + 1
    for index in range(alerts):
        dimm.hold_alert(fall, ALERT_WIDTH)

        # Rebuild the window to place the next alert after its resume
        limit = env.cycle + 4000
        while True:
            monitor = WindowMonitor(env, SUB, start, WINDOW, rp_cycles).run(dimm.cycle - 1)
            if len(monitor.resume_cycles) > index:
                break
            if monitor.problems or env.cycle > limit:
                # Let the replay start, so the log shows where the design begins it
                await env.wait_cycles(REPLAY_SHOWN)
                for fall_cycle, held in monitor.at_falls.items():
                    env.log.info(f"window at the alert of cycle {fall_cycle}: {held}")
                for record in dimm.commands:
                    if record.cycle >= start:
                        env.log.info(f"driven {record}")
                raise WatchdogError(f"no resume after the alert of cycle {fall} by cycle {env.cycle}, "
                                    f"recovery steps {monitor.modes[-6:]}, problems {monitor.problems[:3]}")
            await env.wait_cycles(2)
        # Every other alert of the unsettled run comes inside a hold
        fall = await next_fall(env, dimm, start, rp_cycles, monitor.resume_cycles[index],
                               in_hold=not settled and index % 2 == 0)

        # Wait for the commands that fell due during the recovery to retire
        while settled:
            monitor = WindowMonitor(env, SUB, start, WINDOW, rp_cycles).run(dimm.cycle - 1)
            if not monitor.backlog.get(dimm.cycle - 1, True):
                break
            if env.cycle > limit:
                raise WatchdogError(f"commands due at the resume of cycle {monitor.resume_cycles[index]} "
                                    f"still not retired by cycle {env.cycle}")
            await env.wait_cycles(1)
        fall = max(fall, dimm.cycle + 1)
    await env.wait_cycles(300)
    feeder.stop()
    await env.drain(limit=20000)
    end = dimm.cycle - 1

    monitor = WindowMonitor(env, SUB, start, WINDOW, rp_cycles).run(end)
    for entry in monitor.every_entry:
        for _ in range(entry.reruns):
            dimm.count_repeated_refresh(entry.command)
    highest = max(monitor.levels.values())
    over = sum(1 for level in monitor.levels.values() if level > HOLD_LEVEL)
    breaches = monitor.stall_breaches()
    holds = monitor.holds()
    # An alert in cycle c meets the stall when N(c - 2) is over 56
    in_hold = [f for f in dimm.alert_falls(end) if monitor.levels.get(f - HOLD_DELAY, 0) > HOLD_LEVEL]
    lifts = [after - back for _, back, after in holds if after is not None]
    figure(dut, "replay_hold", highest=highest, cycles_over_56=over, holds=len(holds), resumes=len(monitor.resumes),
           alerts_in_hold=len(in_hold), first_new_after_lift=min(lifts, default=None),
           last_new_after_lift=max(lifts, default=None),
           new_commands=len(monitor.new_commands), stall_breaches=len(breaches))
    env.log.info(f"alerts {dimm.alert_falls()}, recovery steps {monitor.modes}")
    env.log.info(f"holds (over 56, back at 56, next new command): {holds[:20]}")
    env.scoreboard.raise_if_errors()
    assert not monitor.problems, f"recoveries not as specified: {monitor.problems[:4]}"
    assert len(monitor.resumes) == alerts, f"{len(monitor.resumes)} resumes for {alerts} alerts"
    assert highest <= MOST_HELD, f"the window held {highest} commands"
    assert highest > HOLD_LEVEL, f"the window held at most {highest} commands, the test never reached the hold"
    assert not breaches, f"new commands driven during the hold, first in cycle {breaches[0][0]} " \
                         f"two cycles after the window held {breaches[0][1]}"
    if alerts and not settled:
        assert in_hold, "no alert came while the window was over 56"

    for first, back, after in holds:
        assert after is not None, f"no new command after the hold from cycle {first} to {back}"

    for host, host_lines in lines.items():
        for addr in host_lines:
            env.request(host, Op.READ, addr)
    await env.drain(limit=20000)
    await check_alert_counts(env)
    await env.finish(limit=20000, refresh_lost_allowed=churn)


@cocotb.test()
async def test_replay_window_hold(dut):
    """REPLAY_WINDOW at 24, T_CL at 200 (1,023 with forced same-bank refresh
    at the small build), REPLAY_RETRY_LIMIT at 15, and every host reading and
    writing lines of subchannel 0 as fast as it can. Eight alerts come, each
    four cycles after the previous recovery resumes or, for every other one,
    in the first stalled cycle after that. The window never holds more than
    61, no new command goes out two cycles after it held more than 56, a
    recovery that starts in a stall runs to its end, traffic comes back after
    each hold and resumes T_RP after each closing PREab, and every request
    completes with its data."""
    await hold_under_alerts(dut, settled=False)


@cocotb.test()
async def test_replay_window_hold_settled(dut):
    """As test_replay_window_hold, with each alert at least four cycles after
    the resume and only once the commands that fell due during the recovery
    have retired."""
    await hold_under_alerts(dut, settled=True)


@cocotb.test()
async def test_replay_window_hold_no_alerts(dut):
    """No alert, so that RDs waiting for their bursts alone fill the window
    past 56 and normal traffic meets the hold."""
    await hold_under_alerts(dut, alerts=0)
