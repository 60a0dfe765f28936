"""Scheduler unit tests against a queue model and our own DRAM timing checker."""

import math
import os
import random
from collections import Counter, deque
from dataclasses import dataclass, field
from enum import IntEnum

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from mch_tb.phy_fields import CMD_W, TWO_CLOCK_CMDS, Cmd, unpack_cmd

CLOCK_PS = 2500
NUM_BANK_GROUPS = 8
BANKS_PER_GROUP = 4
RET_SLOTS = 16
BURST_CLOCKS = 8

# Register reset values of the timing table, in mch_timing_cfg_t order
TIMING_NAMES = (
    "t_cl", "t_cwl", "t_rcd", "t_rp", "t_ras", "t_rc", "t_rrd_s", "t_rrd_l", "t_faw",
    "t_ccd_s", "t_ccd_l", "t_ccd_l_wr", "t_wtr_s", "t_wtr_l", "t_rtw", "t_rtp", "t_wr",
    "t_mrd", "t_mrw", "t_rfc", "t_rfcsb", "t_refsbrd", "t_refi",
)
RESET_TIMING = dict(zip(TIMING_NAMES, (
    26, 24, 26, 26, 52, 78, 8, 8, 32, 8, 8, 32, 4, 16, 12, 12, 48, 23, 8, 472, 208, 48, 6240,
)))
TIMING_FIELDS = tuple((name, 16 if name == "t_refi" else 10) for name in TIMING_NAMES)
RESET_WR_HIGH = 24
RESET_WR_LOW = 8
RESET_AGE_CAP = 160
LONG_AGE_CAP = 512

# Bit layouts, first field most significant
CAND_FIELDS = (("ready", 1), ("aged", 1), ("host", 4), ("bg", 3), ("bank", 2), ("row", 16),
               ("col", 7))
SCHED_CMD_FIELDS = (("valid", 1), ("slot", 2), ("cmd", CMD_W), ("src", 2), ("index", 5),
                    ("ret_slot", 4), ("host", 4))
ISSUE_FIELDS = (("valid", 1), ("src", 2), ("index", 5), ("ret_slot", 4))
REF_FIELDS = (("valid", 1), ("force_now", 1), ("all_bank", 1), ("rfm", 1), ("bank", 2))
SCHED_CFG_FIELDS = (("wr_high", 6), ("wr_low", 6), ("age_cap", 16))
HOT_ROW_FIELDS = (("valid", 1), ("bg", 3), ("bank", 2), ("row", 16))
HOT_ROW_W = 22
HOT_PLACES = 4
RAA_FIELDS = (("initial", 10), ("max", 10), ("ref_decrement", 10))
RFM_FIELDS = (("valid", 1), ("all_bank", 1), ("bg", 3), ("bank", 2))

# Cycles from a registered input change to the first placement that must honour it.
# The scheduler registers its inputs and then selects and places in two more stages.
PIPE_LATENCY = 4

# The stall is not registered. It drops what stage 2 picks in its own cycle,
# so the outputs go quiet one cycle after it is driven.
STALL_LATENCY = 1

COLUMN_CMDS = frozenset({Cmd.RD, Cmd.WR})
PRECHARGES = frozenset({Cmd.PRE, Cmd.PREAB, Cmd.PRESB})
REFRESHES = frozenset({Cmd.REFAB, Cmd.REFSB, Cmd.RFMAB, Cmd.RFMSB})
ALL_BANKS = frozenset((bg, bank) for bg in range(NUM_BANK_GROUPS)
                      for bank in range(BANKS_PER_GROUP))


class Src(IntEnum):
    RQ = 0
    WQ_WR = 1
    WQ_MRD = 2
    NONE = 3


def field_width(fields):
    return sum(width for _, width in fields)


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = int(values.get(name, 0))
        assert 0 <= value < (1 << width), f"{name}={value} does not fit in {width} bits"
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


CAND_W = field_width(CAND_FIELDS)
SCHED_CMD_W = field_width(SCHED_CMD_FIELDS)


def dram_clock(cycle, slot):
    return 4 * (cycle + 1) + slot


def banks_of(command):
    code = command.cmd
    if code in (Cmd.ACT, Cmd.RD, Cmd.WR, Cmd.PRE):
        return frozenset({(command.bg, command.bank)})
    if code in (Cmd.PRESB, Cmd.REFSB, Cmd.RFMSB):
        return frozenset((bg, command.bank) for bg in range(NUM_BANK_GROUPS))
    return ALL_BANKS


@dataclass(frozen=True)
class Addr:
    bg: int
    bank: int
    row: int
    col: int

    def __str__(self):
        return f"bg{self.bg} bank{self.bank} row 0x{self.row:x} col {self.col}"


# DRAM timing and bank state

class TimingChecker:
    """Checks every rule of the timing table and the bank state at DRAM clock resolution."""

    def __init__(self, timing):
        self.t = dict(timing)
        self.reset()

    def reset(self):
        self.open_row = {}
        self.last_act = {}
        self.last_close = {}
        self.last_rd = {}
        self.last_wr = {}
        self.last_act_group = {}
        self.last_rd_group = {}
        self.last_wr_group = {}
        self.last_rd_any = None
        self.recent_acts = deque(maxlen=4)
        self.last_refab = None
        self.last_refsb = {}
        self.last_refsb_any = None
        self.last_mrw = None
        self.last_precharge = {}
        self.idle_precharges = 0
        self.close_refreshes = 0

    def check(self, clock, command, row=None):
        """Return the rules that command breaks at clock, then apply it."""
        t = self.t
        errors = []

        def need(rule, since, minimum):
            if since is not None and clock - since < minimum:
                errors.append(f"{rule} {clock - since} nCK after clock {since}, needs {minimum}")

        code = command.cmd
        key = (command.bg, command.bank)
        need("tRFC", self.last_refab, t["t_rfc"])
        if code == Cmd.MRW:
            need("tMRW", self.last_mrw, t["t_mrw"])
        else:
            need("tMRD", self.last_mrw, t["t_mrd"])

        if code == Cmd.ACT:
            if key in self.open_row:
                errors.append("ACT to an open bank")
            need("tRC", self.last_act.get(key), t["t_rc"])
            need("tRP", self.last_close.get(key), t["t_rp"])
            for group, since in self.last_act_group.items():
                if group == command.bg:
                    need("tRRD_L", since, t["t_rrd_l"])
                else:
                    need("tRRD_S", since, t["t_rrd_s"])
            if len(self.recent_acts) == 4:
                need("tFAW", self.recent_acts[0], t["t_faw"])
            for index, since in self.last_refsb.items():
                if index == command.bank:
                    need("tRFCSB", since, t["t_rfcsb"])
                else:
                    need("tREFSBRD", since, t["t_refsbrd"])
            self.open_row[key] = command.row
            self.last_act[key] = clock
            self.last_act_group[command.bg] = clock
            self.recent_acts.append(clock)

        elif code in COLUMN_CMDS:
            if key not in self.open_row:
                errors.append("column command to a closed bank")
            elif row is not None and self.open_row[key] != row:
                errors.append(f"open row 0x{self.open_row[key]:x} but the entry wants 0x{row:x}")
            need("tRCD", self.last_act.get(key), t["t_rcd"])
            if code == Cmd.RD:
                for group, since in self.last_rd_group.items():
                    need("tCCD_L" if group == command.bg else "tCCD_S", since,
                         t["t_ccd_l"] if group == command.bg else t["t_ccd_s"])
                for group, since in self.last_wr_group.items():
                    wtr = t["t_wtr_l"] if group == command.bg else t["t_wtr_s"]
                    need("tWTR_L" if group == command.bg else "tWTR_S", since,
                         t["t_cwl"] + BURST_CLOCKS + wtr)
                self.last_rd[key] = clock
                self.last_rd_group[command.bg] = clock
                self.last_rd_any = clock
            else:
                for group, since in self.last_wr_group.items():
                    need("tCCD_L_WR" if group == command.bg else "tCCD_S", since,
                         t["t_ccd_l_wr"] if group == command.bg else t["t_ccd_s"])
                need("tRTW", self.last_rd_any, t["t_rtw"])
                self.last_wr[key] = clock
                self.last_wr_group[command.bg] = clock

        elif code in PRECHARGES:
            closed = 0
            for bank in sorted(banks_of(command)):
                self.last_precharge[bank] = clock
                if bank not in self.open_row:
                    continue
                need(f"tRAS {bank}", self.last_act.get(bank), t["t_ras"])
                need(f"tRTP {bank}", self.last_rd.get(bank), t["t_rtp"])
                need(f"tWR {bank}", self.last_wr.get(bank), t["t_cwl"] + BURST_CLOCKS + t["t_wr"])
                del self.open_row[bank]
                self.last_close[bank] = clock
                closed += 1
            if not closed:
                self.idle_precharges += 1

        elif code in REFRESHES:
            banks = banks_of(command)
            still_open = sorted(bank for bank in banks if bank in self.open_row)
            if still_open:
                errors.append(f"refresh with open banks {still_open}")
            latest_close = max((self.last_close[bank] for bank in banks if bank in self.last_close),
                               default=None)
            need("tRP", latest_close, t["t_rp"])
            # A precharge of banks that were already closed sets no tRP here, but we count
            # refreshes that a reading of tRP from every precharge would reject.
            latest_precharge = max((self.last_precharge[bank] for bank in banks
                                    if bank in self.last_precharge), default=None)
            if latest_precharge is not None and clock - latest_precharge < t["t_rp"]:
                self.close_refreshes += 1
            indices = {bank for _, bank in banks}
            for index in indices:
                need("tRFCSB", self.last_refsb.get(index), t["t_rfcsb"])
            if code in (Cmd.REFAB, Cmd.RFMAB):
                self.last_refab = clock
            else:
                need("tREFSBRD", self.last_refsb_any, t["t_refsbrd"])
                self.last_refsb[command.bank] = clock
                self.last_refsb_any = clock

        elif code == Cmd.MRW:
            self.last_mrw = clock

        return errors


# Read return buffer

class ReturnBuffer:
    """Free return slots as the read path shows them, with RD ownership and forward holds."""

    def __init__(self, rng, hold=(8, 40), forward_rate=0.0):
        self.rng = rng
        self.hold = hold
        self.forward_rate = forward_rate
        self.reset()

    def reset(self):
        self.owner = [None] * RET_SLOTS
        self.release = [0] * RET_SLOTS
        self.shown = {}
        self.pinned = set()

    def drive(self, cycle):
        for slot in range(RET_SLOTS):
            if self.owner[slot] is not None and self.release[slot] <= cycle:
                self.owner[slot] = None
        if self.forward_rate and self.rng.random() < self.forward_rate:
            free = [s for s in range(RET_SLOTS) if self.owner[s] is None and s not in self.pinned]
            if free:
                slot = self.rng.choice(free)
                self.owner[slot] = "forward"
                self.release[slot] = cycle + self.rng.randint(3, 20)
        vector = 0
        for slot in range(RET_SLOTS):
            if self.owner[slot] is None and slot not in self.pinned:
                vector |= 1 << slot
        self.shown[cycle] = vector
        self.shown.pop(cycle - 4, None)
        return vector

    def name(self, cycle, slot):
        """An RD at cycle names slot. Return an error text or None."""
        shown = any(self.shown.get(cycle - lag, 0) >> slot & 1 for lag in (1, 2))
        error = None
        if self.owner[slot] == "read":
            error = f"return slot {slot} already has a RD in flight"
        elif not shown:
            error = f"return slot {slot} was not shown free in cycle {cycle - 2} or {cycle - 1}"
        self.owner[slot] = "read"
        self.release[slot] = cycle + self.rng.randint(*self.hold)
        return error


# Queue model

@dataclass
class Entry:
    kind: str
    index: int
    serial: int
    seq: int
    addr: Addr
    inserted: int
    partial: bool = False
    rd_ready: bool = False
    mrd_ready: bool = False
    wr_ready: bool = False
    ready_since: int = 0
    wr_ready_at: int = None
    free_at: int = None
    issued: dict = field(default_factory=dict)
    waits: dict = field(default_factory=dict)

    def ready_for(self, src):
        return {Src.RQ: self.rd_ready, Src.WQ_WR: self.wr_ready, Src.WQ_MRD: self.mrd_ready}[src]

    def __str__(self):
        kind = "partial write" if self.partial else self.kind
        return f"{kind} #{self.serial} (entry {self.index}, {self.addr}, inserted {self.inserted})"


class QueueModel:
    """Read and write queues as the scheduler sees them: registered candidates and age order."""

    def __init__(self, depth, rng, free_delay=(2, 20), merge_delay=(4, 16), write_delay=(0, 0)):
        self.depth = depth
        self.rng = rng
        self.free_delay = free_delay
        self.merge_delay = merge_delay
        self.write_delay = write_delay
        self.reset()

    def reset(self):
        self.read = [None] * self.depth
        self.write = [None] * self.depth
        self.seq = 0
        self.serial = getattr(self, "serial", 0)
        self.now = getattr(self, "now", 0)
        self.freed_at = {}

    def _slot(self, table, name):
        free = [i for i, e in enumerate(table)
                if e is None and self.freed_at.get((name, i), -1) < self.now]
        return self.rng.choice(free) if free else None

    def add_read(self, addr):
        index = self._slot(self.read, "read")
        if index is None:
            return None
        entry = self._new("read", index, addr)
        entry.rd_ready = True
        self.read[index] = entry
        return entry

    def add_write(self, addr, partial=False):
        index = self._slot(self.write, "write")
        if index is None:
            return None
        entry = self._new("write", index, addr)
        entry.partial = partial
        if partial:
            entry.mrd_ready = True
        else:
            entry.wr_ready_at = self.now + self.rng.randint(*self.write_delay)
        self.write[index] = entry
        return entry

    def _new(self, kind, index, addr):
        self.seq += 1
        self.serial += 1
        return Entry(kind, index, self.serial, self.seq, addr, self.now, ready_since=self.now)

    def entries(self):
        return [e for e in self.read + self.write if e is not None]

    def count(self, table):
        return sum(e is not None for e in table)

    def empty(self):
        return not self.entries()

    def update(self, cycle):
        self.now = cycle
        for name, table in (("read", self.read), ("write", self.write)):
            for index, entry in enumerate(table):
                if entry is None:
                    continue
                if entry.free_at is not None and entry.free_at <= cycle:
                    table[index] = None
                    self.freed_at[(name, index)] = cycle
                elif entry.wr_ready_at is not None and entry.wr_ready_at <= cycle \
                        and Src.WQ_WR not in entry.issued and not entry.wr_ready:
                    entry.wr_ready = True
                    entry.ready_since = cycle

    def on_issue(self, cycle, src, entry):
        entry.issued[src] = cycle
        entry.waits[src] = cycle - entry.ready_since
        if src == Src.RQ:
            entry.rd_ready = False
            entry.free_at = cycle + self.rng.randint(*self.free_delay)
        elif src == Src.WQ_MRD:
            entry.mrd_ready = False
            entry.wr_ready_at = cycle + self.rng.randint(*self.merge_delay)
        else:
            entry.wr_ready = False
            entry.free_at = cycle + self.rng.randint(*self.free_delay)

    def drive(self, age_cap):
        now = self.now
        values = {}
        for name, table, ready in (("rd", self.read, "rd_ready"), ("wr", self.write, "wr_ready"),
                                   ("mrd", self.write, "mrd_ready")):
            vector = 0
            for index, entry in enumerate(table):
                if entry is None:
                    continue
                cand = {"ready": getattr(entry, ready), "aged": now - entry.inserted >= age_cap,
                        "host": 0, "bg": entry.addr.bg, "bank": entry.addr.bank, "row": entry.addr.row,
                        "col": entry.addr.col}
                vector |= pack(CAND_FIELDS, cand) << (index * CAND_W)
            values[name] = vector
        values["rd_older"] = self._older(self.read)
        values["wr_older"] = self._older(self.write)
        values["rd_count"] = self.count(self.read)
        values["wr_count"] = self.count(self.write)
        return values

    def _older(self, table):
        matrix = 0
        seen = 0
        for entry in sorted((e for e in table if e is not None), key=lambda e: e.seq):
            matrix |= seen << (entry.index * self.depth)
            seen |= 1 << entry.index
        return matrix


# Refresh requests as the refresh engine presents them

@dataclass
class RefRequest:
    all_bank: bool
    bank: int = 0
    force: bool = False
    shown_at: int = None
    done_at: int = None

    @property
    def banks(self):
        if self.all_bank:
            return ALL_BANKS
        return frozenset((bg, self.bank) for bg in range(NUM_BANK_GROUPS))

    def __str__(self):
        kind = "REFab" if self.all_bank else f"REFsb bank{self.bank}"
        return kind + (" forced" if self.force else "")


@dataclass
class Placed:
    cycle: int
    slot: int
    clock: int
    command: object
    src: int
    index: int
    ret_slot: int
    entry: Entry = None

    def __str__(self):
        text = f"cycle {self.cycle} slot {self.slot} (clock {self.clock}) {self.command}"
        if self.entry is not None:
            text += f" for {self.entry}"
        return text


# Testbench

class Bench:
    def __init__(self, dut, seed, age_cap=RESET_AGE_CAP, wr_high=None, wr_low=None,
                 free_delay=(2, 20), merge_delay=(4, 16), write_delay=(0, 0), ret_hold=(8, 40),
                 forward_rate=0.0, ref_gap=(0, 0)):
        self.dut = dut
        self.seed = seed
        self.depth = queue_depth(dut)
        wanted = os.environ.get("MCH_QUEUE_DEPTH")
        assert wanted is None or int(wanted) == self.depth, \
            f"MCH_QUEUE_DEPTH={wanted} but the testbench top has depth {self.depth}"
        self.rng = random.Random(seed)
        self.timing = dict(RESET_TIMING)
        self.programmed = dict(RESET_TIMING)
        self.age_cap = age_cap
        self.wr_high = RESET_WR_HIGH if wr_high is None else wr_high
        self.wr_low = RESET_WR_LOW if wr_low is None else wr_low
        self.ref_gap = ref_gap
        self.queue = QueueModel(self.depth, self.rng, free_delay, merge_delay, write_delay)
        self.ret = ReturnBuffer(self.rng, ret_hold, forward_rate)
        self.checker = TimingChecker(self.timing)
        self.cycle = 0
        self.in_reset = True
        self.init_done = True
        self.stall = False
        self.stall_driven = {}
        self.ref_requests = deque()
        self.ref_current = None
        self.ref_next_at = 0
        self.ref_done = []
        self.hooks = []
        self.monitors = []
        self.history = deque(maxlen=16)
        self.placed = []
        self.keep_placed = True
        self.act_block = set()
        self.hot_rows = []
        self.engine = None
        self.tracker_rfm = None
        self.rfm_reported = []
        self.counts = Counter()
        self.pairs = []
        self.wr_count_seen = {}

    # Cycle loop

    async def start(self, init_done=True, reset_cycles=4):
        global _clock_task
        if _clock_task is None or _clock_task.done():
            self.dut.rst_n.value = 0
            _clock_task = Clock(self.dut.clk, CLOCK_PS, unit="ps").start()
        self.init_done = init_done
        await self.reset(reset_cycles)

    async def reset(self, cycles=4):
        """Hold rst_n low for cycles. The cycle after the return is the first out of reset."""
        self.in_reset = True
        self.queue.reset()
        self.ret.reset()
        self.checker.reset()
        self.ref_requests.clear()
        self.ref_current = None
        await self.step(cycles)
        self.in_reset = False

    async def step(self, cycles=1):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.queue.update(self.cycle)
            if not self.in_reset:
                for hook in list(self.hooks):
                    hook(self)
            self._drive()
            await ReadOnly()
            self._sample()

    async def run_until(self, condition, limit, what):
        start = self.cycle
        while not condition():
            if self.cycle - start >= limit:
                self.fail(f"watchdog: {what} not reached within {limit} cycles")
            await self.step()
        return self.cycle - start

    async def drain(self, limit):
        def done():
            return self.queue.empty() and self.ref_current is None and not self.ref_requests
        await self.run_until(done, limit, "all entries served and freed")

    def fail(self, message):
        recent = "\n  ".join(str(p) for p in self.history) or "none"
        raise AssertionError(f"seed {self.seed} cycle {self.cycle}: {message}\n"
                             f" recent commands:\n  {recent}")

    # Stimulus helpers

    def add_read(self, addr):
        return self.queue.add_read(addr)

    def add_write(self, addr, partial=False):
        return self.queue.add_write(addr, partial)

    def request_refresh(self, all_bank=True, bank=0, force=False):
        request = RefRequest(all_bank, bank, force)
        self.ref_requests.append(request)
        return request

    # Inputs

    def _drive(self):
        dut = self.dut
        now = self.cycle
        if self.ref_current is None and self.ref_requests and now >= self.ref_next_at \
                and not self.in_reset:
            self.ref_current = self.ref_requests.popleft()
            self.ref_current.shown_at = now
        request = self.ref_current
        ref_word = 0
        if request is not None:
            ref_word = pack(REF_FIELDS, {"valid": 1, "force_now": request.force,
                                         "all_bank": request.all_bank, "rfm": 0,
                                         "bank": request.bank})
        queue_values = self.queue.drive(self.age_cap)
        self.wr_count_seen[now] = queue_values["wr_count"]
        self.wr_count_seen.pop(now - 64, None)
        self.stall_driven[now] = self.stall
        self.stall_driven.pop(now - 64, None)

        dut.rst_n.value = int(not self.in_reset)
        dut.regs_sched_timing_i.value = pack(TIMING_FIELDS, self.programmed)
        dut.regs_sched_cfg_i.value = pack(SCHED_CFG_FIELDS, {
            "wr_high": self.wr_high, "wr_low": self.wr_low, "age_cap": self.age_cap})
        dut.phy_sched_init_done_i.value = int(self.init_done and not self.in_reset)
        dut.phy_sched_stall_i.value = int(self.stall)
        dut.queue_sched_rd_cand_i.value = queue_values["rd"]
        dut.queue_sched_wr_cand_i.value = queue_values["wr"]
        dut.queue_sched_mrd_cand_i.value = queue_values["mrd"]
        dut.queue_sched_rd_older_i.value = queue_values["rd_older"]
        dut.queue_sched_wr_older_i.value = queue_values["wr_older"]
        dut.queue_sched_rd_count_i.value = queue_values["rd_count"]
        dut.queue_sched_wr_count_i.value = queue_values["wr_count"]
        dut.rdp_sched_ret_free_i.value = self.ret.drive(now)
        dut.ref_sched_req_i.value = ref_word
        hot_word = 0
        for place, (bg, bank, row) in enumerate(self.hot_rows[:HOT_PLACES]):
            hot_word |= pack(HOT_ROW_FIELDS, {"valid": 1, "bg": bg, "bank": bank, "row": row}) \
                << (place * HOT_ROW_W)
        dut.rh_sched_hot_i.value = hot_word
        dut.engine_i.value = int(self.engine is not None)
        dut.regs_ref_raa_i.value = pack(RAA_FIELDS, self.engine or {})
        dut.regs_ref_rh_enable_i.value = int(self.engine is not None)
        rfm_word = 0
        if self.tracker_rfm is not None:
            rfm_word = pack(RFM_FIELDS, {"valid": 1, "bank": self.tracker_rfm})
        dut.rh_ref_rfm_req_i.value = rfm_word
        dut.rh_sched_hot_full_i.value = 0
        dut.ref_sched_act_block_i.value = sum(1 << (bg * BANKS_PER_GROUP + bank)
                                              for bg, bank in self.act_block)

    # Outputs and checks

    def _read(self, signal):
        value = signal.value
        if not value.is_resolvable:
            self.fail(f"{signal._name} is not 0 or 1: {value}")
        return int(value)

    def _sample(self):
        now = self.cycle
        cmd_word = self._read(self.dut.sched_phy_cmd_o)
        issue = unpack(ISSUE_FIELDS, self._read(self.dut.sched_queue_issue_o))
        ref_done = self._read(self.dut.sched_ref_done_o)
        commands = []
        for lane in range(2):
            word = (cmd_word >> (lane * SCHED_CMD_W)) & ((1 << SCHED_CMD_W) - 1)
            fields = unpack(SCHED_CMD_FIELDS, word)
            if fields["valid"]:
                commands.append(Placed(now, fields["slot"], dram_clock(now, fields["slot"]),
                                       unpack_cmd(fields["cmd"]), fields["src"], fields["index"],
                                       fields["ret_slot"]))

        if self.in_reset or not self.init_done:
            if commands or issue["valid"] or ref_done:
                state = "in reset" if self.in_reset else "before init done"
                self.fail(f"output {state}: {[str(p) for p in commands]} issue {issue} "
                          f"ref done {ref_done}")
            return
        if self.stall_driven.get(now - STALL_LATENCY) and (commands or issue["valid"]):
            self.fail(f"output in a stall: {[str(p) for p in commands]} issue {issue}")

        self._check_slots(commands)
        columns = [p for p in commands if p.command.cmd in COLUMN_CMDS]
        self._check_issue(issue, columns)
        self._check_force(commands)

        refreshes = []
        for placed in sorted(commands, key=lambda p: p.slot):
            code = placed.command.cmd
            row = placed.entry.addr.row if placed.entry is not None else None
            errors = self.checker.check(placed.clock, placed.command, row)
            self.history.append(placed)
            if self.keep_placed:
                self.placed.append(placed)
            self.counts[placed.command.name] += 1
            if errors:
                self.fail(f"{placed}: " + "; ".join(errors))
            if code in REFRESHES:
                refreshes.append(placed)
            elif code == Cmd.MRW:
                self.fail(f"{placed}: the scheduler has no request for this command")

        if self.engine is None:
            self._check_refresh(refreshes, ref_done)
        elif bool(refreshes) != bool(ref_done):
            self.fail(f"sched_ref_done_o is {ref_done} with refreshes "
                      f"{[str(p) for p in refreshes]}")
        report = unpack(RFM_FIELDS, self._read(self.dut.ref_rh_rfm_o))
        if report["valid"]:
            self.rfm_reported.append((now, report["bank"]))

        for placed in columns:
            src = Src(issue["src"])
            self.counts[src.name] += 1
            if placed.command.cmd == Cmd.RD:
                error = self.ret.name(now, issue["ret_slot"])
                if error:
                    self.fail(f"{placed}: {error}")
            self.queue.on_issue(now, src, placed.entry)

        for monitor in list(self.monitors):
            monitor(self, commands, columns)

    def _check_slots(self, commands):
        used = {}
        banks = set()
        for placed in commands:
            code = placed.command.cmd
            if code == Cmd.NOP:
                self.fail(f"{placed}: valid command with code NOP")
            span = [placed.slot]
            if code in TWO_CLOCK_CMDS:
                if placed.slot > 2:
                    self.fail(f"{placed}: two-clock command starts in slot {placed.slot}")
                span.append(placed.slot + 1)
            for slot in span:
                if slot in used:
                    self.fail(f"{placed} overlaps {used[slot]} in slot {slot}")
                used[slot] = placed
            shared = banks & banks_of(placed.command)
            if shared:
                self.fail(f"two commands of cycle {self.cycle} share banks {sorted(shared)[:4]}")
            banks |= banks_of(placed.command)
        # One column command and one other, or an ACT and a PRE without a column command
        columns = [p for p in commands if p.command.cmd in COLUMN_CMDS]
        others = sorted(p.command.cmd for p in commands if p.command.cmd not in COLUMN_CMDS)
        pair = not columns and others == sorted((Cmd.ACT, Cmd.PRE))
        if len(columns) > 1 or (len(others) > 1 and not pair):
            self.fail(f"cycle {self.cycle} places {[str(p) for p in commands]}")
        if pair:
            self.pairs.append(self.cycle)

    def _check_issue(self, issue, columns):
        if not issue["valid"]:
            if columns:
                self.fail(f"{columns[0]} placed without an issue to the queues")
            return
        if len(columns) != 1:
            self.fail(f"issue {issue} without exactly one column command")
        placed = columns[0]
        src = issue["src"]
        if (placed.src, placed.index, placed.ret_slot) != (src, issue["index"], issue["ret_slot"]):
            self.fail(f"{placed}: command names src {placed.src} entry {placed.index} "
                      f"slot {placed.ret_slot}, issue names {issue}")
        if src == Src.NONE:
            self.fail(f"{placed}: issue with src NONE")
        wanted = Cmd.WR if src == Src.WQ_WR else Cmd.RD
        if placed.command.cmd != wanted:
            self.fail(f"{placed}: src {Src(src).name} needs a {wanted.name}")
        index = issue["index"]
        table = self.queue.read if src == Src.RQ else self.queue.write
        entry = table[index] if index < self.depth else None
        if entry is None:
            self.fail(f"{placed}: {Src(src).name} entry {index} is not valid")
        placed.entry = entry
        if src in entry.issued:
            self.fail(f"{placed}: duplicate issue, first in cycle {entry.issued[src]}")
        if not entry.ready_for(src):
            self.fail(f"{placed}: {Src(src).name} entry {index} is not ready")
        command = placed.command
        wanted_addr = (entry.addr.bg, entry.addr.bank, entry.addr.col)
        if (command.bg, command.bank, command.col) != wanted_addr:
            self.fail(f"{placed}: address differs from the entry")

    def _check_force(self, commands):
        request = self.ref_current
        if request is None or not request.force or self.cycle < request.shown_at + PIPE_LATENCY:
            return
        for placed in commands:
            if placed.command.cmd in (Cmd.ACT, Cmd.RD, Cmd.WR) \
                    and (placed.command.bg, placed.command.bank) in request.banks:
                self.fail(f"{placed}: placed {self.cycle - request.shown_at} cycles into a forced "
                          f"{request}")

    def _check_refresh(self, refreshes, ref_done):
        if len(refreshes) > 1:
            self.fail("two refreshes in one cycle")
        if bool(refreshes) != bool(ref_done):
            self.fail(f"sched_ref_done_o is {ref_done} with refreshes "
                      f"{[str(p) for p in refreshes]}")
        if not refreshes:
            return
        placed = refreshes[0]
        request = self.ref_current
        if request is None:
            self.fail(f"{placed} without a refresh request")
        kind = Cmd.REFAB if request.all_bank else Cmd.REFSB
        wrong_bank = not request.all_bank and placed.command.bank != request.bank
        if placed.command.cmd != kind or wrong_bank:
            self.fail(f"{placed} does not match the request {request}")
        request.done_at = self.cycle
        self.ref_done.append(request)
        self.ref_current = None
        self.ref_next_at = self.cycle + 1 + self.rng.randint(*self.ref_gap)

    # Reporting

    def placed_of(self, code, since=0):
        return [p for p in self.placed if p.command.cmd == code and p.cycle >= since]

    def log(self, text):
        self.dut._log.info(text)


_clock_task = None


def queue_depth(dut):
    return math.isqrt(len(dut.queue_sched_rd_older_i))


def base_seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", cocotb.RANDOM_SEED))


def pipeline_bound(nck, commands=1):
    """Cycles for a chain of commands whose DRAM distances add up to nck."""
    return PIPE_LATENCY + math.ceil(nck / 4) + commands


# Traffic helpers

class HitStream:
    """Keeps the read or write queue topped up with row hits, rotating over the banks given."""

    def __init__(self, banks, write=False, rows=None, limit=None, partial=0.0, spare=0):
        self.banks = list(banks)
        self.spare = spare
        self.write = write
        self.rows = rows or {bank: 0x100 + 7 * i for i, bank in enumerate(self.banks)}
        self.next = 0
        self.limit = limit
        self.partial = partial
        self.enabled = True

    def __call__(self, bench):
        while self.enabled and (self.limit is None or self.next < self.limit):
            table = bench.queue.write if self.write else bench.queue.read
            if sum(e is None for e in table) <= self.spare:
                return
            bank = self.banks[self.next % len(self.banks)]
            col = (self.next // len(self.banks)) % 128
            addr = Addr(bank[0], bank[1], self.rows[bank], col)
            if self.write:
                entry = bench.add_write(addr, bench.rng.random() < self.partial)
            else:
                entry = bench.add_read(addr)
            if entry is None:
                return
            self.next += 1


def random_addr(rng, banks, rows_per_bank):
    bg, bank = rng.choice(banks)
    row = 0x40 * (bg * BANKS_PER_GROUP + bank) + rng.randrange(rows_per_bank)
    return Addr(bg, bank, row, rng.randrange(128))


def scaled_watermarks(depth):
    if depth >= 32:
        return RESET_WR_HIGH, RESET_WR_LOW
    return depth - 2, 2


# Tests

@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_nothing_before_init_done(dut):
    """Ready candidates and a forced refresh wait until init done, then all are served."""
    bench = Bench(dut, base_seed())
    await bench.start(init_done=False)
    rng = bench.rng
    banks = sorted(ALL_BANKS)
    for _ in range(min(8, bench.depth)):
        bench.add_read(random_addr(rng, banks, 2))
    for partial in (False, False, True):
        bench.add_write(random_addr(rng, banks, 2), partial)
    bench.request_refresh(all_bank=True, force=True)
    await bench.step(200)
    assert not bench.placed, "commands placed before init done"

    bench.init_done = True
    start = bench.cycle
    await bench.drain(3000)
    first = min(p.cycle for p in bench.placed)
    assert first > start, "placement in the cycle init done rose"
    assert bench.ref_done, "the refresh was not placed after init done"
    bench.log(f"first command {first - start} cycles after init done, "
              f"{len(bench.placed)} commands in all")


async def measure_hit_stream(dut, write):
    bench = Bench(dut, base_seed(), free_delay=(2, 2), ret_hold=(10, 20))
    if write:
        bench.wr_high, bench.wr_low = scaled_watermarks(bench.depth)
    await bench.start()
    banks = [(bg, 0) for bg in range(NUM_BANK_GROUPS)]
    stream = HitStream(banks, write=write)
    bench.hooks.append(stream)
    code = Cmd.WR if write else Cmd.RD
    total = 400
    await bench.run_until(lambda: len(bench.placed_of(code)) >= total, 4000,
                          f"{total} column commands")
    columns = bench.placed_of(code)
    steady = columns[2 * NUM_BANK_GROUPS:]
    gaps = [b.clock - a.clock for a, b in zip(steady, steady[1:])]
    span = steady[-1].clock - steady[0].clock
    utilization = BURST_CLOCKS * len(gaps) / span
    per_cycle = len(gaps) / ((steady[-1].cycle - steady[0].cycle) or 1)
    others = [p for p in bench.placed if p.command.cmd not in COLUMN_CMDS]
    name = "WR" if write else "RD"
    bench.log(f"{name} row hits over {NUM_BANK_GROUPS} bank groups: {len(steady)} "
              f"commands, data bus {100 * utilization:.1f}% busy, {per_cycle:.3f} column commands "
              f"per cycle, gaps {min(gaps)} to {max(gaps)} nCK ({Counter(gaps).most_common(3)}), "
              f"other commands {Counter(p.command.name for p in others)}")
    return utilization, gaps


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_row_hit_stream_reads(dut):
    """Row hits in rotating bank groups at tCCD_S = 8 nCK keep the data bus full (DR-1)."""
    utilization, gaps = await measure_hit_stream(dut, write=False)
    assert max(gaps) == RESET_TIMING["t_ccd_s"] and utilization >= 0.999, \
        f"data bus {100 * utilization:.1f}% busy, gaps up to {max(gaps)} nCK"


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_row_hit_stream_writes(dut):
    """Write row hits in rotating bank groups keep the data bus full as well."""
    utilization, gaps = await measure_hit_stream(dut, write=True)
    assert utilization >= 0.95, \
        f"data bus {100 * utilization:.1f}% busy, gaps up to {max(gaps)} nCK"


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_act_and_column_in_one_cycle(dut):
    """A RD and an ACT (or PRE) legal at slots 0 and 1 in the same cycle never overlap (DR-2)."""
    bench = Bench(dut, base_seed(), free_delay=(2, 4), ret_hold=(8, 12))
    await bench.start()
    hit_bank = (0, 0)
    hit_row = 0x55
    quiet = pipeline_bound(RESET_TIMING["t_rc"] + RESET_TIMING["t_faw"]) + 8
    first = bench.add_read(Addr(*hit_bank, hit_row, 0))
    await bench.drain(200)
    await bench.step(quiet)

    targets = [(bg, bank) for bg in range(1, NUM_BANK_GROUPS) for bank in range(BANKS_PER_GROUP)]
    bench.rng.shuffle(targets)
    trials = targets[:16] + targets[:8]
    same_cycle = Counter()
    for number, other_bank in enumerate(trials):
        since = bench.cycle + 1
        hit = bench.add_read(Addr(*hit_bank, hit_row, 1 + number))
        bench.add_read(Addr(*other_bank, 0x200 + number, number))
        await bench.drain(200)
        column = [p for p in bench.placed_of(Cmd.RD, since) if p.entry is hit][0]
        reopened = [p for p in bench.placed_of(Cmd.ACT, since)
                    if (p.command.bg, p.command.bank) == hit_bank]
        other = [p for p in bench.placed if p.cycle >= since and p.command.cmd not in COLUMN_CMDS
                 and (p.command.bg, p.command.bank) == other_bank][0]
        if not reopened and column.slot != 0:
            bench.fail(f"{column}: the row hit was legal at slot 0 but went to slot {column.slot}")
        if other.cycle == column.cycle:
            same_cycle[other.command.name] += 1
        elif other.cycle > column.cycle + 1:
            bench.fail(f"{other} comes more than one cycle after {column}")
        await bench.step(quiet)
    bench.log(f"row hit RD with an ACT or PRE in the same cycle: {dict(same_cycle)} "
              f"of {len(trials)} trials")
    assert same_cycle["ACT"] > 0, "a RD and an ACT were never placed in one cycle"
    assert Src.RQ in first.issued, "set-up read not served"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_act_and_pre_in_one_cycle(dut):
    """Row misses with no column command to place get an ACT and a PRE in one cycle."""
    bench = Bench(dut, base_seed(), free_delay=(2, 4), ret_hold=(8, 12))
    await bench.start()
    t = bench.timing
    quiet = pipeline_bound(t["t_ras"] + t["t_rc"])
    opened = [(bg, 0) for bg in range(4)]
    closed = [(bg, bank) for bank in (1, 2, 3) for bg in range(NUM_BANK_GROUPS)]
    results = []

    # Rows opened first, so that a new row in these banks needs a PRE and an ACT
    for number, bank in enumerate(opened):
        bench.add_read(Addr(*bank, 0x100, number))
    await bench.drain(400)
    await bench.step(quiet)

    # Round 1 puts every entry in at once, so a closed bank's ACT is the first
    # command picked. Round 2 ages every entry at once and puts the row
    # conflicts in a cycle ahead, so the PRE is the first command picked and
    # the ACT goes beside it.
    for round_number, age_cap in ((1, RESET_AGE_CAP), (2, 1)):
        bench.age_cap = age_cap
        first_pair = len(bench.pairs)
        since = bench.cycle + 1
        spare = min(bench.depth - len(opened), 8)
        targets = closed[(round_number - 1) * spare:][:spare]
        for number, bank in enumerate(opened):
            bench.add_read(Addr(*bank, 0x200 + round_number, number))
        if round_number == 2:
            await bench.step()
        for number, bank in enumerate(targets):
            bench.add_read(Addr(*bank, 0x300 + round_number, number))
        await bench.drain(600)
        await bench.step(quiet)
        pairs = bench.pairs[first_pair:]
        acts = bench.placed_of(Cmd.ACT, since)
        precharges = bench.placed_of(Cmd.PRE, since)
        assert len(acts) == len(opened) + len(targets), \
            f"round {round_number}: ACTs {[str(p) for p in acts]}"
        assert len(precharges) == len(opened), \
            f"round {round_number}: PREs {[str(p) for p in precharges]}"
        if not pairs:
            bench.fail(f"round {round_number}: no cycle placed an ACT and a PRE together")
        shared = [sorted((p.slot, p.command.name) for p in bench.placed if p.cycle == cycle)
                  for cycle in pairs]
        results.append(f"round {round_number}: {len(pairs)} of {len(precharges)} PREs beside an "
                       f"ACT, slots {shared}")
    for line in results:
        dut._log.info(line)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_random_traffic(dut):
    """Random reads, writes, partial writes and refreshes over many seeds: no rule broken (DR-1)."""
    runs = int(os.environ.get("SCHED_RANDOM_RUNS", "8"))
    cycles = int(os.environ.get("SCHED_RANDOM_CYCLES", "1500"))
    totals = Counter()
    worst = Counter()
    base = base_seed()
    bench = None
    for run in range(runs):
        seed = base * 1000 + run
        rng = random.Random(seed)
        depth_hint = queue_depth(dut)
        high, low = scaled_watermarks(depth_hint)
        if rng.random() < 0.5:
            low = rng.randint(1, depth_hint // 2)
            high = rng.randint(low + 1, depth_hint - 1)
        age_cap = rng.choice((32, 64, 128, 256, RESET_AGE_CAP))
        settings = dict(
            age_cap=age_cap, wr_high=high, wr_low=low,
            free_delay=(2, rng.choice((4, 12, 24))), merge_delay=(2, rng.choice((6, 20))),
            write_delay=(0, rng.choice((0, 3))), ret_hold=(6, rng.choice((12, 30, 60))),
            forward_rate=rng.choice((0.0, 0.05, 0.2)), ref_gap=(0, rng.choice((0, 2))),
        )
        fresh = Bench(dut, seed, **settings)
        if bench is not None:
            fresh.cycle = bench.cycle
        bench = fresh
        bench.keep_placed = False
        await bench.start()

        banks = rng.sample(sorted(ALL_BANKS), rng.choice((2, 4, 8, 16, 32)))
        rows = rng.choice((1, 2, 4))
        rate = rng.choice((0.3, 0.6, 1.0))
        write_share = rng.choice((0.0, 0.33, 0.5, 0.8))
        partial_share = rng.choice((0.0, 0.2, 0.5))
        refresh_every = rng.choice((0, 300, 700))
        stop_at = bench.cycle + cycles
        entries = []

        def traffic(bench):
            if bench.cycle >= stop_at:
                return
            if rng.random() < rate:
                addr = random_addr(rng, banks, rows)
                if rng.random() < write_share:
                    entry = bench.add_write(addr, rng.random() < partial_share)
                else:
                    entry = bench.add_read(addr)
                if entry is not None:
                    entries.append(entry)
            if refresh_every and bench.cycle % refresh_every == 0 and not bench.ref_requests:
                force = rng.random() < 0.5
                if rng.random() < 0.5:
                    bench.request_refresh(all_bank=True, force=force)
                else:
                    for index in range(BANKS_PER_GROUP):
                        bench.request_refresh(all_bank=False, bank=index, force=force)

        bench.hooks.append(traffic)
        await bench.step(cycles)
        drain_limit = wait_bound(bench)
        await bench.drain(drain_limit)

        bound = wait_bound(bench)
        longest = max(entries, key=lambda e: max(e.waits.values(), default=0), default=None)
        if longest is not None:
            bench.log(f"seed {seed}: longest wait {longest.waits} for {longest}")
        for entry in entries:
            for src, wait in entry.waits.items():
                worst[Src(src).name] = max(worst[Src(src).name], wait)
                if wait > bound:
                    bench.fail(f"{entry} waited {wait} cycles for {Src(src).name}, bound {bound}")
            wanted = {Src.RQ} if entry.kind == "read" else {Src.WQ_WR}
            if entry.partial:
                wanted.add(Src.WQ_MRD)
            if set(entry.issued) != wanted:
                bench.fail(f"{entry} issued as {sorted(entry.issued)}")
        totals.update(bench.counts)
        totals["entries"] += len(entries)
        totals["refreshes"] += len(bench.ref_done)
        totals["precharges of closed banks"] += bench.checker.idle_precharges
        totals["refreshes within tRP of such a precharge"] += bench.checker.close_refreshes
        bench.log(f"seed {seed}: {len(entries)} entries, {dict(bench.counts)}, "
                  f"{len(bench.ref_done)} refreshes, age cap {age_cap}, watermarks {high}/{low}, "
                  f"{len(banks)} banks x {rows} rows")
    bench.log(f"random traffic over {runs} seeds: {dict(totals)}, worst waits {dict(worst)}")
    for name in ("RD", "WR", "ACT", "RQ", "WQ_WR", "WQ_MRD", "refreshes"):
        assert totals[name] > 0, f"random traffic never produced {name}"
    assert totals["PRE"] + totals["PREAB"] + totals["PRESB"] > 0, "no precharge in random traffic"


def wait_bound(bench):
    """Longest wait we allow any ready entry, in cycles.

    Once an entry is aged, at most every other valid entry of both queues goes first, each
    needing at most a row miss after a write (tCWL + 8 + tWR + tRP + tRCD), plus two refresh
    windows and a write drain turnaround.
    """
    t = bench.timing
    miss = pipeline_bound(t["t_cwl"] + BURST_CLOCKS + t["t_wr"] + t["t_rp"] + t["t_rcd"], 3)
    refresh = pipeline_bound(t["t_rfc"] + t["t_ras"] + t["t_rp"], 3)
    return bench.age_cap + 2 * bench.depth * miss + 2 * refresh + 100


FLOOD_BANKS = ((0, 0), (1, 0), (2, 0), (3, 0))


async def victim_under_flood(bench, flood_write, victim_addr, victim_kind):
    """Row hits keep coming while the victim waits. Return its wait and the hits that passed it."""
    rows = {bank: 0x10 + number for number, bank in enumerate(FLOOD_BANKS)}
    stream = HitStream(FLOOD_BANKS, write=flood_write, rows=rows, spare=2)
    bench.hooks.append(stream)
    await bench.step(60)
    if victim_kind == "read":
        victim, src = bench.add_read(victim_addr), Src.RQ
    else:
        victim = bench.add_write(victim_addr, partial=victim_kind == "partial")
        src = Src.WQ_MRD if victim_kind == "partial" else Src.WQ_WR
    assert victim is not None, "no free entry for the victim"
    await bench.run_until(lambda: src in victim.issued, bench.age_cap + 600,
                          f"{victim} issued")
    passed = [p for p in bench.placed if victim.inserted <= p.cycle < victim.issued[src]
              and p.command.cmd in COLUMN_CMDS and p.entry is not victim]
    stream.enabled = False
    await bench.drain(600)
    return victim.waits[src], len(passed)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_age_cap_bounds_wait(dut):
    """An aged entry is served within a fixed time whatever keeps arriving after it."""
    t = RESET_TIMING
    write_to_read = t["t_cwl"] + BURST_CLOCKS + t["t_wtr_l"]
    # Service once aged, in DRAM clocks and placements on top of the input pipeline:
    # row miss behind hits needs the hits stopped, then PRE after tRTP, ACT after tRP, RD after
    # tRCD; a read or merge read behind a write drain needs the write-to-read turnaround and an
    # ACT; a write behind reads needs tRTW and an ACT.
    cases = (
        ("row miss behind read hits to its bank", False, Addr(0, 0, 0x77, 5), "read",
         t["t_rtp"] + t["t_rp"] + t["t_rcd"]),
        ("read behind a write drain", True, Addr(6, 2, 0x66, 5), "read",
         write_to_read + t["t_rcd"]),
        ("merge read behind a write drain", True, Addr(6, 3, 0x67, 6), "partial",
         write_to_read + t["t_rcd"]),
        ("merge read behind read hits", False, Addr(7, 3, 0x68, 7), "partial",
         t["t_rcd"]),
        ("write behind read hits", False, Addr(7, 2, 0x69, 8), "write",
         t["t_rtw"] + t["t_rcd"]),
    )
    runs = [(128, case) for case in cases] + [(LONG_AGE_CAP, cases[0])]
    # With a cap below the queueing delay every flood entry is aged as well, and the victim
    # may also wait for every entry that was valid when it aged, one row hit each.
    runs += [(32, case) for case in cases[1:]]
    results = []
    failures = []
    for age_cap, (name, flood_write, victim_addr, kind, service_nck) in runs:
        bench = Bench(dut, base_seed(), age_cap=age_cap, free_delay=(2, 3), ret_hold=(8, 20))
        bench.wr_high, bench.wr_low = scaled_watermarks(bench.depth)
        await bench.start()
        bound = age_cap + pipeline_bound(service_nck, 3)
        if age_cap < 128:
            bound += 2 * bench.depth * 2
        try:
            wait, passed = await victim_under_flood(bench, flood_write, victim_addr, kind)
        except AssertionError as error:
            failures.append(f"{name}, age cap {age_cap}: " + str(error).split("\n")[0])
            continue
        results.append(f"{name}, age cap {age_cap}: {wait} cycles (bound {bound}), "
                       f"{passed} younger column commands went first")
        if wait > bound:
            failures.append(f"{name}, age cap {age_cap}: waited {wait} cycles, bound {bound}")
    for line in results:
        dut._log.info(line)
    assert not failures, "\n".join(failures)


class ModeTracker:
    """Expected mode from the write count: write mode from HIGH entries, read mode from LOW."""

    def __init__(self, bench, enter_bound, exit_bound):
        self.mode = "read"
        self.changed_at = bench.cycle
        self.enter_bound = enter_bound
        self.exit_bound = exit_bound
        self.served = True
        self.drains = []
        self.switch_delays = {"read": [], "write": []}
        self.writes_in_drain = 0

    def __call__(self, bench, commands, columns):
        now = bench.cycle
        count = bench.wr_count_seen[now]
        previous = self.mode
        if self.mode == "read" and count >= bench.wr_high:
            self.mode = "write"
        elif self.mode == "write" and count <= bench.wr_low:
            self.mode = "read"
            self.drains.append(self.writes_in_drain)
        if self.mode != previous:
            self.writes_in_drain = 0
            self.changed_at = now
            self.served = False
        settled = now - self.changed_at >= PIPE_LATENCY + 2
        reads_ready = any(e.rd_ready for e in bench.queue.read if e is not None)
        writes_ready = any(e.wr_ready for e in bench.queue.write if e is not None)
        for placed in columns:
            code = placed.command.cmd
            if self.mode == "write" and code == Cmd.WR:
                self.writes_in_drain += 1
            if not self.served and code == (Cmd.WR if self.mode == "write" else Cmd.RD):
                self.served = True
                self.switch_delays[self.mode].append(now - self.changed_at)
            if settled and self.mode == "read" and code == Cmd.WR and reads_ready \
                    and now - placed.entry.inserted < bench.age_cap:
                bench.fail(f"{placed}: WR in read mode with reads ready, write count {count} "
                           f"below HIGH {bench.wr_high} since cycle {self.changed_at}")
            if settled and self.mode == "write" and code == Cmd.RD and placed.src == Src.RQ \
                    and writes_ready:
                bench.fail(f"{placed}: RD in write mode with writes ready, write count {count} "
                           f"above LOW {bench.wr_low} since cycle {self.changed_at}")
        bound = self.enter_bound if self.mode == "write" else self.exit_bound
        if not self.served and now - self.changed_at > bound:
            wanted = "WR" if self.mode == "write" else "RD"
            bench.fail(f"no {wanted} within {bound} cycles of the switch to {self.mode} mode "
                       f"in cycle {self.changed_at}")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_write_watermarks(dut):
    """Reads are served until the write count reaches HIGH, then writes drain to LOW."""
    bench = Bench(dut, base_seed(), age_cap=0xFFFF, free_delay=(2, 2), ret_hold=(8, 16))
    bench.wr_high, bench.wr_low = scaled_watermarks(bench.depth)
    await bench.start()
    t = bench.timing
    enter_bound = pipeline_bound(max(t["t_rtw"], t["t_rcd"]), 2)
    exit_bound = pipeline_bound(t["t_cwl"] + BURST_CLOCKS + t["t_wtr_l"], 2)
    tracker = ModeTracker(bench, enter_bound, exit_bound)
    bench.monitors.append(tracker)
    reads = HitStream([(bg, 0) for bg in range(4)])
    bench.hooks.append(reads)
    write_banks = [(bg, 1) for bg in range(4, NUM_BANK_GROUPS)]
    written = [0]

    def writes(bench):
        if tracker.mode == "read" and bench.cycle % 3 == 0:
            bank = write_banks[written[0] % len(write_banks)]
            if bench.add_write(Addr(*bank, 0x300 + bank[0], written[0] % 128)) is not None:
                written[0] += 1

    bench.hooks.append(writes)
    await bench.run_until(lambda: len(tracker.drains) >= 3, 3000, "three write drains")
    await bench.step(40)
    bench.hooks.clear()
    bench.monitors.clear()
    await bench.drain(1500)
    bench.log(f"watermarks {bench.wr_high}/{bench.wr_low}: WRs per drain {tracker.drains}, "
              f"first WR after reaching HIGH {tracker.switch_delays['write']} cycles "
              f"(bound {enter_bound}), first RD after reaching LOW {tracker.switch_delays['read']} "
              f"cycles (bound {exit_bound})")
    assert len(tracker.switch_delays["write"]) >= 3 and len(tracker.switch_delays["read"]) >= 3


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_nothing_starves_below_watermarks(dut):
    """Writes under LOW drain when reads stop, and age past a steady read stream otherwise."""
    age_cap = 200
    bench = Bench(dut, base_seed(), age_cap=age_cap, free_delay=(2, 4), ret_hold=(8, 16))
    bench.wr_high, bench.wr_low = scaled_watermarks(bench.depth)
    await bench.start()
    t = bench.timing

    few = [bench.add_write(Addr(5, 2, 0x20, col), partial=col == 0)
           for col in range(max(1, bench.wr_low - 1))]
    await bench.drain(300)
    lone_waits = [max(e.waits.values()) for e in few]

    reads = HitStream([(bg, 0) for bg in range(4)])
    bench.hooks.append(reads)
    await bench.step(50)
    aged = [bench.add_write(Addr(6, 3, 0x21, col), partial=col == 1) for col in range(3)]
    await bench.run_until(lambda: all(Src.WQ_WR in e.issued for e in aged), age_cap + 600,
                          "aged writes issued under a read stream")
    reads.enabled = False
    await bench.drain(400)

    # An aged write needs tRTW after the last RD and tRCD after its ACT. The writes age
    # together, so each may also wait for the ones ahead of it and a turnaround back to reads.
    service = pipeline_bound(t["t_rtw"] + t["t_rcd"], 3)
    turnaround = pipeline_bound(t["t_cwl"] + BURST_CLOCKS + t["t_wtr_l"] + t["t_rtw"])
    for ahead, entry in enumerate(aged):
        bound = service + ahead * turnaround
        if entry.partial and entry.waits[Src.WQ_MRD] > age_cap + bound:
            bench.fail(f"{entry} waited {entry.waits[Src.WQ_MRD]} cycles for its merge read, "
                       f"bound {age_cap + bound}")
        due = max(entry.ready_since, entry.inserted + age_cap)
        if entry.issued[Src.WQ_WR] - due > bound:
            bench.fail(f"{entry}: WR {entry.issued[Src.WQ_WR] - due} cycles after it was aged and "
                       f"ready, bound {bound}")
    bench.log(f"writes alone waited {lone_waits} cycles; under reads the WRs went "
              f"{[e.issued[Src.WQ_WR] - e.inserted for e in aged]} cycles after insert "
              f"(age cap {age_cap}, bound {service} plus {turnaround} per write ahead)")


class ReadGaps:
    """Longest run of cycles without a RD while reads are waiting."""

    def __init__(self):
        self.last = None
        self.longest = 0

    def __call__(self, bench, commands, columns):
        if any(p.command.cmd == Cmd.RD for p in columns):
            self.last = bench.cycle
        elif self.last is None:
            self.last = bench.cycle
        self.longest = max(self.longest, bench.cycle - self.last)


async def reads_past_held_writes(bench, held_bank, add_writes):
    """Read hits stream while the ACTs of held_bank are blocked and add_writes puts writes
    there. Returns the longest RD gap under the block and the writes."""
    t = bench.timing
    reads = HitStream([(bg, 0) for bg in range(4)])
    bench.hooks.append(reads)
    await bench.step(50)
    bench.act_block = {held_bank}
    writes = add_writes(bench)
    await bench.step(min(bench.age_cap, 200) + 20)
    gaps = ReadGaps()
    bench.monitors.append(gaps)
    await bench.step(200)
    bench.monitors.remove(gaps)
    bench.act_block = set()
    reads.enabled = False
    # Each write is a row miss behind the write recovery of the one before
    row_miss = t["t_cwl"] + BURST_CLOCKS + t["t_wr"] + t["t_rp"] + t["t_rcd"]
    await bench.run_until(lambda: all(Src.WQ_WR in e.issued for e in writes),
                          len(writes) * pipeline_bound(row_miss, 3) + 200,
                          "the held writes issued after the block")
    await bench.drain(600)
    return gaps.longest, writes


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_held_writes_leave_reads_going(dut):
    """An aged WR, or a write drain, whose ACTs are all held keeps no read out. The writes
    go once the hold ends."""
    t = RESET_TIMING
    # One write-to-read turnaround is the longest gap between two reads that a WR can cause
    bound = pipeline_bound(t["t_cwl"] + BURST_CLOCKS + t["t_wtr_l"] + t["t_rtw"], 2)
    held_bank = (6, 1)
    results = []

    bench = Bench(dut, base_seed(), age_cap=40, free_delay=(2, 3), ret_hold=(8, 16))
    await bench.start()
    gap, _ = await reads_past_held_writes(
        bench, held_bank, lambda bench: [bench.add_write(Addr(*held_bank, 0x31, 5))])
    results.append(f"aged WR held: longest RD gap {gap} cycles")
    if gap > bound:
        bench.fail(f"an aged WR held for its ACT kept reads out for {gap} cycles, bound {bound}")

    bench = Bench(dut, base_seed(), age_cap=0xFFFF, free_delay=(2, 3), ret_hold=(8, 16))
    bench.wr_high, bench.wr_low = scaled_watermarks(bench.depth)
    await bench.start()
    gap, _ = await reads_past_held_writes(
        bench, held_bank,
        lambda bench: [bench.add_write(Addr(*held_bank, 0x40 + number, number))
                       for number in range(bench.wr_high)])
    results.append(f"drain of held WRs: longest RD gap {gap} cycles")
    if gap > bound:
        bench.fail(f"a write drain of held WRs kept reads out for {gap} cycles, bound {bound}")
    dut._log.info(", ".join(results) + f" (bound {bound})")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_held_conflict_leaves_its_bank_open(dut):
    """An aged read to another row of an open bank, held for its ACT, does not stop the row
    hits to that bank."""
    bench = Bench(dut, base_seed(), age_cap=40, free_delay=(2, 3), ret_hold=(8, 16))
    await bench.start()
    banks = [(bg, 0) for bg in range(4)]
    reads = HitStream(banks, spare=2)
    bench.hooks.append(reads)
    await bench.step(50)
    bench.act_block = {banks[2]}
    victim = bench.add_read(Addr(*banks[2], 0x55, 9))
    await bench.step(bench.age_cap + 20)
    since = bench.cycle
    await bench.step(200)
    hits = [p for p in bench.placed_of(Cmd.RD, since)
            if (p.command.bg, p.command.bank) == banks[2] and p.entry is not victim]
    bench.act_block = set()
    await bench.run_until(lambda: Src.RQ in victim.issued, 400, "the held read issued")
    reads.enabled = False
    await bench.drain(600)
    dut._log.info(f"{len(hits)} RDs to the held read's bank in 200 cycles of the hold")
    assert hits, "the held read's row conflict closed its bank to every row hit"


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_head_write_keeps_its_row(dut):
    """At a tRCD of 80 nCK an aged WR at the head opens its row in read mode. A read to
    another row of that bank waits for the WR instead of closing the row under it."""
    age_cap = 64
    bench = Bench(dut, base_seed(), age_cap=age_cap, free_delay=(2, 3), ret_hold=(8, 16))
    program_timing(bench, t_rcd=80)
    await bench.start()
    bank = (3, 2)
    reads = HitStream([(bg, 0) for bg in range(2)], spare=bench.depth - 4)
    bench.hooks.append(reads)
    await bench.step(30)
    write = bench.add_write(Addr(*bank, 0x12, 4))
    await bench.step(age_cap + 4)
    read = bench.add_read(Addr(*bank, 0x34, 6))
    await bench.run_until(lambda: Src.RQ in read.issued, 400, "the read to the WR's bank issued")
    reads.enabled = False
    await bench.drain(400)
    acts = [p for p in bench.placed_of(Cmd.ACT) if (p.command.bg, p.command.bank) == bank]
    dut._log.info(f"WR after {write.waits[Src.WQ_WR]} cycles, RD after {read.waits[Src.RQ]}, "
                  f"{len(acts)} ACTs to their bank")
    assert write.issued[Src.WQ_WR] < read.issued[Src.RQ], "the read went before the aged WR"
    assert len(acts) == 2, f"{len(acts)} ACTs to the bank of one WR and one RD"


async def write_row_at_hold(dut, hold_after):
    """A lone WR drains while no read waits. hold_after cycles after it comes in, the ACTs of
    every bank are held as before a predicted tick, reads to closed banks come in, and the
    forced REFab stops RD and WR two cycles after the tick. Returns the bench, the WR, the
    REFab and the rows closed unused."""
    bench = Bench(dut, base_seed(), age_cap=LONG_AGE_CAP, wr_high=2, wr_low=1,
                  free_delay=(2, 3), ret_hold=(8, 16))
    await bench.start()
    unused = RowsClosedUnused()
    bench.monitors.append(unused)
    write = bench.add_write(Addr(5, 0, 0x24, 77))
    await bench.step(hold_after)
    hold_at = bench.cycle + 1
    bench.act_block = set(ALL_BANKS)
    for bg in range(4):
        bench.add_read(Addr(bg, 2, 0x30 + bg, bg))
    # The tick is ceil(tRCD/4) - 1 cycles after the hold, and RD and WR stop two cycles later
    await bench.step(math.ceil(bench.timing["t_rcd"] / 4) + 1)
    refresh = bench.request_refresh(all_bank=True, force=True)
    await bench.run_until(lambda: refresh.done_at is not None, 200, "the forced REFab")
    bench.act_block = set()
    await bench.drain(400)
    return bench, write, refresh, hold_at, unused.closed


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_write_row_at_refresh_hold(dut):
    """The ACT of a drain's WR goes in the last cycle before the hold for a forced REFab, so
    the lookup sees that WR as a held row miss for two cycles while reads wait to closed
    banks. Write mode stays until the WR, which goes before the force. The hold starts at
    each cycle around the ACT in turn."""
    unused = []
    offsets = []
    for hold_after in range(1, 11):
        bench, write, refresh, hold_at, closed = await write_row_at_hold(dut, hold_after)
        acts = [p.cycle - hold_at for p in bench.placed_of(Cmd.ACT)
                if (p.command.bg, p.command.bank) == (write.addr.bg, write.addr.bank)
                and p.cycle < refresh.done_at]
        offsets += acts
        if closed:
            unused.append(f"hold from cycle {hold_at}: ACT {acts}, WR in {write.issued[Src.WQ_WR]}, "
                          f"REFab in {refresh.done_at}, closed unused {closed}")
    # An ACT seen one cycle after the hold's first was placed in the last cycle it allows
    dut._log.info(f"ACTs of the WR before the REFab, in cycles from the hold's first: {offsets}")
    assert 1 in offsets, "no run placed the WR's ACT in the last cycle before the hold"
    assert not unused, "rows opened for the WR closed unused: " + "; ".join(unused)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_writes_go_while_reads_held(dut):
    """Every ready read is a row miss whose ACT is held, as under an RFM or before a forced
    refresh. WRs to other banks go meanwhile instead of waiting for the hold to end, and
    the reads go once it ends."""
    bench = Bench(dut, base_seed(), age_cap=LONG_AGE_CAP, free_delay=(2, 3), ret_hold=(8, 16))
    await bench.start()
    t = bench.timing
    held = [(bg, 0) for bg in range(4)]
    bench.act_block = set(held)
    start = bench.cycle
    reads = [bench.add_read(Addr(*bank, 0x50, number)) for number, bank in enumerate(held)]
    writes = [bench.add_write(Addr(bg, 3, 0x60, bg)) for bg in range(4, 8)]
    # Four row misses in four bank groups, one tFAW apart at most, then their WRs
    bound = pipeline_bound(t["t_faw"] + t["t_rcd"] + 3 * t["t_ccd_s"], 8)
    await bench.run_until(lambda: all(Src.WQ_WR in w.issued for w in writes), bound,
                          "the WRs while every read is held")
    waited = bench.cycle - start
    await bench.step(100)
    assert not any(Src.RQ in r.issued for r in reads), "a held read went"
    bench.act_block = set()
    await bench.run_until(lambda: all(Src.RQ in r.issued for r in reads), 100,
                          "the reads after the hold")
    await bench.drain(400)
    dut._log.info(f"WRs done {waited} cycles into the hold (bound {bound})")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_merge_reads(dut):
    """Partial writes get a RD with src WQ_MRD and a return slot, then their WR."""
    bench = Bench(dut, base_seed(), free_delay=(4, 12), merge_delay=(6, 20), ret_hold=(8, 30))
    await bench.start()
    rng = bench.rng
    banks = sorted(ALL_BANKS)
    partials = []
    for _ in range(3):
        for _ in range(bench.depth // 2):
            partials.append(bench.add_write(random_addr(rng, banks, 2), partial=True))
        for _ in range(bench.depth // 4):
            bench.add_read(random_addr(rng, banks, 2))
        await bench.drain(1500)
    for entry in partials:
        if set(entry.issued) != {Src.WQ_MRD, Src.WQ_WR}:
            bench.fail(f"{entry} issued as {sorted(entry.issued)}")
        if entry.issued[Src.WQ_MRD] >= entry.issued[Src.WQ_WR]:
            bench.fail(f"{entry}: WR before its merge read")
    merge_reads = bench.counts["WQ_MRD"]
    assert merge_reads == len(partials), \
        f"{merge_reads} merge reads for {len(partials)} partial writes"
    bench.log(f"{len(partials)} partial writes: merge RD waits up to "
              f"{max(e.waits[Src.WQ_MRD] for e in partials)} cycles")


async def open_banks(bench, banks):
    for number, bank in enumerate(banks):
        bench.add_read(Addr(*bank, 0x400 + number, number))
    await bench.drain(400)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_refresh_closes_banks(dut):
    """REFab and four REFsb go out after their banks are closed, each with a done pulse."""
    bench = Bench(dut, base_seed(), ret_hold=(8, 16))
    await bench.start()
    t = bench.timing
    close_bound = pipeline_bound(max(t["t_ras"], t["t_rtp"]) + t["t_rp"], 3)
    open_list = [(0, 0), (3, 1), (5, 2), (7, 3), (2, 0)]

    await open_banks(bench, open_list)
    request = bench.request_refresh(all_bank=True)
    await bench.run_until(lambda: request.done_at is not None, close_bound, "REFab placed")
    refab_wait = request.done_at - request.shown_at

    await bench.step(pipeline_bound(t["t_rfc"]))
    await open_banks(bench, open_list + [(4, 0), (6, 0)])
    requests = [bench.request_refresh(all_bank=False, bank=index)
                for index in range(BANKS_PER_GROUP)]
    limit = BANKS_PER_GROUP * (close_bound + pipeline_bound(t["t_rfcsb"]))
    await bench.run_until(lambda: all(r.done_at is not None for r in requests), limit, "four REFsb")
    refsb_waits = [r.done_at - r.shown_at for r in requests]

    await open_banks(bench, open_list)
    assert [r.all_bank for r in bench.ref_done] == [True] + [False] * BANKS_PER_GROUP
    bench.log(f"REFab placed {refab_wait} cycles after its request (bound {close_bound}), "
              f"REFsb after {refsb_waits}; precharges {bench.counts['PRE']} PRE, "
              f"{bench.counts['PREAB']} PREab, {bench.counts['PRESB']} PREsb")


async def forced_refresh_under_hits(bench, request_kwargs, stream):
    t = bench.timing
    bench.hooks.append(stream)
    await bench.step(80)
    request = bench.request_refresh(force=True, **request_kwargs)
    # The last column command before the stop may be a WR, so the PRE can need tWR after it
    # (or tRAS after an ACT), then tRP before the REF.
    close = max(t["t_ras"], t["t_rtp"], t["t_cwl"] + BURST_CLOCKS + t["t_wr"]) + t["t_rp"]
    bound = pipeline_bound(close, 3)
    await bench.run_until(lambda: request.done_at is not None, 4 * bound,
                          f"forced {request} placed")
    wait = request.done_at - request.shown_at
    if wait > bound:
        bench.fail(f"forced {request} placed {wait} cycles after its request, bound {bound}")
    late = [p.cycle - request.shown_at for p in bench.placed
            if request.shown_at <= p.cycle and p.command.cmd in (Cmd.ACT, Cmd.RD, Cmd.WR)
            and (p.command.bg, p.command.bank) in request.banks]
    bench.log(f"forced {request}: last ACT or column command to its banks "
              f"{max(late, default=None)} cycles after the request")
    resume = bench.cycle
    await bench.step(pipeline_bound(t["t_rfc"] if request.all_bank else t["t_rfcsb"], 4) + 20)
    after = [p for p in bench.placed if p.cycle > resume and p.command.cmd in COLUMN_CMDS]
    stream.enabled = False
    await bench.drain(800)
    return wait, bound, len(after)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_forced_refresh_under_row_hits(dut):
    """A forced refresh gets through a steady stream of row hits to the banks it must close."""
    results = []
    cases = (
        ("REFab, read hits", dict(all_bank=True), False, [(0, 0), (1, 0)]),
        ("REFab, write hits", dict(all_bank=True), True, [(0, 0), (1, 0), (2, 0), (3, 0)]),
        ("REFsb bank0, read hits", dict(all_bank=False, bank=0), False, [(0, 0), (1, 0), (2, 1)]),
        ("REFsb bank1, write hits", dict(all_bank=False, bank=1), True, [(0, 1), (4, 1), (5, 2)]),
    )
    for name, request_kwargs, write, banks in cases:
        bench = Bench(dut, base_seed(), free_delay=(2, 3), ret_hold=(8, 16))
        if write:
            bench.wr_high, bench.wr_low = scaled_watermarks(bench.depth)
        await bench.start()
        stream = HitStream(banks, write=write)
        wait, bound, resumed = await forced_refresh_under_hits(bench, request_kwargs, stream)
        results.append(f"{name}: {wait} cycles (bound {bound})")
        assert resumed > 0, f"{name}: no column command after the refresh"
    dut._log.info("forced refresh placement: " + ", ".join(results))


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_forced_refresh_with_return_slots_taken(dut):
    """A forced refresh closes rows opened for aged reads whose RDs cannot go, because every
    return slot is taken, while an aged write wants write mode."""
    t = RESET_TIMING
    close = max(t["t_ras"], t["t_rtp"], t["t_cwl"] + BURST_CLOCKS + t["t_wr"]) + t["t_rp"]
    bound = pipeline_bound(close, 3)
    results = []
    for name, request_kwargs in (("REFab", dict(all_bank=True)),
                                 ("REFsb bank1", dict(all_bank=False, bank=1))):
        bench = Bench(dut, base_seed(), age_cap=16, ret_hold=(8, 16))
        await bench.start()
        bench.ret.pinned = set(range(RET_SLOTS))
        await bench.step(3)
        rng = bench.rng
        banks = sorted(ALL_BANKS)
        reads = [bench.add_read(random_addr(rng, banks, 1)) for _ in range(min(6, bench.depth))]
        await bench.step(30)
        writes = [bench.add_write(random_addr(rng, banks, 1)) for _ in range(2)]
        await bench.step(30)
        opened = len(bench.placed_of(Cmd.ACT))
        assert opened, f"{name}: no row opened for the held reads"
        assert not bench.placed_of(Cmd.RD), f"{name}: RD placed with no free return slot"
        request = bench.request_refresh(force=True, **request_kwargs)
        await bench.run_until(lambda: request.done_at is not None, 4 * bound,
                              f"forced {request} placed")
        wait = request.done_at - request.shown_at
        if wait > bound:
            bench.fail(f"{name}: forced {request} placed {wait} cycles after its request, "
                       f"bound {bound}")
        results.append(f"{name}: {wait} cycles (bound {bound}), {opened} ACTs before it")
        bench.ret.pinned.clear()
        await bench.drain(1500)
        served = sum(1 for entry in reads + writes if entry.issued)
        assert served == len(reads) + len(writes), f"{name}: {served} entries served"
    dut._log.info("forced refresh with return slots taken: " + ", ".join(results))


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_return_slots(dut):
    """No RD, host or merge, goes out without a free return slot."""
    bench = Bench(dut, base_seed(), ret_hold=(200, 200))
    await bench.start()
    bench.ret.pinned = set(range(RET_SLOTS))
    await bench.step(3)
    rng = bench.rng
    banks = sorted(ALL_BANKS)
    reads = [bench.add_read(random_addr(rng, banks, 1)) for _ in range(min(6, bench.depth))]
    partials = [bench.add_write(random_addr(rng, banks, 1), partial=True) for _ in range(2)]
    await bench.step(120)
    held = bench.placed_of(Cmd.RD)
    assert not held, f"RD placed with no free return slot: {held[0]}"
    acts = len(bench.placed_of(Cmd.ACT))

    freed_at = bench.cycle + 1
    bench.ret.pinned.discard(5)
    await bench.run_until(lambda: bench.placed_of(Cmd.RD), 20, "a RD after one slot is freed")
    await bench.step(60)
    named = bench.placed_of(Cmd.RD)
    assert len(named) == 1 and named[0].ret_slot == 5, \
        f"one free slot gave {[str(p) for p in named]}"
    first_wait = named[0].cycle - freed_at

    bench.ret.pinned.clear()
    bench.ret.hold = (8, 30)
    await bench.drain(1500)
    slots = [p.ret_slot for p in bench.placed_of(Cmd.RD)]
    assert len(slots) == len(reads) + len(partials)
    bench.log(f"{acts} ACTs while every slot was busy, first RD {first_wait} cycles after a slot "
              f"was freed, slots used {slots}")


STALL_CYCLES = 200


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_stall_keeps_banks(dut):
    """A stall of 200 cycles under a stream of row hits places nothing and closes no bank.
    Once it ends, the hits go to the rows it left open at the first legal clock, and every
    read, the row misses queued in the stall too, is served once."""
    bench = Bench(dut, base_seed(), free_delay=(2, 4), ret_hold=(8, 16))
    await bench.start()
    pace = Pace(bench, acts=True, columns=True)
    bench.monitors.append(pace)
    kept = [(bg, 1) for bg in range(NUM_BANK_GROUPS)]
    spare = max(2, bench.depth // 4)
    stream = HitStream(kept, spare=spare)
    bench.hooks.append(stream)

    def all_open():
        return all(bench.checker.open_row.get(bank) == stream.rows[bank] for bank in kept)

    await bench.run_until(lambda: all_open() and len(bench.placed_of(Cmd.RD)) >= 8, 400,
                          "reads under way in every bank of the stream")

    # Stall, with row misses to closed banks queued in its first cycle
    misses = []

    def add_misses(bench):
        misses.extend(bench.add_read(Addr(bg, 2, 0x600 + bg, bg)) for bg in range(spare))
        bench.hooks.remove(add_misses)

    bench.hooks.insert(0, add_misses)
    start = bench.cycle + 1
    stop = start + STALL_CYCLES - 1
    pace.floor = dram_clock(stop + 1 + STALL_LATENCY, 0)
    bench.stall = True
    await bench.step(STALL_CYCLES)
    bench.stall = False
    assert None not in misses, "no free entry for the row misses"

    await bench.run_until(lambda: len(bench.placed_of(Cmd.RD, stop)) >= 2 * bench.depth, 400,
                          f"{2 * bench.depth} RDs after the stall")
    stream.enabled = False
    await bench.drain(wait_bound(bench))

    since = [p for p in bench.placed if p.cycle >= start]
    closes = [p for p in since if p.command.cmd in PRECHARGES]
    assert not closes, f"bank closed after the stall began: {closes[0]}"
    reopened = [p for p in since if p.command.cmd == Cmd.ACT
                and (p.command.bg, p.command.bank) in kept]
    assert not reopened, f"bank of the stream opened again after the stall: {reopened[0]}"
    assert all_open(), f"open rows after the stall {bench.checker.open_row}"
    assert all(e.issued.keys() == {Src.RQ} for e in misses), \
        f"row misses not served: {[str(e) for e in misses if Src.RQ not in e.issued]}"
    served = bench.counts["RQ"]
    assert served == stream.next + len(misses), \
        f"{served} reads served of {stream.next + len(misses)} queued"
    bench.log(f"stall of {STALL_CYCLES} cycles from cycle {start}: first RD after it {bench.placed_of(Cmd.RD, stop)[0]}, "
              f"{len(bench.placed_of(Cmd.RD, stop))} RDs and {len(bench.placed_of(Cmd.ACT, stop))} "
              f"ACTs after it, {served} reads served")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_reset_under_traffic(dut):
    """After a reset in mid-traffic, candidates shown in the first cycle out of reset are served."""
    bench = Bench(dut, base_seed(), forward_rate=0.05)
    await bench.start()
    rng = bench.rng
    banks = sorted(ALL_BANKS)

    def traffic(bench):
        if rng.random() < 0.7:
            addr = random_addr(rng, banks, 2)
            if rng.random() < 0.4:
                bench.add_write(addr, rng.random() < 0.3)
            else:
                bench.add_read(addr)

    for _ in range(3):
        bench.hooks.append(traffic)
        bench.request_refresh(all_bank=True, force=True)
        await bench.step(rng.randint(150, 400))
        bench.hooks.clear()
        await bench.reset(3)
        first = [bench.add_read(random_addr(rng, banks, 2)) for _ in range(4)]
        await bench.drain(wait_bound(bench))
        assert all(Src.RQ in e.issued for e in first)
    bench.log(f"three resets under traffic, {dict(bench.counts)}")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_checker_sees_short_timing(dut):
    """The scheduler run with a timing below the checker's value must trip that rule."""
    # tFAW and tRC are implied by tRRD_S and tRAS + tRP in the reset set, so those two are
    # raised on the checker side instead of lowered on the scheduler side.
    cases = (
        ({"t_ccd_s": 4}, {}, "tCCD_S", "hits"),
        ({"t_rcd": 8}, {}, "tRCD", "misses"),
        ({"t_rp": 4}, {}, "tRP", "misses"),
        ({}, {"t_rc": 100}, "tRC", "misses"),
        ({}, {"t_faw": 48}, "tFAW", "spread"),
        ({"t_wtr_l": 0}, {}, "tWTR_L", "turns"),
        ({"t_rfc": 40}, {}, "tRFC", "refresh"),
    )
    missed = []
    for lowered, raised, rule, traffic in cases:
        bench = Bench(dut, base_seed(), free_delay=(2, 3), ret_hold=(6, 10))
        bench.programmed.update(lowered)
        bench.checker.t.update(raised)
        await bench.start()
        rng = bench.rng
        if traffic == "hits":
            bench.hooks.append(HitStream([(bg, 0) for bg in range(NUM_BANK_GROUPS)]))
        elif traffic == "refresh":
            bench.add_read(Addr(0, 0, 1, 0))
            bench.request_refresh(all_bank=True)
            bench.hooks.append(HitStream([(bg, 1) for bg in range(NUM_BANK_GROUPS)]))
        elif traffic == "turns":
            bench.wr_high, bench.wr_low = 1, 0
            bench.hooks.append(HitStream([(0, 1)]))

            def turns(bench):
                if bench.cycle % 16 == 0:
                    bench.add_write(Addr(0, 0, 0x30, bench.cycle % 128))
            bench.hooks.append(turns)
        else:
            spread = sorted(ALL_BANKS) if traffic == "spread" else [(0, 0), (0, 1)]

            def misses(bench, spread=spread):
                bench.add_read(random_addr(rng, spread, 8))
            bench.hooks.append(misses)
        case = f"{lowered or raised} ({'scheduler' if lowered else 'checker'})"
        try:
            await bench.step(400)
        except AssertionError as error:
            first_line = str(error).split("\n")[0]
            if rule not in first_line:
                missed.append(f"{case}: stopped on another rule: {first_line}")
            else:
                dut._log.info(f"{case}: {first_line}")
            continue
        missed.append(f"{case}: no {rule} error in 400 cycles")
    assert not missed, "\n".join(missed)


# Earliest-slot checks

def program_timing(bench, **values):
    """Set timing registers on the scheduler, the checker and the bounds alike (before start)."""
    bench.timing.update(values)
    bench.programmed.update(values)
    bench.checker.t.update(values)


def slot_span(placed):
    last = placed.slot + (1 if placed.command.cmd in TWO_CLOCK_CMDS else 0)
    return placed.slot, last


class Pace:
    """Fails an ACT or column command placed later than the first clock that was legal and free.

    A clock is free for a two-clock command when it is slot 0 to 2 and neither slot of the
    command meets the other lane's command of that cycle. An ACT also needs that lane empty.
    We accept the scheduler's own choice of which lane goes first and only ask that nothing
    waits past a free, legal clock. Use it with one kind of work and no refresh, so that
    neither the mode nor a refresh can rightly hold a command back.
    """

    def __init__(self, bench, acts=False, columns=False):
        self.t = bench.timing
        self.check_acts = acts
        self.check_columns = columns
        self.open_row = {}
        self.last_act = {}
        self.last_close = {}
        self.act_group = {}
        self.recent_acts = deque(maxlen=4)
        self.rd_group = {}
        self.wr_group = {}
        self.last_rd = None
        self.lanes = {}
        self.acts = []
        self.columns = []
        self.floor = 0

    # Earliest legal clocks

    def visible(self, entry):
        # Entries added between steps carry the previous cycle, so we allow one cycle more.
        return max(dram_clock(entry.ready_since + PIPE_LATENCY + 1, 0), self.floor)

    def act_clock(self, entry):
        t = self.t
        key = (entry.addr.bg, entry.addr.bank)
        if key in self.open_row:
            return None
        clocks = [self.visible(entry)]
        for group, since in self.act_group.items():
            clocks.append(since + (t["t_rrd_l"] if group == entry.addr.bg else t["t_rrd_s"]))
        if len(self.recent_acts) == 4:
            clocks.append(self.recent_acts[0] + t["t_faw"])
        if key in self.last_act:
            clocks.append(self.last_act[key] + t["t_rc"])
        if key in self.last_close:
            clocks.append(self.last_close[key] + t["t_rp"])
        return max(clocks)

    def column_clock(self, entry, code):
        t = self.t
        key = (entry.addr.bg, entry.addr.bank)
        if self.open_row.get(key) != entry.addr.row:
            return None
        clocks = [self.visible(entry), self.last_act[key] + t["t_rcd"]]
        same = entry.addr.bg
        if code == Cmd.RD:
            for group, since in self.rd_group.items():
                clocks.append(since + (t["t_ccd_l"] if group == same else t["t_ccd_s"]))
            for group, since in self.wr_group.items():
                wtr = t["t_wtr_l"] if group == same else t["t_wtr_s"]
                clocks.append(since + t["t_cwl"] + BURST_CLOCKS + wtr)
        else:
            for group, since in self.wr_group.items():
                clocks.append(since + (t["t_ccd_l_wr"] if group == same else t["t_ccd_s"]))
            if self.last_rd is not None:
                clocks.append(self.last_rd + t["t_rtw"])
        return max(clocks)

    # Free clocks

    def free(self, clock, placed):
        cycle, slot = clock // 4 - 1, clock % 4
        if slot > 2:
            return False
        column = placed.command.cmd in COLUMN_CMDS
        for other in self.lanes.get(cycle, ()):
            if other is placed:
                continue
            if (other.command.cmd in COLUMN_CMDS) == column:
                return False
            first, last = slot_span(other)
            if first <= slot + 1 and slot <= last:
                return False
        return True

    def first_free(self, earliest, placed):
        clock = earliest
        while clock < placed.clock and not self.free(clock, placed):
            clock += 1
        return clock

    # Per cycle

    def __call__(self, bench, commands, columns):
        now = bench.cycle
        self.lanes[now] = list(commands)
        self.lanes.pop(now - 64, None)
        for placed in commands:
            code = placed.command.cmd
            if code == Cmd.ACT and self.check_acts:
                self._check(bench, placed, self._act_candidates(bench), "ACT")
            elif code in COLUMN_CMDS and self.check_columns:
                self._check(bench, placed, self._column_candidates(bench, code), Cmd(code).name)
        for placed in sorted(commands, key=lambda p: p.slot):
            self._apply(placed)

    def _act_candidates(self, bench):
        entries = [e for e in bench.queue.entries()
                   if e.rd_ready or e.mrd_ready or e.wr_ready]
        return [(clock, e) for e in entries if (clock := self.act_clock(e)) is not None]

    def _column_candidates(self, bench, code):
        now = bench.cycle
        sources = (Src.RQ, Src.WQ_MRD) if code == Cmd.RD else (Src.WQ_WR,)
        found = []
        for entry in bench.queue.entries():
            for src in sources:
                if entry.ready_for(src) or entry.issued.get(src) == now:
                    clock = self.column_clock(entry, code)
                    if clock is not None:
                        found.append((clock, entry))
        return found

    def _check(self, bench, placed, candidates, what):
        if not candidates:
            bench.fail(f"{placed}: no {what} was legal for any ready entry")
        earliest, entry = min(candidates, key=lambda c: c[0])
        wanted = self.first_free(earliest, placed)
        if wanted < placed.clock:
            bench.fail(f"{placed}: clock {wanted} was legal and free (earliest legal clock "
                       f"{earliest} for {entry})")

    def _apply(self, placed):
        command = placed.command
        code = command.cmd
        key = (command.bg, command.bank)
        clock = placed.clock
        if code == Cmd.ACT:
            self.open_row[key] = command.row
            self.last_act[key] = clock
            self.act_group[command.bg] = clock
            self.recent_acts.append(clock)
            self.acts.append(placed)
        elif code == Cmd.RD:
            self.rd_group[command.bg] = clock
            self.last_rd = clock
            self.columns.append(placed)
        elif code == Cmd.WR:
            self.wr_group[command.bg] = clock
            self.columns.append(placed)
        elif code in PRECHARGES:
            for bank in banks_of(command):
                if self.open_row.pop(bank, None) is not None:
                    self.last_close[bank] = clock


def clock_gaps(placements):
    return [b.clock - a.clock for a, b in zip(placements, placements[1:])]


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_act_spacing_at_rrd(dut):
    """Row misses alone get their ACTs tRRD_L apart in one bank group and tRRD_S apart across."""
    # An ACT starts in slot 0 to 2 and must miss the two slots of the column command of its
    # cycle. Column commands are at least 8 nCK apart, so at most one cycle in two holds one.
    # The worst case is an ACT legal at slot 3 with a RD at slot 1 of the next cycle, which
    # puts it 5 nCK late. Between banks that were closed, nothing else can delay an ACT.
    slack = 5
    one_group = [(3, bank) for bank in range(BANKS_PER_GROUP)]
    every_group = [(bg, bg % BANKS_PER_GROUP) for bg in range(NUM_BANK_GROUPS)]
    cases = (
        ("one group", one_group, dict(t_rrd_s=8, t_rrd_l=8, t_faw=32)),
        ("one group", one_group, dict(t_rrd_s=8, t_rrd_l=10, t_faw=32)),
        ("one group", one_group, dict(t_rrd_s=8, t_rrd_l=11, t_faw=32, t_rcd=19)),
        ("one group", one_group, dict(t_rrd_s=8, t_rrd_l=13, t_faw=28, t_rcd=14)),
        ("one group", one_group, dict(t_rrd_s=9, t_rrd_l=12, t_faw=36, t_rcd=12)),
        ("every group", every_group, dict(t_rrd_s=8, t_rrd_l=8, t_faw=32)),
        ("every group", every_group, dict(t_rrd_s=9, t_rrd_l=12, t_faw=36, t_rcd=18)),
        ("every group", every_group, dict(t_rrd_s=10, t_rrd_l=12, t_faw=40, t_rcd=21)),
        ("every group", every_group, dict(t_rrd_s=11, t_rrd_l=16, t_faw=40, t_rcd=11)),
    )
    results = []
    for name, banks, timing in cases:
        bench = Bench(dut, base_seed(), free_delay=(2, 4), ret_hold=(8, 16))
        program_timing(bench, **timing)
        await bench.start()
        t = bench.timing
        assert t["t_faw"] <= 4 * min(t["t_rrd_s"], t["t_rrd_l"])
        rrd = t["t_rrd_l"] if name == "one group" else t["t_rrd_s"]
        pace = Pace(bench, acts=True)
        bench.monitors.append(pace)
        quiet = pipeline_bound(t["t_ras"] + t["t_rc"])
        # First round opens closed banks, the second finds every bank open at another row.
        for round_number, row in enumerate((0x120, 0x340)):
            first_act = len(pace.acts)
            for number, bank in enumerate(banks):
                bench.add_read(Addr(*bank, row + number, number))
            await bench.drain(400)
            await bench.step(quiet)
            acts = pace.acts[first_act:]
            assert sorted((p.command.bg, p.command.bank) for p in acts) == sorted(banks), \
                f"{name} {timing}: ACTs {[str(p) for p in acts]}"
            gaps = clock_gaps(acts)
            if round_number == 0 and max(gaps) > rrd + slack:
                bench.fail(f"{name} {timing}: ACT gaps {gaps}, bound {rrd} + {slack}")
            results.append(f"{name} tRRD {rrd}, round {round_number + 1}: gaps {gaps}")
        others = Counter(p.command.name for p in bench.placed
                         if p.command.cmd not in (Cmd.ACT, Cmd.RD, Cmd.PRE))
        assert not others, f"{name} {timing}: unexpected commands {dict(others)}"
    for line in results:
        dut._log.info(line)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_merge_reads_at_high_without_writes(dut):
    """Partial writes at or above HIGH with no WR ready and no host read get merge reads at once."""
    hold = 400
    results = []
    for case in ("partial writes to HIGH", "full queue, full writes not ready"):
        bench = Bench(dut, base_seed(), age_cap=0xFFFF, free_delay=(2, 3), ret_hold=(8, 16),
                      merge_delay=(hold, hold), write_delay=(hold, hold))
        bench.wr_high, bench.wr_low = scaled_watermarks(bench.depth)
        await bench.start()
        pace = Pace(bench, acts=True, columns=True)
        bench.monitors.append(pace)
        t = bench.timing
        banks = [(bg, 2) for bg in range(NUM_BANK_GROUPS)]
        if case == "partial writes to HIGH":
            total, partial_count = bench.wr_high, bench.wr_high
        else:
            total = bench.depth - 1
            partial_count = total // 2
        partials = []
        for number in range(total):
            bank = banks[number % len(banks)]
            entry = bench.add_write(Addr(*bank, 0x500 + bank[0], number), number < partial_count)
            if entry.partial:
                partials.append(entry)
        start = bench.cycle + 1

        # Each bank opens once and the merge reads follow as row hits, one per tCCD.
        opened = min(len(banks), partial_count)
        act_chain = (opened - 1) * max(t["t_rrd_s"], math.ceil(t["t_faw"] / 4))
        nck = act_chain + t["t_rcd"] + (partial_count - 1) * max(t["t_ccd_s"], t["t_ccd_l"])
        bound = pipeline_bound(nck, opened + 2)
        assert bound < hold
        await bench.run_until(lambda: all(Src.WQ_MRD in e.issued for e in partials), bound,
                              f"{case}: merge reads of {len(partials)} partial writes, "
                              f"write count {total}, HIGH {bench.wr_high}")
        last = max(e.issued[Src.WQ_MRD] for e in partials) - start
        early = [p for p in bench.placed if p.command.cmd == Cmd.WR]
        assert not early, f"{case}: WR before any write was ready: {early[0]}"
        bench.monitors.remove(pace)
        await bench.drain(hold + wait_bound(bench))
        results.append(f"{case}: {len(partials)} merge reads of {total} writes done "
                       f"{last} cycles after insert (bound {bound})")
    for line in results:
        dut._log.info(line)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_merge_reads_during_drain(dut):
    """Partial writes queued in a write drain get their merge reads once no WR is ready."""
    hold = 400
    depth = queue_depth(dut)
    high, low = scaled_watermarks(depth)
    room = depth - 1
    splits = ((low + 1, min(NUM_BANK_GROUPS, room - low - 1)), (1, low + 2), (room - 3, 2))
    results = []
    for held_count, partial_count in splits:
        for held_first in (True, False):
            bench = Bench(dut, base_seed(), age_cap=0xFFFF, wr_high=high, wr_low=low,
                          free_delay=(2, 3), ret_hold=(8, 16), merge_delay=(hold, hold))
            await bench.start()
            results.append(await merge_reads_in_drain(bench, hold, held_count, partial_count,
                                                      held_first))
    for line in results:
        dut._log.info(line)


async def merge_reads_in_drain(bench, hold, held_count, partial_count, held_first):
    t = bench.timing
    case = (f"{held_count} held and {partial_count} partial writes, "
            f"{'held' if held_first else 'partial'} writes queued first")
    fill_banks = [(1, 0), (1, 1)]
    partial_banks = [(bg, 2) for bg in range(NUM_BANK_GROUPS)]
    fill = [bench.add_write(Addr(*fill_banks[n % 2], 0x600, n)) for n in range(bench.wr_high)]
    held, partials = [], []

    # Held writes stand for full writes whose WR waits behind an older write to the same line,
    # so their ready flag stays low until we release them at the end.
    def add_held(bench):
        while len(held) < held_count:
            bg = len(held) % NUM_BANK_GROUPS
            entry = bench.add_write(Addr(bg, 3, 0x680 + bg, len(held)))
            if entry is None:
                return False
            entry.wr_ready_at = None
            held.append(entry)
        return True

    def add_partials(bench):
        while len(partials) < partial_count:
            bank = partial_banks[len(partials) % len(partial_banks)]
            entry = bench.add_write(Addr(*bank, 0x700 + bank[0], len(partials)), partial=True)
            if entry is None:
                return False
            partials.append(entry)
        return True

    def draining():
        return any(Src.WQ_WR in e.issued for e in fill)

    def top_up(bench):
        if draining():
            for add in ((add_held, add_partials) if held_first else (add_partials, add_held)):
                if not add(bench):
                    return

    counts = []

    def watch_count(bench, commands, columns):
        if draining():
            counts.append(bench.wr_count_seen[bench.cycle])

    # Drain of the ready writes
    bench.hooks.append(top_up)
    bench.monitors.append(watch_count)
    # The ready writes share one bank group, so WRs go out at tCCD_L_WR and the queue has
    # room for the held and partial writes well before the last of them.
    await bench.run_until(lambda: all(Src.WQ_WR in e.issued for e in fill), 40 * len(fill),
                          f"{case}: WRs of the {len(fill)} ready writes")
    drain_end = max(e.issued[Src.WQ_WR] for e in fill)
    queued = len(held) == held_count and len(partials) == partial_count
    assert queued and max(e.inserted for e in held + partials) < drain_end, \
        f"{case}: held and partial writes not all queued before the last ready WR"
    last_insert = max(e.inserted for e in held + partials)
    still_writing = [p for p in bench.placed_of(Cmd.WR, last_insert) if p.cycle <= drain_end]
    assert still_writing, f"{case}: no WR placed after the partial writes were queued"

    # Once no WR is ready, the first merge read waits for the write-to-read turnaround or its
    # ACT and tRCD, whichever is longer, and the others follow one tCCD apart behind the ACT chain.
    opened = min(len(partial_banks), partial_count)
    act_chain = (opened - 1) * max(t["t_rrd_s"], t["t_rrd_l"], math.ceil(t["t_faw"] / 4))
    write_to_read = t["t_cwl"] + BURST_CLOCKS + t["t_wtr_l"]
    nck = max(write_to_read, act_chain + t["t_rcd"]) \
        + (partial_count - 1) * max(t["t_ccd_s"], t["t_ccd_l"])
    bound = pipeline_bound(nck, opened + 2)
    assert bound < hold
    start = drain_end + 1
    await bench.run_until(lambda: all(Src.WQ_MRD in e.issued for e in partials),
                          start + bound - bench.cycle,
                          f"{case}: merge reads after the last ready WR in cycle {drain_end}, "
                          f"write count {bench.wr_count_seen[bench.cycle]}, LOW {bench.wr_low}")
    last = max(e.issued[Src.WQ_MRD] for e in partials) - start
    assert min(counts) > bench.wr_low, \
        f"{case}: write count fell to {min(counts)}, LOW is {bench.wr_low}"
    stray = bench.placed_of(Cmd.WR, start)
    assert not stray, f"{case}: WR with no write ready: {stray[0]}"

    # Release of the held writes
    bench.hooks.remove(top_up)
    bench.monitors.remove(watch_count)
    released = bench.cycle
    for entry in held:
        entry.wr_ready_at = released
    await bench.drain(hold + wait_bound(bench))
    early = [e for e in held if e.issued[Src.WQ_WR] <= released]
    assert not early, f"{case}: {early[0]} written before its release"
    return (f"{case}: {len(still_writing)} WRs after the last insert, merge reads done {last} "
            f"cycles after the last ready WR (bound {bound}), write count at least {min(counts)}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_column_spacing_at_ccd(dut):
    """Row hits go at tCCD_L or tCCD_L_WR in one bank group and at tCCD_S across groups."""
    one_group = [(5, bank) for bank in range(BANKS_PER_GROUP)]
    every_group = [(bg, 1) for bg in range(NUM_BANK_GROUPS)]
    three_groups = [(bg, 3) for bg in (0, 4, 6)]
    # The last field is the spacing every gap must have when the rule is a multiple of 4,
    # or None where gaps are left to the earliest-slot check alone.
    cases = (
        ("RD, one group", False, one_group, {}, "t_ccd_l"),
        ("RD, every group", False, every_group, {}, "t_ccd_s"),
        ("WR, one group", True, one_group, {}, "t_ccd_l_wr"),
        ("WR, every group", True, every_group, {}, "t_ccd_s"),
        ("RD, one group", False, one_group, dict(t_ccd_l=12), "t_ccd_l"),
        ("RD, one group", False, one_group, dict(t_ccd_l=10), None),
        ("RD, every group", False, every_group, dict(t_ccd_s=9, t_ccd_l=12), None),
        ("WR, one group", True, one_group, dict(t_ccd_l_wr=26), None),
        ("WR, every group", True, every_group, dict(t_ccd_s=11, t_ccd_l=12), None),
        ("WR, three groups", True, three_groups, {}, None),
    )
    total = 120
    results = []
    for name, write, banks, timing, rule in cases:
        bench = Bench(dut, base_seed(), free_delay=(2, 2), ret_hold=(10, 20))
        program_timing(bench, **timing)
        if write:
            bench.wr_high, bench.wr_low = scaled_watermarks(bench.depth)
        await bench.start()
        pace = Pace(bench, columns=True)
        bench.monitors.append(pace)
        stream = HitStream(banks, write=write)
        bench.hooks.append(stream)
        await bench.run_until(lambda: len(pace.columns) >= total, 40 * total,
                              f"{name}: {total} column commands")
        stream.enabled = False
        await bench.drain(600)
        steady = pace.columns[2 * len(banks):total]
        gaps = clock_gaps(steady)
        utilization = BURST_CLOCKS * len(gaps) / (steady[-1].clock - steady[0].clock)
        label = f"{name} {timing or 'reset timing'}"
        if rule is not None:
            spacing = bench.timing[rule]
            assert spacing % 4 == 0
            assert set(gaps) == {spacing}, f"{label}: gaps {Counter(gaps)}, wanted {spacing}"
            if spacing == BURST_CLOCKS:
                assert utilization >= 0.999, f"{label}: data bus {100 * utilization:.1f}% busy"
        results.append(f"{label}: gaps {dict(Counter(gaps))}, data bus "
                       f"{100 * utilization:.1f}% busy")
    for line in results:
        dut._log.info(line)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_pace_sees_late_commands(dut):
    """The scheduler run with a longer timing than the earliest-slot check expects must trip it."""
    one_group = [(2, bank) for bank in range(BANKS_PER_GROUP)]
    every_group = [(bg, 0) for bg in range(NUM_BANK_GROUPS)]
    cases = (
        ({"t_rrd_l": 16}, "misses", one_group),
        ({"t_rrd_s": 16, "t_faw": 64}, "misses", every_group),
        ({"t_ccd_l": 16}, "read hits", one_group),
        ({"t_ccd_s": 12}, "read hits", every_group),
        ({"t_ccd_l_wr": 40}, "write hits", one_group),
        ({"t_ccd_s": 12}, "write hits", every_group),
    )
    missed = []
    for slower, traffic, banks in cases:
        bench = Bench(dut, base_seed(), free_delay=(2, 2), ret_hold=(10, 20))
        bench.programmed.update(slower)
        write = traffic == "write hits"
        if write:
            bench.wr_high, bench.wr_low = scaled_watermarks(bench.depth)
        await bench.start()
        bench.monitors.append(Pace(bench, acts=traffic == "misses", columns=traffic != "misses"))
        if traffic == "misses":
            for number, bank in enumerate(banks):
                bench.add_read(Addr(*bank, 0x80 + number, number))
        else:
            bench.hooks.append(HitStream(banks, write=write))
        case = f"{slower} with {traffic}"
        try:
            await bench.step(300)
        except AssertionError as error:
            first_line = str(error).split("\n")[0]
            if "legal and free" not in first_line:
                missed.append(f"{case}: stopped on another check: {first_line}")
            else:
                dut._log.info(f"{case}: {first_line}")
            continue
        missed.append(f"{case}: no late command seen in 300 cycles")
    assert not missed, "\n".join(missed)


# Refresh engine behind the scheduler

class RowsClosedUnused:
    """Counts the rows that a PREsb or PREab closed with no RD or WR since their ACT."""

    def __init__(self):
        self.opened = set()
        self.closed = []

    def __call__(self, bench, commands, columns):
        for placed in commands:
            command = placed.command
            key = (command.bg, command.bank)
            if command.cmd == Cmd.ACT:
                self.opened.add(key)
            elif command.cmd in COLUMN_CMDS or command.cmd == Cmd.PRE:
                self.opened.discard(key)
            elif command.cmd in PRECHARGES:
                closed = self.opened & banks_of(command)
                self.closed += [(bench.cycle, bank) for bank in sorted(closed)]
                self.opened -= closed


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rfm_at_every_act(dut):
    """With RAA_THRESHOLDS.INITIAL 1 every ACT asks for an RFM of its bank index. The RD or WR
    that opened the row goes before the RFM closes it, so the queues drain."""
    bench = Bench(dut, base_seed(), free_delay=(2, 3), ret_hold=(8, 16))
    bench.wr_high, bench.wr_low = scaled_watermarks(bench.depth)
    bench.engine = {"initial": 1, "max": 7, "ref_decrement": 29}
    await bench.start()
    unused = RowsClosedUnused()
    bench.monitors.append(unused)
    rng = bench.rng
    banks = [(3, 1), (7, 1), (2, 0), (5, 2)]
    entries = 0
    for _ in range(3):
        for _ in range(bench.depth // 2):
            addr = random_addr(rng, banks, 2)
            if rng.random() < 0.6:
                bench.add_read(addr)
            else:
                bench.add_write(addr, partial=rng.random() < 0.2)
            entries += 1
        await bench.drain(6000)
    acts = bench.counts["ACT"]
    rfms = bench.counts["RFMSB"]
    bench.log(f"{entries} requests, {acts} ACTs, {rfms} RFMsb, "
              f"{len(unused.closed)} rows closed unused {unused.closed[:8]}")
    assert rfms > 0, "no RFM was placed"
    assert acts <= entries, f"{acts} ACTs for {entries} requests"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_rfm_keeps_hot_head_write(dut):
    """An aged WR at the head opens its row in read mode under a stream of reads, and its ACT
    makes the row hot, as at RH_LIMIT 0, so the tracker asks for an RFM. The WR goes before
    the RFM closes the row, and the RFM then releases it."""
    age_cap = 64
    bench = Bench(dut, base_seed(), age_cap=age_cap, free_delay=(2, 3), ret_hold=(8, 16))
    bench.engine = {"initial": 1000, "max": 1023, "ref_decrement": 16}
    await bench.start()
    bank = (3, 2)
    unused = RowsClosedUnused()
    bench.monitors.append(unused)

    def hot_row(bench, commands, columns):
        for placed in commands:
            command = placed.command
            if command.cmd == Cmd.ACT and (command.bg, command.bank) == bank:
                bench.hot_rows = [(command.bg, command.bank, command.row)]
                bench.tracker_rfm = command.bank
            elif command.cmd == Cmd.RFMSB and command.bank == bank[1]:
                bench.hot_rows = []
                bench.tracker_rfm = None

    bench.monitors.append(hot_row)
    reads = HitStream([(bg, 0) for bg in range(2)], spare=bench.depth - 4)
    bench.hooks.append(reads)
    await bench.step(30)
    write = bench.add_write(Addr(*bank, 0x12, 4))
    await bench.run_until(lambda: Src.WQ_WR in write.issued, age_cap + 400, f"{write} issued")
    await bench.run_until(lambda: not bench.hot_rows, 200, "the RFM that releases the row")
    reads.enabled = False
    await bench.drain(800)
    acts = [p for p in bench.placed_of(Cmd.ACT) if (p.command.bg, p.command.bank) == bank]
    bench.log(f"WR after {write.waits[Src.WQ_WR]} cycles, {len(acts)} ACTs to its bank, "
              f"{bench.counts['RFMSB']} RFMsb, rows closed unused {unused.closed}")
    assert len(acts) == 1, f"{len(acts)} ACTs to the bank of one WR"
    assert not unused.closed, f"rows closed unused: {unused.closed}"
