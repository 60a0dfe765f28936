"""DIMM model of one subchannel behind the PHY interface."""

import math
import random
from collections import Counter, deque
from dataclasses import dataclass

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import ReadOnly, RisingEdge

from . import cases, rs
from .phy_fields import (
    BEAT_W,
    BEATS_PER_CYCLE,
    BEATS_W,
    SLOTS_PER_CYCLE,
    SLOTS_W,
    TWO_CLOCK_CMDS,
    Cmd,
    get_element,
    pack_beats,
    set_element,
    unpack_beats,
    unpack_slots,
)

DEFAULT_TIMING = cases.timing("ddr5_3200an")
TIMING_REGISTERS = tuple(DEFAULT_TIMING)

NUM_BANK_GROUPS = 8
BANKS_PER_GROUP = 4
ALL_BANKS = frozenset((bg, bank) for bg in range(NUM_BANK_GROUPS) for bank in range(BANKS_PER_GROUP))
BURST_CLOCKS = rs.BEATS_PER_BURST // 2
ZERO_BURST = (0,) * rs.BEATS_PER_BURST
PRECHARGES = frozenset({Cmd.PRE, Cmd.PREAB, Cmd.PRESB})
ALL_BANK_REFRESHES = frozenset({Cmd.REFAB, Cmd.RFMAB})
SAME_BANK_REFRESHES = frozenset({Cmd.REFSB, Cmd.RFMSB})
RFMS = frozenset({Cmd.RFMAB, Cmd.RFMSB})
RAA_MAX = (1 << 10) - 1

HALF_BURST = rs.BEATS_PER_BURST // 2
READ_FAULTS = ("first", "second", "all", "slip")

ALERT_LATENCY_CLOCKS = 40
ALERT_WIDTH = 16
MIN_ALERT_WIDTH = 3


@dataclass(frozen=True)
class DimmError:
    clock: int
    message: str

    def __str__(self):
        return f"DRAM clock {self.clock}: {self.message}"


@dataclass
class CommandRecord:
    cycle: int
    slot: int
    command: object
    executed: bool
    cause: str | None = None

    @property
    def clock(self):
        return SLOTS_PER_CYCLE * self.cycle + self.slot

    def __str__(self):
        state = "executed" if self.executed else f"dropped ({self.cause})"
        return f"cycle {self.cycle} slot {self.slot}: {self.command} {state}"


@dataclass
class AlertPulse:
    first: int
    last: int | None
    start_clock: int
    cause: CommandRecord | None = None

    def covers(self, cycle):
        return self.first <= cycle and (self.last is None or cycle <= self.last)

    def drops(self, clock):
        """A command starting at clock is lost to this alert."""
        return self.start_clock <= clock and (self.last is None or clock < SLOTS_PER_CYCLE * (self.last + 1))


@dataclass
class _ParityFault:
    match: object
    skip: int
    count: int
    width: int


@dataclass
class _ReadFault:
    kind: str
    match: object
    skip: int
    count: int | None


@dataclass(frozen=True)
class ReadLoss:
    """A RD whose beats the model lost or slipped."""
    cycle: int
    slot: int
    command: object
    location: tuple | None
    kind: str


@dataclass
class _WriteBurst:
    command: str
    clock: int
    location: tuple | None
    beats: list
    remaining: int = rs.BEATS_PER_BURST


def _beat_slot(clock, beat):
    """Cycle and beat index on the PHY of beat `beat` of a burst starting at DRAM clock `clock`."""
    at = clock + beat // 2
    return at // SLOTS_PER_CYCLE, 2 * (at % SLOTS_PER_CYCLE) + beat % 2


class DimmCore:
    """Timing checker, bank state and storage of one rank, without the simulator."""

    def __init__(self, timing=None, refresh_limit=8, seed=0, name="dimm"):
        unknown = set(timing or {}) - set(TIMING_REGISTERS)
        if unknown:
            raise ValueError(f"unknown timing registers {sorted(unknown)}")
        self.timing = {**DEFAULT_TIMING, **(timing or {})}
        if self.timing["T_CL"] < 16 or self.timing["T_CWL"] < 16:
            raise ValueError("T_CL and T_CWL must be at least 16")
        self.name = name
        self.refresh_limit = refresh_limit
        self.rng = random.Random(seed)
        self.storage = {}
        self.errors = []
        self.faults = []
        self.powered = False
        self.refresh_armed = False
        self.refresh_commands = {Cmd.REFAB: 0, Cmd.REFSB: 0}
        self.repeated_refreshes = {Cmd.REFAB: 0, Cmd.REFSB: 0}
        self.refresh_log = []
        self.unused_row_armed = False
        self.unused_row_log = []
        self._init_activation_counts()
        self.alert_width = ALERT_WIDTH
        self.parity_faults = []
        self.parity_rate = 0.0
        self.parity_rate_left = None
        # A stream of its own, so that parity draws leave the chip faults' draws unchanged
        self.parity_rng = random.Random(seed ^ 0x5A5A)
        self.pulses = []
        self.commands = []
        self.ignored_writes = set()
        self.read_faults = []
        self.read_losses = []
        self.timing_changes = []
        self.clear_stats()
        self.reset()

    # State

    def reset(self, keep_state=False):
        """Forget bursts in flight and, unless keep_state, bank state and
        timing history. Storage and the alert stay."""
        if not keep_state:
            self.open_rows = {}
            self.last = {}
            self.recent_acts = deque(maxlen=4)
            self.unused_rows = {}
        self.pending_reads = {}
        self.pending_writes = {}
        self.ignored_writes = set()
        self.slipped_beats = set()
        self.second_clock_of = None
        self.refresh_armed = False

    def schedule_timing(self, name, value, first_cycle):
        """Take value for name from the commands of first_cycle on. Every
        distance ending at such a command is then checked against it, also
        from a command driven before the change."""
        if name not in TIMING_REGISTERS:
            raise ValueError(f"unknown timing register {name}")
        self.timing_changes.append((first_cycle, name, value))

    def _apply_timing_changes(self, cycle):
        due = [change for change in self.timing_changes if change[0] <= cycle]
        if due:
            self.timing_changes = [change for change in self.timing_changes if change[0] > cycle]
            for _, name, value in sorted(due, key=lambda change: change[0]):
                self.timing[name] = value

    def clear_stats(self):
        self.stats = dict.fromkeys(("ACT", "RD", "WR", "PRE", "REF", "RFM", "MRW", "busy_clocks", "clocks"), 0)

    def refreshes_done(self):
        """Refreshes as the debt counts them: a REFab, or a round of four REFsb."""
        return (self.refresh_commands[Cmd.REFAB] - self.repeated_refreshes[Cmd.REFAB]
                + (self.refresh_commands[Cmd.REFSB] - self.repeated_refreshes[Cmd.REFSB]) // BANKS_PER_GROUP)

    def count_repeated_refresh(self, command):
        """A replayed refresh that had run before pays no debt a second time."""
        if command.cmd in self.repeated_refreshes:
            self.repeated_refreshes[command.cmd] += 1

    def utilization(self):
        return self.stats["busy_clocks"] / self.stats["clocks"] if self.stats["clocks"] else 0.0

    def _error(self, clock, message):
        self.errors.append(DimmError(clock, f"{self.name}: {message}"))

    # Refresh rule

    def arm_refresh_check(self, now_clock, limit=None):
        """Start checking that every bank index is refreshed within (limit + 1) x T_REFI."""
        if limit is not None:
            self.refresh_limit = limit
        self.refresh_armed = True
        self.last_refresh = [now_clock] * BANKS_PER_GROUP
        self.refresh_overdue = [False] * BANKS_PER_GROUP

    def disarm_refresh_check(self):
        self.refresh_armed = False

    def _check_refresh(self, now):
        if not self.refresh_armed:
            return
        if now - min(self.last_refresh) <= (self.refresh_limit + 1) * self.timing["T_REFI"]:
            return
        for index in range(BANKS_PER_GROUP):
            self._refresh_gap(now, index)

    def _refresh_gap(self, now, index):
        window = (self.refresh_limit + 1) * self.timing["T_REFI"]
        last = self.last_refresh[index]
        if now - last > window and not self.refresh_overdue[index]:
            self.refresh_overdue[index] = True
            self._error(
                now,
                f"bank index {index} not refreshed since DRAM clock {last}, "
                f"more than (limit {self.refresh_limit} + 1) x T_REFI = {window}",
            )

    def _refreshed(self, clock, indices):
        if not self.refresh_armed:
            return
        for index in indices:
            self._refresh_gap(clock, index)
            self.last_refresh[index] = clock
            self.refresh_overdue[index] = False

    # Rows opened for nothing

    def arm_unused_row_check(self):
        """Flag a REFab or REFsb that closes a row whose ACT had no RD or WR
        after it. Rows opened before the arming are not flagged."""
        self.unused_row_armed = True
        self.unused_rows = {}
        self.unused_row_log = []

    def disarm_unused_row_check(self):
        self.unused_row_armed = False

    def _close_unused_rows(self, clock, command, banks, text):
        for key in sorted(banks):
            opened = self.unused_rows.pop(key, None)
            if opened is not None and command.cmd in (Cmd.REFAB, Cmd.REFSB):
                self.unused_row_log.append((opened[0], clock))
                self._error(clock, f"{text} closes the row that {opened[1]} opened at DRAM clock "
                                   f"{opened[0]} with no RD or WR to it")

    # Faults, applied to read data only

    def inject_stuck_chip(self, chip, value):
        rs.check_chip(chip)
        if value not in (0, 1):
            raise ValueError("a chip sticks at 0 or 1")
        self.faults.append(("stuck", (chip, value), True))

    def inject_random_chip(self, chip):
        rs.check_chip(chip)
        self.faults.append(("random", (chip,), True))

    def inject_single_bit(self, chip, beat, bit, every_read=False):
        rs.check_chip(chip)
        if not 0 <= beat < rs.BEATS_PER_BURST or not 0 <= bit < rs.NIBBLE_W:
            raise ValueError("bit 0 to 3 of beat 0 to 15")
        self.faults.append(("bit", (chip, beat, bit), every_read))

    def inject_two_chips(self, chip_a, chip_b):
        rs.check_chip(chip_a)
        rs.check_chip(chip_b)
        if chip_a == chip_b:
            raise ValueError("two distinct chips")
        self.faults.append(("two", (chip_a, chip_b), True))

    def clear_faults(self):
        self.faults = []

    def _apply_faults(self, burst):
        for kind, args, _ in self.faults:
            if kind == "stuck":
                burst = rs.stuck_chip(burst, *args)
            elif kind == "random":
                burst = rs.random_chip(burst, *args, self.rng)
            elif kind == "bit":
                burst = rs.flip_bit(burst, *args)
            else:
                burst = rs.two_chip_error(burst, *args, self.rng)
        self.faults = [fault for fault in self.faults if fault[2]]
        return burst

    # Command parity errors

    @staticmethod
    def _pulse_width(width):
        width = ALERT_WIDTH if width is None else width
        if width < MIN_ALERT_WIDTH:
            raise ValueError(f"the alert stays low for at least {MIN_ALERT_WIDTH} cycles")
        return width

    def inject_parity_error(self, match=None, skip=0, count=1, width=None):
        """Give a parity error to count commands that match accepts, after
        skip matching ones have passed. match(command, cycle, slot) defaults
        to every command. Commands that an alert drops anyway never match."""
        self.parity_faults.append(_ParityFault(match, skip, count, self._pulse_width(width)))

    def set_parity_rate(self, rate, width=None, limit=None):
        """Give each executed command a parity error with probability rate,
        at most limit times."""
        self.parity_rate = rate
        self.parity_rate_left = limit
        self.alert_width = self._pulse_width(width)

    def clear_parity_errors(self):
        self.parity_faults = []
        self.parity_rate = 0.0

    def hold_alert(self, first_cycle, cycles=None):
        """Pull the alert low from first_cycle for cycles, or for ever with
        None. Every command that starts while it is low is dropped."""
        if cycles is not None and cycles < 1:
            raise ValueError("a held alert lasts at least one cycle")
        last = None if cycles is None else first_cycle + cycles - 1
        self.pulses.append(AlertPulse(first_cycle, last, SLOTS_PER_CYCLE * first_cycle))

    def release_alert(self, cycle):
        """End every alert held for ever, so that it is high again from cycle."""
        for pulse in self.pulses:
            if pulse.last is None:
                pulse.last = max(pulse.first, cycle - 1)

    def alert_low(self, cycle):
        return any(pulse.covers(cycle) for pulse in self.pulses)

    def alert_falls(self, up_to=None):
        """Cycles in which the alert goes low after being high, up to up_to."""
        spans = sorted((pulse.first, math.inf if pulse.last is None else pulse.last) for pulse in self.pulses)
        falls = []
        end = None
        for first, last in spans:
            if up_to is not None and first > up_to:
                break
            if end is None or first > end + 1:
                falls.append(first)
                end = last
            else:
                end = max(end, last)
        return falls

    def dropped(self):
        return [record for record in self.commands if not record.executed]

    def executed(self):
        return [record for record in self.commands if record.executed]

    def _dropped_by_alert(self, clock):
        return any(pulse.drops(clock) for pulse in self.pulses)

    def _parity_error(self, command, cycle, slot):
        for fault in self.parity_faults:
            if fault.match is not None and not fault.match(command, cycle, slot):
                continue
            if fault.skip:
                fault.skip -= 1
                continue
            fault.count -= 1
            if fault.count == 0:
                self.parity_faults.remove(fault)
            return fault.width
        if self.parity_rate and self.parity_rate_left != 0 and self.parity_rng.random() < self.parity_rate:
            if self.parity_rate_left is not None:
                self.parity_rate_left -= 1
            return self.alert_width
        return None

    def _raise_alert(self, record, width):
        first = (record.clock + ALERT_LATENCY_CLOCKS) // SLOTS_PER_CYCLE
        self.pulses.append(AlertPulse(first, first + width - 1, record.clock, record))

    # Lost and slipped read beats

    def lose_read_beats(self, kind, match=None, skip=0, count=1):
        """Give count RDs that match accepts, after skip matching ones, a
        fault of their burst with no alert: "first" or "second" drops that
        half, "all" drops every beat, and "slip" returns the whole burst one
        cycle late. count None hits every matching RD. match(command, cycle,
        slot) defaults to every RD."""
        if kind not in READ_FAULTS:
            raise ValueError(f"a read fault is one of {READ_FAULTS}")
        if count is not None and count < 1:
            raise ValueError("a read fault hits at least one RD")
        self.read_faults.append(_ReadFault(kind, match, skip, count))

    def slip_reads(self, match=None, skip=0, count=1):
        self.lose_read_beats("slip", match, skip, count)

    def clear_read_faults(self):
        self.read_faults = []

    def _read_fault(self, command, cycle, slot):
        for fault in self.read_faults:
            if fault.match is not None and not fault.match(command, cycle, slot):
                continue
            if fault.skip:
                fault.skip -= 1
                continue
            if fault.count is not None:
                fault.count -= 1
                if fault.count == 0:
                    self.read_faults.remove(fault)
            return fault.kind
        return None

    # Backdoor

    def backdoor_read(self, bg, bank, row, col):
        burst = self.storage.get((bg, bank, row, col))
        return list(burst) if burst is not None else None

    def backdoor_write(self, bg, bank, row, col, burst):
        burst = tuple(burst)
        if len(burst) != rs.BEATS_PER_BURST or any(beat >> BEAT_W for beat in burst):
            raise ValueError("a burst is 16 beats of 40 bits")
        self.storage[(bg, bank, row, col)] = burst

    # One controller cycle

    def observe(self, cycle, slots, wrdata=None, wrdata_en=0):
        """Take the commands and write beats that the controller drove in `cycle`."""
        self.stats["clocks"] += SLOTS_PER_CYCLE
        if self.timing_changes:
            self._apply_timing_changes(cycle)
        self._capture_writes(cycle, wrdata or [0] * BEATS_PER_CYCLE, wrdata_en)
        self._decode(cycle, slots)
        self._check_refresh(SLOTS_PER_CYCLE * cycle + SLOTS_PER_CYCLE - 1)

    def inject_unexpected_burst(self, cycle):
        """Drive a burst of read beats in cycle and the next with no RD behind it."""
        for beat in range(2 * BEATS_PER_CYCLE):
            self.pending_reads[(cycle + beat // BEATS_PER_CYCLE, beat % BEATS_PER_CYCLE)] = 0

    def read_beats(self, cycle):
        """Read beats and valid bits that the DIMM drives in `cycle`."""
        beats = [0] * BEATS_PER_CYCLE
        if not self.pending_reads and not self.slipped_beats:
            return beats, 0
        valid = 0
        for beat in range(BEATS_PER_CYCLE):
            self.slipped_beats.discard((cycle, beat))
            value = self.pending_reads.pop((cycle, beat), None)
            if value is not None:
                beats[beat] = value
                valid |= 1 << beat
        self.stats["busy_clocks"] += sum(1 for pair in range(SLOTS_PER_CYCLE) if (valid >> (2 * pair)) & 3)
        return beats, valid

    def _capture_writes(self, cycle, wrdata, wrdata_en):
        if not wrdata_en and not self.pending_writes and not self.ignored_writes:
            return
        busy = set()
        for beat in range(BEATS_PER_CYCLE):
            clock = SLOTS_PER_CYCLE * cycle + beat // 2
            enabled = (wrdata_en >> beat) & 1
            expected = self.pending_writes.pop((cycle, beat), None)
            if enabled:
                busy.add(beat // 2)
            if expected is None:
                if (cycle, beat) in self.ignored_writes:
                    self.ignored_writes.discard((cycle, beat))
                elif enabled:
                    self._error(clock, f"write beat {beat} of cycle {cycle} enabled without a WR")
                continue
            burst, index = expected
            if enabled and wrdata[beat] is None:
                self._error(clock, f"write beat {index} of {burst.command} at DRAM clock {burst.clock} unknown")
            elif enabled:
                burst.beats[index] = wrdata[beat]
            else:
                self._error(clock, f"write beat {index} of {burst.command} at DRAM clock {burst.clock} missing")
            burst.remaining -= 1
            if burst.remaining == 0 and burst.location is not None:
                self.storage[burst.location] = tuple(value or 0 for value in burst.beats)
        self.stats["busy_clocks"] += len(busy)

    # Commands

    def _decode(self, cycle, slots):
        banks_of_cycle = set()
        for slot, command in enumerate(slots):
            clock = SLOTS_PER_CYCLE * cycle + slot
            if self.second_clock_of is not None:
                first = self.second_clock_of
                self.second_clock_of = None
                if command.cmd != Cmd.NOP:
                    self._error(clock, f"{command} in the second clock of {first}")
                continue
            if command.cmd == Cmd.NOP:
                continue
            if command.cmd > max(Cmd):
                self._error(clock, f"unknown command code {command.cmd}")
                continue
            if command.cmd in TWO_CLOCK_CMDS:
                self.second_clock_of = command
                if slot == SLOTS_PER_CYCLE - 1:
                    self._error(clock, f"{command} starts in slot 3")
            if not self.powered:
                self._error(clock, f"{command} before init complete")
            if command.rank != 0:
                self._error(clock, f"{command} to rank {command.rank}")

            # Parity and alert drops
            record = CommandRecord(cycle, slot, command, True)
            self.commands.append(record)
            if self._dropped_by_alert(clock):
                record.executed = False
                record.cause = "alert"
            else:
                width = self._parity_error(command, cycle, slot)
                if width is not None:
                    record.executed = False
                    record.cause = "parity"
                    self._raise_alert(record, width)
            if not record.executed:
                if command.cmd == Cmd.WR:
                    self._ignore_write(clock)
                continue

            banks = self._banks_of(command)
            shared = banks & banks_of_cycle
            if shared:
                self._error(clock, f"{command} shares {self._bank_text(shared)} with another command of its cycle")
            banks_of_cycle |= banks
            self._execute(clock, command)

    @staticmethod
    def _banks_of(command):
        if command.cmd in (Cmd.ACT, Cmd.RD, Cmd.WR, Cmd.PRE):
            return {(command.bg, command.bank)}
        if command.cmd in (Cmd.PRESB, Cmd.REFSB, Cmd.RFMSB):
            return {(bg, command.bank) for bg in range(NUM_BANK_GROUPS)}
        if command.cmd in (Cmd.PREAB, Cmd.REFAB, Cmd.RFMAB):
            return set(ALL_BANKS)
        return set()

    @staticmethod
    def _bank_text(banks):
        return ", ".join(f"bg{bg} bank{bank}" for bg, bank in sorted(banks))

    def _since(self, clock, command, key, minimum, rule):
        """Check the distance from the last command recorded under `key`."""
        previous = self.last.get(key)
        if previous is None:
            return
        previous_clock, previous_command = previous
        if clock - previous_clock < minimum:
            self._error(
                clock,
                f"{rule}: {command} {clock - previous_clock} nCK after {previous_command} "
                f"at DRAM clock {previous_clock}, needs {minimum}",
            )

    def _execute(self, clock, command):
        t = self.timing
        code = command.cmd
        text = str(command)
        record = (clock, text)

        if code != Cmd.MRW:
            self._since(clock, text, "MRW", t["T_MRD"], "T_MRD")
        self._since(clock, text, "REFAB", t["T_RFC"], "T_RFC")

        if code == Cmd.ACT:
            self._activate(clock, command, record)
        elif code in (Cmd.RD, Cmd.WR):
            self._column(clock, command, record)
        elif code in PRECHARGES:
            self._precharge(clock, command, record)
        elif code in ALL_BANK_REFRESHES or code in SAME_BANK_REFRESHES:
            self._refresh(clock, command, record)
        else:
            self._since(clock, text, "MRW", t["T_MRW"], "T_MRW")
            self.last["MRW"] = record
            self.stats["MRW"] += 1

    def _activate(self, clock, command, record):
        t = self.timing
        text = record[1]
        key = (command.bg, command.bank)
        if self.open_rows.get(key) is not None:
            self._error(clock, f"{text} to an open bank (row 0x{self.open_rows[key]:x})")
        self._since(clock, text, ("CLOSE", key), t["T_RP"], "T_RP")
        self._since(clock, text, ("ACT", key), t["T_RC"], "T_RC")
        for bg in range(NUM_BANK_GROUPS):
            if bg == command.bg:
                self._since(clock, text, ("ACT_BG", bg), t["T_RRD_L"], "T_RRD_L")
            else:
                self._since(clock, text, ("ACT_BG", bg), t["T_RRD_S"], "T_RRD_S")
        if len(self.recent_acts) == 4 and clock - self.recent_acts[0][0] < t["T_FAW"]:
            self._error(
                clock,
                f"T_FAW: {text} is the fifth ACT since DRAM clock {self.recent_acts[0][0]}, "
                f"window {t['T_FAW']}",
            )
        for index in range(BANKS_PER_GROUP):
            if index == command.bank:
                self._since(clock, text, ("REFSB", index), t["T_RFCSB"], "T_RFCSB")
            else:
                self._since(clock, text, ("REFSB", index), t["T_REFSBRD"], "T_REFSBRD")

        self.open_rows[key] = command.row
        if self.unused_row_armed:
            self.unused_rows[key] = record
        self.last[("ACT", key)] = record
        self.last[("ACT_BG", command.bg)] = record
        self.recent_acts.append(record)
        self.stats["ACT"] += 1
        self._count_activation(clock, command, text)

    def _column(self, clock, command, record):
        t = self.timing
        text = record[1]
        key = (command.bg, command.bank)
        row = self.open_rows.get(key)
        if row is None:
            self._error(clock, f"{text} to a closed bank")
        self._since(clock, text, ("ACT", key), t["T_RCD"], "T_RCD")
        self.unused_rows.pop(key, None)
        same_group = {bg: bg == command.bg for bg in range(NUM_BANK_GROUPS)}

        if command.cmd == Cmd.RD:
            for bg, same in same_group.items():
                self._since(clock, text, ("RD_BG", bg), t["T_CCD_L"] if same else t["T_CCD_S"],
                            "T_CCD_L" if same else "T_CCD_S")
                wtr = "T_WTR_L" if same else "T_WTR_S"
                self._since(clock, text, ("WR_BG", bg), t["T_CWL"] + BURST_CLOCKS + t[wtr], wtr)
            location = (command.bg, command.bank, row, command.col)
            burst = self.storage.get(location, ZERO_BURST)
            cycle, slot = divmod(clock, SLOTS_PER_CYCLE)
            fault = self._read_fault(command, cycle, slot)
            if fault is not None:
                self.read_losses.append(ReadLoss(cycle, slot, command, None if row is None else location, fault))
            self._schedule_read(clock, text, self._apply_faults(list(burst)), fault)
            self.last[("RD", key)] = record
            self.last[("RD_BG", command.bg)] = record
            self.last["RD"] = record
            self.stats["RD"] += 1
        else:
            for bg, same in same_group.items():
                self._since(clock, text, ("WR_BG", bg), t["T_CCD_L_WR"] if same else t["T_CCD_S"],
                            "T_CCD_L_WR" if same else "T_CCD_S")
            self._since(clock, text, "RD", t["T_RTW"], "T_RTW")
            location = None if row is None else (command.bg, command.bank, row, command.col)
            self._schedule_write(clock, text, location)
            self.last[("WR", key)] = record
            self.last[("WR_BG", command.bg)] = record
            self.stats["WR"] += 1

    def _schedule_read(self, clock, text, burst, fault=None):
        start = clock + self.timing["T_CL"]
        for index, value in enumerate(burst):
            if fault == "all" or (fault == "first" and index < HALF_BURST) or \
                    (fault == "second" and index >= HALF_BURST):
                continue
            cycle, beat = _beat_slot(start, index)
            # A slipped beat takes the place of the beat of the next burst
            # that it meets, as it would on the bus
            if fault == "slip":
                place = (cycle + 1, beat)
                self.slipped_beats.add(place)
                if place in self.pending_writes:
                    self._error(clock, f"data bus conflict: slipped beat {index} of {text} meets a write beat")
            else:
                place = (cycle, beat)
                if place in self.slipped_beats:
                    continue
                if place in self.pending_reads or place in self.pending_writes:
                    self._error(clock, f"data bus conflict: beat {index} of {text} at DRAM clock {start + index // 2}")
            self.pending_reads[place] = value

    def _schedule_write(self, clock, text, location):
        start = clock + self.timing["T_CWL"]
        burst = _WriteBurst(text, clock, location, [None] * rs.BEATS_PER_BURST)
        for index in range(rs.BEATS_PER_BURST):
            place = _beat_slot(start, index)
            if place in self.pending_reads or place in self.pending_writes:
                self._error(clock, f"data bus conflict: beat {index} of {text} at DRAM clock {start + index // 2}")
            self.pending_writes[place] = (burst, index)

    def _ignore_write(self, clock):
        start = clock + self.timing["T_CWL"]
        for index in range(rs.BEATS_PER_BURST):
            self.ignored_writes.add(_beat_slot(start, index))

    def _precharge(self, clock, command, record):
        t = self.timing
        text = record[1]
        for key in sorted(self._banks_of(command)):
            if self.open_rows.get(key) is None:
                continue
            self._since(clock, text, ("ACT", key), t["T_RAS"], "T_RAS")
            self._since(clock, text, ("RD", key), t["T_RTP"], "T_RTP")
            self._since(clock, text, ("WR", key), t["T_CWL"] + BURST_CLOCKS + t["T_WR"], "T_WR")
            self.open_rows[key] = None
            self.last[("CLOSE", key)] = record
        self.stats["PRE"] += 1

    def _refresh(self, clock, command, record):
        t = self.timing
        text = record[1]
        banks = self._banks_of(command)
        still_open = {key for key in banks if self.open_rows.get(key) is not None}
        if still_open:
            self._error(clock, f"{text} with {self._bank_text(still_open)} open")
        for key in sorted(banks):
            self._since(clock, text, ("CLOSE", key), t["T_RP"], "T_RP")
        indices = sorted({bank for _, bank in banks})
        for index in range(BANKS_PER_GROUP):
            if index in indices:
                self._since(clock, text, ("REFSB", index), t["T_RFCSB"], "T_RFCSB")
            elif command.cmd in SAME_BANK_REFRESHES:
                self._since(clock, text, ("REFSB", index), t["T_REFSBRD"], "T_REFSBRD")

        self._close_unused_rows(clock, command, banks, text)
        if command.cmd in ALL_BANK_REFRESHES:
            self.last["REFAB"] = record
        else:
            self.last[("REFSB", command.bank)] = record
        if command.cmd in (Cmd.REFAB, Cmd.REFSB):
            self._refreshed(clock, indices)
            self.stats["REF"] += 1
            self.refresh_commands[command.cmd] += 1
            self.refresh_log.append((clock, command.cmd))
        else:
            self.stats["RFM"] += 1
        self._lower_activation_counts(clock, command, banks)

    # Rolling activation counts and activations per row

    def _init_activation_counts(self):
        self.raa_armed = False
        self.raa_settings = None
        self.raa = dict.fromkeys(ALL_BANKS, 0)
        self.raa_highest = 0
        self.row_activations = Counter()
        self.row_activations_since_rfm = Counter()
        self.row_activations_peak = Counter()
        self.rfm_log = []

    def arm_raa_check(self, initial, maximum, decrement):
        """Count the rolling activations of every bank from 0, and flag an ACT
        to a bank whose count is at or above maximum. The controller holds
        only the ACTs that it places, so an alert recovery's ACTs would be
        flagged too."""
        self.raa_armed = True
        self.raa_settings = (initial, maximum, decrement)
        self.raa = dict.fromkeys(ALL_BANKS, 0)
        self.raa_highest = 0

    def disarm_raa_check(self):
        self.raa_armed = False

    def _count_activation(self, clock, command, text):
        row_key = (command.bg, command.bank, command.row)
        self.row_activations[row_key] += 1
        self.row_activations_since_rfm[row_key] += 1
        since = self.row_activations_since_rfm[row_key]
        if since > self.row_activations_peak[row_key]:
            self.row_activations_peak[row_key] = since
        if not self.raa_armed:
            return
        key = (command.bg, command.bank)
        maximum = self.raa_settings[1]
        if self.raa[key] >= maximum:
            self._error(clock, f"{text} with the rolling activation count of bg{key[0]} bank{key[1]} "
                               f"at {self.raa[key]}, maximum {maximum}")
        self.raa[key] = min(self.raa[key] + 1, RAA_MAX)
        self.raa_highest = max(self.raa_highest, self.raa[key])

    def _lower_activation_counts(self, clock, command, banks):
        if command.cmd in RFMS:
            self.rfm_log.append((clock, command.cmd, command.bank))
            for row_key in self.row_activations_since_rfm:
                if (row_key[0], row_key[1]) in banks:
                    self.row_activations_since_rfm[row_key] = 0
        if not self.raa_armed:
            return
        initial, _, decrement = self.raa_settings
        amount = initial if command.cmd in RFMS else decrement
        for key in banks:
            self.raa[key] = max(self.raa[key] - amount, 0)

    def rows_past(self, limit):
        """Rows that had more than limit ACTs between two RFMs covering their bank."""
        return {row_key: peak for row_key, peak in self.row_activations_peak.items() if peak > limit}


class _PhyBus:
    """The PHY inputs of the top, shared by the models of every subchannel.

    The inputs are packed arrays over all subchannels, so each model updates its
    own element here and the vector is written back when it changes. The
    outputs are read once per cycle for all models.
    """

    _buses = {}

    @classmethod
    def of(cls, dut):
        bus = cls._buses.get(id(dut))
        if bus is None or bus.dut is not dut:
            bus = cls(dut)
            cls._buses[id(dut)] = bus
        else:
            # A test may have driven the inputs itself since the last model
            # was built, so the next write goes out in full.
            bus.written = {}
        return bus

    def __init__(self, dut):
        self.dut = dut
        self.subchannels = len(dut.mc_phy_cmd_o) // SLOTS_W
        self.rddata = 0
        self.rddata_valid = 0
        self.alert_n = (1 << self.subchannels) - 1
        self.init_complete = 0
        self.inputs = (dut.phy_mc_rddata_i, dut.phy_mc_rddata_valid_i, dut.phy_mc_alert_n_i,
                       dut.phy_mc_init_complete_i)
        self.rst_n = dut.rst_n
        self.cmd = dut.mc_phy_cmd_o
        self.wrdata_en = dut.mc_phy_wrdata_en_o
        self.wrdata = dut.mc_phy_wrdata_o
        self.written = {}
        self.sampled_at = None
        self.write()

    def drive(self, index, beats, valid, init_complete, alert_n=True):
        if valid or self.rddata:
            self.rddata = set_element(self.rddata, index, BEATS_W, pack_beats(beats))
        self.rddata_valid = set_element(self.rddata_valid, index, BEATS_PER_CYCLE, valid)
        self.init_complete = set_element(self.init_complete, index, 1, int(init_complete))
        self.alert_n = set_element(self.alert_n, index, 1, int(alert_n))
        self.write()

    def write(self):
        values = (self.rddata, self.rddata_valid, self.alert_n, self.init_complete)
        for handle, value in zip(self.inputs, values):
            if self.written.get(handle) != value:
                self.written[handle] = value
                handle.value = value

    def sample(self):
        """Reset, commands and write enables of the current cycle, read once
        for every model. The write data is read on first use."""
        now = get_sim_time("step")
        if self.sampled_at != now:
            self.sampled_at = now
            self.in_reset = str(self.rst_n.value) != "1"
            self.cmd_sample = _Sample(self.cmd.value)
            self.enable_sample = _Sample(self.wrdata_en.value)
            self.data_sample = None
        return self

    def data(self):
        if self.data_sample is None:
            self.data_sample = _Sample(self.wrdata.value)
        return self.data_sample


class _Sample:
    """A packed output as read from the simulator, with its integer value
    or None if it holds X or Z."""

    __slots__ = ("value", "unsigned")

    def __init__(self, value):
        self.value = value
        try:
            self.unsigned = value.to_unsigned()
        except ValueError:
            self.unsigned = None

    def element(self, index, width):
        if self.unsigned is not None:
            return get_element(self.unsigned, index, width)
        return _element_bits(str(self.value), index, width)


def _element_bits(bits, index, width):
    low = len(bits) - (index + 1) * width
    element = bits[low : low + width]
    if any(bit not in "01" for bit in element):
        return None
    return int(element, 2)


def _element(value, index, width):
    """Element of a packed array read from the simulator, or None if it holds X or Z."""
    # Converting first and falling back on X or Z is far cheaper than asking
    # whether the whole vector resolves.
    try:
        return get_element(value.to_unsigned(), index, width)
    except ValueError:
        pass
    return _element_bits(str(value), index, width)


def _beats(sample, index):
    """Write beats of one subchannel, None for a beat that holds X or Z."""
    element = sample.element(index, BEATS_W)
    if element is not None:
        return unpack_beats(element)
    bits = str(sample.value)
    low = len(bits) - (index + 1) * BEATS_W
    element = bits[low : low + BEATS_W]
    beats = []
    for beat in range(BEATS_PER_CYCLE):
        text = element[len(element) - (beat + 1) * BEAT_W : len(element) - beat * BEAT_W]
        beats.append(int(text, 2) if all(bit in "01" for bit in text) else None)
    return beats


class DimmModel(DimmCore):
    """DIMM of subchannel `index`, attached to the PHY ports of the top."""

    def __init__(self, dut, index, timing=None, clock_period_ns=2.5, *, init_delay_cycles=16,
                 refresh_limit=8, seed=None):
        if seed is None:
            seed = cocotb.RANDOM_SEED + index
        super().__init__(timing, refresh_limit, seed, name=f"subchannel {index}")
        self.dut = dut
        self.index = index
        self.clock_period_ns = clock_period_ns
        self.init_delay_cycles = init_delay_cycles
        self.bus = _PhyBus.of(dut)
        if not 0 <= index < self.bus.subchannels:
            raise ValueError(f"the top has {self.bus.subchannels} subchannels")
        self.cycle = 0
        self.cycles_out_of_reset = 0
        self.keep_state_over_reset = False
        self.task = None

    def start(self):
        if self.task is None:
            self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def set_init_delay(self, cycles):
        self.init_delay_cycles = cycles

    def arm_refresh_check(self, limit=None):
        super().arm_refresh_check(SLOTS_PER_CYCLE * self.cycle, limit)

    def clock_time_ns(self, clock):
        return clock * self.clock_period_ns / SLOTS_PER_CYCLE

    def error_report(self):
        return "\n".join(f"{error} ({self.clock_time_ns(error.clock):.2f} ns after start)" for error in self.errors)

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            beats, valid = self.read_beats(self.cycle)
            self.bus.drive(self.index, beats, valid, self.powered, not self.alert_low(self.cycle))

            await ReadOnly()
            if self.bus.sample().in_reset:
                self.reset(self.keep_state_over_reset)
                self.powered = False
                self.cycles_out_of_reset = 0
            else:
                self.cycles_out_of_reset += 1
                if self.cycles_out_of_reset >= self.init_delay_cycles:
                    self.powered = True
            self._sample()
            self.cycle += 1

    def _sample(self):
        bus = self.bus.sample()
        slots = bus.cmd_sample.element(self.index, SLOTS_W)
        enables = bus.enable_sample.element(self.index, BEATS_PER_CYCLE)
        # Write data counts only where its enable is set
        wrdata = _beats(bus.data(), self.index) if enables != 0 else None
        if slots is None or enables is None:
            if not bus.in_reset:
                self._error(SLOTS_PER_CYCLE * self.cycle, "unknown value on the command or write enable outputs")
            slots = 0
            enables = 0
        self.observe(self.cycle, unpack_slots(slots), wrdata, enables)
