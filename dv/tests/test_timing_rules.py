"""Top-level cases of recovery, refresh and scheduling timing rules."""

from fractions import Fraction
from math import ceil, floor

import cocotb

from mch_tb import cases
from mch_tb.dimm import BURST_CLOCKS, PRECHARGES, DimmCore, ReadLoss
from mch_tb.env import SHARED_GRANULE, MchEnv
from mch_tb.errlog import dram_to_line, granule_row
from mch_tb.host_fields import Op
from mch_tb.model import (
    CTRL_REFRESH_EN,
    REG_CTRL,
    REG_HOST_CAP,
    REG_SCHED_AGE_CAP,
)
from mch_tb.phy_fields import SLOTS_PER_CYCLE, Cmd
from test_alert import bring_up, find_lines, recovered
from test_alert import finish as finish_alert
from test_lost_beats import finish_with_phy_error, is_read_of, wait_losses
from test_rowhammer import (
    REG_RAA_REF_DECREMENT,
    REG_RAA_THRESHOLDS,
    REG_RH_CLEAR_PERIOD,
    REG_RH_CTRL,
    REG_RH_LIMIT,
    RH_ENABLE,
)
from test_scrub_log import stream_hosts
from test_top import Feeder, Recorder, figure, random_request, some_hosts, wait_idle

SUB = 0
HALF_BURST = 8


def cycles_of(env, name):
    return -(-env.timing[name] // SLOTS_PER_CYCLE)


# Stop after a beat error

def drop_beats(dimm, beats, match):
    """Leave the given beats of the first RD that match accepts not valid.
    The loss is logged like the DIMM model's own read faults."""
    column = dimm._column
    schedule_read = dimm._schedule_read
    state = {"armed": True, "hit": False}

    def tapped_column(clock, command, record):
        cycle, slot = divmod(clock, SLOTS_PER_CYCLE)
        state["hit"] = state["armed"] and command.cmd == Cmd.RD and match(command, cycle, slot)
        if state["hit"]:
            state["armed"] = False
            row = dimm.open_rows.get((command.bg, command.bank))
            dimm.read_losses.append(ReadLoss(cycle, slot, command, (command.bg, command.bank, row, command.col),
                                             "beats"))
        column(clock, command, record)

    def tapped_read(clock, text, burst, fault=None):
        schedule_read(clock, text, burst, fault)
        if state["hit"]:
            state["hit"] = False
            start = clock + dimm.timing["T_CL"]
            for beat in beats:
                at = start + beat // 2
                dimm.pending_reads.pop((at // SLOTS_PER_CYCLE, 2 * (at % SLOTS_PER_CYCLE) + beat % 2), None)

    dimm._column = tapped_column
    dimm._schedule_read = tapped_read


def first_half_error(env, loss):
    """Cycle E of a burst whose first half misses a beat: the cycle of its
    beat 7. A slipped burst misses its beat 7 there too."""
    clock = loss.cycle * SLOTS_PER_CYCLE + loss.slot
    return (clock + env.timing["T_CL"] + HALF_BURST // 2 - 1) // SLOTS_PER_CYCLE


def arm_fault(dimm, fault, match):
    if fault == "slip":
        dimm.slip_reads(match)
    elif fault == "first":
        dimm.lose_read_beats("first", match)
    else:
        drop_beats(dimm, fault, match)


async def stop_after_beat_error(dut, fault, rounds=8):
    """Each round loses beats of one host RD while other hosts keep the
    subchannel busy with row misses, so that commands go out in nearly every
    cycle and a late stop shows."""
    env = await bring_up(dut, refresh=False)
    dimm = env.dimms[SUB]
    targets = find_lines(env, SUB, rounds, where=lambda p, found: all(
        (p.bg, p.bank) != (env.location(a).bg, env.location(a).bank) for a in found))
    target_banks = {(env.location(a).bg, env.location(a).bank) for a in targets}
    selects = env.model.map.selects
    free_banks = [(bg, bank) for bg in range(8) for bank in range(4) if (bg, bank) not in target_banks]
    others = []
    for _ in range(48):
        bg, bank = env.rng.choice(free_banks)
        row = granule_row(selects, SHARED_GRANULE, env.rng.randrange(64))
        others.append(dram_to_line(selects, env.num_channels, SUB, bg, bank, row, env.rng.randrange(128)))
    for line in targets + others:
        env.preload(line)
    hosts = some_hosts(env)
    feeder = Feeder(env, hosts, lambda host: env.request(host, Op.READ, env.rng.choice(others)),
                    depth=max(2, 8 // len(hosts)))
    await env.wait_cycles(50)

    late = []
    for index, addr in enumerate(targets):
        arm_fault(dimm, fault, is_read_of(env, addr))
        env.request(0, Op.READ, addr)
        await wait_losses(env, index + 1)
        loss = dimm.read_losses[index]
        error = first_half_error(env, loss)
        start = error + env.window + 1

        def closing_preabs():
            return [r for r in dimm.commands if r.cycle > loss.cycle and r.command.cmd == Cmd.PREAB]

        await env.wait_for(lambda: len(closing_preabs()) >= 2, start + 600 - env.cycle,
                           f"both PREabs of the recovery from the RD of cycle {loss.cycle}")
        await env.wait_cycles(cycles_of(env, "T_RP") + 4)
        preab = closing_preabs()[0]
        last = max(r.cycle for r in dimm.commands if loss.cycle < r.cycle < preab.cycle)
        figure(dut, "beat_error_stop", fault=fault, read=f"{loss.cycle}.{loss.slot}", beat_error=error,
               recovery_start=start, last_command=last, preab=preab.cycle)
        if last > start + 2:
            late.append(f"RD in cycle {loss.cycle} slot {loss.slot}: beat error in {error}, recovery from "
                        f"{start}, normal traffic up to {last} (latest {start + 2}), PREab in {preab.cycle}")
        assert preab.cycle > start + 2, f"PREab in cycle {preab.cycle}, the recovery starts in {start}"
    feeder.stop()

    assert not late, f"{len(late)} of {rounds} stops after a beat error ({fault}) came late: " + "; ".join(late)
    await finish_with_phy_error(env)


@cocotb.test()
async def test_beat_error_stop_first_half(dut):
    """The first half of a RD is missing, among dense reads of other banks.
    The last command of normal traffic goes out by E + REPLAY_WINDOW + 3."""
    await stop_after_beat_error(dut, "first")


@cocotb.test()
async def test_beat_error_stop_two_beats(dut):
    """Beats 1 and 6 of a RD are missing, the rest of its burst arrives."""
    await stop_after_beat_error(dut, (1, 6))


@cocotb.test()
async def test_beat_error_stop_slip(dut):
    """A RD's burst comes one cycle late, and the next RD may take its late
    beats. The recovery is dated from the missing first half."""
    await stop_after_beat_error(dut, "slip")


# Rows opened for a forced refresh

def idle_unused_rows(dimm, since_clock):
    """Rows that a REFab or REFsb found closed unused, where the subchannel
    placed no RD or WR at all from the row's T_RCD to the precharge that
    closed it, and no ACT went to the bank between that precharge and the
    refresh. Returns (ACT, ready, close, refresh) clocks with the bank."""
    executed = [r for r in dimm.commands if r.executed]
    rcd = dimm.timing["T_RCD"]
    columns = [r.clock for r in executed if r.command.cmd in (Cmd.RD, Cmd.WR)]
    opened = {}
    closed = {}
    found = []
    for record in executed:
        command = record.command
        code = command.cmd
        if code == Cmd.ACT:
            key = (command.bg, command.bank)
            closed.pop(key, None)
            opened[key] = record.clock if record.clock >= since_clock else None
        elif code in (Cmd.RD, Cmd.WR):
            opened.pop((command.bg, command.bank), None)
        elif code in PRECHARGES:
            for key in dimm._banks_of(command):
                act = opened.pop(key, None)
                if act is not None:
                    closed[key] = (act, record.clock)
        elif code in (Cmd.REFAB, Cmd.REFSB):
            for key in sorted(dimm._banks_of(command)):
                if key not in closed:
                    continue
                act, close = closed.pop(key)
                ready = act + rcd
                if not any(ready <= clock < close for clock in columns):
                    found.append((key, act, ready, close, record.clock))
    return found


def columns_before_ready(dimm, key, act, ready):
    """RDs and WRs to the row's bank group from its ACT up to its ready
    point, which may keep its own column command back by their spacing."""
    return [r for r in dimm.commands if r.executed and r.command.cmd in (Cmd.RD, Cmd.WR)
            and r.command.bg == key[0] and act <= r.clock < ready]


# Rows judged by the Refresh rule with its exceptions
#
# A forced refresh stops RD and WR to its banks two cycles after its tick, so
# a column command to them in cycle c puts the tick at c - 1 or later, and
# the forced close (PREab, PREsb or the refresh itself) puts it at the close
# less 2 or earlier. The tick is common to every subchannel and keeps its
# remainder, so tick k + d falls floor(d x T_REFI/4) or ceil(d x T_REFI/4)
# cycles after tick k, and every forced refresh of the run narrows the
# others. A row is then judged against the earliest tick that its bounds
# allow.

LAST_SLOT = SLOTS_PER_CYCLE - 1
# A RD can also be kept back by a write drain or by full return slots, which
# the ports do not show, so a RD row is excused whenever the subchannel
# placed a RD or WR in this many cycles before the row was ready or up to
# the force.
READ_EXCUSE_CYCLES = 32


def banks_of(command):
    return DimmCore._banks_of(command)


def forced_events(dimm, since_clock, until_clock):
    """The forced refreshes of one subchannel, the first REFsb of a round
    standing for the round, with the last RD or WR to their banks and the
    cycle of their first close."""
    events = []
    last_column = {}
    first_close = None
    round_open = False
    for position, record in enumerate(r for r in dimm.commands if r.executed):
        command = record.command
        code = command.cmd
        if code in (Cmd.RD, Cmd.WR):
            last_column[(command.bg, command.bank)] = record.cycle
            first_close = None
        elif code in (Cmd.PREAB, Cmd.PRESB) and first_close is None:
            first_close = record.cycle
        elif code in (Cmd.REFAB, Cmd.REFSB):
            banks = banks_of(command)
            starts = code == Cmd.REFAB or not round_open
            round_open = code == Cmd.REFSB and command.bank != 3
            if starts and since_clock <= record.clock < until_clock:
                seen = [last_column[key] for key in banks if key in last_column]
                events.append({"position": position, "close": record.cycle if first_close is None else first_close,
                               "last_column": max(seen) if seen else None})
            for key in banks:
                last_column.pop(key, None)
            first_close = None
    return events


class ForcedTicks:
    """Bounds on the tick of every forced refresh, over all subchannels."""

    def __init__(self, refi, events_by_sub):
        interval = Fraction(refi, SLOTS_PER_CYCLE)
        pooled = sorted(((event["close"], sub, number) for sub, events in events_by_sub.items()
                         for number, event in enumerate(events)))
        self.index = {}
        closes = []
        for close, sub, number in pooled:
            if not closes:
                index = 0
            else:
                index = self.index[closes[-1][1]] + round((close - closes[-1][0]) / interval)
            self.index[(sub, number)] = index
            closes.append((close, (sub, number)))
        self.low = {}
        self.high = {}
        for k in sorted(set(self.index.values())):
            lows, highs = [], []
            for (sub, number), j in self.index.items():
                event = events_by_sub[sub][number]
                spread = (k - j) * interval
                if event["last_column"] is not None:
                    lows.append(event["last_column"] - 1 + floor(spread))
                highs.append(event["close"] - 2 + ceil(spread))
            self.low[k] = max(lows) if lows else None
            self.high[k] = min(highs)
        self.events_by_sub = events_by_sub

    def bounds(self, sub, number):
        k = self.index[(sub, number)]
        return self.low[k], self.high[k]

    def conflicts(self):
        return [(sub, self.events_by_sub[sub][number]["close"], self.low[k], self.high[k])
                for (sub, number), k in sorted(self.index.items())
                if self.low[k] is not None and self.low[k] > self.high[k]]


def column_fits(columns, timing, code, bg, clock):
    """Whether a RD or WR to bank group bg at DRAM clock keeps its spacing to
    every RD and WR that the subchannel placed, before and after it."""
    for other_clock, other_code, other_bg in columns:
        same = other_bg == bg
        distance = clock - other_clock
        turnaround = timing["T_CWL"] + BURST_CLOCKS + timing["T_WTR_L" if same else "T_WTR_S"]
        if code == other_code:
            if code == Cmd.WR:
                needed = timing["T_CCD_L_WR"] if same else timing["T_CCD_S"]
            else:
                needed = timing["T_CCD_L"] if same else timing["T_CCD_S"]
            if abs(distance) < needed:
                return False
        elif code == Cmd.WR:
            if 0 <= distance < timing["T_RTW"] or 0 < -distance < turnaround:
                return False
        elif 0 <= distance < turnaround or 0 < -distance < timing["T_RTW"]:
            return False
    return True


def reopened(executed, start, key, row):
    """The next ACT of the row and the column commands that it had up to its
    close. Their kinds tell what the row was opened for."""
    opened = None
    kinds = []
    for record in executed[start:]:
        command = record.command
        code = command.cmd
        if opened is None:
            if code == Cmd.ACT and (command.bg, command.bank) == key and command.row == row:
                opened = record.clock
        elif code in (Cmd.RD, Cmd.WR) and (command.bg, command.bank) == key:
            kinds.append((record.clock, code))
        elif code in PRECHARGES and key in banks_of(command):
            break
    return opened, kinds


def judged_rows(dimm, sub, events, ticks, since_clock, until_clock):
    """Rows of one subchannel that were opened and then closed before a
    forced refresh with no RD or WR to them. Each gets a verdict: a fault,
    excused by other traffic, closed early by a PRE of other traffic, or
    unjudged where the tick bounds leave it open."""
    timing = dimm.timing
    executed = [r for r in dimm.commands if r.executed]
    columns = [(r.clock, r.command.cmd, r.command.bg) for r in executed if r.command.cmd in (Cmd.RD, Cmd.WR)]
    positions = [event["position"] for event in events]
    found = []
    opened = {}
    closed = {}
    for position, record in enumerate(executed):
        command = record.command
        code = command.cmd
        if code == Cmd.ACT:
            key = (command.bg, command.bank)
            closed.pop(key, None)
            opened[key] = (record.clock, command.row) if record.clock >= since_clock else None
        elif code in (Cmd.RD, Cmd.WR):
            opened.pop((command.bg, command.bank), None)
        elif code in PRECHARGES:
            for key in banks_of(command):
                act = opened.pop(key, None)
                if act is not None:
                    closed[key] = act + (record.clock, code)
        elif code in (Cmd.REFAB, Cmd.REFSB) and since_clock <= record.clock < until_clock:
            started = [number for number, start in enumerate(positions) if start <= position]
            for key in sorted(banks_of(command)):
                if key not in closed or not started:
                    continue
                act, row, close, close_code = closed.pop(key)
                low, high = ticks.bounds(sub, started[-1])
                if low is None:
                    continue
                again, kinds = reopened(executed, position, key, row)
                ready = act + timing["T_RCD"]
                before = [c for c in columns if c[0] < ready]
                found.append({
                    "sub": sub, "key": key, "row": row, "act": act, "ready": ready, "close": close,
                    "close_code": close_code, "refresh": record.clock, "refresh_code": code,
                    "tick": (low, high), "again": again, "kinds": kinds, "fits": None,
                    "kind": Cmd.WR if kinds and all(kind == Cmd.WR for _, kind in kinds) else Cmd.RD,
                    "last_column": before[-1] if before else None})
                row_found = found[-1]
                end = min(SLOTS_PER_CYCLE * (low + 2) - 1, close - 1)
                if close_code == Cmd.PRE and close < SLOTS_PER_CYCLE * (low + 2):
                    row_found["verdict"] = "closed early"
                elif ready > end:
                    latest = min(SLOTS_PER_CYCLE * (high + 2) - 1, close - 1)
                    row_found["verdict"] = "fault" if ready > latest else "unjudged"
                elif row_found["kind"] == Cmd.RD and any(
                        ready - SLOTS_PER_CYCLE * READ_EXCUSE_CYCLES <= c[0] <= end for c in columns):
                    row_found["verdict"] = "excused"
                    row_found["reason"] = "RD or WR traffic around it"
                else:
                    fits = [clock for clock in range(ready, end + 1)
                            if clock % SLOTS_PER_CYCLE != LAST_SLOT
                            and column_fits(columns, timing, row_found["kind"], key[0], clock)]
                    row_found["fits"] = fits[0] if fits else None
                    row_found["verdict"] = "fault" if fits else "excused"
                    row_found["reason"] = "the spacing of other RDs and WRs"
    return found


def forced_refresh_rows(env, since, until, refi):
    """Every subchannel's rows closed unused by a forced refresh, judged
    against ticks taken from all of them, and the tick bounds."""
    events = {sub: forced_events(dimm, mark, end)
              for sub, (dimm, mark, end) in enumerate(zip(env.dimms, since, until))}
    ticks = ForcedTicks(refi, events)
    rows = [row for sub, (dimm, mark, end) in enumerate(zip(env.dimms, since, until))
            for row in judged_rows(dimm, sub, events[sub], ticks, mark, end)]
    return rows, ticks


def row_text(row):
    bg, bank = row["key"]
    low, high = row["tick"]
    kind = Cmd(row["kind"]).name
    text = (f"subchannel {row['sub']} bg{bg} bank{bank} row 0x{row['row']:X} ({kind}): ACT in cycle "
            f"{row['act'] // 4}, ready from {row['ready'] // 4}, closed by {Cmd(row['close_code']).name} "
            f"in {row['close'] // 4} for the {Cmd(row['refresh_code']).name} of {row['refresh'] // 4}, "
            f"tick in {low}" + ("" if low == high else f" to {high}"))
    if row["fits"] is not None:
        text += f", {kind} free to go in {row['fits'] // 4} slot {row['fits'] % 4}"
    elif "reason" in row:
        text += f", kept back by {row['reason']}"
    last = row["last_column"]
    if last is not None:
        text += f", last RD or WR before ready in {last[0] // 4} ({Cmd(last[1]).name} to bg{last[2]})"
    if row["again"] is not None:
        text += f", opened again in {row['again'] // 4}"
        if row["kinds"]:
            clock, code = row["kinds"][0]
            text += f" with its {Cmd(code).name} in {clock // 4}"
    return text


def spacing_only(dimm, row):
    """For a RD row excused by the traffic around it, the RDs and WRs that
    the subchannel placed from the row's ready point to the force, and the
    first slot in that time at which their spacing alone lets the RD go. The
    ports do not show whether a write drain or full return slots held it
    back there."""
    if row["verdict"] != "excused" or row["kind"] != Cmd.RD:
        return ""
    columns = [(r.clock, r.command.cmd, r.command.bg) for r in dimm.commands
               if r.executed and r.command.cmd in (Cmd.RD, Cmd.WR)]
    end = min(SLOTS_PER_CYCLE * (row["tick"][0] + 2) - 1, row["close"] - 1)
    placed = [code for clock, code, _ in columns if row["ready"] <= clock <= end]
    text = f"; {placed.count(Cmd.RD)} RDs and {placed.count(Cmd.WR)} WRs placed from ready to the force"
    for clock in range(row["ready"], end + 1):
        if clock % SLOTS_PER_CYCLE != LAST_SLOT and column_fits(columns, dimm.timing, Cmd.RD, row["key"][0], clock):
            return text + f", spacing alone lets the RD go in {clock // SLOTS_PER_CYCLE} slot {clock % SLOTS_PER_CYCLE}"
    return text + ", spacing alone keeps the RD back"


def fault_trace(env, row):
    """Logs the subchannel's commands from 40 cycles before a fault row's ACT
    to its refresh."""
    trace = ", ".join(f"{r.cycle}.{r.slot} {r.command}" for r in env.dimms[row["sub"]].commands
                      if r.executed and row["act"] - 160 <= r.clock <= row["refresh"])
    env.log.info(f"subchannel {row['sub']} commands from 40 cycles before the ACT to the refresh: {trace}")


def report_judged_rows(dut, env, since, until, refi):
    """Judges the rows closed by forced refreshes from since to until, gives
    the verdicts as a figure and logs every judged row. Returns the rows and
    the tick bounds."""
    judged, ticks = forced_refresh_rows(env, since, until, refi)
    counts = verdict_counts(env, judged)
    figure(dut, "forced_refresh_judged_rows", faults=counts["fault"], excused=counts["excused"],
           closed_early=counts["closed early"], unjudged=counts["unjudged"],
           tick_conflicts=len(ticks.conflicts()))
    for row in judged:
        env.log.info(f"{row['verdict']}: {row_text(row)}" + spacing_only(env.dimms[row["sub"]], row))
        if row["verdict"] == "fault":
            fault_trace(env, row)
    return judged, ticks


def verdict_counts(env, rows):
    verdicts = ("fault", "excused", "closed early", "unjudged")
    return {verdict: "/".join(str(sum(1 for row in rows if row["sub"] == sub and row["verdict"] == verdict))
                              for sub in range(env.num_subch))
            for verdict in verdicts}


async def forced_refresh_unused_rows(dut, same_bank, debt_limit, refi, ticks=None):
    env = await bring_up(dut, refresh=True, same_bank=same_bank, debt_limit=debt_limit, timing={"T_REFI": refi})
    for host in range(env.num_hosts):
        await env.write(REG_HOST_CAP + 4 * host, env.queue_depth | env.queue_depth << 8)
    tick_cycles = refi // SLOTS_PER_CYCLE

    # The hold predicts each tick from the two before it
    await env.wait_for(lambda: all(d.refreshes_done() >= 2 for d in env.dimms), 3 * tick_cycles,
                       "the first two refreshes")
    since = [d.cycle * SLOTS_PER_CYCLE for d in env.dimms]
    feed, _ = stream_hosts(env, some_hosts(env))
    # The small build runs faster, and gets more ticks for its two subchannels
    if ticks is None:
        ticks = 6 if env.default_build else 16
    await env.wait_cycles(ticks * tick_cycles)
    env.drive_hooks.remove(feed)
    until = [d.cycle * SLOTS_PER_CYCLE for d in env.dimms]
    for queue in env.link.queues:
        queue.clear()
    await env.drain()

    # The Refresh rule with its exceptions, for comparison only
    report_judged_rows(dut, env, since, until, refi)

    found = {sub: idle_unused_rows(dimm, mark) for sub, (dimm, mark) in enumerate(zip(env.dimms, since))}
    refreshes = [d.refreshes_done() for d in env.dimms]
    spacing = {(sub, key, act): columns_before_ready(env.dimms[sub], key, act, ready)
               for sub, rows in found.items() for key, act, ready, _, _ in rows}
    figure(dut, "forced_refresh_idle_rows", same_bank=same_bank, limit=debt_limit, refi=refi, ticks=ticks,
           refreshes="/".join(map(str, refreshes)), rows="/".join(str(len(rows)) for rows in found.values()),
           spaced=sum(1 for columns in spacing.values() if columns))

    def spacing_note(sub, key, act):
        columns = spacing[(sub, key, act)]
        if not columns:
            return f"no RD or WR to bg{key[0]} within T_RCD before it"
        return "after " + ", ".join(f"{Cmd(r.command.cmd).name} to bg{key[0]} in {r.cycle}" for r in columns)

    shown = [f"subchannel {sub} bg{key[0]} bank{key[1]}: ACT in cycle {act // 4}, ready from {ready // 4}, "
             f"closed in {close // 4} for the {'REFsb' if same_bank else 'REFab'} of {ref // 4}, "
             + spacing_note(sub, key, act)
             for sub, rows in found.items() for key, act, ready, close, ref in rows]
    for sub, rows in found.items():
        for key, act, _, _, ref in rows:
            trace = ", ".join(f"{r.cycle}.{r.slot} {r.command}" for r in env.dimms[sub].commands
                              if r.executed and act <= r.clock <= ref)
            env.log.info(f"subchannel {sub} commands from the ACT of bg{key[0]} bank{key[1]} to its refresh: "
                         f"{trace}")
    assert not shown, \
        f"{len(shown)} rows opened and closed unused by a forced refresh while the subchannel placed no " \
        "RD or WR between the row being ready and its close: " + "; ".join(shown[:6])
    await env.finish()


@cocotb.test()
async def test_forced_refresh_no_idle_rows_all_bank(dut):
    """Streams of every host with their caps at the queue depth, and a REFab
    forced at every tick. No row is opened and closed unused by a forced
    refresh while the subchannel places no other RD or WR."""
    await forced_refresh_unused_rows(dut, same_bank=False, debt_limit=1, refi=1600)


@cocotb.test()
async def test_forced_refresh_no_idle_rows_same_bank(dut):
    """The same with rounds of REFsb, a debt limit of 2 and T_REFI at 2,400 nCK."""
    await forced_refresh_unused_rows(dut, same_bank=True, debt_limit=2, refi=2400)


# Start states that found such rows on the default build. The case name
# sets the start state, so these names must not change.

@cocotb.test()
async def test_forced_refresh_no_idle_rows_all_bank_b(dut):
    """As the all-bank case, from another start state."""
    await forced_refresh_unused_rows(dut, same_bank=False, debt_limit=1, refi=1600)


@cocotb.test()
async def test_forced_refresh_no_idle_rows_all_bank_c(dut):
    """As the all-bank case, from another start state."""
    await forced_refresh_unused_rows(dut, same_bank=False, debt_limit=1, refi=1600)


@cocotb.test()
async def test_forced_refresh_no_idle_rows_all_bank_e(dut):
    """As the all-bank case, from another start state."""
    await forced_refresh_unused_rows(dut, same_bank=False, debt_limit=1, refi=1600)


@cocotb.test()
async def test_forced_refresh_no_idle_rows_all_bank_f(dut):
    """As the all-bank case, from another start state."""
    await forced_refresh_unused_rows(dut, same_bank=False, debt_limit=1, refi=1600)


@cocotb.test()
async def test_forced_refresh_no_idle_rows_all_bank_g(dut):
    """As the all-bank case, from another start state."""
    await forced_refresh_unused_rows(dut, same_bank=False, debt_limit=1, refi=1600)


@cocotb.test()
async def test_forced_refresh_no_idle_rows_all_bank_limit_2(dut):
    """REFab with a debt limit of 2 and T_REFI at 3,200 nCK."""
    await forced_refresh_unused_rows(dut, same_bank=False, debt_limit=2, refi=3200)


@cocotb.test()
async def test_forced_refresh_no_idle_rows_all_bank_limit_2_refi_1600(dut):
    """REFab with a debt limit of 2 and T_REFI at 1,600 nCK."""
    await forced_refresh_unused_rows(dut, same_bank=False, debt_limit=2, refi=1600)


@cocotb.test()
async def test_forced_refresh_no_idle_rows_same_bank_limit_1(dut):
    """REFsb rounds forced at every tick with T_REFI at 1,600 nCK."""
    await forced_refresh_unused_rows(dut, same_bank=True, debt_limit=1, refi=1600)


# RFM keeps its banks closed

def reopened_before_rfm(dimm, since_clock):
    """ACTs to a bank index that a PREsb has closed, before a REFsb, RFMsb,
    REFab or RFMab covers that index."""
    closing = {}
    found = []
    for record in dimm.commands:
        if not record.executed or record.clock < since_clock:
            continue
        command = record.command
        code = command.cmd
        if code == Cmd.PRESB:
            closing.setdefault(command.bank, record.cycle)
        elif code in (Cmd.REFSB, Cmd.RFMSB):
            closing.pop(command.bank, None)
        elif code in (Cmd.REFAB, Cmd.RFMAB):
            closing.clear()
        elif code == Cmd.ACT and command.bank in closing:
            found.append((closing[command.bank], record.cycle, command.bg, command.bank))
    return found


def row_hammer_lines(env):
    """Two lines in each of three rows of five banks of every subchannel, in
    the shared granule."""
    selects = env.model.map.selects
    banks = ((0, 0), (1, 1), (2, 3), (4, 0), (6, 1))
    lines = []
    for sub in range(env.num_subch):
        for bg, bank in banks:
            for offset in (3, 7, 11):
                row = granule_row(selects, SHARED_GRANULE, offset)
                lines += [dram_to_line(selects, env.num_channels, sub, bg, bank, row, col) for col in (0, 1)]
    return lines


async def run_row_hammer_traffic(dut, cycles, hosts=8, depth=3):
    """Row-hammer limits low enough that RFMs are asked for all the time,
    REFsb rounds forced at a debt limit of 4, and reads and writes of the
    given hosts to the rows of row_hammer_lines. Returns the environment and
    the clock of every subchannel at the start of the traffic."""
    env = MchEnv(dut)
    await env.start()
    await env.setup(refresh=True, same_bank=True, debt_limit=4, timing=cases.timing("fast_row_hammer"))
    await env.write(REG_RH_LIMIT, 6)
    await env.write(REG_RAA_THRESHOLDS, 2 | 5 << 16)
    await env.write(REG_RAA_REF_DECREMENT, 8)
    await env.write(REG_RH_CLEAR_PERIOD, 2)
    await env.write(REG_RH_CTRL, RH_ENABLE)
    since = [d.cycle * SLOTS_PER_CYCLE for d in env.dimms]

    lines = row_hammer_lines(env)
    for addr in lines:
        env.preload(addr)
    feeder = Feeder(env, some_hosts(env, hosts), lambda host: random_request(env, host, lines), depth=depth)
    await env.wait_cycles(cycles)
    feeder.stop()
    await env.drain()
    return env, since


@cocotb.test()
async def test_rfm_holds_its_banks(dut):
    """Row-hammer limits low enough that RFMs are asked for all the time, and
    REFsb rounds. A PREsb closes a bank index for a refresh or an RFM, and no
    ACT reopens that index until a refresh or RFM covering it is placed."""
    env, since = await run_row_hammer_traffic(dut, 3000)

    found = {sub: reopened_before_rfm(dimm, mark) for sub, (dimm, mark) in enumerate(zip(env.dimms, since))}
    rfms = [d.stats["RFM"] for d in env.dimms]
    figure(dut, "rfm_holds_its_banks", rfms="/".join(map(str, rfms)),
           reopened="/".join(str(len(rows)) for rows in found.values()))
    assert min(rfms) > 0, f"RFMs per subchannel {rfms}, the case needs some on every subchannel"
    shown = [f"subchannel {sub}: PREsb of index {bank} in cycle {pre}, ACT to bg{bg} bank{bank} in {act}"
             for sub, rows in found.items() for pre, act, bg, bank in rows]
    if shown:
        sub = next(sub for sub, rows in found.items() if rows)
        pre, act, _, _ = found[sub][0]
        trace = ", ".join(f"{r.cycle}.{r.slot} {r.command}" for r in env.dimms[sub].commands
                          if pre - 2 <= r.cycle <= act)
        env.log.info(f"subchannel {sub} commands from cycle {pre - 2}: {trace}")
    assert not shown, \
        f"{len(shown)} ACTs to a bank index closed by a PREsb before its refresh or RFM: " + "; ".join(shown[:6])
    await env.finish()


# Forced refresh ahead of a waiting RFM

def displaced_rfms(dimm, since_clock):
    """PREsbs that closed a bank index for an RFMsb which a forced REFsb of
    another index then went ahead of. Only an RFM leaves its index closed
    while a REFsb of another index is placed, because a refresh is never
    displaced. Returns (PREsb cycle, index, REFsb cycle, REFsb index, cycle
    of the index's next RFMsb or None)."""
    records = [r for r in dimm.commands if r.executed and r.clock >= since_clock]
    closing = {}
    found = []
    for position, record in enumerate(records):
        command = record.command
        code = command.cmd
        if code == Cmd.PRESB:
            closing.setdefault(command.bank, record.cycle)
        elif code == Cmd.REFSB:
            for bank, closed in list(closing.items()):
                if bank == command.bank:
                    continue
                placed = next((r.cycle for r in records[position + 1:]
                               if r.command.cmd == Cmd.RFMSB and r.command.bank == bank), None)
                found.append((closed, bank, record.cycle, command.bank, placed))
                del closing[bank]
            closing.pop(command.bank, None)
        elif code == Cmd.RFMSB:
            closing.pop(command.bank, None)
        elif code in (Cmd.REFAB, Cmd.RFMAB):
            closing.clear()
    return found


@cocotb.test()
async def test_forced_refresh_ahead_of_waiting_rfm(dut):
    """The settings of test_rfm_holds_its_banks with every host sending, four
    requests deep, for 8,000 cycles, so that ticks force REFsb rounds while
    RFMsbs wait with their banks closed. The forced round goes first and the
    RFM is placed after it, and the scheduler checker's bound on a forced
    request holds across the change from the RFM to the refresh."""
    env, since = await run_row_hammer_traffic(dut, 8000, hosts=16, depth=4)

    found = {sub: displaced_rfms(dimm, mark) for sub, (dimm, mark) in enumerate(zip(env.dimms, since))}
    figure(dut, "forced_refresh_ahead_of_rfm", rfms="/".join(str(d.stats["RFM"]) for d in env.dimms),
           displaced="/".join(str(len(rows)) for rows in found.values()))
    for sub, rows in found.items():
        for closed, bank, refresh, index, placed in rows:
            env.log.info(f"subchannel {sub}: PREsb of index {bank} in cycle {closed}, REFsb {index} in {refresh}, "
                         f"RFMsb {bank} in {placed}")
    assert any(found.values()), "no forced REFsb went ahead of an RFMsb whose bank index was closed, " \
        "the case needs at least one"
    unplaced = [f"subchannel {sub}: PREsb of index {bank} in cycle {closed}, REFsb {index} in {refresh}"
                for sub, rows in found.items() for closed, bank, refresh, index, placed in rows if placed is None]
    assert not unplaced, \
        f"{len(unplaced)} RFMsbs displaced by a forced REFsb were never placed: " + "; ".join(unplaced[:6])
    await env.finish()


# Refresh debt across a long recovery

@cocotb.test()
async def test_debt_through_long_recovery(dut):
    """Twelve alert pulses of 250 cycles, two cycles apart, hold one
    subchannel in its settle step for about 3,000 cycles with T_REFI at
    3,120 nCK and a debt limit of 1. The debt rises, no tick is lost, and
    after the resume the debt is back within the limit."""
    env = await bring_up(dut, refresh=True, timing={"T_REFI": 3120}, debt_limit=1, retry_limit=15)
    env.read_refresh_lost = True
    dimm = env.dimms[SUB]
    limit = 1
    tick_cycles = 3120 // SLOTS_PER_CYCLE

    lines = find_lines(env, SUB, 8)
    for addr in lines:
        env.preload(addr)
    hosts = some_hosts(env, 2)
    feeder = Feeder(env, hosts, lambda host: env.request(host, Op.READ, env.rng.choice(lines)), depth=1)
    await env.wait_cycles(200)

    # The refreshes wait for the resume, far past the DIMM's refresh rule
    dimm.disarm_refresh_check()
    width = 250
    first = dimm.cycle + 10
    falls = [first + index * (width + 2) for index in range(12)]
    for fall in falls:
        dimm.hold_alert(fall, width)
    peak = 0
    while dimm.cycle < falls[-1] + width:
        debts = await env.refresh_debts()
        peak = max(peak, debts[SUB])
        await env.wait_cycles(40)
    feeder.stop()
    await recovered(env, SUB, falls[-1])
    resume = env.cycle

    while True:
        debts = await env.refresh_debts()
        if debts[SUB] <= limit or env.cycle - resume > tick_cycles:
            break
        await env.wait_cycles(8)
    paid = env.cycle - resume
    lost = await env.refresh_lost()
    figure(dut, "debt_through_recovery", alert_cycles=falls[-1] + width - first, peak_debt=peak,
           debt_after=debts[SUB], cycles_to_limit=paid, lost=lost[SUB])
    assert peak >= 2, f"REFRESH_DEBT of subchannel {SUB} peaked at {peak} while its recovery waited " \
        f"{falls[-1] + width - first} cycles, with a tick every {tick_cycles} cycles"
    assert debts[SUB] <= limit, f"REFRESH_DEBT of subchannel {SUB} still {debts[SUB]} {paid} cycles after " \
        f"the resume, limit {limit}"
    assert lost[SUB] == 0, f"REFRESH_LOST of subchannel {SUB} reads {lost[SUB]} with the debt below 8"
    dimm.arm_refresh_check(limit)
    await finish_alert(env)


# Aged-head bound at large timing values

@cocotb.test()
async def test_aged_head_wide_timing(dut):
    """SCHED_AGE_CAP 0, so every request is aged, with T_WR, T_RP, T_RRD_S
    and T_CCD_L among others at 1,023 nCK. A row miss behind a WR waits
    T_WR and T_RP, then T_RRD_S behind a younger ACT and T_CCD_L behind a
    younger RD. Every request is answered with its right data, and the DIMM
    model sees no timing breach."""
    env = MchEnv(dut)
    env.watchdog_limit = 8000
    await env.start()
    await env.setup(refresh=False, debt_limit=8)
    for name, value in cases.timing("widest_spacing").items():
        await env.write_timing(name, value)
    await env.write(REG_SCHED_AGE_CAP, 0)
    await env.write(REG_CTRL, CTRL_REFRESH_EN)
    for sub_dimm in env.dimms:
        sub_dimm.arm_refresh_check(8)

    # Each round opens a row with a read, writes another bank of the same
    # bank group and queues a row miss behind the WR in that bank. Two
    # younger reads come just before the row miss may place its ACT and
    # then its RD: one to a closed bank of another bank group, whose ACT
    # holds the row miss's ACT for T_RRD_S, and a row hit to the open row,
    # whose RD holds the row miss's RD for T_CCD_L.
    selects = env.model.map.selects
    dimm = env.dimms[SUB]
    act_ready = cycles_of(env, "T_CWL") + 2 + cycles_of(env, "T_WR") + cycles_of(env, "T_RP")
    rd_ready = act_ready + cycles_of(env, "T_RRD_S")
    recorder = Recorder(env)
    hosts = some_hosts(env, 4)
    rounds = []
    # The leads span the cycles from a request at the port to its command
    for index, lead in enumerate(range(14, 22)):
        bg = 2 * (index % 4)
        bank = 2 * (index // 4)
        opened, first, second, other, hit = (
            dram_to_line(selects, env.num_channels, SUB, bg + bg_step, bank + bank_step,
                         granule_row(selects, SHARED_GRANULE, offset), column)
            for bg_step, bank_step, offset, column in ((0, 1, 5, 4), (0, 0, 5, 4), (0, 0, 9, 4), (1, 0, 5, 4),
                                                       (0, 1, 5, 6)))
        for addr in (opened, first, second, other, hit):
            env.preload(addr)
        mark = len(dimm.commands)

        def placed(code, where):
            return [r.cycle for r in dimm.commands[mark:]
                    if r.command.cmd == code and (r.command.bg, r.command.bank) == where]

        env.request(hosts[3 % len(hosts)], Op.READ, opened)
        await env.wait_for(lambda: placed(Cmd.RD, (bg, bank + 1)), 4000, f"the first RD of round {index}")
        env.request(hosts[0], Op.WRITE, first)
        await env.wait_cycles(4)
        env.request(hosts[1 % len(hosts)], Op.READ, second)
        await env.wait_for(lambda: placed(Cmd.WR, (bg, bank)), 4000, f"the WR of round {index}")
        written = placed(Cmd.WR, (bg, bank))[0]
        await env.wait_cycles(max(0, written + act_ready - lead - env.cycle))
        env.request(hosts[2 % len(hosts)], Op.READ, other)
        await env.wait_cycles(max(0, written + rd_ready - lead - env.cycle))
        env.request(hosts[3 % len(hosts)], Op.READ, hit)
        await env.drain(limit=8000)
        rounds.append(lead)

    # Then light random traffic over two rows of one bank in every bank group
    lines = [dram_to_line(selects, env.num_channels, SUB, bg, 3, granule_row(selects, SHARED_GRANULE, offset), 8)
             for bg in range(8) for offset in (5, 9)]
    for addr in lines:
        env.preload(addr)
    feeder = Feeder(env, hosts, lambda host: random_request(env, host, lines), depth=1)
    await env.wait_cycles(6000)
    feeder.stop()
    await env.drain(limit=40000)
    worst = max(r.latency for r in recorder.done)
    figure(dut, "aged_head_wide_timing", rounds=len(rounds), requests=len(recorder.done), worst_latency=worst,
           acts=env.dimms[SUB].stats["ACT"])

    # Completed writes still wait for their row misses
    await wait_idle(env, limit=30000)
    await env.finish(limit=40000)
