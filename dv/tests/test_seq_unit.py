"""Directed cases of the PHY sequencer: lost, slipped and unexpected read
beats."""

import cocotb

from mch_tb.dimm import _beat_slot
from mch_tb.errlog import IRQ_PHY_ERROR, LogReader
from mch_tb.host_fields import LINE_BYTES, Op, Status
from mch_tb.model import (
    REG_IRQ_STATUS,
    REG_STATUS,
    STATUS_PHY_ERROR_SHIFT,
    STATUS_SUBCH_FAILED_SHIFT,
)
from mch_tb.phy_fields import Cmd
from test_alert import (
    DEFAULT_WINDOW,
    LATE_READ,
    bring_up,
    commands_of,
    find_lines,
    other_banks,
    touches,
)

SUB = 1
KIND_PHY_DATA = 4
KIND_REPLAY = 3
SOURCE_COMMAND = 3
BURST_BEATS = 16
HALF_BEATS = 8
RECOVERY_CYCLES = 600


class BeatFaults:
    """Drops or slips the bursts of chosen RDs in one DIMM model. A slipped
    burst comes one cycle late and takes the place of whatever was on the
    bus then, as two drivers would leave it."""

    def __init__(self, env, sub):
        self.dimm = env.dimms[sub]
        self.rules = []
        self.slipped = set()
        self.late = {}
        self.hits = []
        self._column = self.dimm._column
        self._read_beats = self.dimm.read_beats
        self.dimm._column = self.column
        self.dimm.read_beats = self.read_beats

    def add(self, match, kind, count=1):
        self.rules.append({"match": match, "kind": kind, "left": count})

    def column(self, clock, command, record):
        self._column(clock, command, record)
        if command.cmd != Cmd.RD:
            return
        for rule in self.rules:
            if rule["left"] and rule["match"](command):
                rule["left"] -= 1
                self.hits.append((clock, rule["kind"], command))
                self._apply(clock, rule["kind"])
                break

    def _apply(self, clock, kind):
        start = clock + self.dimm.timing["T_CL"]
        beats = {"first": range(HALF_BEATS), "second": range(HALF_BEATS, BURST_BEATS),
                 "all": range(BURST_BEATS), "slip": ()}[kind]
        for beat in beats:
            self.dimm.pending_reads.pop(_beat_slot(start, beat), None)
        if kind == "slip":
            self.slipped.update(_beat_slot(start, beat) for beat in range(BURST_BEATS))

    def read_beats(self, cycle):
        beats, valid = self._read_beats(cycle)
        beats = list(beats)
        for lane in range(len(beats)):
            if (cycle, lane) in self.slipped:
                self.slipped.discard((cycle, lane))
                self.late.setdefault(cycle + 1, {})[lane] = beats[lane]
                valid &= ~(1 << lane)
        for lane, value in self.late.pop(cycle, {}).items():
            beats[lane] = value
            valid |= 1 << lane
        return beats, valid


def reads_of(env, addr):
    return lambda command: touches(env, addr, command)


async def phy_error_seen(env, sub):
    status = await env.read(REG_STATUS)
    assert status >> STATUS_PHY_ERROR_SHIFT & (1 << sub), f"STATUS 0x{status:08x}: PHY_ERROR[{sub}] clear"
    irq = await env.read(REG_IRQ_STATUS)
    assert irq & IRQ_PHY_ERROR, f"IRQ_STATUS 0x{irq:08x}: PHY_ERROR clear"


def check_records(records, env, sub, lines, kind=KIND_PHY_DATA):
    found = [r for r in records if r.kind == kind]
    assert found, f"no record of kind {kind} among {[str(r) for r in records]}"
    places = {(env.location(a).bg, env.location(a).bank, env.location(a).row, env.location(a).col)
              for a in lines}
    for record in found:
        assert record.sub == sub and record.source == SOURCE_COMMAND and record.host == 0, \
            f"PHY data error record {record}"
        assert (record.bg, record.bank, record.row, record.col) in places, \
            f"PHY data error record {record} names none of the faulty RDs"
    return found


async def end(env):
    """Drain and run the end checks, which would count the PHY_ERROR that the
    test caused as an error."""
    await env.finish(check_idle=False)


@cocotb.test()
async def test_seq_drop_halves(dut):
    """The first half, the second half and the whole burst of three host reads
    go missing with no alert, then the same for the merge RD of a partial
    write. Each is replayed and returns its own line, PHY_ERROR and its
    interrupt are set, and each round logs a PHY data error record with the
    RD's address. Later reads and writes of the same lines are right."""
    env = await bring_up(dut, refresh=False)
    faults = BeatFaults(env, SUB)
    lines = find_lines(env, SUB, 4, where=other_banks(env))
    for addr in lines:
        env.preload(addr)
    for addr, kind in zip(lines, ("first", "second", "all", "second")):
        faults.add(reads_of(env, addr), kind)

    for addr in lines[:3]:
        env.request(0, Op.READ, addr)
        await env.drain()
    # A partial write is completed at its insert, so wait for its merge RD
    env.request(1 % env.num_hosts, Op.WRITE_PARTIAL, lines[3], byte_en=env.rng.getrandbits(LINE_BYTES))
    await env.wait_for(lambda: len(faults.hits) == 4, 2000, "the merge RD")
    await env.wait_cycles(RECOVERY_CYCLES)
    await env.drain()

    await phy_error_seen(env, SUB)
    records = await LogReader(env).pop_all()
    found = check_records(records, env, SUB, lines)
    assert len(found) == 4, f"{len(found)} PHY data error records for four rounds"

    # Same lines again, a write in between
    for addr in lines:
        env.request(2 % env.num_hosts, Op.READ, addr)
    env.request(3 % env.num_hosts, Op.WRITE, lines[0])
    env.request(2 % env.num_hosts, Op.READ, lines[0])
    await end(env)


@cocotb.test()
async def test_seq_slip_two_hosts(dut):
    """Back-to-back reads of hosts 3 and 7 in one bank, and the first burst
    slips by one cycle, so host 7's first half cut would hold the second half
    of host 3's line. Neither host receives the other's data, and the next
    reads of both lines are right."""
    env = await bring_up(dut, refresh=False)
    faults = BeatFaults(env, SUB)
    hosts = (3 % env.num_hosts, 7 % env.num_hosts)
    first = find_lines(env, SUB, 1, where=other_banks(env))[0]
    place = env.location(first)
    second = find_lines(env, SUB, 1, start=1000, where=lambda other, _:
                        (other.bg, other.bank, other.row) == (place.bg, place.bank, place.row)
                        and other.col != place.col)[0]
    for addr in (first, second):
        env.preload(addr)
    faults.add(reads_of(env, first), "slip")

    reads = [env.request(hosts[0], Op.READ, first), env.request(hosts[1], Op.READ, second)]
    await env.drain()
    assert faults.hits, "the slipped RD was never driven"
    rds = [r for r in commands_of(env.dimms[SUB], Cmd.RD) if touches(env, second, r.command)]
    assert rds, "no RD of the second line"
    for request in reads:
        assert request.status in (Status.OK, Status.POISON), f"{request}"
    await phy_error_seen(env, SUB)
    check_records(await LogReader(env).pop_all(), env, SUB, [first, second])

    for addr in (first, second):
        env.request(hosts[1], Op.READ, addr)
    await end(env)


@cocotb.test()
async def test_seq_persistent_drop(dut):
    """Every burst of one line goes missing, so the replays keep losing it
    until the retry limit fails the subchannel. The read is answered POISON,
    the PHY data error records come before the replay failure record, and
    later requests of the line get POISON and ERROR without hanging."""
    env = await bring_up(dut, refresh=False)
    faults = BeatFaults(env, SUB)
    line = find_lines(env, SUB, 1, where=other_banks(env))[0]
    env.preload(line)
    faults.add(reads_of(env, line), "all", count=1000)

    env.model.may_fail(SUB, env.cycle)
    read = env.request(0, Op.READ, line)
    await env.drain()
    assert read.status == Status.POISON, f"read of the lost line {read}"
    status = await env.read(REG_STATUS)
    assert status >> STATUS_SUBCH_FAILED_SHIFT & (1 << SUB), f"STATUS 0x{status:08x}: SUBCH_FAILED clear"
    assert len(faults.hits) >= 4, f"{len(faults.hits)} lost bursts before the failure"
    env.dimms[SUB].disarm_refresh_check()

    records = await LogReader(env).pop_all()
    kinds = [r.kind for r in records if r.sub == SUB]
    assert kinds.count(KIND_REPLAY) == 1, f"record kinds {kinds}"
    assert KIND_PHY_DATA in kinds and kinds.index(KIND_PHY_DATA) < kinds.index(KIND_REPLAY), \
        f"record kinds {kinds}"
    check_records(records, env, SUB, [line])

    env.request(1 % env.num_hosts, Op.READ, line)
    env.request(1 % env.num_hosts, Op.WRITE, line)
    env.request(1 % env.num_hosts, Op.READ, line)
    await end(env)


@cocotb.test()
async def test_seq_short_window_late_reads(dut):
    """REPLAY_WINDOW at 12 with T_CL at 100, so every RD falls due long before
    its beats arrive. Reads and partial writes of the same lines all return
    right and unpoisoned, and no PHY error is set."""
    env = await bring_up(dut, refresh=False, timing=LATE_READ, window=12)
    lines = find_lines(env, SUB, 12, where=other_banks(env))
    for addr in lines:
        env.preload(addr)
    for index, addr in enumerate(lines):
        env.request(index % env.num_hosts, Op.READ, addr)
        if index % 3 == 0:
            env.request((index + 1) % env.num_hosts, Op.WRITE_PARTIAL, addr,
                        byte_en=env.rng.getrandbits(LINE_BYTES))
    await env.drain()
    for index, addr in enumerate(lines):
        env.request((index + 2) % env.num_hosts, Op.READ, addr)
    await env.finish()


async def unexpected_beat_near_retirement(dut, offset):
    """A lone RD of X, then read beats that no RD expects, the first of them
    offset cycles after the RD is driven. Returns whether the RD was driven
    again by the recovery that the beats start."""
    env = await bring_up(dut, refresh=False)
    dimm = env.dimms[SUB]
    line = find_lines(env, SUB, 1)[0]
    env.preload(line)
    mark = len(dimm.commands)
    env.request(0, Op.READ, line)
    await env.wait_for(lambda: any(touches(env, line, r.command) for r in dimm.commands[mark:]), 500,
                       "the RD of X")
    read = next(r for r in dimm.commands[mark:] if touches(env, line, r.command))
    beat = read.cycle + offset
    assert beat > dimm.cycle + 1, "the RD was seen too late to place the beats"
    dimm.inject_unexpected_burst(beat)
    await env.wait_cycles(RECOVERY_CYCLES)
    await env.drain()

    await phy_error_seen(env, SUB)
    records = [r for r in await LogReader(env).pop_all() if r.kind == KIND_PHY_DATA]
    assert len(records) == 1, f"{len(records)} PHY data error records for one unexpected burst"
    precharges = commands_of(dimm, Cmd.PREAB, beat)
    assert precharges, "no recovery PREab after the unexpected beats"
    again = [r for r in commands_of(dimm, Cmd.RD, precharges[0].cycle) if touches(env, line, r.command)]

    env.request(1 % env.num_hosts, Op.READ, line)
    await end(env)
    return bool(again)


@cocotb.test()
async def test_seq_unexpected_beat_before_retirement(dut):
    """The first unexpected beat comes two cycles before the RD would retire,
    so cycle E, the cycle after the beat, is the last one before that
    retirement. Nothing may retire from E + 1, so the RD stays unretired and
    is replayed, and its read is answered once with its own line."""
    replayed = await unexpected_beat_near_retirement(dut, DEFAULT_WINDOW - 2)
    assert replayed, "RD retired in the cycle after E and was not replayed"


@cocotb.test()
async def test_seq_unexpected_beat_at_retirement(dut):
    """The first unexpected beat comes one cycle before the RD retires, so
    the RD retires in cycle E itself, stays retired and is not replayed."""
    replayed = await unexpected_beat_near_retirement(dut, DEFAULT_WINDOW - 1)
    assert not replayed, "RD that retired in cycle E was replayed"
