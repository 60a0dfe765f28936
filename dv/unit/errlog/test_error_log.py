"""Error log unit tests: per-chip counts and clears against a cycle model."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

CLOCK_NS = 2.5
NUM_CHANNELS = int(os.environ.get("MCH_NUM_CHANNELS", "2"))
NUM_SUBCH = 2 * NUM_CHANNELS
NUM_CHIPS = 10
COUNT_MAX = (1 << 16) - 1

KIND_CORRECTED = 0
KIND_UNCORRECTABLE = 2
SOURCE_HOST = 0
SOURCE_SCRUB = 1

# Bit layouts, first field most significant
EVENT_FIELDS = (("valid", 1), ("kind", 3), ("src", 2), ("bg", 3), ("bank", 2), ("row", 16),
                ("col", 7), ("chip", 4), ("codeword", 3), ("s1", 8), ("s0", 8), ("host", 4))
EVENT_W = sum(bits for _, bits in EVENT_FIELDS)


def pack(fields, values):
    word = 0
    for name, bits in fields:
        value = int(values.get(name, 0))
        assert 0 <= value < (1 << bits), f"{name}={value} does not fit in {bits} bits"
        word = (word << bits) | value
    return word


def join(words, bits):
    value = 0
    for index, word in enumerate(words):
        value |= word << (index * bits)
    return value


class CountModel:
    """The input register and the counters, one step per rising edge."""

    def __init__(self):
        self.registered = [None] * NUM_SUBCH
        self.counts = [[0] * NUM_CHIPS for _ in range(NUM_SUBCH)]

    def edge(self, events, clears):
        for sub in range(NUM_SUBCH):
            held = self.registered[sub]
            for chip in range(NUM_CHIPS):
                hit = held is not None and held["kind"] == KIND_CORRECTED and held["chip"] == chip
                if (sub, chip) in clears:
                    self.counts[sub][chip] = int(hit)
                elif hit and self.counts[sub][chip] != COUNT_MAX:
                    self.counts[sub][chip] += 1
            self.registered[sub] = events[sub]


def counts_of(dut):
    word = dut.log_regs_chip_errors_o.value.to_unsigned()
    return [[(word >> (16 * (sub * NUM_CHIPS + chip))) & 0xFFFF for chip in range(NUM_CHIPS)]
            for sub in range(NUM_SUBCH)]


async def start(dut):
    Clock(dut.clk, CLOCK_NS, unit="ns").start()
    for name in ("sub_log_event_i", "sub_log_replay_event_i", "sub_log_rh_event_i", "regs_log_cfg_i",
                 "regs_log_map_i", "regs_log_map_write_i", "regs_log_failed_chip_i",
                 "regs_log_count_clear_i", "regs_log_pop_i"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


async def run_counts(dut, rng, cycles, event_rate, clear_rate, chips):
    """Drive events and clears just after each edge and compare the counts
    half a cycle later."""
    model = CountModel()
    checked = 0
    for cycle in range(cycles):
        await RisingEdge(dut.clk)
        events, words = [], []
        for sub in range(NUM_SUBCH):
            if rng.random() < event_rate:
                event = dict(valid=1, kind=rng.choice((KIND_CORRECTED, KIND_CORRECTED, KIND_UNCORRECTABLE)),
                             src=rng.choice((SOURCE_HOST, SOURCE_SCRUB)), chip=rng.choice(chips),
                             row=rng.randrange(1 << 16), host=rng.randrange(16))
                events.append(event)
                words.append(pack(EVENT_FIELDS, event))
            else:
                events.append(None)
                words.append(0)
        clears = set()
        if rng.random() < clear_rate:
            clears.add((rng.randrange(NUM_SUBCH), rng.choice(chips)))
        dut.sub_log_event_i.value = join(words, EVENT_W)
        dut.regs_log_count_clear_i.value = sum(1 << (sub * NUM_CHIPS + chip) for sub, chip in clears)
        model.edge(events, clears)

        await FallingEdge(dut.clk)
        seen = counts_of(dut)
        # The model has taken the coming edge already, so compare what the
        # design shows now with the step before it
        if cycle > 0:
            assert seen == before, f"cycle {cycle}: CHIP_ERRORS {seen}, expected {before}"
            checked += 1
        before = [row[:] for row in model.counts]
    return checked, model


@cocotb.test()
async def test_counts_follow_corrected_events(dut):
    """Corrected events on every subchannel, one chip each, counted per chip."""
    rng = random.Random(1)
    await start(dut)
    checked, model = await run_counts(dut, rng, 400, 0.6, 0.0, list(range(NUM_CHIPS)))
    assert checked > 300
    assert any(count > 5 for row in model.counts for count in row)


@cocotb.test()
async def test_counts_cleared_with_events(dut):
    """Clears of single counters, some in the cycle of an event for the same
    chip, which the count keeps."""
    rng = random.Random(2)
    await start(dut)
    await run_counts(dut, rng, 600, 0.7, 0.3, [2, 7])
