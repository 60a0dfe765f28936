"""Failed-subchannel tests, with the failure reached through the DIMM model."""

import cocotb

from mch_tb.env import SHARED_GRANULE
from mch_tb.errlog import IRQ_SUBCH_FAILED, REG_SCRUB_COUNT, REG_SCRUB_CTRL, REG_SCRUB_PERIOD
from mch_tb.host_fields import LINE_BYTES, Op, Status
from mch_tb.model import (
    REG_ALERT_COUNT,
    REG_IRQ_ENABLE,
    REG_REFRESH_DEBT,
    REG_REPLAY_RETRY_LIMIT,
    REG_STATUS,
    STATUS_SUBCH_FAILED_SHIFT,
)
from mch_tb.phy_fields import Cmd
from test_alert import (
    RESUME_BOUND,
    STUCK_CYCLES,
    bring_up,
    check_failure_report,
    check_silent,
    find_lines,
    finish,
    start_env,
    wait_failed,
    whole_cycle,
)
from test_top import TARGET_LATENCY, Feeder, Recorder, figure, lines_on_sub, some_hosts

FAILED_SUB = 1
STATUS_SCRUB_BUSY_SHIFT = 20
FREE_MARGIN = 16


class SameCommand:
    """Parity predicate: the first command driven, then its every replay."""

    def __init__(self):
        self.command = None

    def __call__(self, command, cycle, slot):
        if self.command is None:
            self.command = command
        return command == self.command


class PortProbe:
    """Cycle by cycle, the interrupt pin and whether the data channel of one
    port is ready."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.irq_rise = None
        self.ready = {}
        env.sample_hooks.append(self)

    def __call__(self, edge):
        dut = self.env.dut
        if self.irq_rise is None and str(dut.mc_cpu_irq_o.value) == "1":
            self.irq_rise = edge
        self.ready[edge] = int(dut.host_mc_rsp_data_ready_i.value) >> self.port & 1

    def ready_cycles(self, first, last):
        return sum(self.ready.get(edge, 0) for edge in range(first, last + 1))


def failure_cycle(env, dimm, stuck, since):
    """Cycle F of the Interface Specification, section Retry limit and failed
    subchannel, from the alerts and RDs of the DIMM model's trace: the first
    cycle at or after A + 3 in which every RD driven before has its beats."""
    falls = [f for f in dimm.alert_falls() if f >= since]
    decided = falls[-1] + STUCK_CYCLES if stuck else falls[-1]
    reads = [whole_cycle(env, r) for r in dimm.commands if r.command.cmd == Cmd.RD and r.cycle <= decided + 2]
    return max([decided + 3] + reads), decided


async def scrub_counts(env):
    return [await env.read(REG_SCRUB_COUNT + 4 * sub) for sub in range(env.num_subch)]


async def failed_subchannel(dut, stuck):
    """Subchannel 1 fails, through parity errors on every replay of one
    command until the retry limit, or through an alert held low, while its queues
    hold reads and writes with the data channel of its port held, patrol
    scrub runs every 32 cycles and refresh at a short T_REFI. Every queued
    read leaves, OK only with a line that was already there. Write and read
    entries are free within QUEUE_DEPTH + 16 cycles of the failure, new reads
    of the subchannel get POISON and new writes ERROR, the subchannel drives
    nothing, its scrub and refresh stop, and every host keeps being served by
    the other subchannels, which keep scrubbing."""
    # A debt limit of 1 forces a refresh at every tick while the queues are
    # held, so the subchannel keeps driving commands for the parity errors
    env = await bring_up(dut, refresh=True, timing={"T_REFI": 1600}, debt_limit=1)
    await env.write(REG_IRQ_ENABLE, IRQ_SUBCH_FAILED)
    hosts = some_hosts(env)
    sub = FAILED_SUB
    dimm = env.dimms[sub]
    port = env.model.map.channel(lines_on_sub(env, SHARED_GRANULE, sub, 1)[0])
    others = [s for s in range(env.num_subch) if s != sub]
    recorder = Recorder(env)
    probe = PortProbe(env, port)
    await env.write(REG_SCRUB_PERIOD, 32)
    await env.write(REG_SCRUB_CTRL, 1)

    # Queued work: reads of their own lines, partial and full writes, reads
    # of written lines, and a chain of partial writes to one line. The reads
    # fit in the read queue, so that all of them are queued at F.
    depth = env.queue_depth
    written = lines_on_sub(env, SHARED_GRANULE, sub, depth // 2 - 2, start=4096)
    plain = lines_on_sub(env, SHARED_GRANULE, sub, depth - 4 - len(written) // 2)
    chain = lines_on_sub(env, SHARED_GRANULE, sub, 1, start=8192)[0]
    for addr in plain + written + [chain]:
        env.preload(addr)
    env.link.hold.add(("data", port))
    before = []
    for index, addr in enumerate(plain):
        before.append(env.request(hosts[index % len(hosts)], Op.READ, addr))
    for index, addr in enumerate(written):
        host = hosts[index % len(hosts)]
        if index % 2:
            before.append(env.request(host, Op.WRITE_PARTIAL, addr, byte_en=env.rng.getrandbits(LINE_BYTES)))
        else:
            before.append(env.request(host, Op.WRITE, addr))
    for index in range(len(written) // 2):
        before.append(env.request(hosts[index % len(hosts)], Op.READ, written[index * 2 + 1]))
    for link in range(4):
        if link:
            before.append(env.request(hosts[0], Op.READ, chain))
        before.append(env.request(hosts[0], Op.WRITE_PARTIAL, chain, byte_en=env.rng.getrandbits(LINE_BYTES)))
    await env.wait_for(lambda: all(r.accept is not None for r in before), 2000, "requests accepted")
    await env.wait_cycles(300)
    reads_before = [r for r in before if not r.is_write]
    assert all(r.response_cycle is None for r in reads_before), "a held read was answered"

    # Failure
    env.model.may_fail(sub, env.cycle)
    start = env.cycle
    # With the return slots taken, scrub and refresh commands are what
    # the subchannel still drives
    faulty = SameCommand()
    if stuck:
        dimm.hold_alert(start + 1)
    else:
        dimm.inject_parity_error(faulty, count=env.retry_limit)

    # Reads that find the read queue full, so that they reach it only after
    # the failure and leave with POISON
    late = lines_on_sub(env, SHARED_GRANULE, sub, depth, start=16384)
    for addr in late:
        env.preload(addr)
    late_reads = [env.request(hosts[index % len(hosts)], Op.READ, addr) for index, addr in enumerate(late)]
    bound = STUCK_CYCLES + 2 * RESUME_BOUND * env.retry_limit + 2 * 400
    env.watchdog_limit = 2 * bound
    await env.wait_for(lambda: probe.irq_rise is not None, bound, "mc_cpu_irq_o after the failure")
    seen = await wait_failed(env, sub, bound)
    failed_at, decided = failure_cycle(env, dimm, stuck, start)
    assert probe.irq_rise >= decided + 3, \
        f"mc_cpu_irq_o rose in cycle {probe.irq_rise}, the failure was decided in cycle {decided}"
    env.model.failure_read(sub, seen)
    dimm.disarm_refresh_check()
    if stuck:
        dimm.release_alert(env.cycle)
    else:
        runs = [r for r in dimm.commands if r.cycle >= start and r.command == faulty.command]
        assert len(runs) >= env.retry_limit, \
            f"{faulty.command} with a parity error on every run was driven {len(runs)} times, " \
            f"limit {env.retry_limit}"

    # A read entry is free once its response has left, so the queued reads
    # must all be answered within the bound, counted in ready cycles from F
    free_cycles = env.queue_depth + FREE_MARGIN
    env.link.hold.discard(("data", port))
    await env.wait_for(lambda: all(r.response_cycle is not None for r in reads_before), 4 * free_cycles,
                       "the queued reads of the failed subchannel")
    last_read = max(r.response_cycle for r in reads_before)
    reads_freed = probe.ready_cycles(failed_at, last_read)
    await env.wait_for(lambda: all(r.response_cycle is not None for r in late_reads), 8 * free_cycles,
                       "the late reads of the failed subchannel")
    late_first = sum(1 for r in late_reads if r.response_cycle <= last_read)
    # Checked at the end, so that the service of the other subchannels is
    # still measured when this fails
    late_problems = []
    if reads_freed > free_cycles:
        late_problems.append(f"queued reads answered until cycle {last_read}, {reads_freed} ready cycles after "
                             f"F in cycle {failed_at}, bound {free_cycles}, with {late_first} later reads "
                             f"answered before the last of them")
        env.log.error(late_problems[-1])

    # The write entries are free by then, so new writes to the subchannel
    # go in and are completed ERROR
    await env.wait_for(lambda: env.cycle >= failed_at + free_cycles, 4 * free_cycles, "the write bound")
    refill = lines_on_sub(env, SHARED_GRANULE, sub, env.queue_depth - 1, start=12288)
    writes_after = [env.request(hosts[index % len(hosts)], Op.WRITE, addr) for index, addr in enumerate(refill)]
    await env.wait_for(lambda: all(r.response_cycle is not None for r in writes_after), 4 * free_cycles,
                       "the writes sent after the write bound")
    for request in writes_after:
        assert request.status == Status.ERROR, f"{request} answered {request.status} by a failed subchannel"
    writes_freed = max(r.latency for r in writes_after)

    status = await env.read(REG_STATUS)
    assert status >> STATUS_SUBCH_FAILED_SHIFT & 0xF == 1 << sub, f"STATUS 0x{status:08x}"
    assert not status >> (STATUS_SCRUB_BUSY_SHIFT + sub) & 1, f"STATUS 0x{status:08x}: SCRUB_BUSY of a failed subchannel"
    await check_failure_report(env, sub)
    scrubbed = await scrub_counts(env)
    debt = (await env.read(REG_REFRESH_DEBT)) >> (4 * sub) & 0xF

    # Reads of the other subchannels, and reads and writes of the failed one
    serving = {host: [a for s in others for a in lines_on_sub(env, host, s, 6)] for host in hosts}
    failing = {host: lines_on_sub(env, host, sub, 6, start=1024) for host in hosts}
    for addr in [a for lines in serving.values() for a in lines]:
        env.preload(addr)

    def make(host):
        rng = env.rng
        if rng.random() < 0.25:
            opcode = Op.READ if rng.random() < 0.5 else Op.WRITE
            env.request(host, opcode, rng.choice(failing[host]))
        else:
            env.request(host, Op.READ, rng.choice(serving[host]))

    traffic_start = env.cycle
    feeder = Feeder(env, hosts, make, depth=2)
    await env.wait_cycles(2000)
    feeder.stop()
    await env.drain()
    check_silent(env, sub, failed_at)

    answered = recorder.since(traffic_start)
    on_failed = [r for r in answered if env.model.map.sub(r.addr) == sub]
    served = [r for r in answered if env.model.map.sub(r.addr) != sub]
    for request in on_failed:
        wanted = Status.ERROR if request.is_write else Status.POISON
        assert request.status == wanted, f"{request} answered {request.status}"
    per_host = {host: sum(1 for r in served if r.host == host) for host in hosts}
    slowest = max((r for r in served if not r.is_write), key=lambda r: r.latency)
    poisoned_before = sum(1 for r in reads_before + late_reads if r.status == Status.POISON)
    after = await scrub_counts(env)
    debt_after = (await env.read(REG_REFRESH_DEBT)) >> (4 * sub) & 0xF
    figure(dut, "sub_failed_stuck" if stuck else "sub_failed_retry", failed_at=failed_at - start,
           irq_after_failure=probe.irq_rise - failed_at,
           reads_before=len(reads_before), poisoned_before=poisoned_before, write_latency_after=writes_freed,
           reads_freed_after=reads_freed, late_reads_first=late_first, served=len(served), failed_answers=len(on_failed),
           min_per_host=min(per_host.values()), worst_latency=slowest.latency, scrubs=after)
    assert all(r.response_cycle is not None for r in before + late_reads), "a request of the failed queues was lost"
    assert poisoned_before > 0, "no queued read was answered POISON"
    assert min(per_host.values()) > 0, f"a host got nothing from the other subchannels: {per_host}"
    assert slowest.latency < TARGET_LATENCY, f"worst latency {slowest.latency} cycles on the serving subchannels"
    assert after[sub] == scrubbed[sub], f"SCRUB_COUNT[{sub}] moved from {scrubbed[sub]} to {after[sub]}"
    for other in others:
        assert after[other] > scrubbed[other], f"subchannel {other} stopped scrubbing"
    assert debt_after == debt, f"REFRESH_DEBT[{sub}] moved from {debt} to {debt_after}"

    status = await env.read(REG_STATUS)
    assert status >> STATUS_SUBCH_FAILED_SHIFT & 0xF == 1 << sub, f"STATUS 0x{status:08x} lost SUBCH_FAILED"
    assert not late_problems, late_problems[0]
    await env.write(REG_SCRUB_CTRL, 0)
    await env.wait_cycles(200)
    await finish(env)


@cocotb.test()
async def test_failed_by_retry_limit(dut):
    """The failure reached through a parity error on every run of one RD."""
    await failed_subchannel(dut, stuck=False)


@cocotb.test()
async def test_failed_by_stuck_alert(dut):
    """The failure reached through an alert held low for good."""
    await failed_subchannel(dut, stuck=True)


async def bring_up_without_init(dut):
    env = await start_env(dut)
    await env.wait_for(lambda: not env.in_reset, 100, "reset released")
    await env.wait_cycles(4)
    return env


@cocotb.test()
async def test_alert_count(dut):
    """Alert pulses of one cycle from the DIMM models before init count in
    ALERT_COUNT per subchannel and saturate at 255."""
    env = await bring_up_without_init(dut)
    pulses = {0: 3, env.num_subch - 1: 260}
    first = env.cycle + 4
    for sub, count in pulses.items():
        for index in range(count):
            env.dimms[sub].hold_alert(first + 2 * index, 1)
    await env.wait_cycles(2 * max(pulses.values()) + 8)
    word = await env.read(REG_ALERT_COUNT)
    for sub in range(env.num_subch):
        wanted = min(pulses.get(sub, 0), 255)
        assert word >> (8 * sub) & 0xFF == wanted, f"ALERT_COUNT 0x{word:08x}"

    env.scoreboard.raise_if_errors()


async def retry_limit_reached(dut, value, limit):
    """REPLAY_RETRY_LIMIT written as value: a parity error on limit - 1 runs
    of one command leaves subchannel 0 serving, and on limit runs fails the
    last subchannel at the last one."""
    env = await bring_up(dut, refresh=False)
    await env.write(REG_REPLAY_RETRY_LIMIT, value)
    assert (await env.read(REG_REPLAY_RETRY_LIMIT)) == value
    env.retry_limit = limit
    serving, failing = 0, env.num_subch - 1
    faults = {failing: SameCommand()}
    if limit > 1:
        faults[serving] = SameCommand()
    for sub, fault in faults.items():
        env.dimms[sub].inject_parity_error(fault, count=limit if sub == failing else limit - 1)
    env.model.may_fail(failing, env.cycle)
    lines = {sub: find_lines(env, sub, 1, start=300)[0] for sub in (serving, failing)}
    for addr in lines.values():
        env.preload(addr)
    reads = {sub: env.request(0, Op.READ, addr) for sub, addr in lines.items()}

    seen = await wait_failed(env, failing, 2 * RESUME_BOUND * (limit + 1))
    env.model.failure_read(failing, seen)
    await env.drain()
    assert reads[serving].status == Status.OK, f"{reads[serving]} answered {reads[serving].status}"
    assert reads[failing].status == Status.POISON, f"{reads[failing]} answered {reads[failing].status}"
    for sub, fault in faults.items():
        runs = [r for r in env.dimms[sub].commands if r.command == fault.command]
        wanted = limit
        assert len(runs) == wanted, f"subchannel {sub}: {fault.command} driven {len(runs)} times, " \
                                    f"wanted {wanted} at a limit of {limit}"
    status = await env.read(REG_STATUS)
    assert status >> STATUS_SUBCH_FAILED_SHIFT & 0xF == 1 << failing, f"STATUS 0x{status:08x}"
    await check_failure_report(env, failing, irq=False)
    await finish(env)


@cocotb.test()
async def test_retry_limit_as_written(dut):
    """REPLAY_RETRY_LIMIT at 7 fails a subchannel at the seventh alert in a
    row and not at the sixth."""
    await retry_limit_reached(dut, 7, 7)


@cocotb.test()
async def test_retry_limit_zero_as_one(dut):
    """REPLAY_RETRY_LIMIT at 0 acts as 1, so the first alert fails the
    subchannel."""
    await retry_limit_reached(dut, 0, 1)


@cocotb.test()
async def test_retry_limit_largest(dut):
    """REPLAY_RETRY_LIMIT at 15, its largest value."""
    await retry_limit_reached(dut, 15, 15)
