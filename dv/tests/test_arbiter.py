"""Top-level tests of the host arbiter."""

import cocotb

from mch_tb.env import MchEnv
from mch_tb.host_fields import LINE_BYTES, Op
from mch_tb.model import (
    HOST_CAP_MIN,
    REG_ARB_AGE_LIMIT,
    REG_HOST_CAP,
    REG_HOST_CREDITS,
    REG_HOST_PENDING,
    REG_HOST_QUANTUM,
)
from test_top import Feeder, figure, lines_on_sub, streaming_map

PENDING_MASK = 0x7F
CAP_FIELD_MAX = 0x3F
# Grants settle well within this after the last request is taken
SETTLE = 40
# T_RCD at its largest keeps every RD of a closed bank about 250 cycles behind
# its ACT, so read entries stay taken for the whole contention.
SLOW_ROW_OPEN = {"T_RCD": 1000}
# A STATUS or HOST_PENDING read returns what the register held up to two
# cycles before its access phase
APB_SAMPLE = 2


async def bring_up(dut, **setup):
    env = MchEnv(dut)
    await env.start()
    await env.setup(**setup)
    return env


async def pending(env):
    return [await env.host_pending(host) for host in range(env.num_hosts)]


def read_cap(env):
    return env.model.registers.reset_value(REG_HOST_CAP) & 0x3F


async def fill_to_last_entries(env, sub, free, groups):
    """Fill the read queue of sub to all but free entries, then send
    requests from the hosts in groups, one host per cycle and two rounds of
    them. Returns every request sent and the count of those that must stay
    waiting."""
    depth = env.queue_depth
    cap = read_cap(env)
    lines = {host: lines_on_sub(env, host, sub, 2 * depth) for host in range(env.num_hosts)}
    for host_lines in lines.values():
        for addr in host_lines:
            env.preload(addr)

    # Fill from hosts outside the contending groups where the build has them
    fillers = [host for host in range(env.num_hosts) if host not in groups] or list(groups)
    sent = []
    used = {host: 0 for host in range(env.num_hosts)}
    for index in range(depth - free):
        host = next(h for h in fillers[index % len(fillers):] + fillers if used[h] < cap)
        sent.append(env.request(host, Op.READ, lines[host][used[host]]))
        used[host] += 1
    await env.wait_for(lambda: all(r.accept is not None for r in sent), 2000, "the filling reads taken")
    # One queue takes a round-robin grant at most every other cycle
    await env.wait_cycles(SETTLE + 2 * len(sent))
    waiting = sum(await pending(env))
    assert waiting == 0, f"{waiting} filling reads still wait with {free} entries left over"

    # Contending groups, one per cycle
    start = env.cycle + 8
    contenders = []
    for round_index in range(2):
        for position, host in enumerate(groups):
            at = start + round_index * len(groups) + position
            contenders.append(env.request(host, Op.READ, lines[host][used[host]], not_before=at))
            used[host] += 1
    await env.wait_for(lambda: all(r.accept is not None for r in contenders), 2000, "the contending reads taken")
    await env.wait_cycles(SETTLE)
    return sent + contenders, len(contenders) - free


async def check_answered(env, requests):
    await env.drain()
    answered = [r for r in requests if r.response_cycle is not None]
    assert len(answered) == len(requests), f"{len(requests) - len(answered)} reads never answered"
    await env.finish()


@cocotb.test()
async def test_arb_last_free_entry(dut):
    """The read queue of subchannel 0 is filled to its last entry while its
    RDs wait for slow row opens, and three groups then send reads in
    consecutive cycles. Exactly one is granted (HOST_PENDING shows the rest
    waiting), and every read is answered once with its own data."""
    env = await bring_up(dut, refresh=False, timing=SLOW_ROW_OPEN)
    groups = list(range(env.num_hosts))[-3:]
    requests, expected = await fill_to_last_entries(env, 0, 1, groups)
    waiting = await pending(env)
    figure(dut, "arb_last_free_entry", depth=env.queue_depth, groups=groups, pending=waiting)
    assert sum(waiting) == expected, \
        f"HOST_PENDING {waiting}: {sum(waiting)} reads wait, expected {expected} with one entry free"
    await check_answered(env, requests)


@cocotb.test()
async def test_arb_last_two_entries_both_subchannels(dut):
    """Both read queues of channel 0 are filled to two free entries, and
    groups of both subchannels then send reads in consecutive cycles, so
    that grants to the two queues interleave. Exactly two reads per queue
    are granted."""
    env = await bring_up(dut, refresh=False, timing=SLOW_ROW_OPEN)
    cap = read_cap(env)
    depth = env.queue_depth
    hosts = list(range(env.num_hosts))
    lines = {(host, sub): lines_on_sub(env, host, sub, 2 * depth) for host in hosts for sub in (0, 1)}
    for host_lines in lines.values():
        for addr in host_lines:
            env.preload(addr)
    used = {key: 0 for key in lines}

    def send(host, sub, not_before=0):
        request = env.request(host, Op.READ, lines[(host, sub)][used[(host, sub)]], not_before=not_before)
        used[(host, sub)] += 1
        return request

    sent = []
    for sub in (0, 1):
        for index in range(depth - 2):
            host = hosts[index % len(hosts)]
            while used[(host, sub)] >= cap:
                index += 1
                host = hosts[index % len(hosts)]
            sent.append(send(host, sub))
    await env.wait_for(lambda: all(r.accept is not None for r in sent), 4000, "the filling reads taken")
    await env.wait_cycles(SETTLE)
    assert sum(await pending(env)) == 0, "filling reads still wait"

    start = env.cycle + 8
    contenders = []
    order = [(host, sub) for host in hosts[-3:] for sub in (0, 1)]
    for round_index in range(2):
        for position, (host, sub) in enumerate(order):
            if used[(host, sub)] < cap:
                contenders.append(send(host, sub, start + round_index * len(order) + position))
    await env.wait_for(lambda: all(r.accept is not None for r in contenders), 2000, "the contending reads taken")
    await env.wait_cycles(SETTLE)
    waiting = await pending(env)
    figure(dut, "arb_last_two_entries", depth=depth, contenders=len(contenders), pending=waiting)
    assert sum(waiting) == len(contenders) - 4, \
        f"HOST_PENDING {waiting}: {sum(waiting)} of {len(contenders)} reads wait, expected " \
        f"{len(contenders) - 4} with two entries free in each queue"
    await check_answered(env, sent + contenders)


async def watch_grant(env, host, request, limit):
    """Poll HOST_PENDING[host] until the request is granted. Returns the done
    cycle of the last read that still showed it waiting."""
    await env.wait_for(lambda: request.accept is not None, limit, "the request taken")
    last_waiting = request.accept
    while True:
        access = await env.apb.read(REG_HOST_PENDING + 4 * host)
        if not access.rdata & PENDING_MASK:
            return last_waiting
        last_waiting = access.done_cycle
        assert env.cycle - request.accept < limit, \
            f"host {host} read of 0x{request.addr:x} not granted {limit} cycles after cycle {request.accept}"


def age_bound(env, limit, older=0):
    """Cycles from the accept of a request to its grant through the age rule,
    with older requests of its host and subchannel still waiting, by the
    Interface Specification, section Arbitration."""
    return limit + 4 + 2 * env.num_hosts + older * (2 * env.num_hosts + 1)


def start_others(env, others, sub):
    """2:1 reads and writes from the other hosts, every line on subchannel
    sub, so that they meet the last host's reads in one queue."""
    half = 1 << 21
    read_at = {host: 0 for host in others}
    write_at = {host: half for host in others}
    count = {host: 0 for host in others}

    def next_line(host, index):
        while env.model.map.sub(env.line_address(host, index)) != sub:
            index += 1
        return index

    def make(host):
        count[host] += 1
        if count[host] % 3 == 0:
            write_at[host] = next_line(host, write_at[host])
            env.request(host, Op.WRITE, env.line_address(host, write_at[host]), data=bytes([host]) * LINE_BYTES)
            write_at[host] += 1
        else:
            read_at[host] = next_line(host, read_at[host])
            env.request(host, Op.READ, env.line_address(host, read_at[host]))
            read_at[host] += 1

    return Feeder(env, others, make, depth=6)


def room_caps(env):
    """Read caps for the other hosts that add up to three entries less than
    the queue, each at least the smallest cap the register stores. Hosts
    left without one stay idle."""
    room = env.queue_depth - 3
    count = min(env.num_hosts - 1, room // HOST_CAP_MIN)
    assert count >= 1, f"{room} read entries leave no cap of {HOST_CAP_MIN} for another host"
    return {host: min(room // count + (host < room % count), read_cap(env)) for host in range(count)}


async def age_run(env, limit, others_cap=None, victim_cap=None, answered=False):
    """The last host, with quantum 1, sends reads to subchannel 0 one at a
    time while the others stream to subchannel 0 with quantum 255, all of
    them or those with a read cap in others_cap. With answered set, each
    read waits for the previous one's response, so the last host holds no
    read entry when it sends. Returns the cycles each read was last seen
    waiting after its accept."""
    hosts = list(range(env.num_hosts))
    victim = hosts[-1]
    others = hosts[:-1] if others_cap is None else sorted(others_cap)
    await env.program_map(streaming_map(env.num_channels))
    await env.write(REG_ARB_AGE_LIMIT, limit)
    cap_word = env.model.registers.reset_value(REG_HOST_CAP)
    for host in others:
        await env.write(REG_HOST_QUANTUM + 4 * host, 0xFF)
        if others_cap is not None:
            await env.write(REG_HOST_CAP + 4 * host, cap_word & 0x3F00 | others_cap[host])
    await env.write(REG_HOST_QUANTUM + 4 * victim, 1)
    if victim_cap is not None:
        await env.write(REG_HOST_CAP + 4 * victim, victim_cap | victim_cap << 8)

    feeder = start_others(env, others, 0)
    await env.wait_cycles(600)
    waited = []
    for addr in lines_on_sub(env, victim, 0, 8, start=4096):
        request = env.request(victim, Op.READ, addr)
        last_waiting = await watch_grant(env, victim, request, 20 * limit)
        waited.append(last_waiting - APB_SAMPLE - request.accept)
        if answered:
            await env.wait_for(lambda: request.response_cycle is not None, 4000, "the read answered")
        await env.wait_cycles(16)
    feeder.stop()
    await env.drain()
    return victim, waited


@cocotb.test()
async def test_arb_age_bound(dut):
    """The read caps of the other hosts add up to three entries less than
    the queue, so the read queue of subchannel 0 always keeps the three free
    entries under which the age bound holds, and each read of the last host
    must be granted within that bound."""
    env = await bring_up(dut, refresh=False)
    assert env.num_hosts >= 2, "the age limit needs a second host to hold the first back"
    limit = 8
    victim, waited = await age_run(env, limit, room_caps(env))
    bound = age_bound(env, limit)
    figure(dut, "arb_age_bound", limit=limit, bound=bound, waited=waited)
    late = [delay for delay in waited if delay > bound]
    assert not late, f"host {victim} seen waiting {late} cycles after its read was taken, bound {bound}"
    await env.finish()


@cocotb.test()
async def test_arb_age_behind_heavy_traffic(dut):
    """The other hosts keep their reset caps, so the round robin holds the
    last host back past ARB_AGE_LIMIT while the queues fill. Queue room is
    not visible at the ports, so the bound is not judged here. The case
    checks that the age limit is reached and that no read waits more than
    20 age limits."""
    env = await bring_up(dut, refresh=False)
    assert env.num_hosts >= 2, "the age limit needs a second host to hold the first back"
    limit = 16
    victim, waited = await age_run(env, limit)
    figure(dut, "arb_age_heavy", limit=limit, waited=waited)
    assert max(waited) >= limit, \
        f"host {victim} waited at most {max(waited)} cycles, so the round robin never held it to the age limit"
    await env.finish()


async def age_at_cap(dut, written):
    """The last host's HOST_CAP is written to both fields, and it sends each
    read once the previous one is answered, so it holds no entry and meets
    the bound's cap condition at any stored cap. The others keep three read
    entries free as in test_arb_age_bound."""
    env = await bring_up(dut, refresh=False)
    assert env.num_hosts >= 2, "the age limit needs a second host to hold the first back"
    limit = 8
    victim, waited = await age_run(env, limit, room_caps(env), victim_cap=written, answered=True)
    stored = await env.read(REG_HOST_CAP + 4 * victim)
    bound = age_bound(env, limit)
    figure(dut, "arb_age_at_cap", written=written, stored=f"0x{stored:04x}", bound=bound, waited=waited)
    expected = max(written, HOST_CAP_MIN)
    assert stored == expected | expected << 8, \
        f"HOST_CAP[{victim}] reads 0x{stored:04x} after a write of {written} to both fields"
    late = [delay for delay in waited if delay > bound]
    assert not late, f"host {victim} at HOST_CAP {written} seen waiting {late} cycles, bound {bound}"
    await env.finish()


@cocotb.test()
async def test_arb_age_bound_smallest_cap(dut):
    """The age bound for a host whose HOST_CAP fields are written 0, which
    stores 2."""
    await age_at_cap(dut, 0)


@cocotb.test()
async def test_arb_age_bound_largest_cap(dut):
    """The age bound for a host whose HOST_CAP fields are written 63."""
    await age_at_cap(dut, CAP_FIELD_MAX)


@cocotb.test()
async def test_arb_cap_ends(dut):
    """Writes of 0, 1, 2 and 63 to each HOST_CAP field read back as 2, 2, 2
    and 63. Then subchannel 0 stays uninitialized, the first host, with both
    fields written 0, sends reads for it, and once those settle the last
    host, with both fields at 63, does the same. The first host must get
    exactly two reads granted and the last host the rest of the read queue,
    the credits of each hold the next ones at ingress, and every read is
    answered once the subchannel comes up."""
    env = MchEnv(dut)
    await env.start()
    assert env.num_hosts >= 2, "the case needs two hosts"
    env.dimms[0].set_init_delay(10 ** 9)
    await env.setup(refresh=False, subchannels=list(range(1, env.num_subch)))
    low, high = 0, env.num_hosts - 1

    for shift in (0, 8):
        for written in (0, 1, 2, CAP_FIELD_MAX):
            other = 8 << (8 - shift)
            await env.write(REG_HOST_CAP + 4 * low, written << shift | other)
            stored = await env.read(REG_HOST_CAP + 4 * low)
            expected = max(written, HOST_CAP_MIN) << shift | other
            assert stored == expected, \
                f"HOST_CAP reads 0x{stored:04x} after writing {written} at bit {shift}, expected 0x{expected:04x}"
    await env.write(REG_HOST_CAP + 4 * low, 0)
    await env.write(REG_HOST_CAP + 4 * high, CAP_FIELD_MAX | CAP_FIELD_MAX << 8)

    credits = env.model.registers.reset_value(REG_HOST_CREDITS)
    granted = {low: HOST_CAP_MIN, high: env.queue_depth - HOST_CAP_MIN}
    reads = {}
    for host in (low, high):
        lines = lines_on_sub(env, host, 0, granted[host] + credits + 4, start=4096)
        for addr in lines:
            env.preload(addr)
        reads[host] = [env.request(host, Op.READ, addr, port=0) for addr in lines]
        await env.wait_cycles(300)

    for host in (low, high):
        accepted = sum(1 for r in reads[host] if r.accept is not None)
        waiting = await env.host_pending(host)
        figure(dut, "arb_cap_ends", host=host, granted=granted[host], accepted=accepted, pending=waiting)
        assert accepted == granted[host] + credits, \
            f"host {host}: {accepted} reads accepted for the stalled subchannel, " \
            f"expected {granted[host]} granted + credits {credits}"
        assert waiting == credits, f"HOST_PENDING[{host}] reads {waiting}, expected {credits}"

    env.dimms[0].set_init_delay(0)
    await env.run_init(start=False)
    await check_answered(env, reads[low] + reads[high])
