"""Refresh accounting of every subchannel, idle and under traffic."""

from bisect import bisect_right

import cocotb

from mch_tb import cases
from mch_tb.dimm import BANKS_PER_GROUP
from mch_tb.env import MchEnv
from mch_tb.host_fields import Op
from mch_tb.model import (
    CTRL_REFRESH_EN,
    CTRL_REFRESH_SAME_BANK,
    IRQ_REFRESH_LOST,
    MAX_REFRESH_DEBT,
    REG_CTRL,
    REG_IRQ_STATUS,
    REG_REFRESH_DEBT,
    REG_REFRESH_DEBT_LIMIT,
    REG_REFRESH_LOST,
)
from mch_tb.phy_fields import SLOTS_PER_CYCLE, Cmd
from test_top import figure, some_hosts

REFI = 1600
TICK_CYCLES = REFI // SLOTS_PER_CYCLE
DEBT_LIMITS = (1, 4, 8)
IDLE_TICKS = 2

# The DIMM model numbers a command two cycles below the testbench's count
# for the same edge, and a sample may sit a few cycles to either side of the
# refresh that it should or should not count.
DIMM_LAG = 2
ALIGN_CYCLES = 3

# An idle subchannel with its banks closed places the refresh of a tick
# within a few cycles, so its first refresh places the first tick within
# TICK_LATENCY cycles before it. A subchannel counts as settled only
# SETTLE_CYCLES after a tick and after the last command that could hold a
# refresh back.
TICK_LATENCY = 16
SETTLE_CYCLES = 32

LINES_PER_SUBCHANNEL = 16
LINE_SPAN = 1 << 16


def cycles_of(nck):
    return -(-nck // SLOTS_PER_CYCLE)


def tick_count(cycle, first):
    return 0 if cycle < first else (cycle - first) // TICK_CYCLES + 1


class SubchannelLedger:
    """Ticks, refreshes seen at the DIMM, debt and lost ticks of one subchannel."""

    def __init__(self, env, sub, enable_cycle):
        self.env = env
        self.sub = sub
        self.dimm = env.dimms[sub]
        self.enable_cycle = enable_cycle
        self.base_log = len(self.dimm.refresh_log)
        self.first_tick = None
        self.debt = 0
        self.lost = 0
        self.highest_debt = 0
        self.exact_checks = 0
        self.at_limit = None
        self.traced = False
        self.debt_seen = None

    def refresh_cycles(self):
        """Cycles in which a refresh was complete at the DIMM, a REFab or the
        fourth REFsb of a round, in the testbench's count."""
        found = []
        same_bank = 0
        for clock, cmd in self.dimm.refresh_log[self.base_log:]:
            if cmd == Cmd.REFSB:
                same_bank += 1
                if same_bank % BANKS_PER_GROUP:
                    continue
            found.append(clock // SLOTS_PER_CYCLE + DIMM_LAG)
        return found

    def last_command_cycle(self):
        log = self.dimm.refresh_log
        return log[-1][0] // SLOTS_PER_CYCLE + DIMM_LAG if len(log) > self.base_log else None

    def trace(self, since):
        """Bank closes and refreshes at the DIMM from cycle since, with the
        ACTs between them by bank index and the RDs and WRs counted."""
        shown = []
        acts = []
        columns = 0
        for record in self.dimm.commands:
            cycle = record.cycle + DIMM_LAG
            command = record.command
            if cycle < since:
                continue
            if command.cmd == Cmd.ACT:
                acts.append(f"ACT {cycle} bank {command.bank}")
            elif command.cmd in (Cmd.RD, Cmd.WR):
                columns += 1
            else:
                if acts or columns:
                    shown.append(f"({', '.join(acts + [f'{columns} RD or WR'])})")
                acts = []
                columns = 0
                shown.append(f"{cycle} {Cmd(command.cmd).name} bank {command.bank}")
        return " ".join(shown)

    def refreshes_by(self, cycle):
        return bisect_right(self.refresh_cycles(), cycle)

    def ticks(self, cycle):
        """Fewest and most ticks that can have come by cycle. Before the
        first refresh only the enable bounds them."""
        if self.first_tick is None:
            started = cycle - self.enable_cycle
            return max(0, (started - 1) // TICK_CYCLES), started // TICK_CYCLES + 1
        earliest, latest = self.first_tick
        return tick_count(cycle, latest + 1), tick_count(cycle, earliest - 1)

    def settled(self, cycle, timing):
        """No tick, no open bank and no refresh spacing can be holding a
        refresh back at cycle, so a refresh whose debt is taken is already
        at the DIMM."""
        if self.first_tick is None:
            return False
        fewest, most = self.ticks(cycle)
        if fewest != most:
            return False
        if fewest and cycle - (self.first_tick[1] + (fewest - 1) * TICK_CYCLES) < SETTLE_CYCLES:
            return False
        if any(row is not None for row in self.dimm.open_rows.values()):
            return False
        closes = [clock for key, (clock, _) in self.dimm.last.items()
                  if isinstance(key, tuple) and key[0] == "CLOSE"]
        if closes and cycle - (max(closes) // SLOTS_PER_CYCLE + DIMM_LAG) \
                < cycles_of(timing["T_RP"]) + SETTLE_CYCLES:
            return False
        last = self.last_command_cycle()
        spacing = cycles_of(max(timing["T_RFC"], timing["T_RFCSB"], timing["T_REFSBRD"]))
        return last is None or cycle - last >= spacing + SETTLE_CYCLES


class RefreshAudit:
    """Reads REFRESH_DEBT and REFRESH_LOST back to back and checks, at every
    reading, that the refreshes at the DIMM, the debt and the lost ticks
    add up to the ticks since the enable. A refresh whose debt is taken may
    not have reached the DIMM yet, so the sum may be one short, except at a
    settled reading, where it must be exact."""

    def __init__(self, env, enable_cycle, limit):
        self.env = env
        self.ledgers = [SubchannelLedger(env, sub, enable_cycle) for sub in range(env.num_subch)]
        self.limit = limit
        self.readings = 0
        self.errors = []
        self.active = True
        self.task = cocotb.start_soon(self._run())

    def fail(self, text):
        self.env.log.error(text)
        self.errors.append(text)

    async def _run(self):
        while self.active:
            debt_access = await self.env.apb.read(REG_REFRESH_DEBT)
            lost_access = await self.env.apb.read(REG_REFRESH_LOST)
            self._check(debt_access.setup_cycle, debt_access.rdata, lost_access.setup_cycle, lost_access.rdata)

    async def stop(self):
        self.active = False
        await self.task

    def _check(self, debt_cycle, debt_word, lost_cycle, lost_word):
        self.readings += 1
        timing = self.env.timing
        for ledger in self.ledgers:
            sub = ledger.sub
            debt = debt_word >> (4 * sub) & 0xF
            lost = lost_word >> (8 * sub) & 0xFF
            if debt and ledger.debt_seen is None:
                ledger.debt_seen = debt_cycle
            self._check_first_tick(ledger, debt_cycle)

            # Debt within the limit, lost ticks only at a full debt
            ceiling = min(MAX_REFRESH_DEBT, self.limit + 1)
            if debt >= self.limit and ledger.at_limit is None:
                ledger.at_limit = debt_cycle
            elif debt < self.limit:
                ledger.at_limit = None
            if debt > ceiling:
                self.fail(f"cycle {debt_cycle}: subchannel {sub} REFRESH_DEBT {debt} above {ceiling} "
                          f"with the debt limit at {self.limit}")
                if not ledger.traced:
                    ledger.traced = True
                    self.env.log.info(f"subchannel {sub} since the debt reached the limit in cycle "
                                      f"{ledger.at_limit}: {ledger.trace(ledger.at_limit)}")
            if lost > ledger.lost and MAX_REFRESH_DEBT not in (debt, ledger.debt):
                self.fail(f"cycle {lost_cycle}: subchannel {sub} REFRESH_LOST rose from {ledger.lost} to "
                          f"{lost} while the debt read {ledger.debt} and then {debt}, never 8")
            if lost < ledger.lost:
                self.fail(f"cycle {lost_cycle}: subchannel {sub} REFRESH_LOST fell from {ledger.lost} to {lost}")

            # Every tick is a refresh, debt or a lost tick
            fewest, most = ledger.ticks(debt_cycle)
            most = max(most, ledger.ticks(lost_cycle)[1])
            done_low = ledger.refreshes_by(debt_cycle - ALIGN_CYCLES)
            done_high = ledger.refreshes_by(debt_cycle + ALIGN_CYCLES)
            settled = ledger.settled(debt_cycle, timing) and done_low == done_high
            low = fewest if settled else fewest - 1
            if done_high + debt + lost < low or done_low + debt + lost > most:
                shown = done_low if done_low == done_high else f"{done_low} to {done_high}"
                expected = fewest if fewest == most else f"{fewest} to {most}"
                slack = " (settled, so exact)" if settled else ", or one less while a refresh is on its way"
                self.fail(f"cycle {debt_cycle}: subchannel {sub} has {shown} refreshes at the DIMM + "
                          f"REFRESH_DEBT {debt} + REFRESH_LOST {lost}, but {expected} ticks of "
                          f"{TICK_CYCLES} cycles came since CTRL.REFRESH_EN acted in cycle "
                          f"{ledger.enable_cycle}{slack}")
            if settled:
                ledger.exact_checks += 1
            ledger.debt = debt
            ledger.lost = lost
            ledger.highest_debt = max(ledger.highest_debt, debt)

    def _check_first_tick(self, ledger, cycle):
        """The first refresh or debt of an idle subchannel places the first
        tick, which comes at most one interval after the enable."""
        if ledger.first_tick is not None:
            return
        refreshes = ledger.dimm.refresh_log[ledger.base_log:]
        seen = [refreshes[0][0] // SLOTS_PER_CYCLE + DIMM_LAG] if refreshes else []
        if ledger.debt_seen is not None:
            seen.append(ledger.debt_seen)
        if seen:
            ledger.first_tick = (max(ledger.enable_cycle, min(seen) - TICK_LATENCY), min(seen))
            return
        if cycle - ledger.enable_cycle > TICK_CYCLES + TICK_LATENCY:
            ledger.first_tick = (cycle, cycle)
            self.fail(f"cycle {cycle}: subchannel {ledger.sub} has had no refresh in the "
                      f"{cycle - ledger.enable_cycle} cycles since CTRL.REFRESH_EN acted in cycle "
                      f"{ledger.enable_cycle}, with a tick every {TICK_CYCLES} cycles and idle queues")


class SubchannelPacer:
    """Keeps a fixed number of reads in flight to every subchannel, from a
    few hosts in turn, at random lines of their own granules."""

    def __init__(self, env, in_flight):
        self.env = env
        self.in_flight = in_flight
        self.hosts = some_hosts(env, 4)
        self.lines = {sub: [] for sub in range(env.num_subch)}
        for host in self.hosts:
            for offset in env.rng.sample(range(LINE_SPAN), 8 * LINES_PER_SUBCHANNEL):
                addr = env.line_address(host, offset)
                sub = env.model.map.sub(addr)
                if len(self.lines[sub]) < LINES_PER_SUBCHANNEL * len(self.hosts):
                    self.lines[sub].append((host, addr))
        self.open = dict.fromkeys(self.lines, 0)
        self.sent = {}
        self.active = False
        env.scoreboard.listeners.append(self._answered)
        env.drive_hooks.append(self)

    def __call__(self, edge):
        if not self.active:
            return
        for sub, lines in self.lines.items():
            while self.open[sub] < self.in_flight:
                host, addr = self.env.rng.choice(lines)
                request = self.env.request(host, Op.READ, addr)
                self.sent[id(request)] = sub
                self.open[sub] += 1

    def _answered(self, request):
        sub = self.sent.pop(id(request), None)
        if sub is not None:
            self.open[sub] -= 1


async def wait_settled(env, audit, limit):
    """Idle until every subchannel has had an exact reading since now."""
    marks = [ledger.exact_checks for ledger in audit.ledgers]
    start = env.cycle
    while any(ledger.exact_checks == mark for ledger, mark in zip(audit.ledgers, marks)):
        if env.cycle - start > limit:
            waiting = [ledger.sub for ledger, mark in zip(audit.ledgers, marks) if ledger.exact_checks == mark]
            audit.fail(f"cycle {env.cycle}: subchannels {waiting} never settled in {limit} idle cycles "
                       "(a bank stayed open or refreshes kept coming)")
            return
        await env.wait_cycles(8)


async def account_refreshes(dut, same_bank, timing_name=None):
    """T_REFI is 1,600 nCK. After the first tick of every subchannel, each
    debt limit in turn gets (limit + 2) ticks of reads to every subchannel
    and then two idle ticks. Every reading of the debt is checked against
    the ticks, and each idle stretch must end with an exact reading."""
    env = MchEnv(dut)
    wide = timing_name is not None
    env.watchdog_limit = 8000 if wide else 3000
    await env.start()
    await env.setup(refresh=False, timing={"T_REFI": REFI}, debt_limit=DEBT_LIMITS[0])
    for name, value in (cases.timing(timing_name) if wide else {}).items():
        await env.write_timing(name, value)
    env.read_refresh_lost = True
    assert not (await env.read(REG_IRQ_STATUS)) & IRQ_REFRESH_LOST, "IRQ_STATUS.REFRESH_LOST set before any tick"

    access = await env.write(REG_CTRL, CTRL_REFRESH_EN | (CTRL_REFRESH_SAME_BANK if same_bank else 0))
    for dimm in env.dimms:
        dimm.arm_refresh_check(MAX_REFRESH_DEBT)
    audit = RefreshAudit(env, access.done_cycle + 2, DEBT_LIMITS[0])
    pacer = SubchannelPacer(env, 4 if wide else min(8, env.queue_depth - 2))
    drain_limit = 30000 if wide else 6000
    # Rounds of REFsb at a T_RFCSB of 1,023 nCK come at most once in 256
    # cycles, so a debt of 8 takes about 14 ticks to pay back against the
    # ticks that keep coming.
    settle_limit = (16 if wide else 3) * TICK_CYCLES

    await env.wait_cycles(TICK_CYCLES + SETTLE_CYCLES + 8)
    await wait_settled(env, audit, 2 * TICK_CYCLES)

    phases = []
    for limit in DEBT_LIMITS:
        # The limits only rise, so the new one bounds the debt from the write on
        audit.limit = limit
        await env.write(REG_REFRESH_DEBT_LIMIT, limit)
        for ledger in audit.ledgers:
            ledger.highest_debt = 0
        before = [ledger.refreshes_by(env.cycle) for ledger in audit.ledgers]
        pacer.active = True
        await env.wait_cycles((limit + 2) * TICK_CYCLES)
        pacer.active = False
        busy_debt = [ledger.highest_debt for ledger in audit.ledgers]
        await env.drain(limit=drain_limit)
        await env.wait_cycles(IDLE_TICKS * TICK_CYCLES)
        await wait_settled(env, audit, settle_limit)
        refreshes = [ledger.refreshes_by(env.cycle) - done for ledger, done in zip(audit.ledgers, before)]
        lost = [ledger.lost for ledger in audit.ledgers]
        irq = await env.read(REG_IRQ_STATUS)
        if bool(irq & IRQ_REFRESH_LOST) != any(lost):
            audit.fail(f"cycle {env.cycle}: IRQ_STATUS.REFRESH_LOST reads {int(bool(irq & IRQ_REFRESH_LOST))} "
                       f"with REFRESH_LOST {lost}")
        phases.append(f"limit {limit}: highest debt {busy_debt}, refreshes {refreshes}, lost {lost}")
        figure(dut, f"refresh_accounting_limit_{limit}", highest_debt="/".join(map(str, busy_debt)),
               refreshes="/".join(map(str, refreshes)), lost="/".join(map(str, lost)))

    await audit.stop()
    exact = [ledger.exact_checks for ledger in audit.ledgers]
    figure(dut, "refresh_accounting", readings=audit.readings, exact="/".join(map(str, exact)),
           errors=len(audit.errors))
    env.log.info("; ".join(phases))
    assert not audit.errors, f"{len(audit.errors)} refresh accounting errors, the first: " \
        + "; ".join(audit.errors[:3])
    await env.finish(refresh_lost_allowed=True, limit=drain_limit)


@cocotb.test()
async def test_refresh_accounting_all_bank(dut):
    """REFab at the reset timing set."""
    await account_refreshes(dut, same_bank=False)


@cocotb.test()
async def test_refresh_accounting_same_bank(dut):
    """Rounds of REFsb at the reset timing set."""
    await account_refreshes(dut, same_bank=True)


@cocotb.test()
async def test_refresh_accounting_widest_all_bank(dut):
    """REFab with every row-miss and bank-group distance at its largest."""
    await account_refreshes(dut, same_bank=False, timing_name="widest_spacing")


@cocotb.test()
async def test_refresh_accounting_widest_same_bank(dut):
    """Rounds of REFsb with every row-miss and bank-group distance at its largest."""
    await account_refreshes(dut, same_bank=True, timing_name="widest_spacing")
