"""Top-level test of the replay window's hold under a run of alerts."""

import math

import cocotb

from mch_tb.env import WatchdogError
from mch_tb.host_fields import LINE_BYTES, Op
from mch_tb.phy_fields import Cmd
from test_alert import bring_up, finish, find_lines, open_rows
from test_top import Feeder, figure, some_hosts

SUB = 0
WINDOW = 24
WINDOW_ENTRIES = 64
HOLD_LEVEL = 56
# Commands may still be driven in the two cycles after the level is seen
STOP_CYCLES = 3
ALERTS = 8
RETRY_LIMIT = 15
ALERT_WIDTH = 16
AFTER_RESUME = 4
LINES = 64
# Short row and write recovery timing. The closing PREab then follows the
# replay closely, so the replayed commands are not yet due at the resume and
# stay in the window while new traffic enters behind them.
FAST_ROWS = {"T_RCD": 16, "T_RP": 16, "T_RAS": 32, "T_RC": 48, "T_RRD_S": 4, "T_RRD_L": 4, "T_FAW": 16, "T_RTP": 8,
             "T_CWL": 16, "T_RTW": 20, "T_WR": 8}
ROW_STEP = 40000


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
    def __init__(self, command, slot, cycle, index, closing=False):
        self.command = command
        self.slot = slot
        self.last = cycle
        self.index = index
        self.closing = closing

    def matches(self, command, slot):
        return command == self.command and slot == self.slot


class WindowMonitor:
    """The replay window of one subchannel rebuilt from the commands that it
    drives and the alerts of its DIMM model, by the retirement rule of the
    Interface Specification, section Replay window. Each new command of normal
    traffic and each closing PREab enters, a replay refreshes its entry, and
    the oldest entries retire once due, one column command a cycle, except
    from the cycle after an alert until the resume."""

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
                    entries.append(Entry(command, slot, cycle, index))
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
                    entries[pointer].last = cycle
                    entries[pointer].index = index
                    pointer += 1
                    mode = "replay"
                    if pointer == len(entries) and entries[-1].closing:
                        mode, resume = "resume", cycle + self.rp_cycles
                        self.resume_cycles.append(resume)
                elif pointer == len(entries) and command.cmd == Cmd.PREAB and slot == 0:
                    entries.append(Entry(command, slot, cycle, index, closing=True))
                    mode, resume = "resume", cycle + self.rp_cycles
                    self.resume_cycles.append(resume)
                else:
                    held = ", ".join(f"{e.command} slot {e.slot} last {e.last}" for e in entries[pointer:pointer + 3])
                    self.problems.append(f"{record} in recovery mode {mode}, replay at {pointer} of "
                                         f"{len(entries)}, window from there: {held}")

            if not frozen and mode == "normal":
                column = False
                while entries and entries[0].last + self.window <= cycle:
                    is_column = entries[0].command.cmd in (Cmd.RD, Cmd.WR)
                    if is_column and column:
                        break
                    column = column or is_column
                    entries.pop(0)
            # Retirement stops from the cycle after the alert is first low
            if cycle in falls:
                frozen = True
            self.levels[cycle] = len(entries)
            if not self.modes or self.modes[-1][1] != mode:
                self.modes.append((cycle, mode, len(entries)))
        return self

    def stall_breaches(self):
        """New commands driven although the window had held more than 56
        entries for the STOP_CYCLES cycles and more before them."""
        breaches = []
        for cycle in self.new_commands:
            before = [self.levels.get(c, 0) for c in range(cycle - STOP_CYCLES - 1, cycle)]
            if all(level > HOLD_LEVEL for level in before):
                breaches.append((cycle, before))
        return breaches


@cocotb.test()
async def test_replay_window_hold(dut):
    """REPLAY_WINDOW at 24, REPLAY_RETRY_LIMIT at 15, and every host reading
    and writing lines of subchannel 0 as fast as it can. Eight alerts come,
    each four cycles after the previous recovery resumes, so that the
    replayed commands and new traffic fill the window past 56. The window never holds more than 64, no new
    command is driven once it has held more than 56 past the stop, traffic
    resumes T_RP after each closing PREab, and every request completes with
    its data."""
    # Nothing may retire between two of these alerts, so the retry limit is
    # set above their number
    env = await bring_up(dut, refresh=False, window=WINDOW, retry_limit=RETRY_LIMIT, timing=FAST_ROWS)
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
    for index in range(ALERTS):
        dimm.hold_alert(fall, ALERT_WIDTH)

        # The window is rebuilt as the test goes, to place the next alert
        # just after the resume that it predicts
        limit = env.cycle + 2000
        while True:
            monitor = WindowMonitor(env, SUB, start, WINDOW, rp_cycles).run(dimm.cycle - 1)
            if len(monitor.resume_cycles) > index:
                break
            if monitor.problems or env.cycle > limit:
                raise WatchdogError(f"no resume after the alert of cycle {fall} by cycle {env.cycle}, "
                                    f"recovery steps {monitor.modes[-6:]}, problems {monitor.problems[:3]}")
            await env.wait_cycles(2)
        fall = monitor.resume_cycles[index] + AFTER_RESUME
        await env.wait_for(lambda: dimm.cycle >= fall - 1, 100, "the resume")
    await env.wait_cycles(300)
    feeder.stop()
    await env.drain()
    end = dimm.cycle - 1

    monitor = WindowMonitor(env, SUB, start, WINDOW, rp_cycles).run(end)
    highest = max(monitor.levels.values())
    over = sum(1 for level in monitor.levels.values() if level > HOLD_LEVEL)
    breaches = monitor.stall_breaches()
    figure(dut, "replay_hold", highest=highest, cycles_over_56=over, resumes=len(monitor.resumes),
           new_commands=len(monitor.new_commands), stall_breaches=len(breaches))
    env.log.info(f"alerts {dimm.alert_falls()}, recovery steps {monitor.modes}")
    high = [(cycle, level) for cycle, level in monitor.levels.items() if level > HOLD_LEVEL]
    env.log.info(f"window levels over {HOLD_LEVEL}: {high[:20]}")
    env.scoreboard.raise_if_errors()
    assert not monitor.problems, f"recoveries not as specified: {monitor.problems[:4]}"
    assert len(monitor.resumes) == ALERTS, f"{len(monitor.resumes)} resumes for {ALERTS} alerts"
    assert highest <= WINDOW_ENTRIES, f"the window held {highest} commands"
    assert highest > HOLD_LEVEL, f"the window held at most {highest} commands, the test never reached the hold"
    assert not breaches, f"commands driven during the hold, first in cycle {breaches[0][0]} " \
                         f"after levels {breaches[0][1]}"
    for host, host_lines in lines.items():
        for addr in host_lines:
            env.request(host, Op.READ, addr)
    await finish(env)
