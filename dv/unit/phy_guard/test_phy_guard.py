"""PHY guard unit tests: the settle after a timing write."""

import math

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

CLOCK_NS = 2.5
SLOT_CLOCKS = 4
BURST_CLOCKS = 8

# Timing registers in address order, with their reset values in nCK
TIMING_RESET = {
    "t_cl": 26, "t_cwl": 24, "t_rcd": 26, "t_rp": 26, "t_ras": 52, "t_rc": 78,
    "t_rrd_s": 8, "t_rrd_l": 8, "t_faw": 32, "t_ccd_s": 8, "t_ccd_l": 8, "t_ccd_l_wr": 32,
    "t_wtr_s": 4, "t_wtr_l": 16, "t_rtw": 12, "t_rtp": 12, "t_wr": 48, "t_mrd": 23,
    "t_mrw": 8, "t_rfc": 472, "t_rfcsb": 208, "t_refsbrd": 48,
}
REFI_RESET = 6240
NCK_W = 10
REFI_W = 16

CMD_REFAB = 7


def timing_word(values):
    word = 0
    for name in TIMING_RESET:
        word = (word << NCK_W) | values[name]
    return (word << REFI_W) | REFI_RESET


def longest(values):
    """Largest distance that any command asks of a later one (Timing table)."""
    write = values["t_cwl"] + BURST_CLOCKS + max(values["t_wr"], values["t_wtr_s"], values["t_wtr_l"])
    others = [value for name, value in values.items() if name not in ("t_cl", "t_cwl", "t_wr")]
    return max(write, *others)


def settle_end(write_cycle, values):
    """First cycle in which the guard reads clear again after a write in
    write_cycle, as the Interface Specification's quiet cycles give it."""
    return write_cycle + 6 + max(0, math.ceil((longest(values) - 1) / SLOT_CLOCKS))


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.timing = dict(TIMING_RESET)
        self.pending = []  # (cycle, values) for the subchannel's copy

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        dut.rst_n.value = 0
        dut.regs_guard_timing_i.value = timing_word(self.timing)
        dut.regs_guard_retime_i.value = 0
        dut.lane_valid_i.value = 0
        dut.lane_slot_i.value = 0
        dut.lane_cmd_i.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(8):
            await self.step()

    def write(self, **fields):
        """A timing write whose access phase is the next step. The copy in
        the subchannel takes the values two cycles later."""
        values = dict(self.pending[-1][1] if self.pending else self.timing)
        values.update(fields)
        self.pending.append((self.cycle + 2, values))
        return self.cycle

    async def step(self, retime=False, lane=None):
        """Drive one cycle and return the guard's clear and settle in it."""
        dut = self.dut
        await FallingEdge(dut.clk)
        while self.pending and self.pending[0][0] <= self.cycle:
            self.timing = self.pending.pop(0)[1]
        dut.regs_guard_timing_i.value = timing_word(self.timing)
        dut.regs_guard_retime_i.value = int(retime)
        if lane is None:
            dut.lane_valid_i.value = 0
        else:
            command, slot = lane
            dut.lane_valid_i.value = 1
            dut.lane_slot_i.value = slot
            dut.lane_cmd_i.value = command
        await ReadOnly()
        clear = bool(dut.guard_seq_clear_o.value)
        settle = bool(dut.guard_seq_settle_o.value)
        self.cycle += 1
        return clear, settle

    async def run_until_clear(self, limit=2000):
        """Steps until the guard reads clear, and returns that cycle."""
        for _ in range(limit):
            cycle = self.cycle
            clear, settle = await self.step()
            assert clear != settle or not clear, f"cycle {cycle}: clear during the settle"
            if clear:
                # two more cycles, so that the bound checker samples the end
                await self.step()
                await self.step()
                return cycle
        raise AssertionError(f"guard not clear within {limit} cycles")


async def one_write(dut, **fields):
    bench = Bench(dut)
    await bench.start()
    write_cycle = bench.write(**fields)
    clear, settle = await bench.step(retime=True)
    assert clear and not settle, "the guard should still read clear in the write's own cycle"
    clear, settle = await bench.step()
    assert settle and not clear, "the settle should start in the cycle after the write"
    end = await bench.run_until_clear()
    values = dict(TIMING_RESET, **fields)
    # A recovery step decided in the end cycle is driven in the next, in slot 0,
    # and the last command before the write was driven in slot 3 of t + 1
    assert SLOT_CLOCKS * (end + 1) >= SLOT_CLOCKS * (write_cycle + 1) + 3 + longest(values)
    assert end == settle_end(write_cycle, values), (
        f"settle ended in cycle {end}, {settle_end(write_cycle, values)} expected")
    return bench, end


@cocotb.test()
async def test_settle_unchanged_value(dut):
    """A write of an unchanged value settles for the reset T_RFC (124 cycles)."""
    bench, end = await one_write(dut, t_refsbrd=48)
    assert end - 8 == 124


@cocotb.test()
async def test_settle_raised_refresh(dut):
    """A raised T_RFC sets the settle length, not the old value."""
    await one_write(dut, t_rfc=520)


@cocotb.test()
async def test_settle_write_distance(dut):
    """The WR's distance reaches the guard a cycle after the others, and the
    settle still takes it (T_CWL 48 and T_WR 1,023 give 1,079 nCK)."""
    await one_write(dut, t_cwl=48, t_wr=1023)


@cocotb.test()
async def test_settle_lowered_keeps_running_count(dut):
    """A REFab driven just before a write that lowers T_RFC keeps its old
    distance, and the settle follows the new values."""
    bench = Bench(dut)
    await bench.start()
    refab_cycle = bench.cycle
    await bench.step(lane=(CMD_REFAB, 3))
    write_cycle = bench.write(t_rfc=100)
    await bench.step(retime=True)
    end = await bench.run_until_clear()
    refab_end = refab_cycle + 1 + math.ceil((TIMING_RESET["t_rfc"] + 3 - SLOT_CLOCKS) / SLOT_CLOCKS)
    values = dict(TIMING_RESET, t_rfc=100)
    assert end == max(refab_end, settle_end(write_cycle, values)), f"clear in cycle {end}"


@cocotb.test()
async def test_settle_restarts_on_second_write(dut):
    """Writes with access phases t and t + 2: the settle follows the final
    values from the second write."""
    bench = Bench(dut)
    await bench.start()
    bench.write(t_rfc=1000)
    await bench.step(retime=True)
    await bench.step()
    second = bench.write(t_rfc=100)
    await bench.step(retime=True)
    end = await bench.run_until_clear()
    values = dict(TIMING_RESET, t_rfc=100)
    assert end == settle_end(second, values), f"clear in cycle {end}"


@cocotb.test()
async def test_settle_reset(dut):
    """Reset in mid-settle leaves the guard clear."""
    bench = Bench(dut)
    await bench.start()
    bench.write(t_rfc=520)
    await bench.step(retime=True)
    for _ in range(20):
        clear, settle = await bench.step()
        assert settle and not clear
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ReadOnly()
    assert dut.guard_seq_settle_o.value == 0
    assert dut.guard_seq_clear_o.value == 1
