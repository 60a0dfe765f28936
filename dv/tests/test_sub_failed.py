"""Failed-subchannel tests, with the failure reached through the DIMM model."""

from bisect import bisect_right

import cocotb

from mch_tb.env import SHARED_GRANULE, MchEnv
from mch_tb.errlog import IRQ_SUBCH_FAILED, REG_SCRUB_COUNT, REG_SCRUB_CTRL, REG_SCRUB_PERIOD
from mch_tb.host_fields import INGRESS_SLOTS, LINE_BYTES, Op, Status
from mch_tb.model import (
    REG_ALERT_COUNT,
    REG_ARB_AGE_LIMIT,
    REG_HOST_CAP,
    REG_HOST_PENDING,
    REG_IRQ_ENABLE,
    REG_REFRESH_DEBT,
    REG_REPLAY_RETRY_LIMIT,
    REG_STATUS,
    STATUS_SUBCH_FAILED_SHIFT,
)
from mch_tb.phy_fields import Cmd
from test_alert import (
    DEFAULT_WINDOW,
    RESUME_BOUND,
    STUCK_CYCLES,
    bring_up,
    check_failure_report,
    check_silent,
    commands_of,
    find_lines,
    finish,
    start_env,
    touches,
    wait_failed,
    whole_cycle,
)
from test_top import TARGET_LATENCY, Feeder, Recorder, figure, lines_on_sub, some_hosts

FAILED_SUB = 1
STATUS_SCRUB_BUSY_SHIFT = 20
FREE_MARGIN = 16
# Counted cycles within which every read of a failed subchannel leaves, over
# QUEUE_DEPTH, by the Interface Specification, section Retry limit and
# failed subchannel
READ_BOUND_MARGIN = 39
PENDING_MASK = 0x7F
# A HOST_PENDING read returns what the register held up to two cycles before
# its access phase
APB_SAMPLE = 2
# Below the one grant in two cycles that a host gets into one queue, so that
# the stream keeps the read queue full
STREAM_READY = 0.3
# Lines that the return slots, the read return FIFO and the output queue of a
# port hold together
HELD_LINES = 16 + 3 + 2
# Lines each read first from DRAM, then written in full and read again, so
# that the second read is forwarded while the write waits behind the first
FORWARD_LINES = 3

# Forwards held at the data channel through a stuck alert
HOT_LINES = 3
FORWARD_RETRY_LIMIT = 15
READ_SHARE = 0.55
FULL_WRITE_SHARE = 0.35
ALERT_LOW_CYCLES = 300
# Free entries that the age bound of Arbitration asks of a queue. The reads
# leave that many in the read queue, so no read waits at the arbiter while the
# data channel is held and every read can be dated from F.
AGE_BOUND_FREE = 3
FEED_PAST_F = 16
PROBE_WRITES = 4
# New writes of an idle host go out this many cycles apart, so that the host
# holds few entries of a small write queue at a time
PROBE_SPACING = 6
# A short age limit keeps the grant deadlines of the writes inside the hold
PROBE_AGE_LIMIT = 32
# Seeds of the traffic and of the hold's timing. Each leaves forwards held
# at F on its build, with the random start state of the case's own run.
FORWARD_SEED_DEFAULT = 9
FORWARD_SEED_SMALL = 11
# Hosts whose HOST_PENDING is read back to back through the hold. The others
# are read at the write bound and just before the release.
POLLED_HOSTS = 4
# Cycles from an insert to its completion on the no-data channel that the
# probe allows. This is testbench slack, the Interface Specification gives no
# figure.
COMPLETION_SLACK = 16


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

    def counted_cycles(self, first, last, busy):
        """Ready cycles from first to last that hand over no response of the
        other subchannel of the port (the cycles in busy)."""
        return sum(1 for edge in range(first, last + 1) if self.ready.get(edge, 0) and edge not in busy)


class PendingProbe:
    """Polls HOST_PENDING of one host over APB, back to back, so that the
    grant of each of its requests can be dated from below."""

    def __init__(self, env, host, poll=True):
        self.env = env
        self.host = host
        self.samples = []
        self.running = poll
        self.task = cocotb.start_soon(self._run()) if poll else None

    async def _run(self):
        while self.running:
            await self.sample()

    async def sample(self):
        access = await self.env.apb.read(REG_HOST_PENDING + 4 * self.host)
        waiting = access.rdata & PENDING_MASK
        self.samples.append((access.done_cycle, waiting))
        return waiting

    def stop(self):
        self.running = False

    def granted_from(self, requests):
        """The earliest cycle in which each request can have been granted,
        for requests of this host to one subchannel in the order they were
        taken, while the host sends nothing else. A sample done in cycle d
        that shows n waiting means that the last n of the requests taken by d
        were still waiting APB_SAMPLE cycles before d."""
        lower = [request.accept for request in requests]
        accepts = [request.accept for request in requests]
        for done, waiting in self.samples:
            taken = bisect_right(accepts, done)
            for index in range(max(taken - waiting, 0), taken):
                lower[index] = max(lower[index], done - APB_SAMPLE)
        return lower

    def granted_by(self, requests):
        """The latest cycle by which each request can have been granted: the
        access phase of the first sample that no longer counts it, or None.
        Only requests taken before the sample's oldest possible value are
        sure to be in it."""
        accepts = [request.accept for request in requests]
        upper = [None] * len(requests)
        for done, waiting in self.samples:
            taken = bisect_right(accepts, done - APB_SAMPLE - 1)
            for index in range(max(taken - waiting, 0)):
                if upper[index] is None:
                    upper[index] = done
        return upper

    def waiting_between(self, first, last):
        return [waiting for done, waiting in self.samples if first <= done <= last]


def failure_cycle(env, dimm, stuck, since):
    """Cycle F of the Interface Specification, section Retry limit and failed
    subchannel, from the alerts and RDs of the DIMM model's trace: the first
    cycle at or after A + 3 in which every RD driven before has its beats."""
    falls = [f for f in dimm.alert_falls() if f >= since]
    decided = falls[-1] + STUCK_CYCLES if stuck else falls[-1]
    reads = [whole_cycle(env, r) for r in dimm.commands if r.command.cmd == Cmd.RD and r.cycle <= decided + 2]
    return max([decided + 3] + reads), decided


def partner_reads(env, hosts, stream_host, partner):
    """Reads of four preloaded lines each, two at a time, from every host but
    the streaming one to the partner subchannel."""
    partner_hosts = [host for host in hosts if host != stream_host]
    partner_lines = {host: lines_on_sub(env, host, partner, 4) for host in partner_hosts}
    for addr in [a for lines in partner_lines.values() for a in lines]:
        env.preload(addr)
    return Feeder(env, partner_hosts,
                  lambda host: env.request(host, Op.READ, env.rng.choice(partner_lines[host])), depth=2)


async def scrub_counts(env):
    return [await env.read(REG_SCRUB_COUNT + 4 * sub) for sub in range(env.num_subch)]


async def failed_subchannel(dut, stuck):
    """Subchannel 1 fails, through parity errors on every replay of one
    command until the retry limit, or through an alert held low, while its queues
    hold reads and writes with the data channel of its port held, patrol
    scrub runs every 32 cycles and refresh at a short T_REFI, and one host
    keeps sending reads to it. Every queued read leaves, OK only with a line
    that was already there, and every read of the subchannel leaves within
    QUEUE_DEPTH + 39 counted cycles of F or of its grant, under back-pressure
    and beside reads of the other subchannel of the port. Write entries are
    free within QUEUE_DEPTH + 16 cycles of the failure, new reads of the
    subchannel get POISON and new writes ERROR, the subchannel drives
    nothing, its scrub and refresh stop, and every host keeps being served by
    the other subchannels, which keep scrubbing."""
    # A debt limit of 1 forces a refresh at every tick while the queues are
    # held, so the subchannel keeps driving commands for the parity errors
    env = await bring_up(dut, refresh=True, timing={"T_REFI": 1600}, debt_limit=1)
    await env.write(REG_IRQ_ENABLE, IRQ_SUBCH_FAILED)
    hosts = some_hosts(env)
    sub = FAILED_SUB

    # The stream host below gets half the port's credits and may fill the
    # whole read queue
    stream_host = hosts[0]
    if env.num_hosts > 1:
        await env.concentrate_credits({stream_host: INGRESS_SLOTS // 2})
    await env.write(REG_HOST_CAP + 4 * stream_host, env.queue_depth | 8 << 8)

    dimm = env.dimms[sub]
    port = env.model.map.channel(lines_on_sub(env, SHARED_GRANULE, sub, 1)[0])
    others = [s for s in range(env.num_subch) if s != sub]
    recorder = Recorder(env)
    probe = PortProbe(env, port)
    await env.write(REG_SCRUB_PERIOD, 32)
    await env.write(REG_SCRUB_CTRL, 1)

    # Queued work: reads that fill the return slots, the read return FIFO and
    # the port's output queue with their lines, then reads of their own
    # lines, partial and full writes, reads of written lines, and a chain of
    # partial writes to one line. The reads after the first ones fit in the
    # read queue, so that all of them are queued at F.
    depth = env.queue_depth
    held = lines_on_sub(env, SHARED_GRANULE, sub, HELD_LINES, start=20480)
    written = lines_on_sub(env, SHARED_GRANULE, sub, depth // 2 - 2, start=4096)
    plain = lines_on_sub(env, SHARED_GRANULE, sub, depth - 4 - len(written) // 2)
    chain = lines_on_sub(env, SHARED_GRANULE, sub, 1, start=8192)[0]
    for addr in held + plain + written + [chain]:
        env.preload(addr)
    env.link.hold.add(("data", port))
    before = [env.request(hosts[index % len(hosts)], Op.READ, addr) for index, addr in enumerate(held)]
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
    waiting = [await env.host_pending(host) for host in hosts]
    assert not any(waiting), f"requests still wait for their grant before the failure: HOST_PENDING {waiting}"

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

    # A stream of reads from one host, enough to keep the read queue full
    # from before F until well after the reads queued at F have left, so that
    # most of them reach the queue after F. Their grants are dated from below
    # by HOST_PENDING of that host, which sends nothing else meanwhile.
    stream_lines = lines_on_sub(env, SHARED_GRANULE, sub, 2 * (depth + HELD_LINES), start=16384)
    for addr in stream_lines:
        env.preload(addr)
    pending_probe = PendingProbe(env, stream_host)
    stream = [env.request(stream_host, Op.READ, addr, port=port) for addr in stream_lines]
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

    # The data channel goes on with back-pressure, and where there are other
    # hosts, they read from the other subchannel of the port meanwhile
    partner = sub ^ 1
    partner_feeder = partner_reads(env, hosts, stream_host, partner)
    env.link.set_backpressure(STREAM_READY, kinds=("data",), ports=[port])
    env.link.hold.discard(("data", port))
    free_cycles = env.queue_depth + FREE_MARGIN
    read_bound = env.queue_depth + READ_BOUND_MARGIN
    failed_reads = reads_before + stream
    await env.wait_for(lambda: all(r.response_cycle is not None for r in failed_reads), 40 * read_bound,
                       "the reads of the failed subchannel")
    partner_feeder.stop()
    pending_probe.stop()
    await env.drain()
    env.link.set_backpressure(1.0, kinds=("data",), ports=[port])
    for host in hosts:
        await env.set_credits(host, INGRESS_SLOTS // env.num_hosts)

    # Every read leaves within the bound, in counted cycles from F or from
    # the cycle after its grant: ready cycles that hand over no response of
    # the other subchannel. Checked at the end, so that the service of the
    # other subchannels is still measured when this fails.
    busy = {r.response_cycle for r in recorder.done
            if not r.is_write and r.status != Status.ERROR and env.model.map.sub(r.addr) == partner}
    granted_from = pending_probe.granted_from(stream)
    starts = [failed_at] * len(reads_before) + [max(failed_at, lower + 1) for lower in granted_from]
    counts = [probe.counted_cycles(first, r.response_cycle, busy) for first, r in zip(starts, failed_reads)]
    bound_problems = [f"{r} left in cycle {r.response_cycle}, {count} counted cycles from cycle {first} "
                     f"(F in cycle {failed_at}), bound {read_bound}"
                     for first, r, count in zip(starts, failed_reads, counts) if count > read_bound]
    for problem in bound_problems:
        env.log.error(problem)
    queued_worst = max(count for first, count in zip(starts, counts) if first == failed_at)
    stream_after = [count for first, count in zip(starts, counts) if first > failed_at]
    stream_worst = max(stream_after, default=0)
    waiting_at_failure = next((waiting for done, waiting in pending_probe.samples if done >= failed_at), None)
    assert stream_after, "no read of the stream was granted after F"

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
    poisoned_before = sum(1 for r in failed_reads if r.status == Status.POISON)
    after = await scrub_counts(env)
    debt_after = (await env.read(REG_REFRESH_DEBT)) >> (4 * sub) & 0xF
    figure(dut, "sub_failed_stuck" if stuck else "sub_failed_retry", failed_at=failed_at - start,
           irq_after_failure=probe.irq_rise - failed_at,
           reads_before=len(reads_before), poisoned_before=poisoned_before, write_latency_after=writes_freed,
           queued_worst=queued_worst, stream_worst=stream_worst, stream_after_f=len(stream_after),
           stream_waiting_at_f=waiting_at_failure, partner_responses=len(busy), read_bound=read_bound,
           served=len(served), failed_answers=len(on_failed),
           min_per_host=min(per_host.values()), worst_latency=slowest.latency, scrubs=after)
    assert all(r.response_cycle is not None for r in before + stream), "a request of the failed queues was lost"
    assert poisoned_before > 0, "no queued read was answered POISON"
    assert min(per_host.values()) > 0, f"a host got nothing from the other subchannels: {per_host}"
    assert slowest.latency < TARGET_LATENCY, f"worst latency {slowest.latency} cycles on the serving subchannels"
    assert after[sub] == scrubbed[sub], f"SCRUB_COUNT[{sub}] moved from {scrubbed[sub]} to {after[sub]}"
    for other in others:
        assert after[other] > scrubbed[other], f"subchannel {other} stopped scrubbing"
    assert debt_after == debt, f"REFRESH_DEBT[{sub}] moved from {debt} to {debt_after}"

    status = await env.read(REG_STATUS)
    assert status >> STATUS_SUBCH_FAILED_SHIFT & 0xF == 1 << sub, f"STATUS 0x{status:08x} lost SUBCH_FAILED"
    assert not bound_problems, bound_problems[0]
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


async def failed_with_full_queue(dut):
    """Subchannel 1 holds lines in its return path, then its alert is held
    low for good while one host keeps sending it reads, so its read queue
    fills and stays full up to F. From F on the data channel of its port is
    ready in every cycle and the other hosts read from subchannel 0 beside
    it. Every read of subchannel 1 leaves once, POISON when it came after
    the alert fell, within QUEUE_DEPTH + READ_BOUND_MARGIN counted cycles of
    F or of the cycle after its grant."""
    env = await bring_up(dut, refresh=True)
    await env.write(REG_IRQ_ENABLE, IRQ_SUBCH_FAILED)
    hosts = some_hosts(env)
    sub = FAILED_SUB
    partner = sub ^ 1
    depth = env.queue_depth
    read_bound = depth + READ_BOUND_MARGIN

    stream_host = hosts[0]
    if env.num_hosts > 1:
        await env.concentrate_credits({stream_host: INGRESS_SLOTS // 2})
    await env.write(REG_HOST_CAP + 4 * stream_host, depth | 8 << 8)

    dimm = env.dimms[sub]
    port = env.model.map.channel(lines_on_sub(env, SHARED_GRANULE, sub, 1)[0])
    recorder = Recorder(env)
    probe = PortProbe(env, port)

    # Lines held in the return path
    held = lines_on_sub(env, SHARED_GRANULE, sub, HELD_LINES, start=20480)
    for addr in held:
        env.preload(addr)
    held_start = env.cycle
    env.link.hold.add(("data", port))
    before = [env.request(hosts[index % len(hosts)], Op.READ, addr) for index, addr in enumerate(held)]
    await env.wait_for(lambda: all(r.accept is not None for r in before), 2000, "held reads accepted")
    await env.wait_cycles(300)
    assert all(r.response_cycle is None for r in before), "a held read was answered"
    waiting = [await env.host_pending(host) for host in hosts]
    assert not any(waiting), f"held reads still wait for their grant: HOST_PENDING {waiting}"

    # Stuck alert, and a stream that fills the read queue behind it
    env.model.may_fail(sub, env.cycle)
    first_low = env.cycle + 1
    dimm.hold_alert(first_low)
    expected_failure = first_low + STUCK_CYCLES + 3
    stream_lines = lines_on_sub(env, SHARED_GRANULE, sub, depth + INGRESS_SLOTS + 2 * read_bound, start=16384)
    for addr in stream_lines:
        env.preload(addr)
    pending_probe = PendingProbe(env, stream_host)
    stream = [env.request(stream_host, Op.READ, addr, port=port) for addr in stream_lines]
    env.watchdog_limit = 2 * (STUCK_CYCLES + RESUME_BOUND)

    # Ready in every cycle from F. The link drives ready two cycles after
    # the hold is dropped.
    await env.wait_for(lambda: env.cycle >= expected_failure - 2, 2 * STUCK_CYCLES, "the failure")
    env.link.hold.discard(("data", port))
    partner_feeder = partner_reads(env, hosts, stream_host, partner)

    failed_reads = before + stream
    await env.wait_for(lambda: all(r.response_cycle is not None for r in failed_reads), 20 * read_bound,
                       "the reads of the failed subchannel")
    partner_feeder.stop()
    pending_probe.stop()
    await env.drain()
    seen = await wait_failed(env, sub, 100)
    env.model.failure_read(sub, seen)
    dimm.disarm_refresh_check()
    dimm.release_alert(env.cycle)
    failed_at, decided = failure_cycle(env, dimm, True, first_low)
    last_response = max(r.response_cycle for r in failed_reads)
    assert probe.irq_rise >= decided + 3, \
        f"mc_cpu_irq_o rose in cycle {probe.irq_rise}, the failure was decided in cycle {decided}"
    not_ready = [edge for edge in range(failed_at, last_response + 1) if not probe.ready.get(edge, 0)]
    assert not not_ready, f"data channel of port {port} not ready in cycle {not_ready[0]}, F in cycle {failed_at}"

    # Full read queue at F: stream reads granted, with more waiting, and
    # held reads that never got their RD
    held_reads_driven = sum(1 for r in dimm.commands if r.command.cmd == Cmd.RD and held_start <= r.cycle < first_low)
    last_sample = max((s for s in pending_probe.samples if s[0] <= failed_at), key=lambda s: s[0])
    stream_taken = sum(1 for r in stream if r.accept <= last_sample[0] - APB_SAMPLE - 1)
    queued_at_failure = stream_taken - last_sample[1] + len(held) - held_reads_driven
    waiting_before = pending_probe.waiting_between(failed_at - depth, failed_at)

    # Bound, counted from F or from the cycle after the grant, over ready
    # cycles that hand over no response of subchannel 0
    busy = {r.response_cycle for r in recorder.done
            if not r.is_write and r.status != Status.ERROR and env.model.map.sub(r.addr) == partner}
    lower = pending_probe.granted_from(stream)
    upper = pending_probe.granted_by(stream)
    starts = [failed_at] * len(before) + [max(failed_at, cycle + 1) for cycle in lower]
    latest = [failed_at] * len(before) + [failed_at if cycle is None else max(failed_at, cycle + 1)
                                          for cycle in upper]
    problems = []
    counts = []
    for first, last, request in zip(starts, latest, failed_reads):
        count = probe.counted_cycles(first, request.response_cycle, busy)
        counts.append(count)
        if count > read_bound:
            fewest = probe.counted_cycles(last, request.response_cycle, busy)
            problems.append(f"{request} left in cycle {request.response_cycle}, {count} counted cycles from "
                            f"cycle {first} ({fewest} from the latest possible grant), F in cycle {failed_at}, "
                            f"bound {read_bound}")
    for problem in problems[:8]:
        env.log.error(problem)
    wrong = [r for r in stream if r.status != Status.POISON]
    held_after = [r for r in before if r.response_cycle >= failed_at]
    stream_after = [count for first, count in zip(starts[len(before):], counts[len(before):]) if first > failed_at]
    figure(dut, "sub_failed_full_queue", failed_at=failed_at - first_low, queued_at_f=queued_at_failure,
           waiting_at_f=last_sample[1], held_after_f=len(held_after),
           held_ok=sum(1 for r in held_after if r.status == Status.OK),
           queued_worst=max(count for first, count in zip(starts, counts) if first == failed_at),
           stream_worst=max(stream_after, default=0), stream_after_f=len(stream_after),
           partner_responses=len(busy), last_response=last_response - failed_at, read_bound=read_bound)

    assert len(held_after) == len(held), \
        f"{len(held) - len(held_after)} of the {len(held)} held reads left before F in cycle {failed_at}"
    assert queued_at_failure == depth, \
        f"{queued_at_failure} reads in the read queue of subchannel {sub} at F, expected it full at {depth}"
    assert waiting_before and min(waiting_before) > 0, \
        f"HOST_PENDING[{stream_host}] read {waiting_before} in the {depth} cycles before F"
    assert stream_after, "no read of the stream was granted after F"
    assert not wrong, f"{wrong[0]} answered {wrong[0].status}, sent after the alert fell in cycle {first_low}"
    assert not problems, problems[0]

    check_silent(env, sub, failed_at)
    await check_failure_report(env, sub)
    await finish(env)


@cocotb.test()
async def test_failed_full_queue_always_ready(dut):
    """The failure with the read queue full at F and the data channel ready
    in every cycle from then on."""
    await failed_with_full_queue(dut)


async def forward_waiting_at_failure(dut):
    """Subchannel 1 fills its return path while the data channel of its port
    is held. Then, for a few lines, a read goes to DRAM, a full write of the
    line waits behind that read, and a second read of the line is forwarded
    from the write. No return slot is free for the forward. The alert is held
    low for good and the data channel stays held until well past
    F + QUEUE_DEPTH + 16, where the write queue checker bounds the release of
    every write entry. Every read then leaves once, within QUEUE_DEPTH + 39
    counted cycles of F."""
    env = await bring_up(dut, refresh=True)
    await env.write(REG_IRQ_ENABLE, IRQ_SUBCH_FAILED)
    hosts = some_hosts(env)
    sub = FAILED_SUB
    depth = env.queue_depth
    dimm = env.dimms[sub]
    port = env.model.map.channel(lines_on_sub(env, SHARED_GRANULE, sub, 1)[0])
    recorder = Recorder(env)
    probe = PortProbe(env, port)

    # Return path full
    held = lines_on_sub(env, SHARED_GRANULE, sub, HELD_LINES, start=20480)
    lines = lines_on_sub(env, SHARED_GRANULE, sub, FORWARD_LINES, start=4096)
    for addr in held + lines:
        env.preload(addr)
    env.link.hold.add(("data", port))
    before = [env.request(hosts[index % len(hosts)], Op.READ, addr) for index, addr in enumerate(held)]
    await env.wait_for(lambda: all(r.accept is not None for r in before), 2000, "held reads accepted")
    await env.wait_cycles(300)

    # Read, write and forwarded read of each line
    queued_from = env.cycle
    dram_reads, writes, forwarded = [], [], []
    for index, addr in enumerate(lines):
        host = hosts[index % len(hosts)]
        dram_reads.append(env.request(host, Op.READ, addr))
        writes.append(env.request(host, Op.WRITE, addr))
        forwarded.append(env.request(host, Op.READ, addr))
    await env.wait_for(lambda: all(r.response_cycle is not None for r in writes), 2000, "the writes completed")
    await env.wait_cycles(100)
    reads_before = before + dram_reads + forwarded
    assert all(r.response_cycle is None for r in reads_before), "a read was answered with the data channel held"
    waiting = [await env.host_pending(host) for host in hosts]
    assert not any(waiting), f"requests still wait for their grant before the failure: HOST_PENDING {waiting}"

    # Stuck alert, with the data channel held past the write bound
    env.model.may_fail(sub, env.cycle)
    start = env.cycle
    dimm.hold_alert(start + 1)
    env.watchdog_limit = 2 * (STUCK_CYCLES + RESUME_BOUND)
    seen = await wait_failed(env, sub, STUCK_CYCLES + 2000)
    failed_at, decided = failure_cycle(env, dimm, True, start)
    env.model.failure_read(sub, seen)
    dimm.disarm_refresh_check()
    dimm.release_alert(env.cycle)
    late_writes = [r for r in commands_of(dimm, Cmd.WR, after=queued_from) if r.cycle < failed_at]
    assert not late_writes, \
        f"{late_writes[0]} driven before F in cycle {failed_at}, so a write did not wait behind its read"

    write_bound = failed_at + depth + FREE_MARGIN
    await env.wait_for(lambda: env.cycle >= write_bound + 16, 4 * (depth + FREE_MARGIN), "the write bound")
    assert all(r.response_cycle is None for r in reads_before), "a read left with the data channel held"
    env.link.hold.discard(("data", port))
    read_bound = depth + READ_BOUND_MARGIN
    await env.wait_for(lambda: all(r.response_cycle is not None for r in reads_before), 20 * read_bound,
                       "the reads of the failed subchannel")
    await env.drain()

    # Outcomes and bound. A held read had its line before the alert, a read
    # whose RD never went has none, and a forwarded read may leave either way.
    busy = {r.response_cycle for r in recorder.done
            if not r.is_write and r.status != Status.ERROR and env.model.map.sub(r.addr) != sub}
    counts = [probe.counted_cycles(failed_at, r.response_cycle, busy) for r in reads_before]
    figure(dut, "sub_failed_forward_waiting", failed_at=failed_at - start,
           forwarded_ok=sum(1 for r in forwarded if r.status == Status.OK),
           worst=max(counts), read_bound=read_bound)
    for request in before:
        assert request.status == Status.OK, f"{request} answered {request.status}, its line was held before F"
    for request in dram_reads:
        assert request.status == Status.POISON, \
            f"{request} answered {request.status}, so its RD went and the return path was not full"
    for request in forwarded:
        assert request.status in (Status.OK, Status.POISON), f"{request} answered {request.status}"
    over = [(r, count) for r, count in zip(reads_before, counts) if count > read_bound]
    assert not over, f"{over[0][0]} left {over[0][1]} counted cycles after F in cycle {failed_at}, " \
                     f"bound {read_bound}"

    check_silent(env, sub, failed_at)
    await check_failure_report(env, sub)
    await finish(env)


@cocotb.test()
async def test_failed_forward_waiting_for_slot(dut):
    """The failure while a forwarded read waits for a return slot and the
    data channel stays held past the write bound."""
    await forward_waiting_at_failure(dut)


class ForwardTraffic:
    """Every host sends reads, full and partial writes to three hot lines of
    its own on one subchannel. A read becomes a full write while the
    unanswered reads of the subchannel fill its return path and all but
    AGE_BOUND_FREE entries of its read queue."""

    def __init__(self, env, hosts, sub):
        self.env = env
        # Each host's lines start in bank groups of their own, so the hosts
        # do not all meet in the same three banks
        self.hot = {host: lines_on_sub(env, host, sub, HOT_LINES, start=512 + 4 * HOT_LINES * host)
                    for host in hosts}
        for addr in [a for lines in self.hot.values() for a in lines]:
            env.preload(addr)
        self.read_limit = env.queue_depth + HELD_LINES - AGE_BOUND_FREE
        self.open_reads = set()
        self.sent = {host: [] for host in hosts}
        env.scoreboard.listeners.append(self.open_reads.discard)
        self.feeder = Feeder(env, hosts, self._send, depth=2)

    def _send(self, host):
        env = self.env
        rng = env.rng
        addr = rng.choice(self.hot[host])
        roll = rng.random()
        if roll < READ_SHARE and len(self.open_reads) < self.read_limit:
            request = env.request(host, Op.READ, addr)
            self.open_reads.add(request)
        elif roll < READ_SHARE + FULL_WRITE_SHARE:
            request = env.request(host, Op.WRITE, addr)
        else:
            request = env.request(host, Op.WRITE_PARTIAL, addr, byte_en=rng.getrandbits(LINE_BYTES))
        self.sent[host].append(request)

    def stop(self):
        """Stop, and take back what the link has not sent yet."""
        self.feeder.stop()
        for queue in self.env.link.queues:
            self.open_reads.difference_update(queue)
            queue.clear()
        for host, requests in self.sent.items():
            self.sent[host] = [r for r in requests if r.accept is not None]

    def all_sent(self):
        return [r for requests in self.sent.values() for r in requests]


def write_deadlines(env, requests, granted_by, since, age_limit):
    """Grant deadlines of one host's writes from cycle since on, when every
    write entry is free. A write counts only while every older request of
    its host that may still wait is a write, because a waiting read may be
    held by a full read queue. Each older one adds a round of the arbiter and
    the 16 cycles within which its entry is free again, which covers a queue
    that new writes fill."""
    deadlines = {}
    for index, request in enumerate(requests):
        if not request.is_write:
            continue
        start = max(request.accept, since)
        older = [r for r, upper in zip(requests[:index], granted_by[:index]) if upper is None or upper > start]
        if any(not r.is_write for r in older):
            continue
        deadlines[request] = start + age_limit + 4 + 2 * env.num_hosts \
            + len(older) * (2 * env.num_hosts + 1 + FREE_MARGIN)
    return deadlines


async def forward_with_data_channel_held(dut):
    env = MchEnv(dut)
    env.rng.seed(FORWARD_SEED_DEFAULT if env.default_build else FORWARD_SEED_SMALL)
    env.window = DEFAULT_WINDOW
    await env.start()
    await env.setup(refresh=False)
    await env.write(REG_REPLAY_RETRY_LIMIT, FORWARD_RETRY_LIMIT)
    env.retry_limit = FORWARD_RETRY_LIMIT
    hosts = some_hosts(env)
    sub = FAILED_SUB
    depth = env.queue_depth
    dimm = env.dimms[sub]
    for host in hosts:
        await env.write(REG_HOST_CAP + 4 * host, depth | depth << 8)
    await env.write(REG_ARB_AGE_LIMIT, PROBE_AGE_LIMIT)
    port = env.model.map.channel(lines_on_sub(env, SHARED_GRANULE, sub, 1)[0])
    recorder = Recorder(env)
    probe = PortProbe(env, port)

    # Timing of the hold
    warmup = env.rng.randint(200, 800)
    lead = env.rng.randint(100, 150)
    hold_after = env.rng.randint(140, 220)

    traffic = ForwardTraffic(env, hosts, sub)
    await env.wait_cycles(warmup)

    # Data channel held, then the stuck alert. Every host's grants are dated
    # through HOST_PENDING from then on.
    env.link.hold.add(("data", port))
    first_low = env.cycle + lead
    env.model.may_fail(sub, first_low)
    dimm.hold_alert(first_low, ALERT_LOW_CYCLES)
    pending_probes = {host: PendingProbe(env, host, poll=host in hosts[:POLLED_HOSTS]) for host in hosts}
    expected_failure = first_low + STUCK_CYCLES + 3
    env.watchdog_limit = 4 * STUCK_CYCLES + 2000
    await env.wait_for(lambda: env.cycle >= expected_failure + FEED_PAST_F, 2 * ALERT_LOW_CYCLES, "the failure")
    traffic.stop()
    seen = await wait_failed(env, sub, 200)
    failed_at, _ = failure_cycle(env, dimm, True, first_low)

    # Reads held at F, and those that are surely forwards. The last write of
    # the host's own line sent before the read is in the queue by the read's
    # grant, and it serves the read unless a WR to the line's column may
    # have retired by then: one driven from that write's earliest grant on
    # and REPLAY_WINDOW cycles or more before the read's latest grant and
    # before the alert fell. Grants are dated through HOST_PENDING.
    sent = traffic.all_sent()
    held_at_f = [r for r in sent if not r.is_write and r.accept < failed_at
                 and (r.response_cycle is None or r.response_cycle >= failed_at)]
    granted_from = {}
    granted_by = {}
    for host in hosts:
        own = traffic.sent[host]
        granted_from.update(zip(own, pending_probes[host].granted_from(own)))
        granted_by.update(zip(own, pending_probes[host].granted_by(own)))
    stores = [r for r in dimm.commands if r.command.cmd == Cmd.WR and r.cycle < first_low]
    forwards = []
    for read in held_at_f:
        grant = granted_by.get(read)
        earlier = [w for w in traffic.sent[read.host] if w.is_write and w.addr == read.addr and w.accept < read.accept]
        if grant is None or not earlier:
            continue
        retired_by = min(grant, first_low + 1) - env.window
        written_from = granted_from[earlier[-1]]
        if not any(written_from <= r.cycle <= retired_by and touches(env, read.addr, r.command) for r in stores):
            forwards.append(read)

    # From F + QUEUE_DEPTH + 16 every write entry is free. Hosts with nothing
    # waiting send new writes, so that every host has writes to be granted
    # while the data channel is still held.
    free_by = failed_at + depth + FREE_MARGIN
    await env.wait_for(lambda: env.cycle >= free_by, 2 * depth + 2 * FREE_MARGIN, "the write bound")
    pending = [await pending_probes[host].sample() for host in hosts]
    idle_hosts = [host for host, waiting in zip(hosts, pending) if not waiting]
    probe_start = env.cycle
    for host in idle_hosts:
        lines = lines_on_sub(env, host, sub, PROBE_WRITES, start=8192)
        for index, addr in enumerate(lines):
            traffic.sent[host].append(env.request(host, Op.WRITE, addr, not_before=probe_start + index * PROBE_SPACING))
    await env.wait_for(lambda: all(r.accept is not None for r in traffic.all_sent()), 400, "the new writes accepted")
    per_host = {host: pending[index] + (PROBE_WRITES if host in idle_hosts else 0) for index, host in enumerate(hosts)}
    release_at = max(failed_at + hold_after,
                     env.cycle + PROBE_AGE_LIMIT + 4 + 2 * env.num_hosts
                     + max(per_host.values()) * (2 * env.num_hosts + 1 + FREE_MARGIN) + COMPLETION_SLACK + 8)
    await env.wait_for(lambda: env.cycle >= release_at, release_at - env.cycle + 8, "the end of the hold")
    before_release = [await pending_probes[host].sample() for host in hosts]
    env.link.hold.discard(("data", port))
    released = env.cycle
    await env.drain()
    for pending_probe in pending_probes.values():
        pending_probe.stop()
    await env.wait_cycles(8)

    # Write grants against their deadlines, each granted by its completion
    # or by the first HOST_PENDING read that no longer counts it
    late = []
    deadlines = {}
    for host in hosts:
        own = traffic.sent[host]
        upper = []
        for request, grant in zip(own, pending_probes[host].granted_by(own)):
            bounds = [c for c in (grant, request.response_cycle if request.is_write else None) if c is not None]
            upper.append(min(bounds, default=None))
        host_deadlines = write_deadlines(env, own, upper, free_by, PROBE_AGE_LIMIT)
        deadlines.update(host_deadlines)
        for request, bound in host_deadlines.items():
            granted = upper[own.index(request)]
            if granted > bound + COMPLETION_SLACK:
                late.append((request, granted, bound))

    # Read bound in ready cycles from F, or from the cycle after the latest
    # possible grant. No ready cycle comes before the release, so a read
    # granted by then counts from F.
    partner = sub ^ 1
    busy = {r.response_cycle for r in recorder.done
            if not r.is_write and r.status != Status.ERROR and env.model.map.sub(r.addr) == partner}
    read_bound = depth + READ_BOUND_MARGIN
    counts = []
    slow = []
    undated = []
    for host in hosts:
        own = traffic.sent[host]
        upper = pending_probes[host].granted_by(own)
        for request, grant in zip(own, upper):
            if request.is_write or request.response_cycle < failed_at:
                continue
            if grant is None:
                undated.append(request)
                continue
            first = max(failed_at, grant + 1)
            count = probe.counted_cycles(first, request.response_cycle, busy)
            counts.append(count)
            if count > read_bound:
                slow.append((request, first, count))

    wrong_writes = [r for r in sent if r.is_write and r.accept > seen and r.status != Status.ERROR]
    figure(dut, "failed_forward_held", warmup=warmup, lead=lead, hold_after=hold_after,
           alert_fell=first_low, failed_at=failed_at, seen=seen, held_at_f=len(held_at_f),
           beyond_return_path=len(held_at_f) - HELD_LINES, forwards_at_f=len(forwards),
           forwards_ok=sum(1 for r in forwards if r.status == Status.OK),
           pending_at_bound=sum(pending), new_writes=len(idle_hosts) * PROBE_WRITES,
           timed_writes=len(deadlines), late_writes=len(late), released=released,
           read_worst=max(counts, default=None), read_bound=read_bound)

    problems = []
    for request, granted, bound in late[:4]:
        problems.append(f"{request} granted by cycle {granted} at the earliest sign, deadline {bound} + "
                        f"{COMPLETION_SLACK}, every write entry free from cycle {free_by} (F in cycle {failed_at}), "
                        f"data channel held until cycle {released}")
    for request, first, count in slow[:4]:
        problems.append(f"{request} left in cycle {request.response_cycle}, {count} ready cycles from cycle {first} "
                        f"(F in cycle {failed_at}), bound {read_bound}")
    if undated:
        problems.append(f"{len(undated)} reads cannot be dated, such as {undated[0]}: HOST_PENDING "
                        f"{before_release} just before the release in cycle {released}")
    for request in wrong_writes[:2]:
        problems.append(f"{request} answered {request.status}, sent after SUBCH_FAILED read set in cycle {seen}")
    for problem in problems:
        env.log.error(problem)
    assert len(held_at_f) > HELD_LINES, \
        f"{len(held_at_f)} reads held at F, no more than the {HELD_LINES} lines of the return path"
    assert forwards, "no read held at F is surely a forward from a queued write"
    assert deadlines, "no write could be timed from the write bound on"
    assert not problems, problems[0]

    check_silent(env, sub, failed_at)
    await check_failure_report(env, sub, irq=False)
    await finish(env)


@cocotb.test()
async def test_failed_forward_with_data_channel_held(dut):
    """Every host sends reads, full and partial writes to three hot lines of
    its own on FAILED_SUB, so reads are forwarded from queued writes, with
    every cap at the queue depth and REPLAY_RETRY_LIMIT at 15. The data
    channel of its port is held from 100 to 150 cycles before a 300-cycle
    stuck alert until at least 140 cycles after F. From F + QUEUE_DEPTH + 16
    the writes must meet the age bound while the channel is still held,
    every read leaves within QUEUE_DEPTH + 39 ready cycles of F or of its
    grant, forwarded reads with their line or POISON, and every request is
    answered once."""
    await forward_with_data_channel_held(dut)


# Write entries watched through write caps

# Write cap of the watched hosts, the least that HOST_CAP stores
WATCHED_CAP = 2
# Cycles that the reads sent after F get to be granted before the release
NEW_READ_GRANT = 48
# Partial writes alone use this bank index, so the first RD of a bank group
# there is the merge RD of that group's line
PARTIAL_BANK = 1
# Cycles between the lines of the merge case, so that the earlier lines are
# merged and their reads forwarded before the last merge RD
MERGE_SPACING = 40


class CappedWrites:
    """Writes that wait at the arbiter on their host's write cap of
    WATCHED_CAP while the host's own entries of the subchannel are held, so
    their grants show when those entries are free again. Each grant is
    dated from both sides by HOST_PENDING, polled back to back, and from
    above by the credit that its freed slot returns on the port."""

    def __init__(self, env, hosts, sub, port):
        self.env = env
        self.port = port
        self.lines = {host: lines_on_sub(env, host, sub, WATCHED_CAP, start=8192) for host in hosts}
        self.sent = {host: [] for host in hosts}
        self.probes = {}
        self.mark = None
        self.credit_log = None

    async def send(self):
        env = self.env
        link = env.link
        await env.wait_for(lambda: all(link.credits[self.port][host] == link.credit_limit[host] for host in self.sent),
                           200, "every credit of the watched hosts back at the link")
        link.credit_log = self.credit_log = []
        self.mark = env.cycle
        for host in self.sent:
            self.probes[host] = PendingProbe(env, host)
            for addr in self.lines[host]:
                self.sent[host].append(env.request(host, Op.WRITE, addr, port=self.port))
        await env.wait_for(lambda: all(r.accept is not None for r in self.all_sent()), 200,
                           "the capped writes accepted")

    def all_sent(self):
        return [r for requests in self.sent.values() for r in requests]

    def writes(self, host):
        return [r for r in self.sent[host] if r.is_write]

    def stop(self):
        for probe in self.probes.values():
            probe.stop()
        self.env.link.credit_log = None

    def credit_returns(self, host):
        bit = self.port * self.env.num_hosts + host
        return [cycle for cycle, vector in self.credit_log if cycle > self.mark and vector >> bit & 1]

    def granted_by(self, host):
        """Latest grant cycle of each request of the host since the mark:
        the first HOST_PENDING read that no longer counts it, the credit of
        its slot, or a write's completion."""
        own = self.sent[host]
        returns = self.credit_returns(host)
        upper = []
        for index, (request, polled) in enumerate(zip(own, self.probes[host].granted_by(own))):
            bounds = [polled, returns[index] if index < len(returns) else None,
                      request.response_cycle if request.is_write else None]
            upper.append(min((c for c in bounds if c is not None), default=None))
        return upper

    def granted_from(self, host):
        return self.probes[host].granted_from(self.sent[host])

    def last_deadline(self, free_by):
        """Grant deadline of the last capped write when every one of them
        waits at free_by."""
        env = self.env
        return free_by + PROBE_AGE_LIMIT + 4 + 2 * env.num_hosts \
            + (WATCHED_CAP - 1) * (2 * env.num_hosts + 1 + FREE_MARGIN)

    def late(self, free_by, released):
        """Capped writes not granted by their deadline + COMPLETION_SLACK, or
        not seen granted before the release."""
        found = []
        for host in self.sent:
            own = self.sent[host]
            upper = self.granted_by(host)
            deadlines = write_deadlines(self.env, own, upper, free_by, PROBE_AGE_LIMIT)
            for request, bound in deadlines.items():
                granted = upper[own.index(request)]
                if granted is None or granted > min(bound + COMPLETION_SLACK, released):
                    found.append(f"{request} granted by cycle {granted} at the earliest sign, deadline {bound} + "
                                 f"{COMPLETION_SLACK}, every write entry free from cycle {free_by}, channels held "
                                 f"until cycle {released}")
        return found

    def queued_after(self, failed_at):
        """Capped writes that cannot have been granted before F."""
        return [request for host in self.sent
                for request, lower in zip(self.sent[host], self.granted_from(host))
                if request.is_write and lower >= failed_at]

    async def send_reads(self, sub):
        """One read of a new line per watched host whose writes are all
        granted, sent after F, so that it is dated behind them."""
        env = self.env
        reads = []
        for host in self.sent:
            if await self.probes[host].sample():
                continue
            addr = lines_on_sub(env, host, sub, 1, start=12288)[0]
            request = env.request(host, Op.READ, addr, port=self.port)
            self.sent[host].append(request)
            reads.append(request)
        await env.wait_for(lambda: all(r.accept is not None for r in reads), 100, "the reads after F accepted")
        return reads


def bound_counts(env, probe, reads, starts, sub, recorder):
    """Counted cycles of each read from its start to its response: ready
    cycles of the data channel that hand over no response of the other
    subchannel."""
    busy = {r.response_cycle for r in recorder.done
            if not r.is_write and r.status != Status.ERROR and env.model.map.sub(r.addr) != sub}
    return [probe.counted_cycles(first, r.response_cycle, busy) for first, r in zip(starts, reads)]


def read_bound_problems(reads, starts, counts, failed_at, bound):
    return [f"{r} left in cycle {r.response_cycle}, {count} counted cycles from cycle {first} "
            f"(F in cycle {failed_at}), bound {bound}"
            for r, first, count in zip(reads, starts, counts) if count > bound]


async def both_channels_held_at_failure(dut):
    env = await bring_up(dut, refresh=True)
    await env.write(REG_IRQ_ENABLE, IRQ_SUBCH_FAILED)
    await env.write(REG_ARB_AGE_LIMIT, PROBE_AGE_LIMIT)
    hosts = some_hosts(env)
    watched = hosts[:POLLED_HOSTS]
    sub = FAILED_SUB
    depth = env.queue_depth
    dimm = env.dimms[sub]
    port = env.model.map.channel(lines_on_sub(env, SHARED_GRANULE, sub, 1)[0])
    for host in watched:
        await env.write(REG_HOST_CAP + 4 * host, depth | WATCHED_CAP << 8)
    recorder = Recorder(env)
    probe = PortProbe(env, port)

    # Return path full, then the no-data channel held too
    held = lines_on_sub(env, SHARED_GRANULE, sub, HELD_LINES, start=20480)
    lines = {host: lines_on_sub(env, host, sub, WATCHED_CAP, start=4096) for host in watched}
    for addr in held + [a for own in lines.values() for a in own]:
        env.preload(addr)
    env.link.hold.add(("data", port))
    before = [env.request(hosts[index % len(hosts)], Op.READ, addr) for index, addr in enumerate(held)]
    await env.wait_for(lambda: all(r.accept is not None for r in before), 2000, "held reads accepted")
    await env.wait_cycles(300)
    env.link.hold.add(("nodata", port))

    # Read, write and forwarded read of each line, so that every watched
    # host holds WATCHED_CAP write entries behind reads whose RD cannot go
    queued_from = env.cycle
    dram_reads, writes, forwarded = [], [], []
    for host in watched:
        for addr in lines[host]:
            dram_reads.append(env.request(host, Op.READ, addr))
            writes.append(env.request(host, Op.WRITE, addr))
            forwarded.append(env.request(host, Op.READ, addr))
    await env.wait_for(lambda: all(r.accept is not None for r in dram_reads + writes + forwarded), 2000,
                       "the lines' requests accepted")
    await env.wait_cycles(100)
    waiting = [await env.host_pending(host) for host in hosts]
    assert not any(waiting), f"requests still wait for their grant before the failure: HOST_PENDING {waiting}"

    # Further writes of every watched host wait on its write cap
    capped = CappedWrites(env, watched, sub, port)
    await capped.send()
    await env.wait_cycles(40)
    waiting = [await capped.probes[host].sample() for host in watched]
    assert all(count == WATCHED_CAP for count in waiting), \
        f"HOST_PENDING {waiting} of the watched hosts, expected {WATCHED_CAP} writes each held by the write cap"
    reads_before = before + dram_reads + forwarded
    assert all(r.response_cycle is None for r in reads_before + writes), "a response left with its channel held"

    # Stuck alert
    env.model.may_fail(sub, env.cycle)
    start = env.cycle
    dimm.hold_alert(start + 1)
    env.watchdog_limit = 2 * (STUCK_CYCLES + RESUME_BOUND)
    seen = await wait_failed(env, sub, STUCK_CYCLES + 2000)
    failed_at, _ = failure_cycle(env, dimm, True, start)
    env.model.failure_read(sub, seen)
    dimm.disarm_refresh_check()
    dimm.release_alert(env.cycle)
    late_writes = [r for r in commands_of(dimm, Cmd.WR, after=queued_from) if r.cycle < failed_at]
    assert not late_writes, \
        f"{late_writes[0]} driven before F in cycle {failed_at}, so a write did not wait behind its read"

    # Both channels stay held past the capped writes' deadlines and the
    # grants of new reads
    free_by = failed_at + depth + FREE_MARGIN
    until = capped.last_deadline(free_by) + COMPLETION_SLACK + 8
    await env.wait_for(lambda: env.cycle >= until, until - env.cycle + 8, "the capped writes' deadlines")
    new_reads = await capped.send_reads(sub)
    await env.wait_cycles(NEW_READ_GRANT)
    before_release = [await capped.probes[host].sample() for host in watched]
    assert all(r.response_cycle is None for r in reads_before + writes + capped.all_sent()), \
        "a response left with its channel held"
    released = env.cycle
    env.link.hold.discard(("nodata", port))
    env.link.hold.discard(("data", port))
    read_bound = depth + READ_BOUND_MARGIN
    await env.wait_for(lambda: all(r.response_cycle is not None for r in reads_before + new_reads),
                       20 * read_bound, "the reads of the failed subchannel")
    await env.drain()
    capped.stop()

    # Bound from F, or from the cycle after a new read's latest grant
    upper = {}
    for host in watched:
        upper.update(zip(capped.sent[host], capped.granted_by(host)))
    undated = [r for r in new_reads if upper[r] is None]
    reads = reads_before + [r for r in new_reads if upper[r] is not None]
    starts = [failed_at] * len(reads_before) + [max(failed_at, upper[r] + 1) for r in reads[len(reads_before):]]
    counts = bound_counts(env, probe, reads, starts, sub, recorder)
    late = capped.late(free_by, released)
    queued_after = capped.queued_after(failed_at)
    figure(dut, "failed_both_channels_held", alert_fell=start + 1, failed_at=failed_at, released=released,
           capped=len(capped.all_sent()) - len(new_reads), capped_after_f=len(queued_after), late_writes=len(late),
           new_reads=len(new_reads), forwarded_ok=sum(1 for r in forwarded if r.status == Status.OK),
           worst=max(counts), read_bound=read_bound)

    problems = list(late)
    problems += read_bound_problems(reads, starts, counts, failed_at, read_bound)
    if undated or len(new_reads) < len(watched):
        problems.append(f"{len(watched) - len(new_reads)} watched hosts still had writes waiting after the "
                        f"deadlines, and {len(undated)} reads sent after F cannot be dated: HOST_PENDING "
                        f"{before_release} before the release in cycle {released}")
    problems += [f"{r} answered {r.status}, its line was held before F" for r in before if r.status != Status.OK]
    problems += [f"{r} answered {r.status}, its RD never went" for r in dram_reads if r.status != Status.POISON]
    problems += [f"{r} answered {r.status}" for r in forwarded if r.status not in (Status.OK, Status.POISON)]
    problems += [f"{r} answered {r.status}, it was queued at F and completed at its insert" for r in writes
                 if r.status != Status.OK]
    problems += [f"{r} answered {r.status}, it reached the queue after F in cycle {failed_at}" for r in queued_after
                 if r.status != Status.ERROR]
    problems += [f"{r} answered {r.status}, sent after F" for r in new_reads if r.status != Status.POISON]
    for problem in problems:
        env.log.error(problem)
    assert not problems, problems[0]

    check_silent(env, sub, failed_at)
    await check_failure_report(env, sub)
    await finish(env)


@cocotb.test()
async def test_failed_with_both_channels_held(dut):
    """The return path of FAILED_SUB is full and its no-data channel held as
    well as its data channel. Up to four hosts each hold two write entries
    behind reads whose RD cannot go, with a forwarded read of each line, and
    two more writes each that wait on a write cap of 2. The alert is held low
    for good, and both channels stay held past the capped writes' grant
    deadlines counted from F + QUEUE_DEPTH + 16 and past the grants of one
    new read per host. Grants are dated through HOST_PENDING and the
    returned credits. Every read then leaves within QUEUE_DEPTH + 39 counted
    cycles, the writes queued at F are completed OK and the capped ones
    ERROR."""
    await both_channels_held_at_failure(dut)


class LastMergeRead:
    """Parity predicate: the merge RD of the last partial line, the first RD
    to PARTIAL_BANK of the last bank group still without one."""

    def __init__(self, groups):
        self.left = set(groups)
        self.command = None

    def __call__(self, command, cycle, slot):
        if self.command is not None or command.cmd != Cmd.RD or command.bank != PARTIAL_BANK:
            return False
        if command.bg not in self.left:
            return False
        self.left.discard(command.bg)
        if self.left:
            return False
        self.command = command
        return True


async def merge_in_flight_at_failure(dut):
    env = await bring_up(dut, refresh=False, retry_limit=1)
    await env.write(REG_IRQ_ENABLE, IRQ_SUBCH_FAILED)
    await env.write(REG_ARB_AGE_LIMIT, PROBE_AGE_LIMIT)
    hosts = some_hosts(env)
    watched = hosts[:POLLED_HOSTS]
    sub = FAILED_SUB
    depth = env.queue_depth
    dimm = env.dimms[sub]
    port = env.model.map.channel(lines_on_sub(env, SHARED_GRANULE, sub, 1)[0])
    for host in watched:
        await env.write(REG_HOST_CAP + 4 * host, depth | WATCHED_CAP << 8)
    recorder = Recorder(env)
    probe = PortProbe(env, port)

    # One line per bank group of PARTIAL_BANK, WATCHED_CAP of them per
    # watched host
    partial = []
    index = 0
    while len(partial) < WATCHED_CAP * len(watched):
        addr = env.line_address(SHARED_GRANULE, index)
        place = env.location(addr)
        if place.sub == sub and place.bank == PARTIAL_BANK and place.bg == len(partial):
            partial.append(addr)
        index += 1
    for addr in partial:
        env.preload(addr)
    owner = {addr: watched[number % len(watched)] for number, addr in enumerate(partial)}

    # A partial write and two reads of each line, MERGE_SPACING cycles
    # apart, with the data channel held so that the forwards wait
    env.link.hold.add(("data", port))
    faulty = LastMergeRead(env.location(addr).bg for addr in partial)
    dimm.inject_parity_error(faulty)
    env.model.may_fail(sub, env.cycle)
    start = env.cycle
    writes, reads = [], {}
    for number, addr in enumerate(partial):
        host = owner[addr]
        at = start + number * MERGE_SPACING
        writes.append(env.request(host, Op.WRITE_PARTIAL, addr, byte_en=env.rng.getrandbits(LINE_BYTES),
                                  not_before=at))
        reads[addr] = [env.request(host, Op.READ, addr, not_before=at) for _ in range(2)]
    await env.wait_for(lambda: all(r.accept is not None for r in writes), 2000, "the partial writes accepted")
    capped = CappedWrites(env, watched, sub, port)
    await capped.send()

    # Parity error on the last merge RD, and the retry limit of 1 fails the
    # subchannel at that alert
    env.watchdog_limit = 2 * (STUCK_CYCLES + RESUME_BOUND)
    seen = await wait_failed(env, sub, 2000 + len(partial) * MERGE_SPACING)
    failed_at, decided = failure_cycle(env, dimm, False, start)
    env.model.failure_read(sub, seen)
    assert faulty.command is not None, "no parity error on the last merge RD"
    merge = next(r for r in dimm.commands if r.command == faulty.command)
    assert not merge.executed, f"{merge} executed"
    last_line = next(a for a in partial if env.location(a).bg == merge.command.bg)
    merged = [r for r in dimm.commands if r.executed and r.command.cmd == Cmd.RD and r.command.bank == PARTIAL_BANK]
    held_forwards = sum(1 for addr in partial if addr != last_line for r in reads[addr]
                        if r.response_cycle is None)

    free_by = failed_at + depth + FREE_MARGIN
    until = capped.last_deadline(free_by) + COMPLETION_SLACK + 8
    await env.wait_for(lambda: env.cycle >= until, until - env.cycle + 8, "the capped writes' deadlines")
    new_reads = await capped.send_reads(sub)
    await env.wait_cycles(NEW_READ_GRANT)
    before_release = [await capped.probes[host].sample() for host in watched]
    all_reads = [r for own in reads.values() for r in own]
    assert all(r.response_cycle is None for r in all_reads + new_reads), "a read left with the data channel held"
    released = env.cycle
    env.link.hold.discard(("data", port))
    read_bound = depth + READ_BOUND_MARGIN
    await env.wait_for(lambda: all(r.response_cycle is not None for r in all_reads + new_reads),
                       20 * read_bound, "the reads of the failed subchannel")
    await env.drain()
    capped.stop()

    upper = {}
    for host in watched:
        upper.update(zip(capped.sent[host], capped.granted_by(host)))
    undated = [r for r in new_reads if upper[r] is None]
    dated = all_reads + [r for r in new_reads if upper[r] is not None]
    starts = [failed_at] * len(all_reads) + [max(failed_at, upper[r] + 1) for r in dated[len(all_reads):]]
    counts = bound_counts(env, probe, dated, starts, sub, recorder)
    late = capped.late(free_by, released)
    queued_after = capped.queued_after(failed_at)
    figure(dut, "failed_merge_in_flight", merge_read=merge.cycle, decided=decided, failed_at=failed_at,
           released=released, merge_reads=len(merged), lines=len(partial), held_forwards=held_forwards,
           forwards_ok=sum(1 for addr in partial if addr != last_line for r in reads[addr] if r.status == Status.OK),
           capped_after_f=len(queued_after), late_writes=len(late), new_reads=len(new_reads),
           worst=max(counts), read_bound=read_bound)

    problems = list(late)
    problems += read_bound_problems(dated, starts, counts, failed_at, read_bound)
    if undated or len(new_reads) < len(watched):
        problems.append(f"{len(watched) - len(new_reads)} watched hosts still had writes waiting after the "
                        f"deadlines, and {len(undated)} reads sent after F cannot be dated: HOST_PENDING "
                        f"{before_release} before the release in cycle {released}")
    problems += [f"{r} answered {r.status}, it waits for the merge of its line, whose RD was dropped"
                 for r in reads[last_line] if r.status != Status.POISON]
    problems += [f"{r} answered {r.status}" for r in all_reads if r.status not in (Status.OK, Status.POISON)]
    problems += [f"{r} answered {r.status} before F in cycle {failed_at}" for r in writes + capped.all_sent()
                 if r.is_write and r.response_cycle < failed_at and r.status != Status.OK]
    problems += [f"{r} answered {r.status}, it reached the queue after F in cycle {failed_at}" for r in queued_after
                 if r.status != Status.ERROR]
    problems += [f"{r} answered {r.status}, sent after F" for r in new_reads if r.status != Status.POISON]
    for problem in problems:
        env.log.error(problem)
    assert held_forwards, "no read of a merged line was still held at the failure"
    assert not problems, problems[0]

    check_silent(env, sub, failed_at)
    await check_failure_report(env, sub)
    await finish(env)


@cocotb.test()
async def test_failed_merge_in_flight_with_forwards(dut):
    """Up to four hosts each send a partial write and two reads of one line
    per bank group of bank 1 on FAILED_SUB, 40 cycles apart, with the data
    channel held, so the earlier lines are merged and their reads forwarded
    and held. The last line's merge RD meets a parity error, and the retry
    limit of 1 fails the subchannel with that merge in flight. Two writes per
    host wait on a write cap of 2. The channel stays held past their grant
    deadlines from F + QUEUE_DEPTH + 16 and the grants of one new read per
    host. The last line's reads must leave POISON, every other read OK with
    its line or POISON within QUEUE_DEPTH + 39 counted cycles, and the capped
    writes granted after F are completed ERROR."""
    await merge_in_flight_at_failure(dut)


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
