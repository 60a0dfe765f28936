"""Forced refreshes at a long T_RCD under row-miss traffic."""

from bisect import bisect_left

import cocotb

from mch_tb import cases
from mch_tb.dimm import ALL_BANKS, BURST_CLOCKS, NUM_BANK_GROUPS, PRECHARGES
from mch_tb.host_fields import LINE_BYTES, Op
from mch_tb.model import CTRL_REFRESH_EN, CTRL_REFRESH_SAME_BANK, REG_CTRL, timing_offset
from mch_tb.phy_fields import Cmd
from test_timing_rules import report_judged_rows
from test_top import Feeder, Recorder, bring_up, figure, read_back, some_hosts

LONG_RCD = cases.timing("long_rcd")
# At a limit of 1 every tick brings the debt to the limit, so every refresh
# is forced, with traffic or without
DEBT_LIMIT = 1
# The hold needs two ticks to predict the next one
TICKS_BEFORE_CHECK = 2
TICKS_CHECKED = 4
LINES_PER_HOST = 48
# Reads in flight per subchannel, few enough that a RD seldom waits for
# the data bus after its ACT
PACED_PER_SUBCHANNEL = 4
GRANULE_BITS = 22


class Pacer:
    """Keeps a fixed number of requests of each host in flight."""

    def __init__(self, env, hosts, make, in_flight):
        self.hosts = hosts
        self.make = make
        self.in_flight = in_flight
        self.open = dict.fromkeys(hosts, 0)
        self.sent = {}
        self.active = True
        env.scoreboard.listeners.append(self._answered)
        env.drive_hooks.append(self)

    def __call__(self, edge):
        if not self.active:
            return
        for host in self.hosts:
            while self.open[host] < self.in_flight:
                request = self.make(host)
                self.sent[id(request)] = request
                self.open[host] += 1

    def _answered(self, request):
        if self.sent.pop(id(request), None) is not None:
            self.open[request.host] -= 1

    def stop(self):
        self.active = False


def row_miss_lines(env, host):
    """Lines of the host's own granule at random rows, so that nearly every
    access opens a row."""
    offsets = env.rng.sample(range(1 << GRANULE_BITS), LINES_PER_HOST)
    return [env.line_address(host, offset) for offset in offsets]


def idle_refresh_phase(dimm, same_bank, tick_cycles):
    """Cycle within the tick interval in which the last refresh of an idle
    subchannel started. A tick's refresh starts then when nothing is open."""
    first = dimm.refresh_log[-4 if same_bank else -1][0]
    return first // 4 % tick_cycles


def leads(dimm, phase, tick_cycles):
    """For each row closed unused, the cycles from its ACT to the idle
    refresh cycle of the tick whose refresh closed it."""
    found = []
    for act_clock, ref_clock in dimm.unused_row_log:
        ref_cycle = ref_clock // 4
        mark = ref_cycle - (ref_cycle - phase) % tick_cycles
        found.append(mark - act_clock // 4)
    return found


def banks_of(command):
    if command.cmd in (Cmd.PREAB, Cmd.REFAB):
        return ALL_BANKS
    if command.cmd in (Cmd.PRESB, Cmd.REFSB):
        return {(bg, command.bank) for bg in range(NUM_BANK_GROUPS)}
    return {(command.bg, command.bank)}


def count_between(clocks, first, end):
    return bisect_left(clocks, end) - bisect_left(clocks, first)


def unused_row_waits(dimm, phase, tick_cycles):
    """For each row closed unused: its lead as in `leads`, the cycles from its
    first possible RD to the precharge that closed it, the RDs and the WRs
    that the subchannel placed in that time, the bursts the data bus had room
    for, and the first column command to the row once it was opened again."""
    acts = dict(zip((act_clock for act_clock, _ in dimm.unused_row_log), leads(dimm, phase, tick_cycles)))
    executed = [record for record in dimm.commands if record.executed]
    reads = [record.clock for record in executed if record.command.cmd == Cmd.RD]
    writes = [record.clock for record in executed if record.command.cmd == Cmd.WR]
    opened = {}
    closed = {}
    reopened = {}
    found = []
    for record in executed:
        command = record.command
        key = (command.bg, command.bank)
        if command.cmd == Cmd.ACT:
            if closed.get(key, (None,))[0] == command.row:
                reopened[key] = closed.pop(key)[1]
            else:
                closed.pop(key, None)
            if record.clock in acts:
                opened[key] = (record.clock, command.row)
        elif command.cmd in (Cmd.RD, Cmd.WR) and key in reopened:
            found[reopened.pop(key)] += (Cmd(command.cmd).name,)
        elif command.cmd in PRECHARGES:
            for bank in banks_of(command):
                act_clock, row = opened.pop(bank, (None, None))
                if act_clock is None:
                    continue
                ready = act_clock + dimm.timing["T_RCD"]
                closed[bank] = (row, len(found))
                found.append((acts[act_clock], (record.clock - ready) // 4,
                              count_between(reads, ready, record.clock), count_between(writes, ready, record.clock),
                              max(0, record.clock - ready) // BURST_CLOCKS))
    return sorted(found)


def refresh_edges(dimm, phase, tick_cycles, start):
    """For the first refresh of each tick from `start` on, the cycles from its
    last ACT and from its last RD or WR to the idle refresh cycle, both to
    the banks that it refreshes."""
    edges = []
    seen = set()
    executed = [record for record in dimm.commands if record.executed]
    for index, record in enumerate(executed):
        if record.command.cmd not in (Cmd.REFAB, Cmd.REFSB) or record.cycle < start:
            continue
        mark = record.cycle - (record.cycle - phase) % tick_cycles
        if mark in seen:
            continue
        seen.add(mark)
        banks = banks_of(record.command)
        last = {}
        for earlier in reversed(executed[:index]):
            kind = "act" if earlier.command.cmd == Cmd.ACT else \
                "column" if earlier.command.cmd in (Cmd.RD, Cmd.WR) else None
            if kind and kind not in last and (earlier.command.bg, earlier.command.bank) in banks:
                last[kind] = mark - earlier.cycle
            if len(last) == 2:
                break
        edges.append((last.get("act"), last.get("column")))
    return edges


def first_column_after_act(dimm):
    """Smallest distance in nCK from an ACT to the first RD or WR of its bank."""
    opened = {}
    shortest = None
    for record in dimm.commands:
        command = record.command
        key = (command.bg, command.bank)
        if command.cmd == Cmd.ACT:
            opened[key] = record.clock
        elif command.cmd in (Cmd.RD, Cmd.WR) and key in opened:
            distance = record.clock - opened.pop(key)
            shortest = distance if shortest is None else min(shortest, distance)
    return shortest


async def forced_refresh_hold(dut, same_bank, paced=False):
    """Every subchannel refreshes at each tick while every host reads and
    writes rows all over its granule, with its queue kept full, or reads
    them paced, with a few reads of each subchannel in flight. No refresh may close a
    row whose ACT had no RD or WR after it, from the third tick on."""
    env = await bring_up(dut, timing=LONG_RCD, debt_limit=DEBT_LIMIT, same_bank=same_bank)
    wanted = CTRL_REFRESH_EN | (CTRL_REFRESH_SAME_BANK if same_bank else 0)
    assert (await env.read(REG_CTRL)) & wanted == wanted
    assert (await env.read(timing_offset("T_RCD"))) == LONG_RCD["T_RCD"]
    assert all(dimm.timing["T_RCD"] == LONG_RCD["T_RCD"] for dimm in env.dimms)
    tick_cycles = LONG_RCD["T_REFI"] // 4

    # Warm-up with no traffic
    await env.wait_for(lambda: all(d.refreshes_done() >= TICKS_BEFORE_CHECK for d in env.dimms),
                       (TICKS_BEFORE_CHECK + 1) * tick_cycles, "the first refreshes")
    phases = [idle_refresh_phase(d, same_bank, tick_cycles) for d in env.dimms]
    for dimm in env.dimms:
        dimm.arm_unused_row_check()
    armed = [d.refreshes_done() for d in env.dimms]
    start = env.cycle
    since = [d.cycle * 4 for d in env.dimms]

    # Row-miss traffic
    hosts = some_hosts(env)
    lines = {host: row_miss_lines(env, host) for host in hosts}
    for addr in [a for group in lines.values() for a in group]:
        env.preload(addr)

    # Paced traffic only reads, so that no write drain holds a RD back
    def make(host):
        roll = 0.0 if paced else env.rng.random()
        addr = env.rng.choice(lines[host])
        if roll < 0.8:
            return env.request(host, Op.READ, addr)
        if roll < 0.9:
            return env.request(host, Op.WRITE, addr)
        return env.request(host, Op.WRITE_PARTIAL, addr, byte_en=env.rng.getrandbits(LINE_BYTES))

    recorder = Recorder(env)
    if paced:
        in_flight = max(1, PACED_PER_SUBCHANNEL * env.num_subch // len(hosts))
        feeder = Pacer(env, hosts, make, in_flight)
    else:
        feeder = Feeder(env, hosts, make, depth=max(4, 32 // len(hosts)))
    await env.wait_cycles(TICKS_CHECKED * tick_cycles)
    feeder.stop()
    await env.drain()
    await read_back(env, {addr: host for host, group in lines.items() for addr in group})
    until = [d.cycle * 4 for d in env.dimms]

    # Figures, then the DIMM models' checks
    checked = [d.refreshes_done() - count for d, count in zip(env.dimms, armed)]
    unused = [len(d.unused_row_log) for d in env.dimms]
    unused_leads = sorted(lead for d, phase in zip(env.dimms, phases) for lead in leads(d, phase, tick_cycles))
    acts = [sum(1 for r in d.commands if r.command.cmd == Cmd.ACT and r.cycle >= start) for d in env.dimms]
    waits = [wait for d, phase in zip(env.dimms, phases) for wait in unused_row_waits(d, phase, tick_cycles)]
    edges = [edge for d, phase in zip(env.dimms, phases) for edge in refresh_edges(d, phase, tick_cycles, start)]
    shortest = [first_column_after_act(d) for d in env.dimms]
    reads = [r for r in recorder.done if not r.is_write]
    name = ("refresh_hold_same_bank" if same_bank else "refresh_hold_all_bank") + ("_paced" if paced else "")
    figure(dut, name,
           refreshes_checked="/".join(map(str, checked)), acts="/".join(map(str, acts)),
           unused_rows="/".join(map(str, unused)), unused_leads=unused_leads, unused_waits=waits,
           refresh_edges=edges, shortest_act_to_column=shortest,
           reads=len(reads), worst_read=max(r.latency for r in reads))

    # The Refresh rule with its exceptions, for comparison only
    judged, judged_ticks = report_judged_rows(dut, env, since, until, LONG_RCD["T_REFI"])
    seen = {(row["sub"], row["act"], row["refresh"]) for row in judged}
    for sub, dimm in enumerate(env.dimms):
        for act_clock, ref_clock in dimm.unused_row_log:
            if (sub, act_clock, ref_clock) in seen:
                continue
            env.log.info(f"not judged: subchannel {sub} row opened in cycle {act_clock // 4} and closed unused "
                         f"by the refresh of {ref_clock // 4}")
    for sub, close, low, high in judged_ticks.conflicts():
        env.log.info(f"no tick fits subchannel {sub}, close in {close}: tick at least {low}, at most {high}")
    assert min(checked) >= TICKS_CHECKED - 1, f"only {checked} refreshes while the check was armed"
    await env.finish()


@cocotb.test()
async def test_forced_refresh_hold_all_bank(dut):
    """REFab at every tick with T_RCD at 80 nCK."""
    await forced_refresh_hold(dut, same_bank=False)


@cocotb.test()
async def test_forced_refresh_hold_same_bank(dut):
    """Rounds of four REFsb at every tick with T_RCD at 80 nCK."""
    await forced_refresh_hold(dut, same_bank=True)


@cocotb.test()
async def test_forced_refresh_hold_paced_all_bank(dut):
    """REFab at every tick with T_RCD at 80 nCK and about four reads of each
    subchannel in flight."""
    await forced_refresh_hold(dut, same_bank=False, paced=True)


@cocotb.test()
async def test_forced_refresh_hold_paced_same_bank(dut):
    """Rounds of four REFsb at every tick with T_RCD at 80 nCK and about four
    reads of each subchannel in flight."""
    await forced_refresh_hold(dut, same_bank=True, paced=True)
