"""Top-level test environment."""

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Event, FallingEdge, RisingEdge

from . import cases, rs
from .apb import ApbMaster
from .dimm import DimmModel
from .host import HostLink
from .host_fields import FULL_MASK, INGRESS_SLOTS, LINE_BYTES, Op
from .model import (
    CTRL_INIT_START,
    CTRL_REFRESH_EN,
    CTRL_REFRESH_SAME_BANK,
    REG_CTRL,
    REG_HOST_CREDITS,
    REG_HOST_PENDING,
    REG_INIT_CMD,
    REG_INIT_LENGTH,
    REG_INIT_WAIT,
    REG_MAP_SEL,
    REG_POOL_EXTENT,
    REG_REFRESH_DEBT,
    REG_REFRESH_DEBT_LIMIT,
    REG_REFRESH_LOST,
    REG_STATUS,
    REG_TIMING,
    STATUS_IDLE,
    TIMING_NAMES,
    TIMING_RESET,
    ReferenceModel,
    Request,
    effective_debt_limit,
    extent_word,
    map_sel_words,
    subch_failed,
    timing_offset,
)
from .scoreboard import Scoreboard, ScoreboardError

CLOCK_NS = 2.5
GRANULE_LINES = 1 << 22
SHARED_GRANULE = 16

INIT_SEQUENCE = cases.init_table("power_up")


class WatchdogError(AssertionError):
    pass


def init_word(entry):
    return int(entry.command) | entry.bg << 4 | entry.bank << 8 | entry.mr_addr << 16 | entry.mr_op << 24


def build_parameter(dut, name, default):
    value = os.environ.get(f"MCH_{name}")
    if value is not None:
        return int(value)
    try:
        return int(getattr(dut, name).value)
    except (AttributeError, TypeError, ValueError):
        return default


class MchEnv:
    def __init__(self, dut, seed=None):
        self.dut = dut
        self.log = logging.getLogger("cocotb.mch.env")
        self.num_ports = len(dut.host_mc_req_valid_i)
        self.num_channels = self.num_ports
        self.num_hosts = len(dut.mc_host_credit_o) // self.num_ports
        self.num_subch = 2 * self.num_channels
        self.queue_depth = build_parameter(dut, "QUEUE_DEPTH", 32)
        self.rh_entries = build_parameter(dut, "RH_ENTRIES", 16)
        for name, value in (("NUM_HOSTS", self.num_hosts), ("NUM_CHANNELS", self.num_channels)):
            wanted = os.environ.get(f"MCH_{name}")
            if wanted is not None and int(wanted) != value:
                raise ValueError(f"MCH_{name}={wanted} but the top was built with {value}")
        self.default_build = (self.num_hosts, self.num_channels, self.queue_depth) == (16, 2, 32)

        self.rng = random.Random(cocotb.RANDOM_SEED if seed is None else seed)
        self.model = ReferenceModel(self.num_hosts, self.num_channels, self.queue_depth)
        self.scoreboard = Scoreboard(self.model)
        self.apb = ApbMaster(dut)
        self.link = HostLink(dut, self.num_hosts, self.num_ports, self.scoreboard, self.rng)
        self.apb.listeners.append(self._apb_done)
        self.timing = dict(TIMING_RESET)
        self.dimms = []

        self.cycle = 0
        self.in_reset = True
        self.reset_request = None
        self.reset_release_cycle = None
        self.sample_hooks = []
        self.drive_hooks = []
        self.waiters = []
        self.watchdog_limit = 3000
        self.read_refresh_lost = False
        self.last_progress = (0, 0)
        self.last_progress_cycle = 0
        self.task = None

        # Reset goes low through a falling edge, so that the flops with an
        # asynchronous reset clear at time zero. A reset held low from the
        # start has no edge, and those flops would keep their random start
        # values until the first rising clock edge.
        dut.rst_n.value = Immediate(1)
        dut.rst_n.value = 0

    # Start and reset

    async def start(self, reset_cycles=8, dimm_init_delay=16):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        for index in range(self.num_subch):
            dimm = DimmModel(self.dut, index, self.dimm_timing(), CLOCK_NS,
                             init_delay_cycles=dimm_init_delay)
            dimm.start()
            self.dimms.append(dimm)
        self.task = cocotb.start_soon(self._run())
        await self.reset(reset_cycles)

    def dimm_timing(self):
        return {name: value for name, value in self.timing.items()}

    async def reset(self, cycles=8, before_release=None):
        """Hold rst_n low for cycles and release it just after a rising edge.
        before_release runs in the last reset cycle, so whatever it queues
        goes out in the first cycle after the release."""
        self.reset_request = ("assert", self.cycle + 1)
        await self.wait_cycles(1 + cycles)
        if before_release is not None:
            before_release()
        self.reset_request = ("release", self.cycle + 1)
        await self.wait_cycles(1)

    def _assert_reset(self):
        self.dut.rst_n.value = 0
        self.in_reset = True
        self.apb.reset()
        self.link.reset()
        self.scoreboard.reset(self.cycle)
        self.model.refresh.reset(self.refreshes_done())
        self.timing = dict(TIMING_RESET)
        for dimm in self.dimms:
            dimm.timing_changes.clear()
            dimm.timing.update(TIMING_RESET)
            dimm.disarm_refresh_check()
        self.model.faults = [[] for _ in range(self.num_subch)]

    def _release_reset(self):
        self.apb.forget_driven()
        self.link.forget_driven()
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.reset_release_cycle = self.cycle

    # Cycle loop

    async def _run(self):
        clk = self.dut.clk
        while True:
            await FallingEdge(clk)
            edge = self.cycle + 1
            self.apb.sample(edge, self.in_reset)
            self.link.sample(edge, self.in_reset)
            for hook in self.sample_hooks:
                hook(edge)

            await RisingEdge(clk)
            self.cycle = edge
            if self.reset_request is not None and self.reset_request[1] <= edge:
                action = self.reset_request[0]
                self.reset_request = None
                if action == "assert":
                    self._assert_reset()
                else:
                    self._release_reset()
            if not self.in_reset:
                self.apb.drive(edge)
                self.link.drive(edge)
            for hook in self.drive_hooks:
                hook(edge)
            self._watchdog(edge)
            if self.waiters:
                ready = [w for w in self.waiters if w[0] <= edge]
                if ready:
                    self.waiters = [w for w in self.waiters if w[0] > edge]
                    for _, event in ready:
                        event.set()

    def _watchdog(self, edge):
        progress = (self.link.progress, self.apb.done_count)
        if progress != self.last_progress or self.in_reset \
                or not (self.scoreboard.outstanding or self.link.pending()):
            self.last_progress = progress
            self.last_progress_cycle = edge
            return
        if edge - self.last_progress_cycle > self.watchdog_limit:
            waiting = self.scoreboard.outstanding_requests()[:3]
            raise WatchdogError(
                f"cycle {edge}: no request taken and no response for {self.watchdog_limit} "
                f"cycles with {len(self.scoreboard.outstanding)} requests outstanding and "
                f"{self.link.pending()} waiting to be sent; oldest: "
                + "; ".join(str(request) for request in waiting))

    async def wait_cycles(self, count):
        event = Event()
        self.waiters.append((self.cycle + count, event))
        await event.wait()

    async def wait_for(self, predicate, limit, what):
        start = self.cycle
        while not predicate():
            if self.cycle - start > limit:
                raise WatchdogError(f"cycle {self.cycle}: {what} not reached within {limit} cycles")
            await self.wait_cycles(1)

    # Registers

    def _apb_done(self, access):
        if not access.write and not access.slverr and access.offset & ~3 == REG_STATUS:
            for sub in range(self.num_subch):
                if subch_failed(access.rdata, sub):
                    self.model.failure_read(sub, access.done_cycle)
        if access.write and not access.slverr:
            self.model.register_write(access.offset, access.wdata, access.done_cycle)
            if access.offset & ~3 == REG_CTRL:
                self.model.refresh.ctrl_write(access.wdata, access.done_cycle, self.refreshes_done())
            index = ((access.offset & 0xFFFC) - REG_TIMING) // 4
            if 0 <= index < len(TIMING_NAMES):
                self._timing_written(TIMING_NAMES[index], access.wdata)

    def _timing_written(self, name, value):
        """A timing write acts in the subchannels from the second cycle after
        its access phase. The listener runs in that access phase, and each
        DIMM model has already taken the commands of that cycle, so its next
        cycle but one is the first to check against the new value."""
        value &= 0xFFFF if name == "T_REFI" else 0x3FF
        self.timing[name] = value
        for dimm in self.dimms:
            dimm.schedule_timing(name, value, dimm.cycle + 1)

    async def write(self, offset, value):
        access = await self.apb.write(offset, value)
        if access.slverr:
            raise ScoreboardError(f"APB write to 0x{offset:04x} answered with pslverr")
        return access

    async def read(self, offset):
        access = await self.apb.read(offset)
        if access.slverr:
            raise ScoreboardError(f"APB read of 0x{offset:04x} answered with pslverr")
        return access.rdata

    async def write_timing(self, name, value):
        await self.write(timing_offset(name), value)

    async def set_extent(self, index, base, limit, host, read_only=False, valid=True):
        await self.write(REG_POOL_EXTENT + 4 * index, extent_word(base, limit, host, read_only, valid))

    async def set_credits(self, host, credits):
        self.link.set_credit_limit(host, credits)
        await self.write(REG_HOST_CREDITS + 4 * host, credits)

    async def concentrate_credits(self, wanted):
        """Give the hosts in wanted (host to credits) more credits per port.
        Credits that the link holds are promised slots, so the other hosts
        first spend what they hold above their new share on reads."""
        others = [host for host in range(self.num_hosts) if host not in wanted]
        spare = INGRESS_SLOTS - sum(wanted.values())
        share = spare // len(others) if others else 0
        for host in others:
            await self.set_credits(host, share)
        for host in others:
            for port in range(self.num_ports):
                for _ in range(self.link.credits[port][host] - share):
                    self.request(host, Op.READ, self.line_address(host, 0), port=port)
        await self.drain()
        for host, credits in wanted.items():
            await self.set_credits(host, credits)
        await self.wait_for(lambda: all(self.link.credits[port][host] >= credits
                                        for host, credits in wanted.items()
                                        for port in range(self.num_ports)),
                            200 + 4 * max(wanted.values()), "credits handed out")

    async def host_pending(self, host):
        return (await self.read(REG_HOST_PENDING + 4 * host)) & 0x7F

    async def refresh_debts(self):
        word = await self.read(REG_REFRESH_DEBT)
        return [word >> (4 * sub) & 0xF for sub in range(self.num_subch)]

    async def refresh_lost(self):
        word = await self.read(REG_REFRESH_LOST)
        return [word >> (8 * sub) & 0xFF for sub in range(self.num_subch)]

    def refreshes_done(self):
        return [dimm.refreshes_done() for dimm in self.dimms] or None

    async def check_refresh_accounting(self, read_lost=True, lost_allowed=False):
        """Every tick since the enable is a refresh, debt or a lost tick, and
        no tick is lost unless the test drove the debt to 8. Without
        read_lost every tick must be a refresh or debt."""
        debts = await self.refresh_debts()
        cycle = self.cycle
        lost = await self.refresh_lost() if read_lost else [0] * self.num_subch
        done = self.refreshes_done()
        for sub in range(self.num_subch):
            problem = self.model.refresh.account(sub, cycle, debts[sub], lost[sub], done[sub])
            if problem:
                self.scoreboard.error(problem)
            if lost[sub] and not lost_allowed:
                self.scoreboard.error(f"subchannel {sub}: REFRESH_LOST reads {lost[sub]} with the "
                                      f"debt limit at {self.model.refresh.limit}")
        return debts, lost

    async def default_extents(self):
        for extent in cases.extents("default", self.num_hosts):
            await self.set_extent(extent.index, extent.base, extent.limit, extent.host)

    async def program_map(self, selects):
        for index, word in enumerate(map_sel_words(selects)):
            await self.write(REG_MAP_SEL + 4 * index, word)

    async def program_init_table(self, sequence=INIT_SEQUENCE):
        for index, entry in enumerate(sequence):
            await self.write(REG_INIT_CMD + 8 * index, init_word(entry))
            await self.write(REG_INIT_WAIT + 8 * index, entry.wait)
        await self.write(REG_INIT_LENGTH, len(sequence))

    async def run_init(self, limit=2000, subchannels=None, start=True):
        if start:
            await self.write(REG_CTRL, CTRL_INIT_START)
        if subchannels is None:
            subchannels = range(self.num_subch)
        done_mask = sum(1 << sub for sub in subchannels)
        begin = self.cycle
        while True:
            status = await self.read(REG_STATUS)
            if status & done_mask == done_mask:
                return self.cycle - begin
            if self.cycle - begin > limit:
                raise WatchdogError(f"STATUS.INIT_DONE is 0x{status & 0xF:x} after {limit} cycles")
            await self.wait_cycles(4)

    async def setup(self, refresh=True, same_bank=False, extents=True, timing=None,
                    debt_limit=None, subchannels=None):
        """Program the block after reset and bring every subchannel up."""
        if extents:
            await self.default_extents()
        for name, value in (timing or {}).items():
            await self.write_timing(name, value)
        if debt_limit is not None:
            await self.write(REG_REFRESH_DEBT_LIMIT, debt_limit)
        await self.program_init_table()
        await self.run_init(subchannels=subchannels)
        ctrl = (CTRL_REFRESH_EN if refresh else 0) | (CTRL_REFRESH_SAME_BANK if same_bank else 0)
        await self.write(REG_CTRL, ctrl)
        if refresh:
            for sub in range(self.num_subch) if subchannels is None else subchannels:
                self.dimms[sub].arm_refresh_check(effective_debt_limit(debt_limit))

    # Traffic helpers

    def line_address(self, granule, index):
        return granule * GRANULE_LINES + index

    def random_line(self):
        return bytes(self.rng.getrandbits(8) for _ in range(LINE_BYTES))

    def location(self, addr):
        return self.model.map.decode(addr)

    def preload(self, addr, data=None, poisoned=False):
        """Store a line in its DIMM and tell the model."""
        data = self.random_line() if data is None else bytes(data)
        where = self.location(addr)
        burst = rs.poison_burst() if poisoned else rs.encode_line(data)
        self.dimms[where.sub].backdoor_write(where.bg, where.bank, where.row, where.col, burst)
        self.model.preload(addr, data, poisoned)
        return data

    def request(self, host, opcode, addr, data=None, byte_en=FULL_MASK, poison=0, port=None,
                tag=None, not_before=0):
        if data is None:
            data = self.random_line() if opcode != Op.READ else bytes(LINE_BYTES)
        request = Request(host=host, tag=tag, addr=addr, opcode=opcode, poison=poison,
                          data=data, byte_en=byte_en if opcode == Op.WRITE_PARTIAL else FULL_MASK,
                          port=port, not_before=not_before)
        return self.link.send(request)

    # End of test

    async def drain(self, limit=6000):
        await self.wait_for(lambda: not self.link.pending() and not self.scoreboard.outstanding,
                            limit, "every request answered")

    async def finish(self, check_idle=True, limit=6000, refresh_lost_allowed=False):
        """Drain, then check idle status and every DIMM, and fail on any error."""
        await self.drain(limit)
        self.scoreboard.check_drained()
        if check_idle:
            # Completed writes may still sit in a write queue, and IDLE waits
            # for them to reach the DRAM.
            begin = self.cycle
            while True:
                status = await self.read(REG_STATUS)
                if status & STATUS_IDLE:
                    break
                if self.cycle - begin > 2000:
                    self.scoreboard.error(f"STATUS 0x{status:08x}: IDLE still clear 2000 cycles "
                                          "after the last response")
                    break
                await self.wait_cycles(16)
            if status >> 12 & 0xF:
                self.scoreboard.error(f"STATUS 0x{status:08x}: PHY_ERROR set")
        if not self.in_reset:
            await self.check_refresh_accounting(self.read_refresh_lost, refresh_lost_allowed)
        self.check_dimms()
        cover = self.scoreboard.cover
        if self.link.starved:
            cover["request waiting for a credit"] += self.link.starved
        self.log.info("COVER " + ", ".join(f"{name}={count}" for name, count in sorted(cover.items())))
        self.scoreboard.raise_if_errors()

    def check_dimms(self):
        for dimm in self.dimms:
            if dimm.errors:
                shown = "; ".join(str(error) for error in dimm.errors[:5])
                self.scoreboard.errors.append(
                    f"subchannel {dimm.index}: {len(dimm.errors)} DIMM errors: {shown}")
