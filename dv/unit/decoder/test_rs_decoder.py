"""Syndrome unit and chipkill decoder against the code reference."""

import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from mch_tb import rs
from mch_tb.phy_fields import BEATS_PER_CYCLE, pack_beats

CLOCK_NS = 2.5
HALF_BYTES = rs.LINE_BYTES // 2
DRAIN_CYCLES = 64
LineStatus = rs.LineStatus


@dataclass
class Burst:
    beats: list
    failed_chip: int | None
    label: str
    ret_slot: int | None = None
    straddles: int = 0
    expected: rs.Decoded = None
    sent: list = field(default_factory=list)

    def __post_init__(self):
        self.expected = rs.decode_burst(self.beats, self.failed_chip)

    def describe(self):
        beats = " ".join(f"{beat:010x}" for beat in self.beats)
        return f"{self.label} (ret_slot {self.ret_slot}, failed chip {self.failed_chip}, beats {beats})"


@dataclass
class Output:
    cycle: int
    ret_slot: int
    half: int
    data: int
    status: int
    chip: int


def line_half(line, half):
    return int.from_bytes(line[half * HALF_BYTES : (half + 1) * HALF_BYTES], "little")


def random_line(rng):
    return bytes(rng.getrandbits(8) for _ in range(rs.LINE_BYTES))


class DecoderBench:
    """Drives halves into tb_rs_decoder on a schedule and records every output."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.halves = {}
        self.failed_changes = {}
        self.reset_cycles = set()
        self.outputs = []
        self.syndrome_halves = []
        self.problems = []
        self.latencies = []

    async def start(self, reset_cycles=4):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.tb_failed_valid_i.value = 0
        dut.tb_failed_chip_i.value = 0
        dut.tb_half_valid_i.value = 0
        dut.tb_half_ret_slot_i.value = 0
        dut.tb_half_index_i.value = 0
        dut.tb_half_straddles_i.value = 0
        dut.tb_half_beats_i.value = 0
        self.reset_cycles.update(range(1, reset_cycles + 1))
        cocotb.start_soon(self._run())
        await self.run_until(reset_cycles + 2)

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self._drive(self.cycle)
            await ReadOnly()
            self._sample(self.cycle)

    def _drive(self, cycle):
        dut = self.dut
        dut.rst_n.value = 0 if cycle in self.reset_cycles else 1
        if cycle in self.failed_changes:
            chip = self.failed_changes[cycle]
            dut.tb_failed_valid_i.value = int(chip is not None)
            dut.tb_failed_chip_i.value = chip or 0
        scheduled = self.halves.get(cycle)
        if scheduled is None:
            # Idle halves carry junk to show that beats without valid are ignored
            dut.tb_half_valid_i.value = 0
            dut.tb_half_index_i.value = self.rng.getrandbits(1)
            dut.tb_half_straddles_i.value = self.rng.getrandbits(1)
            dut.tb_half_beats_i.value = self.rng.getrandbits(BEATS_PER_CYCLE * 40)
            return
        burst, half = scheduled
        dut.tb_half_valid_i.value = 1
        dut.tb_half_ret_slot_i.value = burst.ret_slot
        dut.tb_half_index_i.value = half
        dut.tb_half_straddles_i.value = burst.straddles
        dut.tb_half_beats_i.value = pack_beats(burst.beats[half * BEATS_PER_CYCLE : (half + 1) * BEATS_PER_CYCLE])

    def _sample(self, cycle):
        dut = self.dut
        in_reset = cycle in self.reset_cycles
        if str(dut.syn_tb_valid_o.value) == "1":
            self.syndrome_halves.append((cycle, int(dut.syn_tb_half_o.value)))
        valid = str(dut.dec_tb_valid_o.value)
        if valid not in ("0", "1"):
            if not in_reset:
                self.problems.append(f"cycle {cycle}: decoder output valid is {valid}")
            return
        if valid == "0":
            return
        if in_reset:
            self.problems.append(f"cycle {cycle}: decoder output valid during reset")
            return
        try:
            self.outputs.append(
                Output(
                    cycle,
                    int(dut.dec_tb_ret_slot_o.value),
                    int(dut.dec_tb_half_o.value),
                    int(dut.dec_tb_data_o.value) if dut.dec_tb_data_o.value.is_resolvable else None,
                    int(dut.dec_tb_status_o.value),
                    int(dut.dec_tb_chip_o.value) if dut.dec_tb_chip_o.value.is_resolvable else None,
                )
            )
        except ValueError:
            self.problems.append(f"cycle {cycle}: unknown value on a valid decoder output")

    # Scheduling

    def next_free(self, lead=2):
        return max([self.cycle + lead] + [cycle + 1 for cycle in self.halves])

    def send(self, burst, at):
        for half in (0, 1):
            if at + half in self.halves:
                raise ValueError(f"cycle {at + half} already carries a half")
            self.halves[at + half] = (burst, half)
        burst.sent = [at, at + 1]
        if burst.ret_slot is None:
            burst.ret_slot = self.rng.randrange(16)
        return at + 2

    def send_all(self, bursts, spacing=2, start=None):
        at = self.next_free() if start is None else start
        for burst in bursts:
            self.send(burst, at)
            at += spacing if isinstance(spacing, int) else self.rng.choice(spacing)
        return at

    def set_failed(self, chip, at):
        self.failed_changes[at] = chip

    def reset_at(self, start, length):
        self.reset_cycles.update(range(start, start + length))

    async def run_until(self, cycle):
        while self.cycle < cycle:
            await RisingEdge(self.dut.clk)

    async def drain(self):
        last = max([self.cycle] + list(self.halves) + list(self.failed_changes) + list(self.reset_cycles))
        await self.run_until(last + DRAIN_CYCLES)

    # Checking

    def check(self, bursts):
        """Match outputs to bursts in order and compare them with the reference."""
        failures = list(self.problems)
        outputs = self.outputs
        if len(outputs) != 2 * len(bursts):
            failures.append(f"{len(outputs)} output halves for {len(bursts)} bursts")
        for index, burst in enumerate(bursts):
            pair = outputs[2 * index : 2 * index + 2]
            if len(pair) < 2:
                failures.append(f"no output for {burst.describe()}")
                continue
            failures += self._compare(burst, pair)
        return failures

    def _compare(self, burst, pair):
        expected = burst.expected
        problems = []
        for half, output in enumerate(pair):
            self.latencies.append(output.cycle - burst.sent[half])
            if output.half != half or output.ret_slot != burst.ret_slot:
                problems.append(f"half {output.half} ret_slot {output.ret_slot}, expected half {half} ret_slot {burst.ret_slot}")
            if expected.line is not None and output.data != line_half(expected.line, half):
                got = "X" if output.data is None else f"{output.data:064x}"
                problems.append(f"half {half} data {got}, expected {line_half(expected.line, half):064x}")
        status = pair[1].status
        if status != expected.status:
            problems.append(f"status {LineStatus(status).name}, expected {expected.status.name}")
        elif expected.status == LineStatus.CORRECTED and pair[1].chip != expected.chip:
            problems.append(f"chip {pair[1].chip}, expected {expected.chip}")
        return [f"{burst.describe()}: {problem}" for problem in problems]

    def finish(self, bursts, name):
        failures = self.check(bursts)
        latencies = sorted(set(self.latencies))
        if len(latencies) > 1:
            failures.append(f"latency varies: {latencies}")
        self.dut._log.info("%s: %d bursts, latency %s cycles, %d failures", name, len(bursts), latencies, len(failures))
        for failure in failures[:20]:
            self.dut._log.error("%s", failure)
        assert bursts, "no bursts were checked"
        assert not failures, f"{len(failures)} failures, first: {failures[0]}"
        return latencies[0]


async def bench_for(dut):
    bench = DecoderBench(dut, random.Random(cocotb.RANDOM_SEED))
    await bench.start()
    return bench


def clean_burst(rng, failed_chip=None, label="clean"):
    return Burst(rs.encode_line(random_line(rng)), failed_chip, label)


async def syndrome_latency(bench):
    """Cycles from a half at the input to the same half at the decoder input."""
    probe = clean_burst(bench.rng, label="probe")
    start = bench.next_free()
    bench.send(probe, start)
    await bench.drain()
    arrivals = [cycle for cycle, half in bench.syndrome_halves if cycle >= start and half == 0]
    assert arrivals, "the probe burst never reached the decoder input"
    bench.outputs.clear()
    bench.latencies.clear()
    return arrivals[0] - start


# Tests

@cocotb.test()
async def test_clean_lines(dut):
    bench = await bench_for(dut)
    rng = bench.rng
    bursts = [clean_burst(rng) for _ in range(64)]
    bursts.append(Burst(rs.encode_line(bytes(64)), None, "all zero"))
    bursts.append(Burst(rs.encode_line(bytes([0xFF] * 64)), None, "all ones"))
    bench.send_all(bursts)
    await bench.drain()
    bench.finish(bursts, "clean")


@cocotb.test()
async def test_every_error_value_at_every_chip(dut):
    bench = await bench_for(dut)
    rng = bench.rng
    bursts = []
    covered = {chip: set() for chip in range(rs.NUM_CHIPS)}
    for chip in range(rs.NUM_CHIPS):
        values = list(range(1, 256))
        rng.shuffle(values)
        values += rng.sample(range(1, 256), 8 * 32 - len(values))
        for group in range(32):
            errors = values[8 * group : 8 * group + 8]
            beats = rs.chip_error(rs.encode_line(random_line(rng)), chip, errors)
            bursts.append(Burst(beats, None, f"chip {chip} errors {errors}"))
            covered[chip].update(errors)
    assert all(values == set(range(1, 256)) for values in covered.values())
    bench.send_all(bursts)
    await bench.drain()
    bench.finish(bursts, "every error value")


@cocotb.test()
async def test_single_bits(dut):
    bench = await bench_for(dut)
    rng = bench.rng
    bursts = []
    for chip in range(rs.NUM_CHIPS):
        for beat in range(rs.BEATS_PER_BURST):
            for bit in range(4):
                beats = rs.flip_bit(rs.encode_line(random_line(rng)), chip, beat, bit)
                bursts.append(Burst(beats, None, f"chip {chip} beat {beat} bit {bit}"))
    bench.send_all(bursts)
    await bench.drain()
    bench.finish(bursts, "single bits")


@cocotb.test()
async def test_two_chip_errors(dut):
    bench = await bench_for(dut)
    rng = bench.rng
    bursts = []
    for _ in range(200):
        chip_a, chip_b = rng.sample(range(rs.NUM_CHIPS), 2)
        beats = rs.two_chip_error(rs.encode_line(random_line(rng)), chip_a, chip_b, rng)
        bursts.append(Burst(beats, None, f"chips {chip_a} and {chip_b}"))
    # errors confined to one codeword each but in different chips
    for _ in range(40):
        chip_a, chip_b = rng.sample(range(rs.NUM_CHIPS), 2)
        first, second = rng.sample(range(rs.CODEWORDS), 2)
        errors_a = [0] * rs.CODEWORDS
        errors_b = [0] * rs.CODEWORDS
        errors_a[first] = rng.randrange(1, 256)
        errors_b[second] = rng.randrange(1, 256)
        beats = rs.chip_error(rs.chip_error(rs.encode_line(random_line(rng)), chip_a, errors_a), chip_b, errors_b)
        bursts.append(Burst(beats, None, f"chip {chip_a} in codeword {first}, chip {chip_b} in codeword {second}"))
    assert all(burst.expected.status == LineStatus.UNCORRECTABLE for burst in bursts)
    bench.send_all(bursts)
    await bench.drain()
    bench.finish(bursts, "two chips")


def failed_chip_bursts(rng, failed):
    bursts = []
    for value in (0, 1):
        beats = rs.stuck_chip(rs.encode_line(random_line(rng)), failed, value)
        bursts.append(Burst(beats, failed, f"failed chip stuck at {value}"))
    bursts.append(Burst(rs.random_chip(rs.encode_line(random_line(rng)), failed, rng), failed, "failed chip random"))
    bursts.append(clean_burst(rng, failed, "failed chip, clean line"))
    bursts.append(Burst(rs.flip_bit(rs.encode_line(random_line(rng)), failed, 5, 3), failed, "bit in failed chip"))
    for _ in range(3):
        other = rng.choice([chip for chip in range(rs.NUM_CHIPS) if chip != failed])
        errors = [0] * rs.CODEWORDS
        errors[rng.randrange(rs.CODEWORDS)] = rng.randrange(1, 256)
        beats = rs.chip_error(rs.random_chip(rs.encode_line(random_line(rng)), failed, rng), other, errors)
        bursts.append(Burst(beats, failed, f"second chip {other} errors {errors}"))
        beats = rs.flip_bit(rs.encode_line(random_line(rng)), other, rng.randrange(16), rng.randrange(4))
        bursts.append(Burst(beats, failed, f"bit in chip {other} only"))
    return bursts


@cocotb.test()
async def test_failed_chip(dut):
    bench = await bench_for(dut)
    rng = bench.rng
    bursts = []
    for failed in range(rs.NUM_CHIPS):
        group = failed_chip_bursts(rng, failed)
        bench.set_failed(failed, bench.next_free())
        bench.send_all(group, start=bench.next_free(lead=2) + 1)
        bursts += group
        await bench.drain()
    bench.set_failed(None, bench.next_free())
    await bench.drain()
    statuses = {burst.expected.status for burst in bursts}
    assert statuses == {LineStatus.CLEAN, LineStatus.CORRECTED, LineStatus.UNCORRECTABLE}
    bench.finish(bursts, "failed chip")


@cocotb.test()
async def test_poison(dut):
    bench = await bench_for(dut)
    rng = bench.rng
    poison = rs.poison_burst()
    cases = {None: [], "stuck": []}
    cases[None].append(Burst(poison, None, "poison"))
    for chip in range(rs.NUM_CHIPS):
        beats = rs.chip_error(poison, chip, rs.random_errors(rng))
        cases[None].append(Burst(beats, None, f"poison, chip {chip} error"))
        beats = rs.flip_bit(poison, chip, rng.randrange(16), rng.randrange(4))
        cases[None].append(Burst(beats, None, f"poison, bit in chip {chip}"))
        for value in (0, 1):
            beats = rs.stuck_chip(poison, chip, value)
            cases[None].append(Burst(beats, None, f"poison, chip {chip} stuck at {value}"))
            cases["stuck"].append((chip, beats, f"poison, chip {chip} stuck at {value}"))

    bursts = list(cases[None])
    bench.send_all(cases[None])
    await bench.drain()

    # the stuck chip marked failed, then another chip marked failed
    for chip in range(rs.NUM_CHIPS):
        other = (chip + 1 + rng.randrange(9)) % rs.NUM_CHIPS
        for failed in (chip, other):
            group = [Burst(beats, failed, label) for stuck, beats, label in cases["stuck"] if stuck == chip]
            group.append(Burst(poison, failed, "poison"))
            bench.set_failed(failed, bench.next_free())
            bench.send_all(group, start=bench.next_free(lead=2) + 1)
            bursts += group
            await bench.drain()
    bench.set_failed(None, bench.next_free())
    await bench.drain()
    assert any(burst.expected.status == LineStatus.POISON for burst in bursts)
    bench.finish(bursts, "poison")


@cocotb.test()
async def test_failed_chip_change(dut):
    bench = await bench_for(dut)
    rng = bench.rng
    syndrome = await syndrome_latency(bench)

    # An error in chip 5 of codeword 6, so only half 1 tells the modes apart
    def probe(failed, label):
        errors = [0] * rs.CODEWORDS
        errors[6] = rng.randrange(1, 256)
        return Burst(rs.chip_error(rs.encode_line(random_line(rng)), 5, errors), failed, label)

    bursts = []
    gap = 2 * syndrome + 4
    schedule = [(None, None), (3, None), (None, 3), (3, 3)]
    for before, after in schedule:
        # between bursts: the new value is set while nothing is in flight
        at = bench.next_free() + gap
        bench.set_failed(before, at - gap // 2)
        burst = probe(before, f"failed chip {before} set before the burst")
        bench.send(burst, at)
        bursts.append(burst)

        # in the middle of a burst: the change lands as half 1 reaches the decoder
        at = bench.next_free() + gap
        burst = probe(before, f"failed chip {before} changed to {after} with half 1 at the decoder")
        bench.send(burst, at)
        bench.set_failed(after, at + syndrome + 1)
        bursts.append(burst)
    bench.set_failed(None, bench.next_free() + gap)
    await bench.drain()
    assert {burst.expected.status for burst in bursts} == {LineStatus.CORRECTED, LineStatus.UNCORRECTABLE}
    bench.finish(bursts, "failed chip change")


@cocotb.test()
async def test_failed_chip_from_first_beat(dut):
    """A FAILED_CHIP change applies to the bursts whose first beat arrives
    after the write. A value driven from cycle c stands for a write whose
    access phase is in c - 1, so a burst uses it when its first beat comes in
    c or later. Half 0 reaches the syndrome input one cycle after the
    aligner cuts it, and the cut comes a cycle after the first beat when the
    half straddles two cycles of lanes, so the first beat came 1 + straddles
    cycles before half 0 at the input."""
    bench = await bench_for(dut)
    rng = bench.rng

    # Each change with an error chip that tells the two modes apart
    changes = [(None, 3, 5), (3, None, 5), (3, 7, 3)]
    bursts = []
    for before, after, error_chip in changes:
        for straddles in (0, 1):
            for offset in (-3, -2, -1, 0, 1):
                mode = after if offset >= 0 else before
                errors = [0] * rs.CODEWORDS
                errors[rng.randrange(rs.CODEWORDS)] = rng.randrange(1, 256)
                beats = rs.chip_error(rs.encode_line(random_line(rng)), error_chip, errors)
                label = (f"FAILED_CHIP {before} to {after}, first beat {offset:+d} cycles from the change, "
                         f"straddles {straddles}")
                burst = Burst(beats, mode, label, straddles=straddles)
                other = rs.decode_burst(beats, before if mode == after else after)
                assert (other.status, other.chip) != (burst.expected.status, burst.expected.chip), label

                start = bench.next_free() + 4
                bench.set_failed(before, start)
                change = start + 6
                bench.set_failed(after, change)
                bench.send(burst, change + offset + 1 + straddles)
                bursts.append(burst)
    bench.set_failed(None, bench.next_free() + 4)
    await bench.drain()
    bench.finish(bursts, "failed chip from the first beat")


def mixed_burst(rng):
    kind = rng.randrange(4)
    line = random_line(rng)
    beats = rs.encode_line(line)
    if kind == 0:
        return Burst(beats, None, "clean")
    if kind == 1:
        chip = rng.randrange(rs.NUM_CHIPS)
        return Burst(rs.chip_error(beats, chip, rs.random_errors(rng)), None, f"chip {chip} error")
    if kind == 2:
        chip_a, chip_b = rng.sample(range(rs.NUM_CHIPS), 2)
        return Burst(rs.two_chip_error(beats, chip_a, chip_b, rng), None, f"chips {chip_a} and {chip_b}")
    return Burst(rs.poison_burst(), None, "poison")


@cocotb.test()
async def test_back_to_back(dut):
    bench = await bench_for(dut)
    rng = bench.rng
    bursts = [mixed_burst(rng) for _ in range(200)]
    bench.send_all(bursts)
    await bench.drain()
    latency = bench.finish(bursts, "back to back")

    spaced = [mixed_burst(rng) for _ in range(100)]
    bench.outputs.clear()
    bench.send_all(spaced, spacing=(2, 3, 4, 7))
    await bench.drain()
    assert bench.finish(spaced, "random spacing") == latency


@cocotb.test()
async def test_correction_cost(dut):
    bench = await bench_for(dut)
    rng = bench.rng
    clean = [clean_burst(rng) for _ in range(20)]
    bench.send_all(clean, spacing=5)
    await bench.drain()
    clean_latency = bench.finish(clean, "clean latency")

    bench.outputs.clear()
    bench.latencies.clear()
    corrected = []
    for _ in range(20):
        chip = rng.randrange(rs.NUM_CHIPS)
        corrected.append(Burst(rs.chip_error(rs.encode_line(random_line(rng)), chip, rs.random_errors(rng)), None,
                               f"chip {chip} error"))
    assert all(burst.expected.status == LineStatus.CORRECTED for burst in corrected)
    bench.send_all(corrected, spacing=5)
    await bench.drain()
    corrected_latency = bench.finish(corrected, "corrected latency")
    assert corrected_latency == clean_latency, f"corrected {corrected_latency} cycles, clean {clean_latency}"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    bench = await bench_for(dut)
    rng = bench.rng
    before = [mixed_burst(rng) for _ in range(20)]
    start = bench.next_free()
    bench.send_all(before, start=start)
    reset_start = start + 13
    bench.reset_at(reset_start, 3)
    for cycle in list(bench.halves):
        if cycle >= reset_start:
            del bench.halves[cycle]

    # a burst in the first cycle after reset, then more
    after = [mixed_burst(rng) for _ in range(10)]
    bench.send_all(after, start=reset_start + 3)
    await bench.drain()
    outputs_after = [output for output in bench.outputs if output.cycle > reset_start + 3]
    bench.outputs = outputs_after
    assert not bench.problems, bench.problems[0]
    bench.finish(after, "after reset")
