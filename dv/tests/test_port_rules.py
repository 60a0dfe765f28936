"""Register, credit, chip-marking, failed-subchannel and timing-write rules seen at the ports."""

import math
from bisect import bisect_right
from itertools import accumulate

import cocotb

from mch_tb import cases, rs
from mch_tb.dimm import NUM_BANK_GROUPS
from mch_tb.env import GRANULE_LINES, SHARED_GRANULE
from mch_tb.errlog import FAILED_VALID, REG_CHIP_ERRORS, REG_ERROR_THRESHOLD, REG_SCRUB_CTRL, REG_SCRUB_PERIOD
from mch_tb.host_fields import INGRESS_SLOTS, LINE_BYTES, Op, Status
from mch_tb.model import (
    HOST_CAP_MIN,
    READ_MARGIN_RESET,
    REG_ARB_AGE_LIMIT,
    REG_FAILED_CHIP,
    REG_HOST_CAP,
    REG_HOST_CREDITS,
    REG_READ_MARGIN,
    REG_STATUS,
    STATUS_IDLE,
    timing_offset,
)
from mch_tb.phy_fields import Cmd
from test_alert import STUCK_CYCLES, bring_up, find_lines, start_env, wait_failed
from test_sub_failed import APB_SAMPLE, PendingProbe, failure_cycle
from test_top import Feeder, figure, lines_on_sub, some_hosts

CREDIT_LIMIT = 2
# Cycles that the no-data channel holds the ERROR responses back
HOLD_CYCLES = 60
# Cycles from the last ERROR taken to the last credit back
CREDIT_RETURN_BOUND = 20
# An error-log event reaches the counters within this many cycles of its data
EVENT_DELAY = 100
STREAM_LINES = 256
MARK_AFTER_BURSTS = 60
FREE_MARGIN = 16
STATUS_SCRUB_BUSY_SHIFT = 20
FAILED_SUB = 1
PARTIAL_BANK = 1
ROW_STRIDE = 1 << 14
MERGE_READS_BEFORE_FAULT = 12
REFILL_PARTIAL_BANKS = (1, 2, 3)
REFILL_ROWS = 64
REFILL_PARTIAL_SHARE = 0.95
REFILL_PAST_BOUND = 40
# The parity error comes once the queue is full of partial writes, and the
# spurious alert lets a few replayed merge RDs out before it
REFILL_READS_BEFORE_PARITY = 80
REFILL_SPURIOUS_DELAY = 16
REFILL_READS_BEFORE_STUCK = 12
# Writes to the failing subchannel over all hosts, every third one partial
LATE_WRITES = 384
LATE_PARTIAL_EVERY = 3
LATE_AGE_LIMIT = 8
# HOST_PENDING counts a request through the fourth cycle after its grant,
# when it has entered its queue
GRANT_TO_INSERT = 4
# Share of the HOST_PENDING reads that must find the timed host's writes waiting
BACKLOGGED_SHARE = 0.9
REFRESH_PERIOD = cases.timing("refresh_rewrite")
REWRITTEN = cases.timing("refresh_rewrite_values")
# Bank timings get reads sent after their write, so that ACTs follow the refresh
BANK_TIMINGS = frozenset({"T_RCD"})
# Three ticks of traffic leave a debt of about three to pay back
DEBT_TICKS = 3
DEBT_WANTED = 2
REFRESHES_AFTER_WRITE = 3


# READ_MARGIN

async def read_margin(dut):
    env = await start_env(dut)
    access = await env.apb.read(REG_READ_MARGIN)
    assert not access.slverr, "pslverr on a read of READ_MARGIN"
    assert access.rdata == READ_MARGIN_RESET, \
        f"READ_MARGIN reads 0x{access.rdata:08x} after reset, expected {READ_MARGIN_RESET}"

    for value in (0xA5, 0xFFFFFFFF, 0x00000100, 0x3C):
        access = await env.apb.write(REG_READ_MARGIN, value)
        assert not access.slverr, f"pslverr on a write of 0x{value:08x} to READ_MARGIN"
        access = await env.apb.read(REG_READ_MARGIN)
        assert not access.slverr, "pslverr on a read of READ_MARGIN"
        assert access.rdata == value & 0xFF, \
            f"READ_MARGIN written 0x{value:08x} reads 0x{access.rdata:08x}, expected 0x{value & 0xFF:02x}"

    await env.apb.write(REG_READ_MARGIN, READ_MARGIN_RESET)
    env.check_dimms()
    env.scoreboard.raise_if_errors()


@cocotb.test()
async def test_read_margin_register(dut):
    """READ_MARGIN resets to 4 and keeps bits 7:0 of a write, with no pslverr."""
    await read_margin(dut)


# Credits while an ERROR response waits

class OwnedCredits:
    """Each cycle, the credits that one host owns on one port: those the link
    holds, plus the slots of its requests that are not freed yet."""

    def __init__(self, env, host, port, limit):
        self.env = env
        self.host = host
        self.port = port
        self.limit = limit
        self.requests = []
        self.over = []
        self.last = None
        env.sample_hooks.append(self)

    def held(self):
        return sum(1 for r in self.requests if r.accept is not None and r.response_cycle is None)

    def __call__(self, edge):
        owned = self.env.link.credits[self.port][self.host] + self.held()
        self.last = owned
        if owned > self.limit:
            self.over.append((edge, owned, self.held()))


async def credits_down_to(env, host, port, limit):
    """Lower HOST_CREDITS[host] to limit, and spend whatever the link holds
    above it on reads so that the host owns exactly limit."""
    await env.write(REG_HOST_CREDITS + 4 * host, limit)
    extra = env.link.credits[port][host] - limit
    line = env.line_address(host, 0)
    env.preload(line)
    for _ in range(extra):
        env.request(host, Op.READ, line, port=port)
    await env.drain()
    await env.wait_cycles(20)
    held = env.link.credits[port][host]
    assert held == limit, f"host {host} holds {held} credits on port {port} with HOST_CREDITS {limit}"


async def error_slot_held(dut):
    env = await bring_up(dut, refresh=False)
    host = env.num_hosts - 1
    port = env.num_ports - 1
    await credits_down_to(env, host, port, CREDIT_LIMIT)

    owned = OwnedCredits(env, host, port, CREDIT_LIMIT)
    env.link.hold.add(("nodata", port))
    line = env.line_address(host, 1)
    owned.requests = [env.request(host, Op.RESERVED, line, port=port) for _ in range(CREDIT_LIMIT)]
    await env.wait_for(lambda: all(r.accept is not None for r in owned.requests), 50, "both requests taken")
    await env.wait_cycles(HOLD_CYCLES)
    assert all(r.response_cycle is None for r in owned.requests), "an ERROR was taken while ready was low"
    assert not owned.over, \
        f"host {host} owns {owned.over[0][1]} credits on port {port} in cycle {owned.over[0][0]}, " \
        f"{owned.over[0][2]} of them slots of ERROR responses not yet taken, HOST_CREDITS {CREDIT_LIMIT}"

    env.link.hold.discard(("nodata", port))
    await env.wait_for(lambda: all(r.response_cycle is not None for r in owned.requests), 50,
                       "the ERROR responses taken")
    for request in owned.requests:
        assert request.status == Status.ERROR, f"{request} answered {request.status}"
    taken = max(r.response_cycle for r in owned.requests)
    await env.wait_for(lambda: env.link.credits[port][host] == CREDIT_LIMIT, CREDIT_RETURN_BOUND,
                       f"host {host} holding {CREDIT_LIMIT} credits again after cycle {taken}")
    await env.wait_cycles(CREDIT_RETURN_BOUND)
    assert not owned.over, \
        f"host {host} owns {owned.over[0][1]} credits on port {port} in cycle {owned.over[0][0]}"
    assert owned.last == CREDIT_LIMIT, f"host {host} ends with {owned.last} credits, HOST_CREDITS {CREDIT_LIMIT}"

    # The credits work again
    env.preload(line)
    env.request(host, Op.READ, line, port=port)
    env.request(host, Op.RESERVED, line, port=port)
    await env.drain()
    await env.wait_cycles(CREDIT_RETURN_BOUND)
    assert owned.last == CREDIT_LIMIT and not owned.over, \
        f"host {host} owns {owned.last} credits after a read and an error"
    await env.finish()


@cocotb.test()
async def test_error_slot_held_until_taken(dut):
    """Two opcode-3 requests of the last host on the last port, with
    HOST_CREDITS at 2 and the no-data channel not ready. The slots stay held
    until the ERROR responses are taken, so no credit comes back before, and
    both come back after."""
    await error_slot_held(dut)


# FAILED_CHIP written while bursts are in flight

class BeatClock:
    """Offset from a DIMM model's cycle numbers to the environment's, found
    from the first read beat seen on the PHY inputs."""

    def __init__(self, env, sub):
        self.env = env
        self.sub = sub
        self.offset = None
        self.first_valid = None
        env.sample_hooks.append(self)

    def __call__(self, edge):
        if self.first_valid is not None:
            return
        valid = self.env.dut.phy_mc_rddata_valid_i.value.to_unsigned() >> (8 * self.sub) & 0xFF
        if valid:
            self.first_valid = edge

    def settle(self, dimm, since):
        reads = [r for r in dimm.commands if r.executed and r.command.cmd == Cmd.RD and r.cycle >= since]
        assert reads and self.first_valid is not None, "no read burst seen"
        first = (reads[0].clock + dimm.timing["T_CL"]) // 4
        self.offset = self.first_valid - first


def first_beat_cycles(env, dimm, clock, since):
    """For each RD executed from since on, its (bg, bank, col) and the cycle
    in which its first beat reaches the controller."""
    found = []
    for record in dimm.commands:
        if record.executed and record.command.cmd == Cmd.RD and record.cycle >= since:
            beat = (record.clock + dimm.timing["T_CL"]) // 4 + clock.offset
            found.append(((record.command.bg, record.command.bank, record.command.col), beat))
    return found


async def failed_chip_write(dut, marked_stuck):
    env = await bring_up(dut, refresh=False)
    sub = 0
    fault = cases.faults("failed_chip_ordering")
    stuck, value = fault["chip"], fault["value"]
    marked = stuck if marked_stuck else fault["other"]
    dimm = env.dimms[sub]
    hosts = some_hosts(env)
    # Hardware marking would mark the stuck chip at the sixteenth error
    await env.write(REG_ERROR_THRESHOLD, 0)
    for chip in (stuck, marked):
        await env.write(REG_CHIP_ERRORS + 64 * sub + 4 * chip, 0)

    # One row, each line at its own bank group and column, with an error in
    # the stuck chip
    lines = lines_on_sub(env, SHARED_GRANULE, sub, STREAM_LINES)
    place_of = {}
    for addr in lines:
        data = bytearray(env.random_line())
        data[stuck] = 0x5A
        env.preload(addr, data)
        burst = rs.encode_line(bytes(data))
        assert rs.stuck_chip(burst, stuck, value) != burst
        where = env.location(addr)
        place_of[(where.bg, where.bank, where.col)] = addr
    assert len(place_of) == len(lines), "two lines share a bank group, bank and column"

    clock = BeatClock(env, sub)
    dimm.inject_stuck_chip(stuck, value)
    start = env.cycle
    requests = {addr: env.request(hosts[index % len(hosts)], Op.READ, addr) for index, addr in enumerate(lines)}

    def executed_reads():
        return sum(1 for r in dimm.commands if r.executed and r.command.cmd == Cmd.RD and r.cycle >= start)

    await env.wait_for(lambda: executed_reads() >= MARK_AFTER_BURSTS, 3000, "the read stream")
    access = await env.write(REG_FAILED_CHIP + 4 * sub, FAILED_VALID | marked)
    marked_at = access.done_cycle
    if not marked_stuck:
        env.model.fault_start(sub, marked_at)
    await env.drain()
    await env.wait_cycles(EVENT_DELAY)
    clock.settle(dimm, start)

    bursts = first_beat_cycles(env, dimm, clock, start)
    before = [place for place, beat in bursts if beat <= marked_at]
    after = [place for place, beat in bursts if beat > marked_at]
    assert len(bursts) == len(lines), f"{len(bursts)} RDs for {len(lines)} reads"
    assert before and after, \
        f"FAILED_CHIP written in cycle {marked_at} with {len(before)} bursts before it and {len(after)} after"

    counted = await env.read(REG_CHIP_ERRORS + 64 * sub + 4 * stuck)
    problems = []
    if counted != len(before):
        last = sorted(beat for _, beat in bursts if beat <= marked_at)[-2:]
        problems.append(f"CHIP_ERRORS[{sub}][{stuck}] reads {counted}, expected {len(before)}: the bursts "
                        f"with a single error in chip {stuck} whose first beat came by cycle {marked_at}, "
                        f"the access phase of the FAILED_CHIP write (the last ones in cycles {last})")
    if not marked_stuck:
        other = await env.read(REG_CHIP_ERRORS + 64 * sub + 4 * marked)
        if other:
            problems.append(f"CHIP_ERRORS[{sub}][{marked}] of the marked chip reads {other}")
        for place in before:
            request = requests[place_of[place]]
            if request.status != Status.OK:
                beat = dict(bursts)[place]
                problems.append(f"{request} answered {Status(request.status).name}, its first beat came in "
                                f"cycle {beat}, before FAILED_CHIP marked chip {marked} in cycle {marked_at}")
        # Every line has an error in the stuck chip, which the erasure of the marked one cannot correct
        poisoned = sum(1 for place in after if requests[place_of[place]].status == Status.POISON)
        if poisoned != len(after):
            problems.append(f"{len(after) - poisoned} of {len(after)} reads whose burst came after FAILED_CHIP "
                            f"marked chip {marked} were not answered POISON")
    dimm.clear_faults()
    env.model.fault_end(sub, env.cycle)
    await env.write(REG_FAILED_CHIP + 4 * sub, 0)
    env.log.info(f"FAILED_CHIP written in cycle {marked_at}, {len(before)} bursts before and {len(after)} after")
    for problem in problems[:8]:
        env.log.error(problem)
    assert not problems, problems[0]
    await env.finish()


@cocotb.test()
async def test_failed_chip_counts_earlier_bursts(dut):
    """The stuck chip is marked while reads stream from its subchannel.
    CHIP_ERRORS counts exactly the bursts that came by the write's access phase."""
    await failed_chip_write(dut, marked_stuck=True)


@cocotb.test()
async def test_failed_chip_other_chip_earlier_bursts(dut):
    """Another chip than the stuck one is marked while reads stream. Bursts
    that came by the write's access phase are corrected and leave OK, later
    ones leave POISON."""
    await failed_chip_write(dut, marked_stuck=False)


# Write entries of a failed subchannel

class AfterMergeRead:
    """Parity predicate: the first command other than a RD after the given
    number of merge RDs, and any replay of it unless once is set."""

    def __init__(self, reads, is_merge=None, once=False):
        self.reads = reads
        self.is_merge = merge_read if is_merge is None else is_merge
        self.once = once
        self.seen = 0
        self.command = None
        self.hits = 0

    def __call__(self, command, cycle, slot):
        if self.command is None:
            if self.is_merge(command):
                self.seen += 1
            elif self.seen >= self.reads and command.cmd != Cmd.RD:
                self.command = command
        hit = self.command is not None and command == self.command and not (self.once and self.hits)
        self.hits += hit
        return hit


def merge_read(command):
    return command.cmd == Cmd.RD and command.bank == PARTIAL_BANK


class MergeReadAlert:
    """Holds the alert low for good from the cycle after the given merge RD."""

    def __init__(self, env, dimm, is_merge=None, after=1):
        self.env = env
        self.dimm = dimm
        self.is_merge = merge_read if is_merge is None else is_merge
        self.after = after
        self.count = 0
        self.read = None
        self.seen = 0
        env.sample_hooks.append(self)

    def __call__(self, edge):
        if self.read is not None:
            return
        for record in self.dimm.commands[self.seen:]:
            self.seen += 1
            if record.executed and self.is_merge(record.command):
                self.count += 1
                if self.count >= self.after:
                    self.read = record
                    self.dimm.hold_alert(record.cycle + 1)
                    return


def lines_over_rows(env, sub, bank, count, first):
    """Lines of one bank index of sub over every bank group, each in a row of
    its own. The row bits lie above ROW_STRIDE, so one offset per bank group
    serves every row."""
    offsets = {}
    for group in range(NUM_BANK_GROUPS):
        for offset in range(ROW_STRIDE):
            place = env.location(env.line_address(SHARED_GRANULE, offset))
            if (place.sub, place.bg, place.bank) == (sub, group, bank):
                offsets[group] = offset
                break
    assert (first + count) * ROW_STRIDE <= GRANULE_LINES, "lines beyond the granule"
    return [env.line_address(SHARED_GRANULE, index * ROW_STRIDE + offsets[index % NUM_BANK_GROUPS])
            for index in range(first, first + count)]


class SpuriousAtReplay:
    """After the first alert, holds a spurious alert from the cycle in which
    the replay can start (a T_RC after the last reopening ACT), or delay
    cycles later."""

    def __init__(self, env, dimm, since, cycles=16, delay=0):
        self.env = env
        self.dimm = dimm
        self.since = since
        self.cycles = cycles
        self.delay = delay
        self.first_low = None
        env.sample_hooks.append(self)

    def __call__(self, edge):
        if self.first_low is not None:
            return
        falls = [f for f in self.dimm.alert_falls() if f >= self.since]
        if not falls:
            return
        closes = [r for r in self.dimm.commands if r.cycle > falls[0] and r.command.cmd == Cmd.PREAB]
        if not closes:
            return
        reopened = [r for r in self.dimm.commands if r.cycle > closes[0].cycle and r.command.cmd == Cmd.ACT]
        if reopened and self.dimm.cycle > reopened[-1].cycle + 3:
            self.first_low = reopened[-1].cycle + math.ceil(self.env.timing["T_RC"] / 4) + self.delay
            self.dimm.hold_alert(self.first_low, self.cycles)


class StatusProbe:
    """Reads STATUS back to back, each value with the cycle of its setup
    phase, in which the register is sampled."""

    def __init__(self, env):
        self.env = env
        self.samples = []
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while self.running:
            access = await self.env.apb.read(REG_STATUS)
            self.samples.append((access.setup_cycle, access.rdata))

    def stop(self):
        self.running = False


class FailingSubchannel:
    """Bring-up and closing check shared by the cases in which FAILED_SUB
    fails under writes."""

    def __init__(self, env, scrub):
        self.env = env
        self.scrub = scrub
        self.sub = FAILED_SUB
        self.dimm = env.dimms[FAILED_SUB]
        self.hosts = some_hosts(env)
        self.depth = env.queue_depth

    @classmethod
    async def start(cls, dut, scrub, write_cap=None):
        """Retry limit of 2, every host's read cap at the queue depth and its
        write cap there too unless given, and patrol scrub every 32 cycles
        if asked for."""
        env = await bring_up(dut, refresh=True, retry_limit=2)
        run = cls(env, scrub)
        write_cap = run.depth if write_cap is None else write_cap
        for host in run.hosts:
            await env.write(REG_HOST_CAP + 4 * host, run.depth | write_cap << 8)
        if scrub:
            await env.write(REG_SCRUB_PERIOD, 32)
            await env.write(REG_SCRUB_CTRL, 1)
        return run

    async def settle(self, not_before=0, after_drain=0):
        """Wait until every request is answered, then until cycle not_before
        and for at least after_drain more cycles."""
        env = self.env
        await env.drain(limit=4000)
        until = max(not_before, env.cycle + after_drain)
        if env.cycle < until:
            await env.wait_cycles(until - env.cycle)

    async def close(self, failed_at, detail):
        """STATUS.IDLE must read set now. Then scrub goes off and the usual
        end-of-case checks run."""
        env = self.env
        checked = env.cycle + 1
        status = await env.read(REG_STATUS)
        assert status & STATUS_IDLE, \
            f"STATUS 0x{status:08x} in cycle {checked}: IDLE clear with every request answered, " \
            f"{checked - failed_at} cycles after F (cycle {failed_at}), write bound " \
            f"{self.depth + FREE_MARGIN}, {detail}"
        if self.scrub:
            await env.write(REG_SCRUB_CTRL, 0)
        await env.finish()


async def failed_write_entries(dut, stuck):
    run = await FailingSubchannel.start(dut, scrub=stuck)
    env, sub, dimm, hosts, depth = run.env, run.sub, run.dimm, run.hosts, run.depth

    # Partial writes alone use bank 1, so a RD there is a merge RD
    per_host = max(4, 4 * depth // len(hosts))
    partial = lines_over_rows(env, sub, PARTIAL_BANK, per_host * len(hosts), 0)
    plain = lines_over_rows(env, sub, 0, 2 * per_host * len(hosts), 0)
    for addr in partial + plain:
        env.preload(addr)

    env.model.may_fail(sub, env.cycle)
    start = env.cycle
    probe = StatusProbe(env)
    if stuck:
        trigger = MergeReadAlert(env, dimm)
    else:
        faulty = AfterMergeRead(MERGE_READS_BEFORE_FAULT)
        dimm.inject_parity_error(faulty)
        spurious = SpuriousAtReplay(env, dimm, start)
    for index in range(per_host):
        for number, host in enumerate(hosts):
            slot = index * len(hosts) + number
            env.request(host, Op.READ, plain[2 * slot])
            env.request(host, Op.WRITE, plain[2 * slot + 1])
            env.request(host, Op.WRITE_PARTIAL, partial[slot], byte_en=env.rng.getrandbits(LINE_BYTES))

    env.watchdog_limit = 2 * STUCK_CYCLES + 2000
    await wait_failed(env, sub, STUCK_CYCLES + 2000)
    failed_at, decided = failure_cycle(env, dimm, stuck, start)
    dimm.disarm_refresh_check()
    if stuck:
        assert trigger.read is not None, "no merge RD was driven"
        dimm.release_alert(env.cycle)
    else:
        runs = [r for r in dimm.commands if r.cycle >= start and r.command == faulty.command]
        assert faulty.command is not None and spurious.first_low is not None, \
            "no parity error, or no spurious alert in the replay after it"
        dropped = [str(r) for r in dimm.commands if r.cycle >= spurious.first_low and not r.executed][:4]
        env.log.info(f"spurious alert from cycle {spurious.first_low} dropped {dropped}")

    # A merge RD still in the replay window when the first alert fell
    first_fall = min(f for f in dimm.alert_falls() if f >= start)
    unretired = [r for r in dimm.commands
                 if first_fall - env.window <= r.cycle < failed_at and merge_read(r.command)]
    assert unretired, f"no merge RD driven from cycle {first_fall - env.window} up to F in cycle {failed_at}"
    merge = unretired[-1]

    # Nothing more is sent, so once every request is answered and the write
    # bound has passed, no slot or queue holds a request
    bound = failed_at + depth + FREE_MARGIN
    await run.settle(not_before=bound + 8)
    probe.stop()
    await env.wait_cycles(4)
    busy = [cycle for cycle, word in probe.samples if cycle > bound and word >> (STATUS_SCRUB_BUSY_SHIFT + sub) & 1]
    assert not busy, f"STATUS.SCRUB_BUSY[{sub}] still set in cycle {busy[-1]}, F in cycle {failed_at}, " \
                     f"write bound {depth + FREE_MARGIN}"
    env.log.info(f"merge RD in cycle {merge.cycle}, failure decided in cycle {decided}, F in cycle {failed_at}")
    await run.close(failed_at, f"after a merge RD in cycle {merge.cycle}")


@cocotb.test()
async def test_failed_write_entries_free(dut):
    """Every host sends reads, full and partial writes to one subchannel. The
    first command after the twelfth merge RD meets a parity error, and a
    spurious alert from the cycle in which the replay starts reaches the
    retry limit of 2. Once all is answered and QUEUE_DEPTH + 16 cycles have
    passed since F, STATUS.IDLE is set."""
    await failed_write_entries(dut, stuck=False)


@cocotb.test()
async def test_failed_write_entries_free_stuck(dut):
    """As above, with patrol scrub on and the alert held low for good from the
    cycle after the first merge RD."""
    await failed_write_entries(dut, stuck=True)


# Write entries of a failed subchannel under refilling writes

def refill_merge_read(command):
    return command.cmd == Cmd.RD and command.bank in REFILL_PARTIAL_BANKS


async def refilled_write_entries(dut, stuck):
    run = await FailingSubchannel.start(dut, scrub=stuck)
    env, sub, dimm, hosts, depth = run.env, run.sub, run.dimm, run.hosts, run.depth

    # Partial writes spread over three banks of every bank group and full
    # writes keep to bank 0, so a RD outside bank 0 is a merge RD
    partial = [addr for bank in REFILL_PARTIAL_BANKS
               for addr in lines_over_rows(env, sub, bank, REFILL_ROWS, 0)]
    plain = lines_over_rows(env, sub, 0, REFILL_ROWS, 0)
    for addr in partial + plain:
        env.preload(addr)

    def send(host):
        if env.rng.random() < REFILL_PARTIAL_SHARE:
            env.request(host, Op.WRITE_PARTIAL, env.rng.choice(partial), byte_en=env.rng.getrandbits(LINE_BYTES))
        else:
            env.request(host, Op.WRITE, env.rng.choice(plain))

    env.model.may_fail(sub, env.cycle)
    start = env.cycle
    if stuck:
        trigger = MergeReadAlert(env, dimm, refill_merge_read, after=REFILL_READS_BEFORE_STUCK)
    else:
        faulty = AfterMergeRead(REFILL_READS_BEFORE_PARITY, refill_merge_read, once=True)
        dimm.inject_parity_error(faulty)
        spurious = SpuriousAtReplay(env, dimm, start, delay=REFILL_SPURIOUS_DELAY)
    feeder = Feeder(env, hosts, send, depth=4)

    env.watchdog_limit = 2 * STUCK_CYCLES + 4000
    await wait_failed(env, sub, STUCK_CYCLES + 2000)
    failed_at, decided = failure_cycle(env, dimm, stuck, start)
    if stuck:
        assert trigger.read is not None, "no merge RD was driven"
    else:
        assert faulty.command is not None and spurious.first_low is not None, \
            "no parity error, or no spurious alert in the replay after it"
    held = [r for r in dimm.commands if decided - env.window <= r.cycle < failed_at and refill_merge_read(r.command)]
    env.log.info(f"failure decided in cycle {decided}, F in cycle {failed_at}, "
                 f"{len(held)} merge RDs driven from cycle {decided - env.window} up to F")

    # Keep every host writing at full rate well past the bound
    bound = failed_at + depth + FREE_MARGIN
    if env.cycle < bound + REFILL_PAST_BOUND:
        await env.wait_cycles(bound + REFILL_PAST_BOUND - env.cycle)
    feeder.stop()
    last_sent = env.cycle
    dimm.disarm_refresh_check()
    if stuck:
        dimm.release_alert(env.cycle)

    # Late writes are completed ERROR, and each one's entry is free within
    # FREE_MARGIN cycles of its insert, so IDLE follows the last answer
    await run.settle(after_drain=FREE_MARGIN + 8)
    await run.close(failed_at, f"new writes sent up to cycle {last_sent}")


@cocotb.test()
async def test_failed_write_entries_free_refilled(dut):
    """Every host keeps its link queue full of writes to one subchannel,
    nearly all partial, over three banks of every bank group. A parity error
    on one command after the eightieth merge RD and a spurious alert 16 cycles
    into its replay reach the retry limit of 2, and the hosts keep writing
    past F + QUEUE_DEPTH + 16. The write-queue checker bounds each entry's
    release, and STATUS.IDLE is set once all is answered."""
    await refilled_write_entries(dut, stuck=False)


@cocotb.test()
async def test_failed_write_entries_free_refilled_stuck(dut):
    """As above, with patrol scrub on and the alert held low for good from
    the cycle after the twelfth merge RD."""
    await refilled_write_entries(dut, stuck=True)


# Writes streaming through a failure

class LateWriteDeadlines:
    """Grant deadlines of one host's writes to a subchannel that fails while
    they stream. A write is in its queue by its answer and by the first
    HOST_PENDING read that no longer counts it, and free 16 cycles later, or
    by F + QUEUE_DEPTH + 16 if it may have been queued at F. With a write cap
    of 2 the age bound of write j holds once every earlier write of its host
    is free and the entries queued at F are gone, so it counts from the
    latest of those cycles and its accept."""

    def __init__(self, env, writes, samples, age_limit, failed_at):
        self.writes = writes
        self.slack = age_limit + 4 + 2 * env.num_hosts
        self.queued_free_by = failed_at + env.queue_depth + FREE_MARGIN
        accepts = [write.accept for write in writes]
        self.inserted_by = [write.response_cycle for write in writes]
        self.waiting_at = [None] * len(writes)
        for done, waiting in samples:
            # The register may lag its setup phase by a cycle, so a write
            # taken in the last cycle before it may or may not be counted
            sure = bisect_right(accepts, done - APB_SAMPLE - 1)
            possible = bisect_right(accepts, done - APB_SAMPLE)
            for index in range(max(sure - waiting, 0)):
                self.inserted_by[index] = min(self.inserted_by[index], done - APB_SAMPLE)
            for index in range(max(possible - waiting, 0), sure):
                self.waiting_at[index] = done - APB_SAMPLE - GRANT_TO_INSERT
        self.released_by = []
        for inserted, granted in zip(self.inserted_by, self.waiting_at):
            after_failure = granted is not None and granted > failed_at
            self.released_by.append(inserted + FREE_MARGIN if after_failure
                                    else max(inserted + FREE_MARGIN, self.queued_free_by))
        self.all_free_by = list(accumulate(self.released_by, max))

    def deadline(self, index):
        since = max(self.writes[index].accept, self.queued_free_by)
        if index:
            since = max(since, self.all_free_by[index - 1])
        return since + self.slack

    def late(self):
        return [index for index, cycle in enumerate(self.waiting_at)
                if cycle is not None and cycle > self.deadline(index)]

    def describe(self, index):
        write = self.writes[index]
        text = f"write {index} of host {write.host}, {write} accepted in cycle {write.accept}, was not " \
               f"granted before cycle {self.waiting_at[index]}, deadline {self.deadline(index)}"
        if index:
            text += f" (write {index - 1} was in the queue by cycle {self.inserted_by[index - 1]} and " \
                    f"answered in cycle {self.writes[index - 1].response_cycle}, and every earlier write " \
                    f"was free by cycle {self.all_free_by[index - 1]})"
        return text + f", age bound {self.slack} cycles"


async def late_write_entries(dut):
    run = await FailingSubchannel.start(dut, scrub=False, write_cap=HOST_CAP_MIN)
    env, sub, dimm, hosts = run.env, run.sub, run.dimm, run.hosts
    await env.write(REG_ARB_AGE_LIMIT, LATE_AGE_LIMIT)
    per_host = LATE_WRITES // len(hosts)
    lines = {host: lines_on_sub(env, host, sub, per_host, start=4096) for host in hosts}
    credits = env.model.registers.reset_value(REG_HOST_CREDITS)
    assert credits * len(hosts) == INGRESS_SLOTS, f"{credits} credits for each of {len(hosts)} hosts"

    # Stuck alert, and every host spends all its credits on writes to the
    # subchannel on every port, so the slots stay full and each host meets
    # its cap before the failure and after it
    env.model.may_fail(sub, env.cycle)
    start = env.cycle
    dimm.hold_alert(start + 1)
    measured = hosts[0]
    probe = PendingProbe(env, measured)
    writes = {host: [] for host in hosts}
    for index in range(per_host):
        for host in hosts:
            if index % LATE_PARTIAL_EVERY == LATE_PARTIAL_EVERY - 1:
                write = env.request(host, Op.WRITE_PARTIAL, lines[host][index],
                                    byte_en=env.rng.getrandbits(LINE_BYTES))
            else:
                write = env.request(host, Op.WRITE, lines[host][index])
            writes[host].append(write)
    sent = [write for host in hosts for write in writes[host]]

    env.watchdog_limit = 2 * STUCK_CYCLES + 2000
    seen = await wait_failed(env, sub, STUCK_CYCLES + 2000)
    failed_at, _ = failure_cycle(env, dimm, True, start)
    dimm.disarm_refresh_check()
    dimm.release_alert(env.cycle)
    await env.wait_for(lambda: all(write.response_cycle is not None for write in sent), 40 * len(sent),
                       "the writes to the failed subchannel")
    last_answer = max(write.response_cycle for write in sent)
    probe.stop()
    status_probe = StatusProbe(env)
    await env.wait_cycles(2 * FREE_MARGIN)
    status_probe.stop()

    after = [write for write in sent if write.accept > seen]
    wrong = [write for write in after if write.status != Status.ERROR]
    assert not wrong, f"{wrong[0]} answered {wrong[0].status}, sent after SUBCH_FAILED read set in cycle {seen}"

    # Grants of the measured host against their deadlines
    own = writes[measured]
    deadlines = LateWriteDeadlines(env, own, probe.samples, LATE_AGE_LIMIT, failed_at)
    late = deadlines.late()
    margins = [deadlines.deadline(index) - cycle for index, cycle in enumerate(deadlines.waiting_at)
               if cycle is not None]
    stream = [waiting for done, waiting in probe.samples if own[0].accept < done - APB_SAMPLE <= own[-1].accept]
    backlogged = sum(1 for waiting in stream if waiting)

    # IDLE from 16 cycles after the last insert
    others = [write.response_cycle + FREE_MARGIN for write in sent if write.host != measured]
    free_from = max(deadlines.released_by + others + [deadlines.queued_free_by, last_answer + 1])
    judged = [(setup, word) for setup, word in status_probe.samples if setup - 1 >= free_from]
    busy = [setup for setup, word in judged if not word & STATUS_IDLE]
    idle = [setup for setup, word in status_probe.samples if word & STATUS_IDLE]
    figure(dut, "failed_late_writes", writes=len(sent), failed_at=failed_at - start,
           before_failure=sum(1 for write in sent if write.accept <= failed_at), after_seen=len(after),
           last_answer=last_answer - failed_at,
           measured=per_host, backlogged=f"{backlogged}/{len(stream)}", late=len(late),
           least_margin=min(margins, default=None),
           idle_after_answer=idle[0] - last_answer if idle else None, free_from=free_from - last_answer)
    assert judged, f"no STATUS read from cycle {free_from + 1} on"

    problems = []
    final = max(sent, key=lambda write: write.response_cycle)
    if busy:
        problems.append(f"STATUS.IDLE clear in the read of cycle {busy[-1]} and set first in that of cycle "
                        f"{idle[0] if idle else None}, with every write answered by cycle {last_answer} (the last "
                        f"{final}, accepted in cycle {final.accept}) and every entry due free by cycle {free_from}, "
                        f"16 cycles after the last insert (F in cycle {failed_at})")
    problems += [deadlines.describe(index) for index in late]
    if not stream or backlogged < BACKLOGGED_SHARE * len(stream):
        problems.append(f"HOST_PENDING[{measured}] read 0 in {len(stream) - backlogged} of {len(stream)} reads "
                        f"while the host still had writes to send")
    for problem in problems[:8]:
        env.log.error(problem)

    # Credits and pending counts are all back
    await env.wait_for(lambda: all(env.link.credits[port][host] == credits
                                   for port in range(env.num_ports) for host in hosts),
                       2 * INGRESS_SLOTS, f"every host holding its {credits} credits on every port")
    pending = [await env.host_pending(host) for host in hosts]
    assert not any(pending), f"HOST_PENDING {pending} with every write answered"
    assert not problems, problems[0]
    await run.close(failed_at, f"late writes answered by cycle {last_answer}")


@cocotb.test()
async def test_failed_write_entries_free_after_f(dut):
    """The alert of FAILED_SUB is held low for good while every host spends
    all its credits on writes to it, a third of them partial, with a write
    cap of 2 and ARB_AGE_LIMIT at 8. Every write sent after SUBCH_FAILED
    reads set is answered ERROR. The first host's writes are dated through
    HOST_PENDING, and each must be granted within the age bound counted from
    its accept, from 16 cycles after every earlier write of the host was in
    the queue, and from F + QUEUE_DEPTH + 16. STATUS.IDLE must read set from
    16 cycles after the last write was in the queue."""
    await late_write_entries(dut)


# Timing writes while refresh runs

class TriggeredWrite:
    """Sends one APB write in the cycle after the first command of sub that
    want accepts, seen from cycle since on."""

    def __init__(self, env, sub, want, offset, value, since):
        self.env = env
        self.dimm = env.dimms[sub]
        self.want = want
        self.offset = offset
        self.value = value
        self.since = since
        self.seen = 0
        self.trigger = None
        self.access = None
        env.sample_hooks.append(self)

    def __call__(self, edge):
        if self.access is not None:
            return
        for record in self.dimm.commands[self.seen:]:
            if record.executed and record.cycle >= self.since and self.want(record.command):
                self.trigger = record
                self.access = self.env.apb.submit(self.offset, True, self.value)
                return
        self.seen = len(self.dimm.commands)


def refresh_command(same_bank):
    refresh = Cmd.REFSB if same_bank else Cmd.REFAB
    return lambda command: command.cmd == refresh


async def build_debt(env, hosts, lines):
    """Keep every queue busy for a few refresh intervals so that refresh
    debt builds up, then drain."""
    feeder = Feeder(env, hosts, lambda host: env.request(host, Op.READ, env.rng.choice(lines[host])), depth=4)
    await env.wait_cycles(DEBT_TICKS * REFRESH_PERIOD["T_REFI"] // 4)
    debts = await env.refresh_debts()
    feeder.stop()
    await env.drain()
    return debts


async def timing_writes(dut, same_bank):
    env = await bring_up(dut, refresh=True, same_bank=same_bank, timing=REFRESH_PERIOD)
    hosts = some_hosts(env, count=4 * env.num_subch)
    lines = {host: [a for s in range(env.num_subch) for a in find_lines(env, s, 8, granule=host)]
             for host in hosts}
    for addr in [a for group in lines.values() for a in group]:
        env.preload(addr)
    sub = 0
    dimm = env.dimms[sub]

    problems = []
    for name, value in REWRITTEN.items():
        debts = await build_debt(env, hosts, lines)
        assert debts[sub] >= DEBT_WANTED, f"refresh debt {debts} after the traffic, {DEBT_WANTED} wanted"
        marks = [len(d.errors) for d in env.dimms]
        write = TriggeredWrite(env, sub, refresh_command(same_bank), timing_offset(name), value, env.cycle)
        await env.wait_for(lambda: write.access is not None, 2 * REFRESH_PERIOD["T_REFI"] // 4,
                           f"a command of subchannel {sub} to write {name} after")
        await write.access.done.wait()
        assert not write.access.slverr, f"pslverr on the write of {name}"
        written = write.access.done_cycle
        status = await env.read(REG_STATUS)
        assert status & STATUS_IDLE, f"STATUS 0x{status:08x}: {name} was written while not idle"
        assert (await env.read(timing_offset(name))) == value
        if name in BANK_TIMINGS:
            for addr in lines[hosts[0]]:
                env.request(hosts[0], Op.READ, addr)

        done = dimm.refreshes_done()
        await env.wait_for(lambda: dimm.refreshes_done() >= done + REFRESHES_AFTER_WRITE,
                           (REFRESHES_AFTER_WRITE + 1) * REFRESH_PERIOD["T_REFI"] // 4,
                           f"{REFRESHES_AFTER_WRITE} refreshes after the write of {name}")
        env.log.info(f"{name} written {value} in cycle {written}, after {write.trigger} at debt {debts[sub]}")
        broken = [str(error) for d, mark in zip(env.dimms, marks) for error in d.errors[mark:]]
        if broken:
            problems.append(f"after {name} written {value} in cycle {written} ({write.trigger} just before): "
                            + "; ".join(broken[:3]))
    for problem in problems:
        env.log.error(problem)
    assert not problems, problems[0]
    await env.finish()


@cocotb.test()
async def test_timing_write_all_bank_refresh(dut):
    """T_REFSBRD, T_RFCSB, T_RFC and T_RCD are raised one by one, each just
    after a REFab while a refresh debt is paid back, and reads follow the
    write of T_RCD. Every later command keeps the new distance."""
    await timing_writes(dut, same_bank=False)


@cocotb.test()
async def test_timing_write_same_bank_refresh(dut):
    """As above, each write just after a REFsb."""
    await timing_writes(dut, same_bank=True)
