"""Cycle of STATUS.INIT_DONE, read at the ports."""

import cocotb

from mch_tb import cases
from mch_tb.dimm import _element
from mch_tb.env import MchEnv, init_word
from mch_tb.host_fields import Op
from mch_tb.model import (
    CTRL_INIT_START,
    REG_ALERT_COUNT,
    REG_CTRL,
    REG_INIT_CMD,
    REG_INIT_LENGTH,
    REG_INIT_WAIT,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_REPLAY_WINDOW,
    REG_STATUS,
    alert_count,
)
from mch_tb.phy_fields import SLOTS_W, Cmd, unpack_slots
from test_top import bring_up, lines_on_sub

RESET_TO_START = 300
START_AFTER_RESET = 128
PROBE_TAIL = 8
APB_SUBMIT_LEAD = 3

# An APB read returns the register as it stood in the setup phase, one cycle
# before the access phase. The specification leaves this open, and
# test_apb_read_matches_irq pins it against mc_cpu_irq_o.
READ_LAG = 1
IRQ_PHY_ERROR = 1 << 0

FEW_ENTRIES = cases.init_table("few_entries")
ONE_ENTRY = cases.init_table("one_entry")
FULL_TABLE = cases.init_table("full")
BACK_TO_BACK = cases.init_table("back_to_back")


class PortMonitor:
    """Commands, alert and reset as seen at the ports, sampled before each
    rising edge so that cycle n holds what the design takes at edge n."""

    def __init__(self, env):
        self.env = env
        self.clear()
        self.dimm_offset = None
        self.listeners = []
        env.sample_hooks.append(self)

    def clear(self):
        self.commands = [[] for _ in range(self.env.num_subch)]
        self.alert_low = [set() for _ in range(self.env.num_subch)]

    def __call__(self, edge):
        dut = self.env.dut
        self.dimm_offset = edge + 1 - self.env.dimms[0].cycle
        if str(dut.rst_n.value) != "1":
            return
        alert_n = dut.phy_mc_alert_n_i.value.to_unsigned()
        cmd = dut.mc_phy_cmd_o.value
        for sub in range(self.env.num_subch):
            if not alert_n >> sub & 1:
                self.alert_low[sub].add(edge)
            slots = _element(cmd, sub, SLOTS_W)
            if slots is None:
                self.env.scoreboard.error(f"cycle {edge}: subchannel {sub} command slots unknown")
                continue
            for slot, command in enumerate(unpack_slots(slots)):
                if command.cmd != Cmd.NOP:
                    self.commands[sub].append((edge, slot, command))
        for listener in self.listeners:
            listener(edge)

    def hold_alert(self, first, last):
        """Pull every subchannel's alert low from env cycle first to last."""
        for dimm in self.env.dimms:
            dimm.hold_alert(first - self.dimm_offset, last - first + 1)


class StatusProbe:
    """Reads a register back to back, two cycles apart. Once the expected
    cycle is known the reads are moved by one cycle if needed, so that one of
    them has its access phase in the cycle given to align()."""

    def __init__(self, env, first_access, offset=REG_STATUS):
        self.env = env
        self.offset = offset
        self.next_access = first_access
        self.accesses = []
        self.stop_after = None
        env.drive_hooks.append(self)

    def align(self, cycle, stop_after):
        if (self.next_access - cycle) % 2:
            self.next_access += 1
        self.stop_after = stop_after

    def __call__(self, edge):
        if self.next_access is None or edge + APB_SUBMIT_LEAD != self.next_access:
            return
        if self.stop_after is not None and self.next_access > self.stop_after:
            self.next_access = None
            return
        self.accesses.append((self.next_access, self.env.apb.submit(self.offset, False)))
        self.next_access += 2

    async def finish(self):
        await self.env.wait_for(lambda: self.next_access is None, 3000, "end of the STATUS reads")
        self.env.drive_hooks.remove(self)
        for _, access in self.accesses:
            await access.done.wait()
        for planned, access in self.accesses:
            assert access.done_cycle == planned, \
                f"STATUS read meant for cycle {planned} had its access phase in {access.done_cycle}"
        return [(access.done_cycle, access.rdata) for _, access in self.accesses]


def table_cycles(first, table):
    """Cycle of every entry and the cycle in which a further one would go out."""
    cycles = []
    cycle = first
    for entry in table:
        cycles.append(cycle)
        cycle += entry[5] + 1
    return cycles, cycle


def init_done_cycle(after_table, window, low_cycles):
    cycle = after_table + window
    while cycle - 1 in low_cycles:
        cycle += 1
    return cycle


async def program_table(env, table, window):
    for index, entry in enumerate(table):
        await env.write(REG_INIT_CMD + 8 * index, init_word(entry))
        await env.write(REG_INIT_WAIT + 8 * index, entry.wait)
    await env.write(REG_INIT_LENGTH, len(table))
    if window is not None:
        await env.write(REG_REPLAY_WINDOW, window)


def queue_traffic(env):
    """A read and a write to every subchannel, sent before the init starts."""
    host = 0
    for sub in range(env.num_subch):
        read_line, write_line = lines_on_sub(env, host, sub, 2)
        env.preload(read_line)
        env.request(host, Op.READ, read_line)
        env.request(host, Op.WRITE, write_line)


class InitRun:
    """One init after a reset, with the ports watched every cycle. STATUS
    is read so that one read shows the cycle before the expected one
    (phase 0) or the expected one itself (phase 1)."""

    def __init__(self, env, monitor, table, window, phase, start_latency=None,
                 alert_extra=None, traffic=False):
        self.env = env
        self.monitor = monitor
        self.table = table
        self.window = 16 if window is None else window
        self.window_written = window
        self.phase = phase
        self.start_latency = start_latency
        self.alert_extra = alert_extra
        self.traffic = traffic
        self.start_write = None
        self.first_command = None
        self.probe = None

    async def run(self, first=False):
        env = self.env
        if not first:
            await env.reset(before_release=self.monitor.clear)
        release = env.reset_release_cycle
        await program_table(env, self.table, self.window_written)
        if self.traffic:
            await env.default_extents()
            queue_traffic(env)
        await env.wait_for(lambda: env.cycle >= release + RESET_TO_START, RESET_TO_START + 10,
                           "the start cycle")
        self.monitor.listeners = [self.watch]
        access = await env.write(REG_CTRL, CTRL_INIT_START)
        self.start_write = access.done_cycle
        self.probe = StatusProbe(env, self.start_write + 4)
        if not self.table:
            self.predict(self.start_write + self.start_latency)
        reads = await self.probe.finish()
        self.monitor.listeners = []
        return self.evaluate(release, reads)

    def watch(self, edge):
        if self.first_command is not None or not self.table:
            return
        for sub in range(self.env.num_subch):
            if self.monitor.commands[sub]:
                self.first_command = self.monitor.commands[sub][0][0]
                self.predict(self.first_command + self.leading_nops())
                return

    def leading_nops(self):
        """Cycles from entry 0 to the first entry that is seen at the port."""
        offset = 0
        for entry in self.table:
            if entry[0] != Cmd.NOP:
                break
            offset += entry[5] + 1
        return offset

    def predict(self, first_entry):
        cycles, after = table_cycles(first_entry, self.table)
        expected = after + self.window
        if self.alert_extra is not None:
            last = cycles[-1]
            release = after + self.window + self.alert_extra
            self.monitor.hold_alert(last + 2, release - 1)
            expected = release + 1
        self.probe.align(expected - 1 + self.phase + READ_LAG, expected + READ_LAG + PROBE_TAIL)

    def evaluate(self, release, reads):
        """Offsets of every STATUS read from each subchannel's expected cycle,
        with the value read, and a list of problems."""
        env = self.env
        problems = []
        offsets = {}
        shown = [entry for entry in self.table if entry[0] != Cmd.NOP]
        for sub in range(env.num_subch):
            seen = self.monitor.commands[sub]
            if self.table:
                if not seen:
                    problems.append(f"subchannel {sub}: no init command seen")
                    continue
                first_entry = seen[0][0] - self.leading_nops()
            else:
                first_entry = self.start_write + self.start_latency
            cycles, after = table_cycles(first_entry, self.table)
            expected = init_done_cycle(after, self.window, self.monitor.alert_low[sub])

            # The table at the port
            wanted = [(cycle, 0, entry) for cycle, entry in zip(cycles, self.table) if entry[0] != Cmd.NOP]
            for (cycle, slot, entry), got in zip(wanted, seen):
                command, bg, bank, mr_addr, mr_op, _ = entry
                fields = (got[2].cmd, got[2].bg, got[2].bank)
                if command == Cmd.MRW:
                    fields += (got[2].mr_addr, got[2].mr_op)
                    want = (command, bg, bank, mr_addr, mr_op)
                else:
                    want = (command, bg, bank)
                if (got[0], got[1]) != (cycle, slot) or fields != want:
                    problems.append(f"subchannel {sub}: init entry {Cmd(command).name} expected in cycle "
                                    f"{cycle} slot {slot}, seen {got[2]} in cycle {got[0]} slot {got[1]}")
            if len(seen) < len(shown):
                problems.append(f"subchannel {sub}: {len(seen)} of {len(shown)} init commands seen")

            # Nothing before the start, no traffic before INIT_DONE
            if seen and seen[0][0] <= self.start_write:
                problems.append(f"subchannel {sub}: {seen[0][2]} in cycle {seen[0][0]}, INIT_START "
                                f"written in cycle {self.start_write}")
            if seen and seen[0][0] < release + START_AFTER_RESET:
                problems.append(f"subchannel {sub}: first command {seen[0][0] - release} cycles after reset")
            early = [entry for entry in seen[len(shown):] if entry[0] < expected]
            if early:
                problems.append(f"subchannel {sub}: {early[0][2]} in cycle {early[0][0]}, before "
                                f"INIT_DONE is due in cycle {expected}")
            if not self.traffic and len(seen) > len(shown):
                extra = seen[len(shown)]
                problems.append(f"subchannel {sub}: {extra[2]} in cycle {extra[0]} with no request queued")

            offsets[sub] = [(cycle - READ_LAG - expected, word >> sub & 1) for cycle, word in reads]
        return offsets, problems


def judge(runs, names):
    """Pin the cycle in which a bit becomes set, from the reads of all runs.
    names maps each key of the runs to the bit's name. A read one cycle
    before the expected cycle must see 0 and a read in it 1."""
    problems = []
    for key, name in names.items():
        wrong = []
        covered = set()
        for offsets in runs:
            for offset, bit in offsets.get(key, []):
                covered.add(offset)
                if bit != (offset >= 0):
                    wrong.append((offset, bit))
        zeros = [offset for offset, bit in wrong if bit == 0]
        ones = [offset for offset, bit in wrong if bit == 1]
        if zeros:
            problems.append(f"{name} still 0 {max(zeros)} cycles after the expected cycle")
        if ones:
            problems.append(f"{name} already 1 {-min(ones)} cycles before the expected cycle")
        if not wrong and not {-1, 0} <= covered:
            problems.append(f"{name}: the reads missed the expected cycle or the one before")
    return problems


def init_done_names(env):
    return {sub: f"subchannel {sub}: INIT_DONE" for sub in range(env.num_subch)}


async def run_phases(make_run, first=False):
    runs = []
    problems = []
    for phase in (0, 1):
        run = make_run(phase)
        offsets, found = await run.run(first=first and phase == 0)
        runs.append(offsets)
        problems += [f"phase {phase}: {text}" for text in found]
    return runs, problems


async def init_case(dut, table, window, alert_extra=None):
    env = MchEnv(dut)
    monitor = PortMonitor(env)
    await env.start()

    def make_run(phase):
        return InitRun(env, monitor, table, window, phase, alert_extra=alert_extra,
                       traffic=phase == 1)

    runs, problems = await run_phases(make_run, first=True)
    problems += judge(runs, init_done_names(env))
    return env, problems


async def close(env, problems):
    """Every queued request answered and no DIMM error, then the verdict."""
    await env.finish()
    assert not problems, "; ".join(problems[:6])


@cocotb.test()
async def test_init_done_few_entries(dut):
    """Four entries and REPLAY_WINDOW at 12."""
    env, problems = await init_case(dut, FEW_ENTRIES, 12)
    await close(env, problems)


@cocotb.test()
async def test_init_done_back_to_back(dut):
    """Entries with a wait of 0, each in the cycle after the one before."""
    env, problems = await init_case(dut, BACK_TO_BACK, 12)
    await close(env, problems)


@cocotb.test()
async def test_init_done_full_table(dut):
    """All 32 entries, one of them a NOP, and REPLAY_WINDOW at 24."""
    env, problems = await init_case(dut, FULL_TABLE, 24)
    await close(env, problems)


@cocotb.test()
async def test_init_done_empty_table(dut):
    """INIT_LENGTH 0. The cycle in which entry 0 would go out is not seen
    at the port, so a one-entry table started the same number of cycles
    after reset gives it first."""
    env = MchEnv(dut)
    monitor = PortMonitor(env)
    await env.start()
    measure = InitRun(env, monitor, ONE_ENTRY, None, 0)
    _, problems = await measure.run(first=True)
    assert measure.first_command is not None, "the one-entry table drove nothing"
    latency = measure.first_command - measure.start_write

    def make_run(phase):
        return InitRun(env, monitor, (), None, phase, start_latency=latency, traffic=phase == 1)

    runs, found = await run_phases(make_run)
    problems += found + judge(runs, init_done_names(env))
    dut._log.info(f"FIGURE init_start_latency: cycles={latency}")
    await close(env, problems)


async def alert_case(dut, extra):
    env, problems = await init_case(dut, FEW_ENTRIES, None, alert_extra=extra)
    word = await env.read(REG_ALERT_COUNT)
    for sub in range(env.num_subch):
        if alert_count(word, sub) != 1:
            problems.append(f"subchannel {sub}: ALERT_COUNT reads {alert_count(word, sub)}, expected 1")
    await close(env, problems)


@cocotb.test()
async def test_init_done_alert_released_at_window(dut):
    """The alert goes low after the last entry and is high again exactly in
    the cycle in which the window has passed, so INIT_DONE comes one cycle
    later. No recovery starts."""
    await alert_case(dut, 0)


@cocotb.test()
async def test_init_done_alert_released_late(dut):
    """The alert stays low 37 cycles past the window, and INIT_DONE comes in
    the cycle after it is high again."""
    await alert_case(dut, 37)


@cocotb.test()
async def test_apb_read_matches_irq(dut):
    """The read path against a port watched every cycle. An unexpected read
    burst sets IRQ_STATUS.PHY_ERROR, and mc_cpu_irq_o is high in the same
    cycles as that bit while it is enabled. STATUS.PHY_ERROR is sticky, so
    each phase takes the burst on a subchannel of its own. A read set up in
    the cycle before the interrupt rises must see 0 and one set up in that
    cycle 1, which fixes READ_LAG for the STATUS reads."""
    env = await bring_up(dut, refresh=False)
    monitor = PortMonitor(env)
    rises = []
    raised = [False]

    def watch_irq(edge):
        high = bool(int(dut.mc_cpu_irq_o.value))
        if high and not raised[0]:
            rises.append(edge)
        raised[0] = high

    env.sample_hooks.append(watch_irq)
    await env.write(REG_IRQ_ENABLE, IRQ_PHY_ERROR)
    runs = []
    for phase in (0, 1):
        await env.write(REG_IRQ_STATUS, IRQ_PHY_ERROR)
        await env.wait_cycles(4)
        count = len(rises)
        burst = env.cycle + 12
        probe = StatusProbe(env, burst - 6 + phase, REG_IRQ_STATUS)
        probe.stop_after = burst + 60
        env.dimms[phase].inject_unexpected_burst(burst - monitor.dimm_offset)
        reads = await probe.finish()
        assert len(rises) > count, f"phase {phase}: mc_cpu_irq_o never rose after the burst"
        rise = rises[count]
        runs.append({0: [(cycle - READ_LAG - rise, word & IRQ_PHY_ERROR) for cycle, word in reads]})
        dut._log.info(f"FIGURE irq_after_burst: phase={phase} cycles={rise - burst}")
    env.sample_hooks.remove(watch_irq)
    problems = judge(runs, {0: "IRQ_STATUS.PHY_ERROR against mc_cpu_irq_o"})
    env.check_dimms()
    env.scoreboard.raise_if_errors()
    assert not problems, "; ".join(problems)
