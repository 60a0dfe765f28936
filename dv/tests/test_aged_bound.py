"""Top-level cases of the scheduling bound on aged requests, judged at the ports."""

import cocotb

from mch_tb.dimm import BURST_CLOCKS
from mch_tb.env import GRANULE_LINES, MchEnv
from mch_tb.host_fields import Op
from mch_tb.model import REG_HOST_CAP, REG_REPLAY_WINDOW, REG_SCHED_AGE_CAP
from mch_tb.phy_fields import SLOTS_PER_CYCLE, Cmd
from test_top import Feeder, figure

READ_SHARE = 0.8
TRAFFIC_CYCLES = 3000
COMMANDS_SHOWN = 40

# The slot of a request is freed in the cycle after its grant, so the credit
# that the freed slot returns comes after the grant. We allow four cycles
# from that credit to the queue entry.
ENTRY_AFTER_CREDIT = 4

# The select stage works from tracker state two cycles old, and a row miss
# takes three placements (PRE, ACT and the column command)
PLACEMENT_CYCLES = 9

LATE_READ = {"T_CL": 265, "T_CWL": 23, "T_RTW": 252}
LATE_READ_WINDOW = 15


def row_miss_cycles(timing):
    """Longest time from a request becoming the oldest aged one to its
    column command: its bank closed after the bank's last ACT or column
    command, reopened, and a turnaround of the data bus. The terms are added
    as if none of them overlapped, so the figure is generous."""
    t = timing
    close = max(t["T_RAS"], t["T_RTP"], t["T_CWL"] + 8 + t["T_WR"])
    open_row = max(t["T_RC"], close + t["T_RP"]) + max(t["T_RRD_L"], t["T_RRD_S"], t["T_FAW"]) + t["T_RCD"]
    turnaround = max(t["T_RTW"], t["T_CWL"] + 8 + t["T_WTR_L"])
    spacing = max(t["T_CCD_L"], t["T_CCD_L_WR"])
    return -(-(open_row + turnaround + spacing) // SLOTS_PER_CYCLE) + PLACEMENT_CYCLES


class Tracked:
    def __init__(self, request, where):
        self.request = request
        self.where = where
        self.write = request.opcode != Op.READ
        self.granted = None
        self.done = None

    def name(self):
        where = self.where
        return f"{'WR' if self.write else 'RD'} of host {self.request.host} to bg{where.bg} bank{where.bank} " \
            f"row 0x{where.row:x} col {where.col}"


class AgedBound:
    """Judges the Scheduling bound from the ports.

    Aged requests are served oldest first, so the oldest aged request of a
    subchannel must have its column command within one row miss with a
    turnaround of the later of its own ageing and the column command of the
    request aged just before it. So whenever a request is aged and waiting,
    a request that was aged by then must follow within that time.

    The queue entry of a request is not seen at the ports. It lies after the
    request's acceptance and before the credit returned for the slot that
    the request held. A host holds few slots of a port, and its requests to
    one subchannel are granted in order, so we can often tell which of its
    requests a credit belongs to. A request counts as surely aged
    SCHED_AGE_CAP cycles after the credit that proves its grant, and as
    possibly aged SCHED_AGE_CAP cycles after its acceptance. A read answered
    without a RD, forwarded from the write buffer, counts as placed with its
    response."""

    def __init__(self, env, age_cap, limit):
        self.env = env
        self.age_cap = age_cap
        self.limit = limit
        self.unaccepted = []
        self.items = {}
        self.held = {}
        self.returns = {}
        self.early = {}
        self.pending = [[] for _ in range(env.num_subch)]
        self.placed = [[] for _ in range(env.num_subch)]
        self.seen_commands = [len(dimm.commands) for dimm in env.dimms]
        self.violation = None
        self.aged_cycles = [0] * env.num_subch
        self.credit_log = []
        env.link.credit_log = self.credit_log
        for port in range(env.num_ports):
            for host in range(env.num_hosts):
                self.held[(host, port)] = []
                self.returns[(host, port)] = 0
                self.early[(host, port)] = 0
        env.scoreboard.listeners.append(self._answered)
        env.drive_hooks.append(self)

    def add(self, request):
        self.items[id(request)] = Tracked(request, self.env.location(request.addr))
        self.unaccepted.append(request)

    # Grants proven by credits

    def _credit_returned(self, host, port, cycle):
        key = (host, port)
        if self.early[key]:
            self.early[key] -= 1
            return
        self.returns[key] += 1
        self._settle(key, cycle)

    def _settle(self, key, cycle):
        """A request is surely granted once fewer requests of its slots wait
        than the request and its younger ones to the same subchannel."""
        held = self.held[key]
        changed = True
        while changed:
            changed = False
            waiting = len(held) - self.returns[key]
            if waiting < 0:
                raise AssertionError(f"cycle {cycle}: port {key[1]} returned more credits to host {key[0]} "
                                     "than it had requests in slots")
            for index, item in enumerate(held):
                younger = sum(1 for other in held[index + 1:] if other.where.sub == item.where.sub)
                if 1 + younger > waiting:
                    item.granted = cycle
                    del held[index]
                    self.returns[key] -= 1
                    changed = True
                    break

    def _placed(self, item, cycle):
        """A request placed before its credit came back takes that credit
        when it comes."""
        item.done = cycle
        self.pending[item.where.sub].remove(item)
        self.placed[item.where.sub].append(item)
        key = (item.request.host, item.request.entry_port)
        held = self.held[key]
        if item in held:
            held.remove(item)
            item.granted = cycle
            if self.returns[key]:
                self.returns[key] -= 1
            else:
                self.early[key] += 1

    # Column commands and responses

    def _column(self, sub, record):
        command = record.command
        write = command.cmd == Cmd.WR
        row = self.env.dimms[sub].open_rows.get((command.bg, command.bank))
        match = [item for item in self.pending[sub] if item.write == write
                 and (item.where.bg, item.where.bank, item.where.row, item.where.col)
                 == (command.bg, command.bank, row, command.col)]
        # A WR serves every waiting write of its line
        for item in match if write else match[:1]:
            self._placed(item, record.cycle)

    def _answered(self, request):
        item = self.items.get(id(request))
        if item is not None and not item.write and item.done is None and item.request.accept is not None:
            self._placed(item, request.response_cycle)

    # Per cycle

    def __call__(self, edge):
        mask = (1 << self.env.num_hosts) - 1
        for cycle, vector in self.credit_log:
            for port in range(self.env.num_ports):
                bits = vector >> (port * self.env.num_hosts) & mask
                for host in range(self.env.num_hosts):
                    if bits >> host & 1:
                        self._credit_returned(host, port, cycle)
        self.credit_log.clear()

        still = []
        for request in self.unaccepted:
            if request.accept is None:
                still.append(request)
                continue
            item = self.items[id(request)]
            self.held[(request.host, request.entry_port)].append(item)
            self.pending[item.where.sub].append(item)
        self.unaccepted = still

        for sub, dimm in enumerate(self.env.dimms):
            for record in dimm.commands[self.seen_commands[sub]:]:
                if record.executed and record.command.cmd in (Cmd.RD, Cmd.WR):
                    self._column(sub, record)
            self.seen_commands[sub] = len(dimm.commands)
            if self.violation is None:
                self._judge(sub, edge - self.limit - 1, edge)

    def surely_aged(self, item, cycle):
        return item.granted is not None and item.granted + ENTRY_AFTER_CREDIT + self.age_cap <= cycle

    def possibly_aged(self, item, cycle):
        return item.request.accept + 1 + self.age_cap <= cycle

    def _judge(self, sub, start, edge):
        """A request surely aged and waiting in cycle start, and no request
        that was possibly aged by then placed from start up to edge."""
        recent = [item for item in reversed(self.placed[sub]) if item.done >= start]
        waiting = [item for item in self.pending[sub] + recent
                   if (item.done is None or item.done > start) and self.surely_aged(item, start)]
        if not waiting:
            return
        self.aged_cycles[sub] += 1
        if any(self.possibly_aged(item, start) for item in recent):
            return
        oldest = min(waiting, key=lambda item: item.request.accept)
        before = [item.done for item in self.placed[sub] if item.done < start]
        others = ", ".join(f"{item.name()} in {item.done} (accepted in {item.request.accept})"
                           for item in reversed(recent))
        self.violation = (
            f"subchannel {sub}: {len(waiting)} aged requests waited from cycle {start} to {edge} while no "
            f"request aged by {start} was placed, with one row miss and turnaround at {self.limit} cycles. "
            f"Oldest: {oldest.name()}, accepted in {oldest.request.accept}, granted by {oldest.granted}, aged "
            f"by {oldest.granted + ENTRY_AFTER_CREDIT + self.age_cap}; last column command before "
            f"{max(before, default='none')}; placed meanwhile: {others or 'nothing'}")
        self.env.log.info(self.violation)
        commands = [r for r in self.env.dimms[sub].commands
                    if r.executed and start - 10 <= r.cycle <= edge and r.command.cmd != Cmd.NOP]
        self.env.log.info(f"subchannel {sub} commands from cycle {start - 10}: "
                          + ", ".join(f"{r.cycle}.{r.slot} {r.command}" for r in commands[:COMMANDS_SHOWN]))

    def longest_wait(self, sub):
        """Longest time from a cycle with a surely aged request waiting to the
        next request possibly aged by that cycle being placed."""
        placed = sorted(self.placed[sub], key=lambda item: item.done)
        everything = placed + self.pending[sub]
        first = min((item.granted + ENTRY_AFTER_CREDIT + self.age_cap for item in everything
                     if item.granted is not None), default=None)
        if first is None or not placed:
            return 0
        longest = 0
        for cycle in range(first, placed[-1].done):
            if not any((item.done is None or item.done > cycle) and self.surely_aged(item, cycle)
                       for item in everything):
                continue
            following = next((item.done for item in placed
                              if item.done >= cycle and self.possibly_aged(item, cycle)), None)
            if following is not None:
                longest = max(longest, following - cycle)
        return longest


async def bring_up(dut, timing, window):
    """Refresh off, the timing and replay window given, and every host's read
    and write caps at the queue depth."""
    env = MchEnv(dut)
    await env.start()
    await env.setup(refresh=False, timing=timing)
    await env.write(REG_REPLAY_WINDOW, window)
    for host in range(env.num_hosts):
        await env.write(REG_HOST_CAP + 4 * host, env.queue_depth | env.queue_depth << 8)
    return env


async def run_aged_bound(dut, timing, window):
    env = await bring_up(dut, timing, window)
    age_cap = env.model.registers.reset_value(REG_SCHED_AGE_CAP)
    limit = row_miss_cycles(env.timing)
    bound = AgedBound(env, age_cap, limit)

    def make(host):
        opcode = Op.READ if env.rng.random() < READ_SHARE else Op.WRITE
        bound.add(env.request(host, opcode, env.line_address(host, env.rng.randrange(GRANULE_LINES))))

    feeder = Feeder(env, list(range(env.num_hosts)), make, depth=2)
    start = env.cycle
    while env.cycle < start + TRAFFIC_CYCLES and bound.violation is None:
        await env.wait_cycles(1)
    feeder.stop()
    figure(dut, "aged_bound", t_rtw=env.timing["T_RTW"], limit=limit, start=start, end=env.cycle,
           accepted=sum(1 for item in bound.items.values() if item.request.accept is not None),
           aged_cycles="/".join(map(str, bound.aged_cycles)),
           longest_wait="/".join(str(bound.longest_wait(sub)) for sub in range(env.num_subch)),
           violation=int(bound.violation is not None))
    assert bound.violation is None, bound.violation
    await env.drain(limit=20000)
    await env.finish()


@cocotb.test()
async def test_aged_bound_late_read(dut):
    """Every host sends reads and full writes (4:1) to random lines of its
    own granule whenever it holds a credit, with every HOST_CAP at the queue
    depth, T_CL at 265 nCK and T_RTW at 252, so each change from reads to
    writes costs a long turnaround. A request aged and waiting is followed
    within one row miss with turnaround by a request that was aged then."""
    await run_aged_bound(dut, LATE_READ, LATE_READ_WINDOW)


@cocotb.test()
async def test_aged_bound_reset_timing(dut):
    """The same load at the reset timing."""
    await run_aged_bound(dut, None, LATE_READ_WINDOW)


# Start states that found a late aged request on the default build. The case
# name sets the start state, so these names must not change.

@cocotb.test()
async def test_aged_bound_late_read_c(dut):
    """As test_aged_bound_late_read, from another start state."""
    await run_aged_bound(dut, LATE_READ, LATE_READ_WINDOW)



# T_RTW at its reset value under the late read return of LATE_READ
SHORT_TURNAROUND = {"T_CL": 265, "T_CWL": 23, "T_RTW": 12}


def data_bus_meetings(env, sub):
    """Pairs of a RD and a later WR of one subchannel whose bursts meet on
    the data bus, as (RD record, WR record)."""
    t = env.dimms[sub].timing
    reads = []
    meetings = []
    for record in env.dimms[sub].commands:
        if not record.executed:
            continue
        if record.command.cmd == Cmd.RD:
            reads.append(record)
        elif record.command.cmd == Cmd.WR:
            begin = record.clock + t["T_CWL"]
            for read in reads:
                start = read.clock + t["T_CL"]
                if start < begin + BURST_CLOCKS and begin < start + BURST_CLOCKS:
                    meetings.append((read, record))
    return meetings


@cocotb.test()
async def test_aged_bound_short_turnaround(dut):
    """The late-read load with T_RTW left at 12 nCK, which keeps every
    programmed timing. A WR placed between T_CL - T_CWL - 8 and
    T_CL - T_CWL + 8 nCK after a RD drives its beats while the DIMM returns
    the RD's, so no RD and WR of a subchannel may have bursts that meet.
    Every response is checked against the model after a drain."""
    env = await bring_up(dut, SHORT_TURNAROUND, LATE_READ_WINDOW)
    accepted = []

    def make(host):
        opcode = Op.READ if env.rng.random() < READ_SHARE else Op.WRITE
        accepted.append(env.request(host, opcode, env.line_address(host, env.rng.randrange(GRANULE_LINES))))

    feeder = Feeder(env, list(range(env.num_hosts)), make, depth=2)
    start = env.cycle
    await env.wait_cycles(TRAFFIC_CYCLES)
    feeder.stop()
    await env.drain(limit=20000)

    meetings = [data_bus_meetings(env, sub) for sub in range(env.num_subch)]
    for sub, pairs in enumerate(meetings):
        if pairs:
            read, write = pairs[0]
            env.log.info(f"subchannel {sub}: first meeting on the data bus, {read.command} in cycle "
                         f"{read.cycle} slot {read.slot} and {write.command} in cycle {write.cycle} slot "
                         f"{write.slot}, {write.clock - read.clock} nCK apart")
            columns = [r for r in env.dimms[sub].commands if r.executed and r.command.cmd in (Cmd.RD, Cmd.WR)
                       and read.cycle <= r.cycle <= write.cycle]
            env.log.info(f"subchannel {sub} column commands meanwhile: "
                         + ", ".join(f"{r.cycle}.{r.slot} {r.command}" for r in columns[:COMMANDS_SHOWN]))
    figure(dut, "short_turnaround", start=start, end=env.cycle,
           accepted=sum(1 for request in accepted if request.accept is not None),
           answered=env.scoreboard.answered,
           meetings="/".join(str(len(pairs)) for pairs in meetings),
           first_cycle=min((pairs[0][1].cycle for pairs in meetings if pairs), default="none"))

    # Responses, drain and DIMM checks first, so that every fault is reported
    await env.finish()
    assert not any(meetings), "RD and WR bursts met on the data bus"
