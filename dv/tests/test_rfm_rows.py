"""RFMs called for by the ACT of a row whose request still waits for its column."""

from collections import Counter
from dataclasses import dataclass

import cocotb

from mch_tb.env import GRANULE_LINES, MchEnv
from mch_tb.host_fields import FULL_MASK, LINE_BYTES, Op, Status
from mch_tb.model import MAP_BANK, MAP_BG, MAP_CHANNEL, MAP_COL, MAP_ROW, MAP_SUBCH
from mch_tb.phy_fields import Cmd
from test_rowhammer import (
    REG_RAA_REF_DECREMENT,
    REG_RAA_THRESHOLDS,
    REG_RH_CLEAR_PERIOD,
    REG_RH_CTRL,
    REG_RH_LIMIT,
    RH_ENABLE,
    Problems,
    figure,
    write_register,
)

# A request must be answered within LATENCY_LIMIT cycles of its acceptance.
# With at most WINDOW requests of a host open, Arbitration grants it within
# ARB_AGE_LIMIT + 4 + 2 x NUM_HOSTS + (WINDOW - 1)(2 x NUM_HOSTS + 1), about
# 1,300 cycles at the default build. Scheduling then sends it within
# SCHED_AGE_CAP (160) plus one row miss for each request aged before it and
# one row-hammer hold of about 1,050 cycles. With an RFM of about 60 cycles
# on top of every row miss (some 100 cycles each, 15 requests ahead) these
# terms add up to about 4,900 cycles, so the limit is a progress check below
# that sum. Every passing run has stayed under 1,000 cycles.
LATENCY_LIMIT = 4000
WINDOW_SMALL = 16
WINDOW_DEFAULT = 8
CHECK_INTERVAL = 50
FIRST_EXTRA_EXTENT = 32
COLUMNS = (0, 5, 17, 40)
PHY_COMMANDS_SHOWN = 160
LARGE_RAA = (1000, 1023, 16)

# Reads, full writes, partial writes
HOT_ROW_MIX = (0.8, 0.2, 0.0)
RAA_MIX = (0.6, 0.3, 0.1)


@dataclass(frozen=True)
class Phase:
    label: str
    rh_limit: int
    raa: tuple
    refresh: bool = False
    same_bank: bool = False
    refi: int | None = None


@dataclass(frozen=True)
class Rows:
    host: int
    sub: int
    bg: int
    bank: int
    rows: tuple


def line_of(env, sub, bg, bank, row, col):
    """The line address that the current map sends to this DRAM address."""
    fields = ((MAP_CHANNEL, 1, sub // 2), (MAP_SUBCH, 1, sub % 2), (MAP_BG, 3, bg),
              (MAP_BANK, 2, bank), (MAP_ROW, 16, row), (MAP_COL, 7, col))
    selects = env.model.map.selects
    addr = 0
    for first, width, value in fields:
        for bit in range(width):
            if selects[first + bit] < 34:
                addr |= (value >> bit & 1) << selects[first + bit]
    where = env.location(addr)
    found = (where.sub, where.bg, where.bank, where.row, where.col)
    if found != (sub, bg, bank, row, col):
        raise ValueError(f"line 0x{addr:x} maps to {found}, wanted {(sub, bg, bank, row, col)}")
    return addr


def lines_of(env, plan):
    lines = {}
    for entry in plan:
        for row in entry.rows:
            for col in COLUMNS:
                lines.setdefault(entry.host, []).append(line_of(env, entry.sub, entry.bg, entry.bank, row, col))
    return lines


class PacedTraffic:
    """Offers every host one request each second cycle from its own lines,
    as long as fewer than window of its requests are unanswered."""

    def __init__(self, env, lines, mix, window):
        self.env = env
        self.lines = lines
        self.mix = mix
        self.window = window
        self.open = {host: [] for host in lines}
        self.sent = 0
        self.last_answer = env.cycle
        self.last_answer_of_sub = {}
        self.worst_latency = 0
        self.refused = 0
        self.active = True
        env.scoreboard.listeners.append(self._answered)
        env.drive_hooks.append(self)

    def __call__(self, edge):
        if not self.active:
            return
        rng = self.env.rng
        for host, addresses in self.lines.items():
            if (edge + host) % 2:
                continue
            waiting = [request for request in self.open[host] if request.response_cycle is None]
            self.open[host] = waiting
            if len(waiting) >= self.window:
                continue
            roll = rng.random()
            if roll < self.mix[0]:
                opcode = Op.READ
            elif roll < self.mix[0] + self.mix[1]:
                opcode = Op.WRITE
            else:
                opcode = Op.WRITE_PARTIAL
            byte_en = rng.getrandbits(LINE_BYTES) if opcode == Op.WRITE_PARTIAL else FULL_MASK
            waiting.append(self.env.request(host, opcode, rng.choice(addresses), byte_en=byte_en))
            self.sent += 1

    def _answered(self, request):
        self.last_answer = max(self.last_answer, request.response_cycle)
        self.last_answer_of_sub[self.env.location(request.addr).sub] = request.response_cycle
        if request.status == Status.ERROR:
            self.refused += 1
        if request.latency is not None:
            self.worst_latency = max(self.worst_latency, request.latency)

    def stop(self):
        self.active = False
        if self in self.env.drive_hooks:
            self.env.drive_hooks.remove(self)
        if self._answered in self.env.scoreboard.listeners:
            self.env.scoreboard.listeners.remove(self._answered)


async def program_phase(env, problems, phase, plan):
    timing = {"T_REFI": phase.refi} if phase.refi else None
    await env.setup(refresh=phase.refresh, same_bank=phase.same_bank, timing=timing)

    # Granules of the planned rows
    granules = sorted({(host, addr // GRANULE_LINES) for host, addresses in lines_of(env, plan).items()
                       for addr in addresses})
    for index, (host, granule) in enumerate(granules):
        await env.set_extent(FIRST_EXTRA_EXTENT + index, granule, granule, host)

    # Row-hammer tracking with RFMsb
    initial, maximum, decrement = phase.raa
    await write_register(env, problems, REG_RH_LIMIT, phase.rh_limit)
    await write_register(env, problems, REG_RH_CLEAR_PERIOD, 0)
    await write_register(env, problems, REG_RAA_THRESHOLDS, initial | maximum << 16)
    await write_register(env, problems, REG_RAA_REF_DECREMENT, decrement)
    await write_register(env, problems, REG_RH_CTRL, RH_ENABLE)
    for dimm in env.dimms:
        dimm.arm_raa_check(*phase.raa)


def phy_since(env, sub, first_cycle):
    return [record for record in env.dimms[sub].commands if record.cycle >= first_cycle and record.executed]


def describe_stall(env, request, last_answer):
    """What the subchannel of a late request drove since the last answer."""
    where = env.location(request.addr)
    records = phy_since(env, where.sub, last_answer)
    counts = Counter(record.command.name for record in records)
    own_bank = [record for record in records
                if record.command.cmd in (Cmd.RD, Cmd.WR, Cmd.ACT)
                and (record.command.bg, record.command.bank) == (where.bg, where.bank)]
    columns = sum(1 for record in own_bank if record.command.cmd != Cmd.ACT)
    acts = sum(1 for record in own_bank if record.command.cmd == Cmd.ACT and record.command.row == where.row)
    shown = ", ".join(f"{record.cycle} {record.command}" for record in records[-8:])
    spread = ", ".join(f"{count} {name}" for name, count in sorted(counts.items())) or "no command"
    return (f"subchannel {where.sub} since cycle {last_answer}: {spread}; {acts} ACTs to its row "
            f"0x{where.row:x} (bg{where.bg} bank{where.bank}) and {columns} RD or WR to its bank; "
            f"last commands: {shown}")


def log_phy(env, sub, first_cycle):
    for record in phy_since(env, sub, first_cycle)[:PHY_COMMANDS_SHOWN]:
        env.log.info(f"PHY subchannel {sub} cycle {record.cycle} slot {record.slot}: {record.command}")


def move_dimm_errors(env, problems, label):
    for dimm in env.dimms:
        if dimm.errors:
            shown = "; ".join(str(error) for error in dimm.errors[:5])
            problems.append(f"{label}: subchannel {dimm.index}: {len(dimm.errors)} DIMM errors: {shown}")
            dimm.errors.clear()


async def run_phase(env, problems, phase, plan, mix, cycles, first):
    """One setting from reset: paced traffic for cycles, then every request
    answered. A request older than LATENCY_LIMIT ends the phase."""
    if not first:
        await env.reset()
    await program_phase(env, problems, phase, plan)
    window = WINDOW_SMALL if env.num_hosts == 1 else WINDOW_DEFAULT
    traffic = PacedTraffic(env, lines_of(env, plan), mix, window)
    start = env.cycle
    stats_before = [dict(dimm.stats) for dimm in env.dimms]
    answered_before = env.scoreboard.answered

    late = None
    while late is None:
        await env.wait_cycles(CHECK_INTERVAL)
        if traffic.active and env.cycle - start >= cycles:
            traffic.stop()
        outstanding = env.scoreboard.outstanding_requests()
        overdue = [request for request in outstanding if env.cycle - request.accept > LATENCY_LIMIT]
        if overdue:
            late = min(overdue, key=lambda request: request.accept)
        elif not traffic.active and not outstanding and not env.link.pending():
            break
        elif env.cycle - start > cycles + LATENCY_LIMIT:
            problems.append(f"{phase.label}: {env.link.pending()} requests still not accepted in cycle "
                            f"{env.cycle}, {env.cycle - start - cycles} cycles after the traffic stopped")
            break
    traffic.stop()

    # Figures of the phase
    stats = [{name: dimm.stats[name] - before[name] for name in ("ACT", "RD", "WR", "RFM")}
             for dimm, before in zip(env.dimms, stats_before)]
    total = Counter()
    for entry in stats:
        total.update(entry)
    figure(env.dut, "rfm_rows", phase=phase.label.replace(" ", "_"), sent=traffic.sent,
           answered=env.scoreboard.answered - answered_before, worst_latency=traffic.worst_latency,
           last_answer=traffic.last_answer, acts=total["ACT"], reads=total["RD"], writes=total["WR"],
           rfms=total["RFM"], hung=int(late is not None))

    problems.check(not traffic.refused, f"{phase.label}: {traffic.refused} requests answered with ERROR")
    if late is not None:
        sub = env.location(late.addr).sub
        since = traffic.last_answer_of_sub.get(sub, start)
        problems.append(f"{phase.label}: {late} not answered {env.cycle - late.accept} cycles after its "
                        f"acceptance (limit {LATENCY_LIMIT}), {len(env.scoreboard.outstanding)} requests "
                        f"outstanding, last answer in cycle {traffic.last_answer}, of subchannel {sub} in "
                        f"cycle {since}; " + describe_stall(env, late, since))
        log_phy(env, sub, since)
        move_dimm_errors(env, problems, phase.label)
        env.scoreboard.errors.clear()
        return
    try:
        await env.finish()
    except AssertionError as error:
        problems.append(f"{phase.label}: {error}")
    move_dimm_errors(env, problems, phase.label)
    env.scoreboard.errors.clear()


async def run_phases(dut, phases, make_plan, mix, cycles):
    env = MchEnv(dut)
    env.watchdog_limit = 2 * LATENCY_LIMIT
    await env.start()
    problems = Problems()
    for index, phase in enumerate(phases):
        await run_phase(env, problems, phase, make_plan(env), mix, cycles, first=index == 0)
    problems.raise_if_any()


def hot_row_plan(env):
    """Two rows of one bank per host. At the default build hosts 0 to 3
    take bank group 2, bank 1 of subchannels 0 to 3, and hosts 4 to 7 bank
    group 5, bank 2, so an RFMsb of one pair leaves the other pair's banks
    open."""
    if env.num_hosts == 1:
        return [Rows(0, 0, 2, 1, (0x3360, 0x3361))]
    plan = []
    for host in range(8):
        if host < 4:
            plan.append(Rows(host, host % env.num_subch, 2, 1, (0x3360, 0x3361)))
        else:
            plan.append(Rows(host, host % env.num_subch, 5, 2, (0x1A20, 0x1A21)))
    return plan


def raa_plan(env):
    """Two rows in each of three banks on both subchannels of a channel, per
    host. At the default build hosts 0 to 3 alternate between the channels
    and each pair of hosts of a channel uses rows of its own."""
    banks = ((3, 1, 0x5142), (7, 1, 0x72AC), (5, 2, 0x1A20))
    plan = []
    for host in range(min(4, env.num_hosts)):
        channel = host % env.num_channels
        offset = 2 * (host // env.num_channels)
        for sub in (2 * channel, 2 * channel + 1):
            for bg, bank, row in banks:
                plan.append(Rows(host, sub, bg, bank, (row + offset, row + offset + 1)))
    return plan


@cocotb.test()
async def test_hot_row_limit_one(dut):
    """RH_LIMIT 0 and 1 with the RAA thresholds out of reach, so every ACT
    makes its row hot and asks for an RFMsb of its bank. Reads (80%) and
    full writes (20%) go to two rows of one bank per host, and every request
    must still be answered. At the default build the two phases run with
    REFsb and REFab at short refresh intervals."""
    if len(dut.host_mc_req_valid_i) == 1:
        phases = (Phase("limit 0", 0, LARGE_RAA),
                  Phase("limit 1", 1, LARGE_RAA))
    else:
        phases = (Phase("limit 0 REFsb", 0, LARGE_RAA, refresh=True, same_bank=True, refi=1200),
                  Phase("limit 1 REFab", 1, LARGE_RAA, refresh=True, refi=2400))
    await run_phases(dut, phases, hot_row_plan, HOT_ROW_MIX, cycles=2000)


@cocotb.test()
async def test_raa_initial_one(dut):
    """RAA_THRESHOLDS.INITIAL 1, the smallest legal value, so every ACT asks
    for an RFMsb of its bank at once. RAA_REF_DECREMENT 29 and RH_LIMIT
    65535. Reads and writes go to two rows in each of three banks of both
    subchannels of a channel, first with MAX 7 and refresh off, then with MAX 1
    and REFab at the reset interval."""
    phases = (Phase("initial 1 max 7", 65535, (1, 7, 29)),
              Phase("initial 1 max 1 REFab", 65535, (1, 1, 29), refresh=True))
    await run_phases(dut, phases, raa_plan, RAA_MIX, cycles=1500)
