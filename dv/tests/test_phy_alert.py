"""Parity-alert cases driven through the DIMM model and checked at the top's ports."""

import cocotb

from mch_tb.env import INIT_SEQUENCE, MchEnv
from mch_tb.errlog import IRQ_PHY_ERROR, IRQ_SUBCH_FAILED, LogReader
from mch_tb.host_fields import LINE_BYTES, Op
from mch_tb.model import (
    CTRL_INIT_START,
    REG_CTRL,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_STATUS,
    STATUS_PHY_ERROR_SHIFT,
    STATUS_SUBCH_FAILED_SHIFT,
    subch_failed,
)
from mch_tb.phy_fields import BEATS_PER_CYCLE, Cmd
from test_alert import (
    STUCK_CYCLES,
    bring_up,
    check_every_alert,
    check_failure_report,
    check_isolated,
    check_recovery,
    commands_of,
    finish,
    recovered,
    rise_of,
    unretired_at,
    wait_for_fall,
    whole_cycle,
)
from test_top import figure, lines_on_sub, random_request, some_hosts

SUB = 0
FAILED_SEEN_LIMIT = 12000


class PortProbe:
    """The interrupt pin and the read-valid inputs of one subchannel, cycle by
    cycle, numbered as the DIMM model numbers its cycles."""

    def __init__(self, env, sub=SUB):
        self.env = env
        self.sub = sub
        self.dimm = env.dimms[sub]
        self.irq_high = False
        self.rises = []
        self.beats = []
        self.offset = None
        env.drive_hooks.append(self._drive)
        env.sample_hooks.append(self._sample)

    def _drive(self, edge):
        # Right after a rising edge the model has not yet counted the cycle
        # that the edge starts
        self.offset = self.dimm.cycle - edge

    def _sample(self, edge):
        cycle = self.dimm.cycle - 1
        dut = self.env.dut
        high = str(dut.mc_cpu_irq_o.value) == "1"
        if high and not self.irq_high:
            self.rises.append(cycle)
        self.irq_high = high
        try:
            valid = dut.phy_mc_rddata_valid_i.value.to_unsigned()
        except ValueError:
            return
        if valid >> (BEATS_PER_CYCLE * self.sub) & ((1 << BEATS_PER_CYCLE) - 1):
            self.beats.append(cycle)

    def irq_rise(self, since):
        return next((cycle for cycle in self.rises if cycle > since), None)

    def setup_cycle(self, access):
        """The cycle of an APB access's setup phase."""
        return access.setup_cycle - 1 + self.offset


def status_reads_from(env, probe, first, count, offset=REG_STATUS):
    """Queue count reads of one register back to back so that the setup
    phase of the first falls in cycle first, while the APB is otherwise
    idle."""
    reads = []

    def start(edge):
        # The master takes a new access at the next edge
        if not reads and edge + 1 + probe.offset == first:
            reads.extend(env.apb.submit(offset, False) for _ in range(count))

    env.drive_hooks.append(start)
    return reads


def check_set_from(probe, reads, bit, cycle, what):
    """Every read with its setup phase before cycle shows bit clear, and
    every later one shows it set."""
    seen = [(probe.setup_cycle(access), access.rdata >> bit & 1) for access in reads]
    assert seen and seen[0][0] < cycle <= seen[-1][0], f"reads in cycles {[c for c, _ in seen]}"
    wrong = [(setup, value) for setup, value in seen if value != (setup >= cycle)]
    assert not wrong, f"{what}: expected from cycle {cycle}, reads (setup cycle, value) {wrong[:4]}"
    return seen


def failure_cycle(env, dimm, decided):
    """Cycle F: the first cycle at or after A + 3 in which every RD driven
    before has had its beats."""
    reads = [whole_cycle(env, r) for r in dimm.commands if r.command.cmd == Cmd.RD and r.cycle <= decided + 2]
    return max([decided + 3] + reads)


async def traffic_on_sub(env, count=300):
    hosts = some_hosts(env, 8)
    lines = {host: lines_on_sub(env, host, SUB, 12) for host in hosts}
    for host_lines in lines.values():
        for addr in host_lines:
            env.preload(addr)
    for _ in range(count):
        host = env.rng.choice(hosts)
        random_request(env, host, lines[host])
    return hosts, lines


async def read_back_all(env, lines):
    await env.drain()
    for host, host_lines in lines.items():
        for addr in host_lines:
            env.request(host, Op.READ, addr)
    await env.drain()


async def wait_status_failed(env, limit, sub=SUB):
    """Poll STATUS and return the cycle of the first read that shows
    SUBCH_FAILED[sub], or None after limit cycles."""
    begin = env.cycle
    while env.cycle - begin < limit:
        if subch_failed(await env.read(REG_STATUS), sub):
            return env.cycle
        await env.wait_cycles(16)
    return None


async def wait_for_traffic(env, dimm, count=200):
    mark = len(dimm.commands)
    await env.wait_for(lambda: len(dimm.commands) - mark > count, 4000, "traffic on the subchannel")


def failure_timing(env, probe, since, failed_at, what, reads=None, field=None):
    """A register field (STATUS.SUBCH_FAILED or IRQ_STATUS.SUBCH_FAILED,
    read around F) and the enabled interrupt from cycle F on. A
    problem is logged at once and returned, so that the case runs its other
    checks before it fails on it."""
    problems = []
    if reads is not None:
        try:
            name, bit = field
            # Interrupt bits follow their event by a cycle
            first = failed_at + 1 if name.startswith("IRQ_STATUS") else failed_at
            check_set_from(probe, reads, bit, first, name)
        except AssertionError as error:
            problems.append(str(error).splitlines()[0])
    rise = probe.irq_rise(since)
    if rise != failed_at + 1:
        problems.append(f"mc_cpu_irq_o rose in cycle {rise}, expected cycle F + 1 = {failed_at + 1}")
    if not problems:
        return None
    text = f"{what}: " + "; ".join(problems)
    env.log.error(text)
    return text


def check_idle_record(record):
    """The window of an idle subchannel holds at most closing PREabs, which
    name no single bank, so the replay-failure record names bank group 0 and
    bank 0."""
    assert (record.bg, record.bank, record.row, record.col) == (0, 0, 0, 0), \
        f"replay-failure record {record} of an idle subchannel"


@cocotb.test()
async def test_alert_replays_window(dut):
    """An alert in mid traffic: after the PREab and the reopening ACTs, the
    unretired commands are driven again with their spacing and slots, then a
    closing PREab, and every request completes with its data."""
    env = await bring_up(dut, refresh=False)
    dimm = env.dimms[SUB]
    _, lines = await traffic_on_sub(env)
    await wait_for_traffic(env, dimm)
    dimm.hold_alert(dimm.cycle + 2, 16)
    fall = await wait_for_fall(env, SUB)
    await recovered(env, SUB, fall)

    unretired, opened = unretired_at(env, SUB, fall)
    assert unretired, f"nothing in the window at the alert of cycle {fall}"
    replayed, closing = check_isolated(env, SUB, fall)
    figure(dut, "alert_replay", alert=fall, rise=rise_of(dimm, fall), reopened=len(opened),
           replayed=len(replayed), first_replay=replayed[0].cycle, closing=closing.cycle)

    await read_back_all(env, lines)
    await finish(env)


@cocotb.test()
async def test_alert_during_replay(dut):
    """A second alert while the first replay runs starts again from the same
    oldest command, and the traffic still completes with its data."""
    env = await bring_up(dut, refresh=False)
    dimm = env.dimms[SUB]
    _, lines = await traffic_on_sub(env)
    await wait_for_traffic(env, dimm)
    dimm.hold_alert(dimm.cycle + 2, 8)
    first = await wait_for_fall(env, SUB)
    unretired, opened = unretired_at(env, SUB, first)
    assert len(unretired) >= 2, f"only {len(unretired)} commands in the window at the alert of cycle {first}"

    # Second alert right after the first replayed command
    replay_start = 1 + len(opened)
    await env.wait_for(lambda: len(commands_of(dimm, after=first + 2)) > replay_start, 1000, "the first replay")
    dimm.hold_alert(dimm.cycle + 1, 8)
    second = await wait_for_fall(env, SUB, after=first)
    await recovered(env, SUB, second)

    replayed, closing = check_recovery(env, SUB, first, unretired, opened, until=second + 2)
    assert replayed, f"no command replayed before the second alert of cycle {second}"
    again = replayed + unretired[len(replayed):]
    gaps = [b.cycle - a.cycle for a, b in zip(unretired, unretired[1:])]
    if closing is not None and len(replayed) == len(unretired):
        again.append(closing)
        gaps.append(closing.cycle - replayed[-1].cycle)
    replayed_again, _ = check_recovery(env, SUB, second, again, opened, gaps=gaps)
    figure(dut, "alert_during_replay", first=first, second=second, replayed=len(replayed_again),
           driven_before_second=len(replayed))

    await read_back_all(env, lines)
    await finish(env)


@cocotb.test()
async def test_alert_retry_limit(dut):
    """Four alerts with nothing retiring between them fail the idle
    subchannel at cycle F of the fourth, it drives nothing from then on, and
    the others keep serving."""
    env = await bring_up(dut, refresh=False)
    await env.write(REG_IRQ_ENABLE, IRQ_SUBCH_FAILED)
    dimm = env.dimms[SUB]
    probe = PortProbe(env)
    await env.wait_cycles(20)
    env.model.may_fail(SUB, env.cycle)
    start = dimm.cycle + 2
    for pulse in range(env.retry_limit):
        dimm.hold_alert(start + 8 * pulse, 4)
    last = start + 8 * (env.retry_limit - 1)
    failed_at = failure_cycle(env, dimm, last)
    reads = status_reads_from(env, probe, failed_at - 4, 5)
    await env.wait_for(lambda: len(reads) == 5 and reads[-1].rdata is not None, 400, "STATUS reads across cycle F")
    timing = failure_timing(env, probe, start, failed_at, f"alerts from cycle {start}, the last in cycle {last}",
                            reads, ("STATUS.SUBCH_FAILED", STATUS_SUBCH_FAILED_SHIFT + SUB))
    seen = await wait_status_failed(env, 200)
    assert seen is not None, "STATUS.SUBCH_FAILED not set after four alerts"
    record = await check_failure_report(env, SUB)
    check_idle_record(record)

    others = [sub for sub in range(env.num_subch) if sub != SUB]
    hosts = some_hosts(env, 4)
    lines = {host: lines_on_sub(env, host, others[0], 6) for host in hosts}
    for host_lines in lines.values():
        for addr in host_lines:
            env.preload(addr)
    await read_back_all(env, lines)
    late = commands_of(dimm, after=failed_at - 1)
    assert not late, f"failed subchannel drove {[str(r) for r in late[:4]]} from cycle F = {failed_at}"
    await finish(env)
    assert timing is None, timing


@cocotb.test()
async def test_alert_stuck_low(dut):
    """An alert held low for 256 cycles fails the subchannel in cycle
    A0 + 259, and it drives nothing after the alert is released."""
    env = await bring_up(dut, refresh=False)
    await env.write(REG_IRQ_ENABLE, IRQ_SUBCH_FAILED)
    dimm = env.dimms[SUB]
    probe = PortProbe(env)
    await env.wait_cycles(20)
    env.model.may_fail(SUB, env.cycle)
    fall = dimm.cycle + 2
    dimm.hold_alert(fall, STUCK_CYCLES + 40)
    failed_at = failure_cycle(env, dimm, fall + STUCK_CYCLES)
    reads = status_reads_from(env, probe, failed_at - 4, 5, REG_IRQ_STATUS)
    await env.wait_for(lambda: len(reads) == 5 and reads[-1].rdata is not None, STUCK_CYCLES + 100,
                       "IRQ_STATUS reads across cycle F")
    timing = failure_timing(env, probe, fall, failed_at, f"alert low from cycle {fall}", reads,
                            ("IRQ_STATUS.SUBCH_FAILED", IRQ_SUBCH_FAILED.bit_length() - 1))
    seen = await wait_status_failed(env, 200)
    assert seen is not None, "STATUS.SUBCH_FAILED not set by a stuck alert"
    record = await check_failure_report(env, SUB)
    check_idle_record(record)

    rise = rise_of(dimm, fall)
    await env.wait_for(lambda: dimm.cycle > rise + 100, STUCK_CYCLES, "the end of the alert")
    late = commands_of(dimm, after=fall - 1)
    assert not late, f"failed subchannel drove {[str(r) for r in late[:4]]} after the alert of cycle {fall}"
    await finish(env)
    assert timing is None, timing


@cocotb.test()
async def test_alert_mid_write_drain(dut):
    """Alerts while the subchannel drains full and partial writes: each
    recovery replays its window, at least one WR is replayed, and every line
    ends with its last data."""
    env = await bring_up(dut, refresh=False)
    dimm = env.dimms[SUB]
    hosts = some_hosts(env, 8)
    lines = {host: lines_on_sub(env, host, SUB, 8) for host in hosts}
    for host_lines in lines.values():
        for addr in host_lines:
            env.preload(addr)
    for _ in range(240):
        host = env.rng.choice(hosts)
        opcode = Op.WRITE if env.rng.random() < 0.6 else Op.WRITE_PARTIAL
        env.request(host, opcode, env.rng.choice(lines[host]),
                    byte_en=env.rng.getrandbits(LINE_BYTES))

    def writing():
        recent = [r for r in dimm.commands if r.cycle >= dimm.cycle - 12]
        return sum(r.command.cmd == Cmd.WR for r in recent) >= 2

    replayed_writes = 0
    replayed_reads = 0
    falls = []
    for _ in range(3):
        await env.wait_for(writing, 4000, "a write drain")
        dimm.hold_alert(dimm.cycle + 1, 6)
        fall = await wait_for_fall(env, SUB, after=falls[-1] if falls else None)
        await recovered(env, SUB, fall)
        replayed, _ = check_isolated(env, SUB, fall)
        replayed_writes += sum(r.command.cmd == Cmd.WR for r in replayed)
        replayed_reads += sum(r.command.cmd == Cmd.RD for r in replayed)
        falls.append(fall)
    assert replayed_writes, f"no WR replayed after the alerts of cycles {falls}"
    figure(dut, "alert_write_drain", alerts=falls, replayed_writes=replayed_writes,
           replayed_merge_reads=replayed_reads)
    await read_back_all(env, lines)
    await finish(env)


@cocotb.test()
async def test_alerts_in_random_traffic(dut):
    """Alerts of random width at random times in mixed traffic on two
    subchannels of one channel, each subchannel with its own alerts."""
    env = await bring_up(dut, refresh=False)
    subs = (0, 1)
    hosts = some_hosts(env, 8)
    lines = {host: lines_on_sub(env, host, 0, 6) + lines_on_sub(env, host, 1, 6) for host in hosts}
    for host_lines in lines.values():
        for addr in host_lines:
            env.preload(addr)
    for _ in range(600):
        host = env.rng.choice(hosts)
        random_request(env, host, lines[host])
    alerts = 0
    while env.scoreboard.outstanding or env.link.pending():
        await env.wait_cycles(env.rng.randrange(60, 260))
        dimm = env.dimms[env.rng.choice(subs)]
        dimm.hold_alert(dimm.cycle + 1, env.rng.randrange(3, 20))
        alerts += 1
        if alerts > 40:
            break
    await read_back_all(env, lines)
    checked = sum(check_every_alert(env, sub) for sub in subs)
    figure(dut, "alerts_in_random_traffic", alerts=alerts, checked_alone=checked, cycles=env.cycle)
    await finish(env)


@cocotb.test()
async def test_alert_before_init_done(dut):
    """An alert while the init table plays is counted in ALERT_COUNT but
    starts no recovery, INIT_DONE still comes, and traffic then runs
    normally."""
    env = MchEnv(dut)
    await env.start()
    dimm = env.dimms[SUB]
    await env.default_extents()
    await env.program_init_table()
    await env.write(REG_CTRL, CTRL_INIT_START)
    await env.wait_for(lambda: dimm.commands, 400, "the first init command")
    fall = dimm.cycle + 1
    dimm.hold_alert(fall, 6)
    await env.run_init(start=False)
    await env.write(REG_CTRL, 0)
    during_init = [r.command.cmd for r in dimm.commands]
    assert during_init == [entry.command for entry in INIT_SEQUENCE], \
        f"commands up to INIT_DONE are {[Cmd(c).name for c in during_init]}, not the init table"
    status = await env.read(REG_STATUS)
    assert not subch_failed(status, SUB), f"STATUS 0x{status:08x}: SUBCH_FAILED set by an alert during init"

    _, lines = await traffic_on_sub(env, 120)
    await read_back_all(env, lines)
    assert dimm.alert_falls() == [fall], f"alerts {dimm.alert_falls()}, expected only the one of cycle {fall}"
    await finish(env)


class ClosingPrecharge:
    """Parity predicate: every PREab driven after an alert other than the
    first command after it, that is every closing PREab and each of its
    replays."""

    def __init__(self, dimm, since):
        self.dimm = dimm
        self.since = since
        self.hits = 0

    def __call__(self, command, cycle, slot):
        if command.cmd != Cmd.PREAB or cycle <= self.since:
            return False
        fall = self.dimm.alert_falls(cycle)[-1]
        # The trace already holds this command's own record
        after = 0
        for record in reversed(self.dimm.commands):
            if record.cycle <= fall + 2:
                break
            after += 1
        if after > 1:
            self.hits += 1
            return True
        return False


@cocotb.test()
async def test_faulty_close_fails_subchannel(dut):
    """REPLAY_RETRY_LIMIT at 2, an alert in mid traffic and a parity error on
    every closing PREab. Only ACTs can be driven between a close and its
    alert, so the rounds end up retiring no RD or WR, and the subchannel must
    fail in cycle F of an alert and then drive nothing."""
    env = await bring_up(dut, refresh=False, retry_limit=2)
    await env.write(REG_IRQ_ENABLE, IRQ_SUBCH_FAILED)
    dimm = env.dimms[SUB]
    probe = PortProbe(env)
    await traffic_on_sub(env)
    await wait_for_traffic(env, dimm)
    env.model.may_fail(SUB, env.cycle)
    first = dimm.cycle + 2
    dimm.hold_alert(first, 6)
    closes = ClosingPrecharge(dimm, first + 2)
    dimm.inject_parity_error(closes, count=1 << 30)

    await env.wait_for(lambda: probe.irq_rise(first) is not None, FAILED_SEEN_LIMIT,
                       f"mc_cpu_irq_o after {closes.hits} faulty closes")
    await env.wait_cycles(8)
    falls = [f for f in dimm.alert_falls(probe.irq_rise(first)) if f >= first]
    failed_at = failure_cycle(env, dimm, falls[-1])
    assert closes.hits, "the subchannel failed before any close"
    timing = failure_timing(env, probe, first, failed_at, f"last alert before the failure in cycle {falls[-1]}")
    dimm.clear_parity_errors()
    seen = await wait_status_failed(env, 200)
    assert seen is not None, "STATUS.SUBCH_FAILED not set"
    await check_failure_report(env, SUB)

    await env.wait_cycles(100)
    late = commands_of(dimm, after=failed_at - 1)
    assert not late, f"failed subchannel drove {[str(r) for r in late[:4]]} from cycle F = {failed_at}"
    figure(dut, "faulty_close", closes=closes.hits, alerts=len(falls), failed=failed_at)
    await finish(env)
    assert timing is None, timing


@cocotb.test()
async def test_init_done_waits_for_alert(dut):
    """An alert that starts right after the last init command and outlasts
    the replay window holds INIT_DONE until the cycle after the first one in
    which the alert is high again, and traffic then runs normally."""
    env = MchEnv(dut)
    await env.start()
    dimm = env.dimms[SUB]
    probe = PortProbe(env)
    low = 40
    pulse = []

    def watch(edge):
        if not pulse and len(dimm.commands) == len(INIT_SEQUENCE):
            pulse.append(dimm.cycle + 1)
            dimm.hold_alert(pulse[0], low)

    env.drive_hooks.append(watch)
    await env.default_extents()
    await env.program_init_table()
    await env.write(REG_CTRL, CTRL_INIT_START)
    await env.wait_for(lambda: pulse, 1000, "the last init command")
    env.drive_hooks.remove(watch)

    # STATUS read back to back across the rise, with a setup phase in the
    # cycle in which INIT_DONE must first read set
    expected = pulse[0] + low + 1
    reads = status_reads_from(env, probe, expected - 20, 12)
    await env.wait_for(lambda: len(reads) == 12 and reads[-1].rdata is not None, 200, "STATUS reads")
    seen = check_set_from(probe, reads, SUB, expected,
                          f"alert low from cycle {pulse[0]} to {pulse[0] + low - 1}: INIT_DONE")
    rise = next(cycle for cycle, done in seen if done)
    await env.run_init(start=False)
    figure(dut, "init_done_after_alert", alert_end=pulse[0] + low, init_done_read=rise)

    mark = len(dimm.commands)
    _, lines = await traffic_on_sub(env, 120)
    await read_back_all(env, lines)
    dropped = [r for r in dimm.commands[mark:] if not r.executed]
    assert not dropped, f"the DIMM model dropped commands of normal traffic: {[str(r) for r in dropped[:4]]}"
    await finish(env)


@cocotb.test()
async def test_beats_after_reset_ignored(dut):
    """A reset in mid traffic, and read beats 20 cycles after it as the DIMM
    would return them for a RD driven before it. They must set no
    PHY_ERROR and no interrupt."""
    env = await bring_up(dut, refresh=False)
    dimm = env.dimms[SUB]
    await traffic_on_sub(env, 120)
    await env.wait_cycles(100)
    await env.reset()
    released = dimm.cycle
    probe = PortProbe(env)
    dimm.inject_unexpected_burst(released + 20)
    await env.wait_cycles(40)
    assert probe.beats, "no read beat reached phy_mc_rddata_valid_i after the reset"
    figure(dut, "beats_after_reset", released=released, first_beat=probe.beats[0], last_beat=probe.beats[-1])

    await env.default_extents()
    await env.program_init_table()
    await env.run_init()
    status = await env.read(REG_STATUS)
    assert not status >> STATUS_PHY_ERROR_SHIFT & 0xF, f"STATUS 0x{status:08x}: PHY_ERROR set"
    irq = await env.read(REG_IRQ_STATUS)
    assert not irq & IRQ_PHY_ERROR, f"IRQ_STATUS 0x{irq:08x}: PHY_ERROR set"
    records, _ = await LogReader(env).record_status()
    assert records == 0, f"{records} records after beats that the reset cut off"
    await finish(env)


@cocotb.test()
async def test_replayed_close_is_the_close(dut):
    """A spurious alert on the idle subchannel, then a parity error on its
    closing PREab, with nothing driven in between. The second recovery
    replays that PREab as its last command and uses it as its close, so it
    drives exactly two PREabs and nothing else."""
    env = await bring_up(dut, refresh=False)
    dimm = env.dimms[SUB]
    await env.wait_cycles(20)
    first = dimm.cycle + 2
    dimm.hold_alert(first, 4)
    dimm.inject_parity_error(lambda command, cycle, slot: command.cmd == Cmd.PREAB and cycle > first + 2, skip=1)
    await wait_for_fall(env, SUB)
    second = await wait_for_fall(env, SUB, after=first)
    await env.wait_cycles(400)

    closing = [r for r in commands_of(dimm, Cmd.PREAB, first + 2) if r.cycle < second]
    assert len(closing) == 2 and not closing[1].executed, \
        f"PREabs of the first recovery {[str(r) for r in closing]}, expected two with the second dropped"
    after = commands_of(dimm, after=second + 2)
    precharges = [r for r in after if r.command.cmd == Cmd.PREAB]
    others = [r for r in after if r.command.cmd not in (Cmd.PREAB, Cmd.ACT)]
    assert len(precharges) == 2, f"PREabs {[str(r) for r in precharges]} after the second alert"
    assert not others, f"commands other than ACT and PREab after the second alert: {[str(r) for r in others[:4]]}"
    assert all(r.slot == 0 for r in precharges) and precharges[0].cycle >= rise_of(dimm, second), \
        f"PREabs {[str(r) for r in precharges]} after the alert of cycle {second}"
    assert after[0] is precharges[0], f"first command after the second alert is {after[0]}"
    status = await env.read(REG_STATUS)
    assert not subch_failed(status, SUB), f"STATUS 0x{status:08x}: SUBCH_FAILED set after two alerts"
    figure(dut, "replayed_close", first_close=closing[1].cycle, precharges=[r.cycle for r in precharges])
    await finish(env)
