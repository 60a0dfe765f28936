"""Top-level tests of Machala-MC."""

import statistics

import cocotb

from mch_tb import cases, rs
from mch_tb.dimm import BANKS_PER_GROUP
from mch_tb.env import SHARED_GRANULE, MchEnv, WatchdogError
from mch_tb.errlog import REG_SCRUB_COUNT, REG_SCRUB_CTRL, REG_SCRUB_PERIOD
from mch_tb.host_fields import FULL_MASK, LINE_BYTES, Op, Status
from mch_tb.model import (
    CTRL_REFRESH_EN,
    CTRL_REFRESH_SAME_BANK,
    ID_VALUE,
    HOST_CAP_MIN,
    IRQ_REFRESH_LOST,
    MAX_REFRESH_DEBT,
    REG_ALERT_COUNT,
    REG_ARB_AGE_LIMIT,
    REG_CTRL,
    REG_FAILED_CHIP,
    REG_HOST_CAP,
    REG_HOST_CREDITS,
    REG_HOST_PENDING,
    REG_ID,
    REG_INIT_LENGTH,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_POOL_EXTENT,
    REG_REFRESH_DEBT,
    REG_REFRESH_DEBT_LIMIT,
    REG_REFRESH_LOST,
    REG_STATUS,
    STATUS_IDLE,
    effective_debt_limit,
    extent_word,
)
from mch_tb.phy_fields import Cmd

TARGET_UTILIZATION = 0.80
TARGET_SHARE = 0.90
TARGET_LATENCY = 800  # cycles, 2 us
TARGET_CORRECTION = 8  # cycles
REG_RH_CTRL = 0x00D0
RH_CTRL_ENABLE = 1 << 0
PRIVATE_LINES = 4096


def figure(dut, name, **values):
    text = " ".join(f"{key}={value}" for key, value in values.items())
    dut._log.info(f"FIGURE {name}: {text}")


async def bring_up(dut, **setup):
    env = MchEnv(dut)
    await env.start()
    await env.setup(**setup)
    return env


def some_hosts(env, count=16):
    return list(range(min(count, env.num_hosts)))


def lines_on_sub(env, granule, sub, count, start=0):
    found = []
    index = start
    while len(found) < count:
        addr = env.line_address(granule, index)
        if env.model.map.sub(addr) == sub:
            found.append(addr)
        index += 1
    return found


def spread_lines(env, granule, count, span=PRIVATE_LINES):
    indices = env.rng.sample(range(span), count)
    return [env.line_address(granule, index) for index in indices]


class Recorder:
    """Keeps every answered request."""

    def __init__(self, env):
        self.done = []
        env.scoreboard.listeners.append(self.done.append)

    def since(self, cycle):
        return [request for request in self.done if request.response_cycle >= cycle]


def random_request(env, host, addresses, port=None, errors=False):
    rng = env.rng
    roll = rng.random()
    if errors and roll < 0.03:
        opcode = Op.RESERVED
    elif roll < 0.5:
        opcode = Op.READ
    elif roll < 0.75:
        opcode = Op.WRITE
    else:
        opcode = Op.WRITE_PARTIAL
    byte_en = rng.getrandbits(LINE_BYTES) if opcode == Op.WRITE_PARTIAL else FULL_MASK
    poison = int(rng.random() < 0.08)
    if port is None and env.num_ports > 1 and rng.random() < 0.7:
        port = rng.randrange(env.num_ports)
    return env.request(host, opcode, rng.choice(addresses), byte_en=byte_en, poison=poison, port=port)


async def read_back(env, owner_of):
    """Read every line once more after the traffic has settled."""
    await env.drain()
    for addr, host in owner_of.items():
        env.request(host, Op.READ, addr)
    await env.drain()


class Feeder:
    """Keeps each host's queue topped up from a request maker, once a cycle."""

    def __init__(self, env, hosts, make, depth=4):
        self.env = env
        self.hosts = hosts
        self.make = make
        self.depth = depth
        self.active = True
        env.drive_hooks.append(self)

    def __call__(self, edge):
        if not self.active:
            return
        queues = self.env.link.queues
        for host in self.hosts:
            while len(queues[host]) < self.depth:
                self.make(host)

    def stop(self):
        self.active = False


# Registers

@cocotb.test()
async def test_registers(dut):
    """Reset values, writable bits, read-only and unmapped offsets."""
    env = MchEnv(dut)
    await env.start()
    registers = env.model.registers
    accesses = []

    for offset in sorted(registers.table):
        access = await env.apb.read(offset)
        accesses.append(access)
        assert not access.slverr, f"pslverr on mapped offset 0x{offset:04x}"
        expected = registers.reset_value(offset)
        assert access.rdata == expected, \
            f"0x{offset:04x} reads 0x{access.rdata:08x} after reset, expected 0x{expected:08x}"

    # Writable bits
    for offset in sorted(registers.table):
        if registers.access(offset) != "RW" or offset in (REG_CTRL, REG_INIT_LENGTH,
                                                         REG_REFRESH_DEBT_LIMIT):
            continue
        if REG_HOST_CREDITS <= offset < REG_HOST_CREDITS + 64:
            continue
        if REG_FAILED_CHIP <= offset < REG_FAILED_CHIP + 16:
            value = env.rng.randrange(10) | env.rng.randrange(2) << 4 | env.rng.getrandbits(27) << 5
        else:
            value = env.rng.getrandbits(32)
        accesses.append(await env.apb.write(offset, value))
        readback = await env.apb.read(offset)
        accesses.append(readback)
        expected = registers.stored(offset, value)
        assert readback.rdata == expected, \
            f"0x{offset:04x}: wrote 0x{value:08x}, read 0x{readback.rdata:08x}, expected 0x{expected:08x}"
    # Refresh stays off, since the DIMMs have not been through the init table
    for offset, value in ((REG_CTRL, 0xFFFFFFF4), (REG_INIT_LENGTH, 32), (REG_REFRESH_DEBT_LIMIT, 5)):
        await env.apb.write(offset, value)
        readback = await env.apb.read(offset)
        expected = value & registers.writable(offset)
        assert readback.rdata == expected, \
            f"0x{offset:04x}: wrote 0x{value:08x}, read 0x{readback.rdata:08x}"
    await env.apb.write(REG_CTRL, 0)

    # Read-only and write-one-to-clear
    for offset in (REG_ID, REG_STATUS, REG_IRQ_STATUS, REG_REFRESH_DEBT, REG_REFRESH_LOST,
                   REG_HOST_PENDING, REG_ALERT_COUNT):
        before = (await env.apb.read(offset)).rdata
        await env.apb.write(offset, 0xFFFFFFFF)
        after = (await env.apb.read(offset)).rdata
        assert after == before, f"write to read-only 0x{offset:04x} changed it to 0x{after:08x}"

    # Address bits 1:0 are ignored
    access = await env.apb.read(REG_ID | 3)
    assert access.rdata == ID_VALUE and not access.slverr

    # Unmapped offsets
    unmapped = [0x0034, 0x003C, 0x0040 + 4 * env.num_subch, 0x015C, 0x0220, 0x0900, 0x1100, 0x2004,
                0x8000, 0xFFFC]
    if env.num_hosts < 16:
        unmapped += [0x0300 + 4 * env.num_hosts, 0x03C0 + 4 * env.num_hosts]
    ctrl_before = (await env.apb.read(REG_CTRL)).rdata
    for offset in unmapped:
        access = await env.apb.read(offset)
        assert access.slverr and access.rdata == 0, \
            f"read of unmapped 0x{offset:04x}: pslverr {access.slverr}, data 0x{access.rdata:08x}"
        access = await env.apb.write(offset, 0xFFFFFFFF)
        assert access.slverr, f"write to unmapped 0x{offset:04x} without pslverr"
    assert (await env.apb.read(REG_CTRL)).rdata == ctrl_before, "an unmapped write changed CTRL"

    # No wait states
    slow = [a for a in accesses if a.done_cycle - a.setup_cycle != 1]
    assert not slow, f"{len(slow)} accesses took wait states, first at 0x{slow[0].offset:04x}"
    env.check_dimms()
    env.scoreboard.raise_if_errors()


# Traffic

@cocotb.test()
async def test_random_traffic(dut):
    """Every opcode with and without poison, from every host on both ports,
    over private lines and lines shared by all hosts."""
    env = await bring_up(dut)
    hosts = some_hosts(env)
    shared = spread_lines(env, SHARED_GRANULE, 24)
    private = {host: spread_lines(env, host, 6) for host in hosts}
    for addr in shared + [a for lines in private.values() for a in lines]:
        env.preload(addr)
    env.link.set_backpressure(0.85)

    for _ in range(1500):
        host = env.rng.choice(hosts)
        addresses = shared if env.rng.random() < 0.5 else private[host]
        random_request(env, host, addresses, errors=True)
    sent = {op: sum(1 for q in env.link.queues for r in q if r.opcode == op) for op in Op}
    await env.drain()

    owners = {addr: hosts[0] for addr in shared}
    owners.update({addr: host for host, lines in private.items() for addr in lines})
    await read_back(env, owners)
    counts = env.scoreboard.status_count
    figure(dut, "random_traffic", requests=env.scoreboard.accepted, cycles=env.cycle,
           ok=counts["OK"], poison=counts["POISON"], error=counts["ERROR"])
    assert all(sent[op] for op in Op), f"opcodes not all sent: {sent}"
    assert counts["POISON"] and counts["ERROR"], f"no POISON or no ERROR seen: {dict(counts)}"
    await env.finish()


@cocotb.test()
async def test_sequential_traffic(dut):
    """Each host writes a run of consecutive lines and reads them back while
    the next host is still writing."""
    env = await bring_up(dut)
    hosts = some_hosts(env)
    run = 48
    for host in hosts:
        base = env.rng.randrange(0, PRIVATE_LINES - 2 * run)
        for index in range(run):
            env.request(host, Op.WRITE, env.line_address(host, base + index))
        for index in range(run):
            env.request(host, Op.READ, env.line_address(host, base + index))
        for index in range(0, run, 2):
            env.request(host, Op.WRITE_PARTIAL, env.line_address(host, base + index),
                        byte_en=env.rng.getrandbits(LINE_BYTES))
            env.request(host, Op.READ, env.line_address(host, base + index))
    await env.finish()


@cocotb.test()
async def test_pool_errors(dut):
    """Unbound host, address outside the extents, write to a read-only
    extent and opcode 3, mixed into good traffic."""
    env = await bring_up(dut)
    hosts = some_hosts(env)
    read_only_granule = 20
    await env.set_extent(40, read_only_granule, read_only_granule + 1, hosts[0], read_only=True)
    unbound = hosts[-1]
    if env.num_hosts > 1:
        await env.set_extent(unbound, 0, 0, unbound, valid=False)
        await env.set_extent(16 + unbound, 0, 0, unbound, valid=False)
        good_hosts = hosts[:-1]
    else:
        good_hosts = hosts
    shared = spread_lines(env, SHARED_GRANULE, 16)
    for addr in shared:
        env.preload(addr)
    read_only = [env.line_address(read_only_granule, index) for index in range(8)]
    for addr in read_only:
        env.preload(addr)

    expected_errors = 0
    for step in range(800):
        host = env.rng.choice(good_hosts)
        case = env.rng.randrange(8)
        if case == 0 and env.num_hosts > 1:
            env.request(unbound, env.rng.choice([Op.READ, Op.WRITE]), env.rng.choice(shared))
            expected_errors += 1
        elif case == 1:
            outside = env.line_address(env.rng.choice([200, 300, 4000]), env.rng.randrange(1000))
            env.request(host, env.rng.choice([Op.READ, Op.WRITE, Op.WRITE_PARTIAL]), outside)
            expected_errors += 1
        elif case == 2:
            opcode = env.rng.choice([Op.WRITE, Op.WRITE_PARTIAL, Op.READ])
            env.request(hosts[0], opcode, env.rng.choice(read_only),
                        byte_en=env.rng.getrandbits(LINE_BYTES))
            expected_errors += opcode != Op.READ
        elif case == 3:
            env.request(host, Op.RESERVED, env.rng.choice(shared))
            expected_errors += 1
        else:
            random_request(env, host, shared)
    await env.drain()

    if env.num_hosts == 1:
        # A single host: unbind it for a while
        await env.set_extent(0, 0, 0, 0, valid=False)
        await env.set_extent(16, 0, 0, 0, valid=False)
        for addr in shared[:8]:
            env.request(0, Op.READ, addr)
            expected_errors += 1
        await env.drain()

    errors = env.scoreboard.status_count["ERROR"]
    figure(dut, "pool_errors", requests=env.scoreboard.accepted, errors=errors)
    assert errors == expected_errors, f"{errors} ERROR responses, expected {expected_errors}"
    for host in hosts:
        pending = await env.host_pending(host)
        assert pending == 0, f"HOST_PENDING[{host}] reads {pending} with nothing outstanding"
    await env.finish()


@cocotb.test()
async def test_backpressure(dut):
    """Both response channels of every port take a response in a third of
    the cycles, with spells where one channel takes none."""
    env = await bring_up(dut)
    hosts = some_hosts(env)
    shared = spread_lines(env, SHARED_GRANULE, 32)
    for addr in shared:
        env.preload(addr)
    env.link.set_backpressure(0.3)
    for _ in range(600):
        random_request(env, env.rng.choice(hosts), shared)
    for spell in range(4):
        await env.wait_cycles(150)
        key = (env.rng.choice(["data", "nodata"]), env.rng.randrange(env.num_ports))
        env.link.hold.add(key)
        await env.wait_cycles(200)
        env.link.hold.discard(key)
    await env.drain(limit=10000)
    env.link.set_backpressure(1.0)
    await read_back(env, {addr: hosts[0] for addr in shared})
    await env.finish()


# Reset

def expect_credit_pattern(env, release, log):
    """No credit in the first cycle after rst_n rises, then one per host and
    port in each of the next HOST_CREDITS cycles."""
    per_cycle = dict(log)
    credits = env.model.registers.reset_value(REG_HOST_CREDITS)
    everyone = (1 << env.num_hosts) - 1
    full = sum(everyone << (port * env.num_hosts) for port in range(env.num_ports))
    first = per_cycle.get(release + 1, 0)
    assert first == 0, f"credits 0x{first:x} in the first cycle after reset"
    for offset in range(2, 2 + credits):
        vector = per_cycle.get(release + offset, 0)
        assert vector == full, \
            f"cycle {offset} after reset gives credits 0x{vector:x}, expected 0x{full:x}"


class ResetProbe:
    """Drives a request and an APB access into the block while it is in reset
    and checks that nothing is accepted or answered."""

    def __init__(self, env):
        self.env = env
        self.cycles = 0
        env.sample_hooks.append(self.sample)
        env.drive_hooks.append(self.drive)

    def drive(self, edge):
        env = self.env
        if not env.in_reset:
            return
        dut = env.dut
        dut.host_mc_req_valid_i.value = (1 << env.num_ports) - 1
        dut.apb_psel_i.value = 1
        dut.apb_penable_i.value = 1
        dut.apb_paddr_i.value = REG_ID

    def sample(self, edge):
        env = self.env
        if not env.in_reset:
            return
        self.cycles += 1
        pready = env.dut.apb_pready_o.value
        if str(pready) != "0" and edge > 2:
            env.scoreboard.error(f"cycle {edge}: apb_pready_o is {pready} in reset")

    def stop(self):
        self.env.sample_hooks.remove(self.sample)
        self.env.drive_hooks.remove(self.drive)


async def first_cycles_after_reset(env, probe_cycles=8):
    """Reset with an extent write queued for the first APB cycle and a read
    queued for the first cycle with a credit. Returns the read."""
    env.link.credit_log = []
    holder = {}

    def queue_first():
        holder["extent"] = env.apb.submit(REG_POOL_EXTENT + 4 * 16, True, extent_word(
            SHARED_GRANULE, SHARED_GRANULE, 0))
        holder["id"] = env.apb.submit(REG_ID, False)
        env.link.next_tag = [(tag + 0x8000) & 0xFFFF for tag in env.link.next_tag]

    probe = ResetProbe(env)
    await env.reset(probe_cycles, before_release=queue_first)
    release = env.reset_release_cycle
    probe.stop()
    assert probe.cycles >= probe_cycles, f"only {probe.cycles} cycles probed in reset"

    # The reset map holds until the block is idle again, so the line is
    # placed where that map puts it.
    addr = env.line_address(SHARED_GRANULE, 77)
    env.preload(addr)
    read = env.request(0, Op.READ, addr, port=0)
    await holder["id"].done.wait()
    await env.wait_cycles(4 + env.model.registers.reset_value(REG_HOST_CREDITS))

    extent = holder["extent"]
    assert extent.setup_cycle == release + 1 and extent.done_cycle == release + 2, \
        f"first APB access set up {extent.setup_cycle - release} and done " \
        f"{extent.done_cycle - release} cycles after reset"
    assert not extent.slverr and holder["id"].rdata == ID_VALUE
    assert read.accept == release + 3, \
        f"first request accepted {read.accept - release} cycles after reset, expected 3"
    expect_credit_pattern(env, release, env.link.credit_log)
    env.link.credit_log = None
    return read


async def init_after_reset(env, read):
    """Run the init table with the first read waiting, then reprogram the
    rest once it is answered and the block is idle."""
    await env.program_init_table()
    await env.run_init()
    await env.drain()
    assert read.status == Status.OK, f"first read after reset answered {read.status}"
    await env.default_extents()


@cocotb.test()
async def test_reset_first_cycles(dut):
    """An APB write in the first cycle after reset and a request in the first
    cycle with a credit; the request waits for init and is answered."""
    env = MchEnv(dut)
    await env.start()
    read = await first_cycles_after_reset(env)
    await init_after_reset(env, read)
    hosts = some_hosts(env)
    lines = spread_lines(env, SHARED_GRANULE, 8)
    for addr in lines:
        env.preload(addr)
    for _ in range(64):
        random_request(env, env.rng.choice(hosts), lines)
    await env.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in the middle of traffic, then the first cycles after it, a new
    init and more traffic. Nothing from before the reset may come out."""
    env = await bring_up(dut)
    hosts = some_hosts(env)
    shared = spread_lines(env, SHARED_GRANULE, 32)
    for addr in shared:
        env.preload(addr)
    for _ in range(800):
        random_request(env, env.rng.choice(hosts), shared)
    await env.wait_cycles(env.rng.randrange(150, 400))
    assert env.scoreboard.outstanding, "no request in flight at the reset"
    dropped = len(env.scoreboard.outstanding) + env.link.pending()

    read = await first_cycles_after_reset(env, probe_cycles=12)
    await init_after_reset(env, read)
    await env.write(REG_CTRL, 0x2)
    for addr in shared:
        env.preload(addr)
    for _ in range(400):
        random_request(env, env.rng.choice(hosts), shared)
    await read_back(env, {addr: hosts[0] for addr in shared})
    figure(dut, "reset_mid_traffic", dropped=dropped)
    await env.finish()


# Pool changes under traffic

@cocotb.test()
async def test_region_removed_while_queued(dut):
    """A host's extent goes away while its requests fill a subchannel queue.
    Requests accepted before the write finish, later ones get ERROR."""
    env = await bring_up(dut)
    host = some_hosts(env)[-1]
    lines = lines_on_sub(env, host, 0, 24)
    for addr in lines:
        env.preload(addr)
    feeder = Feeder(env, [host], lambda h: random_request(env, h, lines), depth=8)
    await env.wait_cycles(300)
    queued = len(env.scoreboard.outstanding)
    await env.set_extent(host, 0, 0, host, valid=False)
    removed = env.cycle
    await env.wait_cycles(150)
    feeder.stop()
    await env.drain()
    assert queued >= 8, f"only {queued} requests of host {host} in flight at the removal"

    pending = await env.host_pending(host)
    assert pending == 0, f"HOST_PENDING[{host}] reads {pending} after the drain"
    await env.set_extent(host, host, host, host)
    await read_back(env, {addr: host for addr in lines})
    figure(dut, "region_removed", in_flight=queued, removed_at=removed,
           errors=env.scoreboard.status_count["ERROR"])
    assert env.scoreboard.status_count["ERROR"] > 0, "no request was refused after the removal"
    await env.finish()


@cocotb.test()
async def test_region_reassignment(dut):
    """Host A's extent is removed, HOST_PENDING[A] is waited to zero and the
    granule is given to host B. A's writes must never land on B's."""
    env = await bring_up(dut)
    hosts = some_hosts(env)
    host_a = hosts[1] if len(hosts) > 1 else hosts[0]
    host_b = hosts[2] if len(hosts) > 2 else hosts[0]
    granule = 30
    extent_a, extent_b = 50, 51
    await env.write(REG_HOST_CAP + 4 * host_a, 8 | 2 << 8)
    await env.set_extent(extent_a, granule, granule, host_a)
    lines = lines_on_sub(env, granule, 1, 16)
    for addr in lines:
        env.preload(addr)

    feeder = Feeder(env, [host_a], lambda h: env.request(
        h, env.rng.choice([Op.WRITE, Op.WRITE_PARTIAL]), env.rng.choice(lines),
        byte_en=env.rng.getrandbits(LINE_BYTES)), depth=16)
    await env.wait_cycles(200)
    await env.set_extent(extent_a, granule, granule, host_a, valid=False)
    feeder.stop()
    env.link.queues[host_a].clear()

    start = env.cycle
    while True:
        access = await env.apb.read(REG_HOST_PENDING + 4 * host_a)
        if access.rdata & 0x7F == 0:
            break
        if env.cycle - start > 4000:
            raise WatchdogError(f"HOST_PENDING[{host_a}] still {access.rdata} after 4000 cycles")
    env.model.mark_granted(host_a, access.setup_cycle, access.done_cycle)
    await env.set_extent(extent_b, granule, granule, host_b)

    for addr in lines:
        env.request(host_b, Op.WRITE, addr)
    await env.wait_for(lambda: not env.link.queues[host_b], 2000, "B's writes sent")
    b_writes_sent = env.cycle
    await env.wait_for(lambda: all(r.request.host != host_b for r in env.scoreboard.outstanding.values()),
                       4000, "B's writes completed")
    for addr in lines:
        env.request(host_b, Op.READ, addr)
    await env.drain()
    for addr in lines:
        expected = env.model.expected_line(addr)
        assert expected is not None, f"line 0x{addr:x} is not settled after B's writes"
    figure(dut, "region_reassignment", pending_zero_after=access.done_cycle - start,
           b_writes_sent=b_writes_sent)
    await env.finish()


@cocotb.test()
async def test_region_reassignment_in_place(dut):
    """Extent 50 goes from host A to host B and back without a second
    extent. First VALID is cleared, HOST_PENDING[A] is polled to zero and the
    extent is rewritten for B. Then, with HOST_PENDING[B] at zero, one write
    changes its HOST back to A while VALID stays set."""
    env = await bring_up(dut)
    name = "handover" if env.num_hosts > 2 else "handover_one_host"
    first, second = cases.extents(name)
    host_a, host_b = first.host, second.host
    granule = first.base
    await env.write(REG_HOST_CAP + 4 * host_a, 8 | 2 << 8)
    await env.set_extent(first.index, first.base, first.limit, host_a)
    lines = lines_on_sub(env, granule, 1, 16)
    for addr in lines:
        env.preload(addr)

    def writes(host):
        return lambda h: env.request(h, env.rng.choice([Op.WRITE, Op.WRITE_PARTIAL]),
                                     env.rng.choice(lines), byte_en=env.rng.getrandbits(LINE_BYTES))

    async def wait_pending_zero(host):
        start = env.cycle
        while True:
            access = await env.apb.read(REG_HOST_PENDING + 4 * host)
            if access.rdata & 0x7F == 0:
                env.model.mark_granted(host, access.setup_cycle, access.done_cycle)
                return access
            if env.cycle - start > 4000:
                raise WatchdogError(f"HOST_PENDING[{host}] still {access.rdata} after 4000 cycles")

    # Remove, wait, create for B
    feeder = Feeder(env, [host_a], writes(host_a), depth=16)
    await env.wait_cycles(200)
    await env.set_extent(first.index, first.base, first.limit, host_a, valid=False)
    removed = env.cycle
    await env.wait_cycles(40)
    feeder.stop()
    env.link.queues[host_a].clear()
    await wait_pending_zero(host_a)
    await env.set_extent(second.index, second.base, second.limit, host_b)
    refused_before = env.scoreboard.status_count["ERROR"]

    if host_b < env.num_hosts:
        for addr in lines:
            env.request(host_b, Op.WRITE, addr)
        await env.drain()
        for addr in lines:
            env.request(host_b, Op.READ, addr)
    for addr in lines[:4]:
        env.request(host_a, Op.READ, addr)
    await env.drain()
    refused_a = env.scoreboard.status_count["ERROR"] - refused_before
    assert refused_a == 4, f"{refused_a} ERROR responses after B got the granule, expected A's 4 reads"
    for addr in lines:
        assert env.model.expected_line(addr) is not None, f"line 0x{addr:x} is not settled after B's writes"

    # One write hands the granule back, with B's reads before and after it
    if host_b < env.num_hosts:
        reads = Feeder(env, [host_b], lambda h: env.request(h, Op.READ, env.rng.choice(lines)), depth=4)
        await env.wait_cycles(100)
        reads.stop()
        await env.wait_for(lambda: not env.link.queues[host_b], 500, "B's reads sent")
        await wait_pending_zero(host_b)
    before = env.scoreboard.status_count["ERROR"]
    access = await env.write(REG_POOL_EXTENT + 4 * second.index,
                             extent_word(second.base, second.limit, host_a))
    if host_b < env.num_hosts:
        for addr in lines[:4]:
            env.request(host_b, Op.READ, addr)
    for addr in lines:
        env.request(host_a, Op.READ, addr)
    feeder = Feeder(env, [host_a], writes(host_a), depth=8)
    await env.wait_cycles(200)
    feeder.stop()
    await read_back(env, {addr: host_a for addr in lines})
    refused_b = env.scoreboard.status_count["ERROR"] - before
    if host_b < env.num_hosts:
        assert refused_b == 4, f"{refused_b} ERROR responses after the handover, expected B's 4 reads"
    else:
        assert refused_b == 0, f"{refused_b} ERROR responses for host {host_a} after it got the granule back"
    figure(dut, "region_reassignment_in_place", removed_at=removed, handover_at=access.done_cycle,
           refused_a=refused_a, refused_b=refused_b)
    await env.finish()


# Expected outcome of a read and a write of host 0 in each granule of the
# extents table "overlapping", under the rule of the Interface Specification,
# section Pool check, that a request passes if any covering extent allows it
OVERLAP_OUTCOME = {
    40: (True, False),
    41: (True, True),
    42: (True, True),
    43: (True, False),
    44: (True, False),
    45: (True, True),
    46: (False, False),
}


@cocotb.test()
async def test_pool_overlapping_extents(dut):
    """Host 0 owns overlapping extents, read-only over writable, read-only
    over read-only and writable over writable, and host 1 shares one of the
    granules. Every request of host 0 must pass or fail as the granule's
    covering extents allow. Then the writable extent of granule 41 is removed
    and writes there must fail."""
    env = await bring_up(dut)
    table = cases.extents("overlapping", env.num_hosts)
    for extent in table:
        await env.set_extent(extent.index, extent.base, extent.limit, extent.host,
                             read_only=extent.read_only)
    host = table[0].host
    other = 1 if env.num_hosts > 1 else None
    lines = {granule: spread_lines(env, granule, 6, span=1024) for granule in OVERLAP_OUTCOME}
    for granule, addresses in lines.items():
        if OVERLAP_OUTCOME[granule][0]:
            for addr in addresses:
                env.preload(addr)

    expected = 0
    counted = {granule: [0, 0] for granule in OVERLAP_OUTCOME}
    for step in range(400):
        granule = env.rng.choice(list(OVERLAP_OUTCOME))
        opcode = env.rng.choice([Op.READ, Op.READ, Op.WRITE, Op.WRITE_PARTIAL])
        write = opcode != Op.READ
        env.request(host, opcode, env.rng.choice(lines[granule]),
                    byte_en=env.rng.getrandbits(LINE_BYTES))
        expected += not OVERLAP_OUTCOME[granule][write]
        counted[granule][write] += 1
        if other is not None and step % 4 == 0:
            shared = env.rng.choice([40, 41])
            env.request(other, env.rng.choice([Op.READ, Op.WRITE]), env.rng.choice(lines[shared]))
            expected += shared != 41
    await env.drain()
    errors = env.scoreboard.status_count["ERROR"]
    assert errors == expected, f"{errors} ERROR responses with overlapping extents, expected {expected}"
    overlapped = sum(sum(counted[granule]) for granule in (41, 43, 45))
    assert overlapped >= 100, f"only {overlapped} requests in the overlaps"

    # Granule 41 is left under the read-only extent alone, 42 under none
    writable = table[1]
    await env.set_extent(writable.index, writable.base, writable.limit, writable.host, valid=False)
    before = errors
    for addr in lines[41]:
        env.request(host, Op.WRITE, addr)
        env.request(host, Op.READ, addr)
    for addr in lines[42]:
        env.request(host, Op.READ, addr)
    await env.drain()
    refused = env.scoreboard.status_count["ERROR"] - before
    wanted = len(lines[41]) + len(lines[42])
    assert refused == wanted, f"{refused} ERROR responses after the removal, expected {wanted}"
    for pending_host in [host] + ([other] if other is not None else []):
        pending = await env.host_pending(pending_host)
        assert pending == 0, f"HOST_PENDING[{pending_host}] reads {pending} with nothing outstanding"
    figure(dut, "pool_overlapping_extents", requests=env.scoreboard.accepted, errors=errors,
           in_overlap=overlapped, refused_after_removal=refused)
    await env.finish()


# Design review cases

@cocotb.test()
async def test_dr5_both_channels_one_port(dut):
    """Writes to both channels enter port 0 in every cycle."""
    env = await bring_up(dut)
    hosts = some_hosts(env)
    channel_lines = {}
    for channel in range(env.num_channels):
        channel_lines[channel] = [a for a in spread_lines(env, SHARED_GRANULE, 64)
                                  if env.model.map.channel(a) == channel][:16]
        if not channel_lines[channel]:
            channel_lines[channel] = lines_on_sub(env, SHARED_GRANULE, 2 * channel, 16)
    toggle = {"channel": 0}

    def make(host):
        channel = toggle["channel"]
        toggle["channel"] = (channel + 1) % env.num_channels
        env.request(host, Op.WRITE, env.rng.choice(channel_lines[channel]), port=0)

    feeder = Feeder(env, hosts, make, depth=2)
    await env.wait_cycles(100)
    start_cycles = env.link.request_cycles[0]
    start = env.cycle
    await env.wait_cycles(1000)
    rate = (env.link.request_cycles[0] - start_cycles) / (env.cycle - start)
    feeder.stop()
    await env.drain()
    owners = {addr: hosts[0] for lines in channel_lines.values() for addr in lines}
    await read_back(env, owners)
    figure(dut, "dr5", port0_write_rate=f"{rate:.3f}")
    if env.num_channels > 1:
        assert rate >= 0.9, f"port 0 carried a write in only {rate:.1%} of the cycles"
    await env.finish()


@cocotb.test()
async def test_dr3_same_line_sequence(dut):
    """W1, P2, R, P3 to one line in consecutive cycles, on one port and split
    over both ports; R must see P2 and the line must end with all three."""
    env = await bring_up(dut)
    hosts = some_hosts(env, 4)
    if env.num_hosts > len(hosts):
        await env.concentrate_credits({host: 8 for host in hosts})
    sequences = []
    for round_index in range(12):
        host = hosts[round_index % len(hosts)]
        sub = round_index % env.num_subch
        addr = lines_on_sub(env, host, sub, 1, start=64 * round_index)[0]
        env.preload(addr)
        split = env.num_ports > 1 and round_index % 2 == 1
        ports = [0, 1, 0, 1] if split else [0, 0, 0, 0]
        need = 2 if split else 4
        await env.wait_for(lambda: all(env.link.credits[p][host] >= need for p in set(ports)),
                           500, "credits for the sequence")
        w1 = env.request(host, Op.WRITE, addr, port=ports[0])
        p2 = env.request(host, Op.WRITE_PARTIAL, addr, byte_en=env.rng.getrandbits(64), port=ports[1])
        read = env.request(host, Op.READ, addr, port=ports[2])
        p3 = env.request(host, Op.WRITE_PARTIAL, addr, byte_en=env.rng.getrandbits(64), port=ports[3])
        final = env.request(host, Op.READ, addr)
        sequences.append((split, [w1, p2, read, p3], final))
        await env.drain()
    for split, requests, final in sequences:
        cycles = [r.accept for r in requests]
        wanted = [cycles[0], cycles[0], cycles[0] + 1, cycles[0] + 1] if split else \
            [cycles[0] + k for k in range(4)]
        assert cycles == wanted, f"sequence went out in cycles {cycles}, expected {wanted}"
    await env.finish()


@cocotb.test()
async def test_dr4_forward_with_data_held(dut):
    """A read forwarded from a queued write (and one merged behind a partial
    write) is held at the data channel while the write queue turns over."""
    env = await bring_up(dut)
    hosts = some_hosts(env)
    host = hosts[0]
    sub = 0
    port = env.model.map.channel(lines_on_sub(env, host, sub, 1)[0])
    targets = lines_on_sub(env, host, sub, 4)
    filler = lines_on_sub(env, SHARED_GRANULE, sub, 64)
    for addr in targets + filler:
        env.preload(addr)
    env.link.hold.add(("data", port))
    held = []
    for index, addr in enumerate(targets):
        env.request(host, Op.WRITE, addr)
        if index % 2:
            env.request(host, Op.WRITE_PARTIAL, addr, byte_en=env.rng.getrandbits(64))
        held.append(env.request(host, Op.READ, addr))
    for count in range(3 * env.queue_depth):
        env.request(hosts[count % len(hosts)], Op.WRITE, filler[count % len(filler)])
    await env.wait_for(lambda: not any(r.request.is_write for r in env.scoreboard.outstanding.values())
                       and not env.link.pending(), 4000, "filler writes completed")
    await env.wait_cycles(300)
    assert all(r.response_cycle is None for r in held), "a held read was answered"
    env.link.hold.discard(("data", port))
    await env.drain()
    await read_back(env, {addr: host for addr in targets})
    await env.finish()


@cocotb.test()
async def test_dr13_partial_writes_full_rate(dut):
    """Partial writes to one subchannel offered on both ports in every cycle."""
    env = await bring_up(dut)
    hosts = some_hosts(env)
    lines = lines_on_sub(env, SHARED_GRANULE, 0, 40)
    for addr in lines:
        env.preload(addr)
    count = {"sent": 0}

    def make(host):
        count["sent"] += 1
        env.request(host, Op.WRITE_PARTIAL, env.rng.choice(lines),
                    byte_en=env.rng.getrandbits(LINE_BYTES))

    recorder = Recorder(env)
    feeder = Feeder(env, hosts, make, depth=3)
    await env.wait_cycles(800)
    feeder.stop()
    await env.drain()
    cycles = sorted({r.accept for r in recorder.done})
    longest = run = 1
    for previous, current in zip(cycles, cycles[1:]):
        run = run + 1 if current == previous + 1 else 1
        longest = max(longest, run)
    await read_back(env, {addr: hosts[0] for addr in lines})
    figure(dut, "dr13", partial_writes=count["sent"], longest_back_to_back=longest)
    assert longest >= 16, f"partial writes were taken back to back for only {longest} cycles"
    await env.finish()


# Same-line ordering across the replay window

REPLAY_MARGIN = 200  # cycles, well past REPLAY_WINDOW


def dram_holds(env, addr, data):
    where = env.location(addr)
    stored = env.dimms[where.sub].backdoor_read(where.bg, where.bank, where.row, where.col)
    return stored == list(rs.encode_line(data))


def merged(older, newer, byte_en):
    return bytes(newer[b] if byte_en >> b & 1 else older[b] for b in range(LINE_BYTES))


@cocotb.test()
async def test_superseded_write_forward(dut):
    """W1, a read R0 held at the data channel, then W2 to one line. After W2
    has reached the DRAM and left the replay window, R1 is sent, and only then
    is the channel released. R0 must return W1's data and R1 W2's. The first
    round sends W1, R0 and W2 back to back, the second waits between them."""
    env = await bring_up(dut)
    host = some_hosts(env)[0]
    for round_index, spaced in enumerate((False, True)):
        sub = round_index * (env.num_subch - 1)
        addr = lines_on_sub(env, host, sub, 1, start=512 + 256 * round_index)[0]
        port = env.model.map.channel(addr)
        env.preload(addr)
        first = env.random_line()
        second = env.random_line()

        env.link.hold.add(("data", port))
        w1 = env.request(host, Op.WRITE, addr, data=first)
        if spaced:
            await env.wait_for(lambda: w1.response_cycle is not None, 1000, "W1 completed")
        held = env.request(host, Op.READ, addr)
        if spaced:
            await env.wait_for(lambda: held.accept is not None, 1000, "R0 accepted")
            await env.wait_cycles(40)
        w2 = env.request(host, Op.WRITE, addr, data=second)

        # W2 in the DRAM and retired
        await env.wait_for(lambda: w2.response_cycle is not None, 1000, "W2 completed")
        await env.wait_for(lambda: dram_holds(env, addr, second), 2000, "W2 written to the DRAM")
        landed = env.cycle
        await env.wait_cycles(REPLAY_MARGIN)

        late = env.request(host, Op.READ, addr)
        await env.wait_for(lambda: late.accept is not None, 1000, "R1 accepted")
        await env.wait_cycles(150)
        assert held.response_cycle is None, "R0 was answered while its data channel was held"
        env.link.hold.discard(("data", port))
        await env.drain()

        figure(dut, "superseded_write_forward", spaced=spaced, w2_in_dram=landed - w2.accept,
               r1_accept=late.accept - landed)
        assert held.status == Status.OK and held.line == first, \
            f"R0 on line 0x{addr:x} returned status {held.status} and not W1's data"
        assert late.status == Status.OK and late.line == second, \
            f"R1 on line 0x{addr:x} returned status {late.status} and not W2's data"
    await env.finish()


@cocotb.test()
async def test_retired_write_still_matchable(dut):
    """A full write, then reads of its line in every cycle that credits allow,
    from the cycle after the write until well after it has reached the DRAM
    and left the replay window. Every read must return the write's data. The
    second round puts a partial write behind the full write."""
    env = await bring_up(dut)
    host = some_hosts(env)[0]
    # Let the host fill the read queue so the reads are not held back by HOST_CAP
    await env.write(REG_HOST_CAP + 4 * host, env.queue_depth | 8 << 8)
    if env.num_hosts > 1:
        await env.concentrate_credits({host: 16})
    recorder = Recorder(env)

    for round_index, partial in enumerate((False, True)):
        sub = round_index * (env.num_subch - 1)
        addr = lines_on_sub(env, host, sub, 1, start=512 + 256 * round_index)[0]
        env.preload(addr)
        expected = env.random_line()
        write = env.request(host, Op.WRITE, addr, data=expected)
        if partial:
            byte_en = env.rng.getrandbits(LINE_BYTES)
            patch = env.random_line()
            env.request(host, Op.WRITE_PARTIAL, addr, data=patch, byte_en=byte_en)
            expected = merged(expected, patch, byte_en)

        feeder = Feeder(env, [host], lambda h: env.request(h, Op.READ, addr), depth=4)
        await env.wait_for(lambda: dram_holds(env, addr, expected), 2500, "line written to the DRAM")
        landed = env.cycle
        await env.wait_cycles(REPLAY_MARGIN)
        feeder.stop()
        await env.drain()

        reads = [r for r in recorder.done if r.opcode == Op.READ and r.addr == addr]
        wrong = [r for r in reads if r.status != Status.OK or r.line != expected]
        before = sum(1 for r in reads if r.accept < landed)
        after = sum(1 for r in reads if r.accept > landed + REPLAY_MARGIN // 2)
        first_cycle = min(r.accept for r in reads)
        around = sorted({r.accept for r in reads if landed - 16 <= r.accept <= landed + 48})
        gap = max((b - a for a, b in zip(around, around[1:])), default=None)
        figure(dut, "retired_write_still_matchable", partial=partial, reads=len(reads),
               before_dram=before, after_retire=after, line_in_dram=landed - write.accept,
               largest_gap_near_retirement=gap)
        assert not wrong, f"{len(wrong)} of {len(reads)} reads of line 0x{addr:x} did not return " \
            f"the written line, first {wrong[0]} with status {wrong[0].status}"
        assert first_cycle <= write.accept + (2 if partial else 1) + 2, \
            f"first read accepted {first_cycle - write.accept} cycles after the write"
        assert before and after, f"reads before the DRAM write {before}, after retirement {after}"
    await env.finish()


# Poison and chipkill

@cocotb.test()
async def test_poisoned_writes(dut):
    """Poisoned full and partial writes read back as POISON, a full write
    cleans the line, and a poisoned line stays POISON with a stuck chip."""
    env = await bring_up(dut)
    host = some_hosts(env)[0]
    lines = [lines_on_sub(env, host, sub, 4, start=128) for sub in range(env.num_subch)]
    lines = [addr for group in lines for addr in group]
    for addr in lines:
        env.preload(addr)
    recorder = Recorder(env)
    for index, addr in enumerate(lines):
        if index % 2:
            env.request(host, Op.WRITE, addr, poison=1)
        else:
            env.request(host, Op.WRITE_PARTIAL, addr, byte_en=env.rng.getrandbits(64), poison=1)
        env.request(host, Op.READ, addr, poison=index % 3 == 0)
        env.request(host, Op.WRITE_PARTIAL, addr, byte_en=env.rng.getrandbits(64))
        env.request(host, Op.READ, addr)
    await env.drain()
    await wait_idle(env)

    for stuck in cases.faults("poisoned_writes_stuck"):
        for dimm in env.dimms:
            dimm.inject_stuck_chip(stuck["chip"], stuck["value"])
        for addr in lines:
            env.request(host, Op.READ, addr)
        await env.drain()
        for dimm in env.dimms:
            dimm.clear_faults()

    for addr in lines:
        env.request(host, Op.WRITE, addr)
        env.request(host, Op.READ, addr)
    await env.drain()
    reads = [r for r in recorder.done if r.opcode == Op.READ]
    poisoned = sum(1 for r in reads if r.status == Status.POISON)
    figure(dut, "poison", reads=len(reads), poison=poisoned)
    assert poisoned == 4 * len(lines), f"{poisoned} POISON reads, expected {4 * len(lines)}"
    await env.finish()


async def wait_idle(env, limit=3000):
    start = env.cycle
    while not (await env.read(REG_STATUS)) & STATUS_IDLE:
        if env.cycle - start > limit:
            raise WatchdogError(f"STATUS.IDLE not set within {limit} cycles")
        await env.wait_cycles(8)


async def isolated_reads(env, host, lines, gap=24):
    latencies = []
    for addr in lines:
        request = env.request(host, Op.READ, addr)
        await env.wait_for(lambda: request.response_cycle is not None, 2000, "read answered")
        latencies.append(request.latency)
        await env.wait_cycles(gap)
    return latencies


async def read_burst(env, host_list, lines):
    requests = [env.request(host_list[i % len(host_list)], Op.READ, addr)
                for i, addr in enumerate(lines)]
    await env.drain()
    return max(r.response_cycle for r in requests) - min(r.accept for r in requests)


@cocotb.test()
async def test_stuck_chip_correction(dut):
    """A chip stuck on one subchannel is corrected with no stall. We compare
    isolated and back-to-back reads of the same lines with and without it."""
    env = await bring_up(dut, refresh=False)
    hosts = some_hosts(env)
    host = hosts[0]
    sub = env.num_subch - 1
    lines = lines_on_sub(env, host, sub, 24, start=256)
    for addr in lines:
        env.preload(addr)
    await isolated_reads(env, host, lines[:4])

    clean = await isolated_reads(env, host, lines)
    clean_burst = await read_burst(env, hosts, lines * 3)
    stuck = cases.faults("stuck_chip_correction")
    env.dimms[sub].inject_stuck_chip(stuck["chip"], stuck["value"])
    corrected = await isolated_reads(env, host, lines)
    corrected_burst = await read_burst(env, hosts, lines * 3)
    env.dimms[sub].clear_faults()

    cost = statistics.median(corrected) - statistics.median(clean)
    figure(dut, "correction", clean_median=statistics.median(clean),
           corrected_median=statistics.median(corrected), cost_cycles=cost,
           clean_burst=clean_burst, corrected_burst=corrected_burst)
    assert cost <= TARGET_CORRECTION, f"correction adds {cost} cycles, target {TARGET_CORRECTION}"
    assert max(corrected) <= max(clean) + TARGET_CORRECTION, \
        f"a corrected read took {max(corrected)} cycles, the slowest clean one {max(clean)}"
    assert corrected_burst <= clean_burst + TARGET_CORRECTION, \
        f"72 corrected reads took {corrected_burst} cycles against {clean_burst} clean"
    await env.finish()


@cocotb.test()
async def test_two_chip_error(dut):
    """Two chips corrupting every codeword give POISON, never clean data."""
    env = await bring_up(dut)
    hosts = some_hosts(env)
    sub = 1
    lines = lines_on_sub(env, hosts[0], sub, 32, start=512)
    for addr in lines:
        env.preload(addr)
    recorder = Recorder(env)
    env.dimms[sub].inject_two_chips(*cases.faults("two_chip_error")["chips"])
    env.model.fault_start(sub, env.cycle)
    start = env.cycle
    for repeat in range(4):
        for addr in lines:
            env.request(hosts[0], Op.READ, addr)
    await env.drain()
    env.dimms[sub].clear_faults()
    env.model.fault_end(sub, env.cycle)
    reads = recorder.since(start)
    poisoned = sum(1 for r in reads if r.status == Status.POISON)
    figure(dut, "two_chip", reads=len(reads), poison=poisoned)
    assert poisoned == len(reads), f"{len(reads) - poisoned} of {len(reads)} reads left as OK"
    await read_back(env, {addr: hosts[0] for addr in lines})
    await env.finish()


@cocotb.test()
async def test_failed_chip_in_flight(dut):
    """FAILED_CHIP is written while reads of a subchannel with that chip stuck
    are in flight. All of them are corrected. With the chip marked, an error
    in a second chip makes the line uncorrectable."""
    env = await bring_up(dut)
    hosts = some_hosts(env)
    sub = 0
    fault = cases.faults("failed_chip_in_flight")
    chip = fault["chip"]
    lines = lines_on_sub(env, SHARED_GRANULE, sub, 32, start=1024)
    for addr in lines:
        env.preload(addr)
    recorder = Recorder(env)
    env.dimms[sub].inject_stuck_chip(chip, fault["value"])
    for repeat in range(4):
        for index, addr in enumerate(lines):
            env.request(hosts[index % len(hosts)], Op.READ, addr)
    await env.wait_cycles(60)
    assert env.scoreboard.outstanding, "no read in flight when FAILED_CHIP was written"
    await env.write(REG_FAILED_CHIP + 4 * sub, 0x10 | chip)
    await env.drain()

    second = fault["second"]
    env.dimms[sub].inject_single_bit(second["chip"], second["beat"], second["bit"], every_read=True)
    env.model.fault_start(sub, env.cycle)
    uncorrectable = [env.request(hosts[0], Op.READ, addr) for addr in lines]
    await env.drain()
    env.dimms[sub].clear_faults()
    env.model.fault_end(sub, env.cycle)
    poisoned = sum(1 for r in uncorrectable if r.status == Status.POISON)

    for addr in lines:
        env.request(hosts[0], Op.READ, addr)
    await env.drain()
    await env.write(REG_FAILED_CHIP + 4 * sub, 0)
    figure(dut, "failed_chip", reads=len(recorder.done), second_chip_poison=poisoned)
    assert poisoned == len(uncorrectable), \
        f"{len(uncorrectable) - poisoned} reads with a second bad chip came back OK"
    await env.finish()


# Refresh and stalls

@cocotb.test()
async def test_dr11_one_subchannel_stalled(dut):
    """Subchannel 0 stays uninitialized. Its read queue fills and every host
    has one more read for it waiting at ingress, while all hosts keep reading
    from the other subchannels, including subchannel 1 of the same channel."""
    env = MchEnv(dut)
    await env.start()
    env.dimms[0].set_init_delay(10 ** 9)
    others = list(range(1, env.num_subch))
    await env.setup(refresh=False, subchannels=others)
    hosts = some_hosts(env)
    recorder = Recorder(env)

    stalled_lines = {host: lines_on_sub(env, host, 0, 8, start=2048) for host in hosts}
    serving = {host: [a for sub in others for a in lines_on_sub(env, host, sub, 6)] for host in hosts}
    for addr in [a for lines in list(stalled_lines.values()) + list(serving.values()) for a in lines]:
        env.preload(addr)
    stalled = []
    for index in range(env.queue_depth + len(hosts)):
        host = hosts[index % len(hosts)]
        lines = stalled_lines[host]
        stalled.append(env.request(host, Op.READ, lines[(index // len(hosts)) % len(lines)]))
    await env.wait_for(lambda: all(r.accept is not None for r in stalled), 500, "stalled reads accepted")

    feeder = Feeder(env, hosts, lambda h: env.request(h, Op.READ, env.rng.choice(serving[h])), depth=2)
    start = env.cycle
    env.watchdog_limit = 5000
    await env.wait_cycles(2000)
    feeder.stop()
    await env.wait_for(lambda: len(env.scoreboard.outstanding) == len(stalled) and not env.link.pending(),
                       2000, "reads of the serving subchannels answered")
    stalled_set = set(map(id, stalled))
    served = [r for r in recorder.since(start) if id(r) not in stalled_set]
    assert all(r.response_cycle is None for r in stalled), "a read of the stalled subchannel was answered"
    same_channel = {host: sum(1 for r in served if r.host == host and env.model.map.sub(r.addr) == 1)
                    for host in hosts}
    slowest = max(served, key=lambda r: r.latency)
    worst = slowest.latency

    # The start written before init complete is remembered
    env.dimms[0].set_init_delay(0)
    await env.run_init(start=False)
    await env.drain()
    figure(dut, "dr11", served=len(served), lines_per_cycle=f"{len(served) / 2000:.3f}",
           min_subchannel1_per_host=min(same_channel.values()), worst_latency=worst)
    assert min(same_channel.values()) > 0, f"a host got nothing from subchannel 1: {same_channel}"
    assert worst < TARGET_LATENCY, \
        f"worst latency {worst} cycles while one subchannel stalled: {slowest} answered in cycle " \
        f"{slowest.response_cycle}"
    await env.finish()


@cocotb.test()
async def test_dr12_refresh_debt_read_burst(dut):
    """Reads from every host keep the queues busy until the refresh debt is
    full, then a fresh burst of reads meets the paying back of the debt."""
    env = await bring_up(dut, timing={"T_REFI": 1600}, debt_limit=8)
    hosts = some_hosts(env)
    limit = effective_debt_limit(8)
    lines = {host: spread_lines(env, host, 16) for host in hosts}
    recorder = Recorder(env)
    feeder = Feeder(env, hosts, lambda h: env.request(h, Op.READ, env.rng.choice(lines[h])), depth=4)

    # The debt sits at the limit only until the forced refresh goes out, so
    # the register is read back to back.
    refi_cycles = 1600 // 4
    end = env.cycle + (limit + 2) * refi_cycles
    highest = 0
    while env.cycle < end:
        debts = await env.refresh_debts()
        highest = max(highest, *debts)
        assert max(debts) <= limit, f"REFRESH_DEBT {debts} above the limit {limit}"
    feeder.stop()
    await env.drain()
    await env.wait_cycles(20)
    burst_start = env.cycle
    for host in hosts:
        for addr in lines[host][:8]:
            env.request(host, Op.READ, addr)
    await env.drain()

    slowest = max(recorder.done, key=lambda r: r.latency)
    worst = slowest.latency
    burst_worst = max(r.latency for r in recorder.since(burst_start))
    figure(dut, "dr12", highest_debt=highest, worst_latency=worst, burst_worst_latency=burst_worst,
           reads=len(recorder.done))
    assert highest == limit, f"the debt reached only {highest} of {limit}"
    assert worst < TARGET_LATENCY, \
        f"worst read latency {worst} cycles, target {TARGET_LATENCY}: {slowest} answered " \
        f"in cycle {slowest.response_cycle}"
    await env.finish()


async def keep_queues_busy(env, lines_per_host=16):
    """Reads from every host, enough of them queued that no subchannel
    queue runs empty, also with one host."""
    hosts = some_hosts(env)
    lines = {host: spread_lines(env, host, lines_per_host) for host in hosts}
    depth = min(32, 4 * (16 // len(hosts)))
    return Feeder(env, hosts, lambda h: env.request(h, Op.READ, env.rng.choice(lines[h])), depth=depth)


async def debts_until(env, predicate, limit, what, ceiling=MAX_REFRESH_DEBT):
    """Read REFRESH_DEBT back to back until predicate holds on it. Every
    reading must stay at or under ceiling."""
    start = env.cycle
    highest = [0] * env.num_subch
    while True:
        debts = await env.refresh_debts()
        highest = [max(a, b) for a, b in zip(highest, debts)]
        assert max(debts) <= ceiling, f"cycle {env.cycle}: REFRESH_DEBT {debts} above {ceiling}"
        if predicate(debts):
            return debts, highest
        if env.cycle - start > limit:
            raise WatchdogError(f"cycle {env.cycle}: {what} not reached within {limit} cycles, "
                                f"REFRESH_DEBT {debts}")


async def wait_idle_now(env, limit=3000):
    start = env.cycle
    while not (await env.read(REG_STATUS)) & STATUS_IDLE:
        if env.cycle - start > limit:
            raise WatchdogError(f"STATUS.IDLE not set within {limit} cycles")


async def limit_taken_as_eight(dut, written):
    refi = 800
    env = await bring_up(dut, timing={"T_REFI": refi}, debt_limit=written)
    env.read_refresh_lost = True
    readback = await env.read(REG_REFRESH_DEBT_LIMIT)
    assert readback == written & 0xF, f"REFRESH_DEBT_LIMIT reads {readback} after writing {written}"
    feeder = await keep_queues_busy(env)

    # Ten ticks under load: the debt must reach 8 and never pass it
    end = env.cycle + (MAX_REFRESH_DEBT + 2) * refi // 4
    highest = [0] * env.num_subch
    while env.cycle < end:
        debts = await env.refresh_debts()
        highest = [max(a, b) for a, b in zip(highest, debts)]
        assert max(debts) <= MAX_REFRESH_DEBT, \
            f"cycle {env.cycle}: REFRESH_DEBT {debts} above 8 with the limit written as {written}"
    feeder.stop()
    await env.drain()
    figure(dut, f"refresh_limit_{written}", highest_debt="/".join(map(str, highest)))
    assert max(highest) == MAX_REFRESH_DEBT, \
        f"with the limit written as {written} the debt reached only {highest}, expected 8"
    await env.finish()


@cocotb.test()
async def test_refresh_debt_limit_zero(dut):
    """A debt limit of 0 acts as 8 under a stream of reads."""
    await limit_taken_as_eight(dut, 0)


@cocotb.test()
async def test_refresh_debt_limit_nine(dut):
    """A debt limit of 9 acts as 8 under a stream of reads."""
    await limit_taken_as_eight(dut, 9)


@cocotb.test()
async def test_refresh_limit_lowered(dut):
    """The limit is lowered below the current debt while the block is idle
    and reads resume at once. Refreshes are forced until the debt is within
    the new limit, and no tick is lost."""
    refi = 1600
    lowered = 1
    env = await bring_up(dut, timing={"T_REFI": refi}, debt_limit=8)
    env.read_refresh_lost = True
    feeder = await keep_queues_busy(env)
    await debts_until(env, lambda d: min(d) >= 5, 8 * refi // 4, "a debt of 5 on every subchannel")
    feeder.stop()
    await env.drain()
    await wait_idle_now(env)
    await env.write(REG_REFRESH_DEBT_LIMIT, lowered)
    lowered_at = env.cycle
    feeder = await keep_queues_busy(env)
    before = await env.refresh_debts()
    assert max(before) > lowered + 1, f"REFRESH_DEBT {before} was paid back before the limit was lowered"

    # Within the limit, then never more than one over it
    debts, highest = await debts_until(env, lambda d: max(d) <= lowered, 2000,
                                       f"every debt within the lowered limit {lowered}")
    within = env.cycle - lowered_at
    end = env.cycle + 2 * refi // 4
    while env.cycle < end:
        debts = await env.refresh_debts()
        assert max(debts) <= lowered + 1, \
            f"cycle {env.cycle}: REFRESH_DEBT {debts} more than one over the limit {lowered}"
    feeder.stop()
    await env.drain()
    figure(dut, "refresh_limit_lowered", debt_at_write="/".join(map(str, before)),
           cycles_to_limit=within)
    await env.finish()


@cocotb.test()
async def test_refresh_lost_ticks(dut):
    """T_REFI is shorter than T_RFC, so the debt reaches 8 with the queues
    idle and later ticks are lost. Each is counted in REFRESH_LOST and sets
    IRQ_STATUS.REFRESH_LOST."""
    env = await bring_up(dut, refresh=False)
    env.read_refresh_lost = True
    refi = 160
    await env.write_timing("T_REFI", refi)
    await env.write(REG_IRQ_ENABLE, IRQ_REFRESH_LOST)
    assert not (await env.read(REG_IRQ_STATUS)) & IRQ_REFRESH_LOST, "REFRESH_LOST set before any tick"
    assert str(dut.mc_cpu_irq_o.value) == "0", "interrupt before any tick"
    await env.write(REG_CTRL, CTRL_REFRESH_EN)

    await debts_until(env, lambda d: min(d) == MAX_REFRESH_DEBT, 2000, "a debt of 8 on every subchannel")
    await env.wait_cycles(4 * refi // 4)
    lost = await env.refresh_lost()
    assert min(lost) > 0, f"REFRESH_LOST {lost} after ticks at a full debt"
    await env.check_refresh_accounting(lost_allowed=True)
    assert (await env.read(REG_IRQ_STATUS)) & IRQ_REFRESH_LOST, "IRQ_STATUS.REFRESH_LOST not set"
    assert str(dut.mc_cpu_irq_o.value) == "1", "mc_cpu_irq_o low with REFRESH_LOST enabled and set"

    # No more ticks, then the bit clears
    await env.write(REG_CTRL, 0)
    await env.wait_cycles(4)
    stopped = await env.refresh_lost()
    await env.write(REG_IRQ_STATUS, IRQ_REFRESH_LOST)
    assert not (await env.read(REG_IRQ_STATUS)) & IRQ_REFRESH_LOST, "REFRESH_LOST not cleared by writing 1"
    await env.wait_cycles(2)
    assert str(dut.mc_cpu_irq_o.value) == "0", "mc_cpu_irq_o high after the clear"
    await env.wait_cycles(4 * refi // 4)
    assert await env.refresh_lost() == stopped, "REFRESH_LOST moved with CTRL.REFRESH_EN clear"
    figure(dut, "refresh_lost", lost="/".join(map(str, stopped)))
    await env.finish(refresh_lost_allowed=True)


# DRAM clocks from a change of refresh mode to the first REFsb of a round
# that had started closing its banks (T_RAS, T_RP and a few cycles of issue)
ROUND_START_CLOCKS = 128


@cocotb.test()
async def test_refresh_same_bank_toggle(dut):
    """CTRL.REFRESH_SAME_BANK is cleared while the idle payback is in the
    middle of a round of REFsb. The round is finished and counts as one
    refresh, and the rest of the debt is paid with REFab."""
    refi = 800
    env = await bring_up(dut, timing={"T_REFI": refi}, same_bank=True, debt_limit=8)
    env.read_refresh_lost = True
    feeder = await keep_queues_busy(env)
    await debts_until(env, lambda d: min(d) >= 4, 7 * refi // 4, "a debt of 4 on every subchannel")
    feeder.stop()
    await env.drain()

    def mid_round():
        return [sub for sub, dimm in enumerate(env.dimms)
                if dimm.refresh_commands[Cmd.REFSB] % BANKS_PER_GROUP]

    await env.wait_for(lambda: mid_round(), 2000, "a round of REFsb started")
    access = await env.apb.write(REG_CTRL, CTRL_REFRESH_EN)
    interrupted = mid_round()
    assert interrupted, f"the write of cycle {access.done_cycle} did not land inside a round of REFsb"
    at_write = [dimm.refresh_commands[Cmd.REFSB] for dimm in env.dimms]
    write_clock = 4 * env.dimms[0].cycle

    await debts_until(env, lambda d: max(d) == 0, 3000, "the debt paid back")
    await env.wait_cycles(200)

    # A round whose banks were already being closed at the write may show
    # its first REFsb shortly after it, and is finished like the others.
    all_bank = []
    for sub, dimm in enumerate(env.dimms):
        later = [clock for clock, cmd in dimm.refresh_log if cmd == Cmd.REFSB and clock > write_clock]
        rest = (BANKS_PER_GROUP - at_write[sub] % BANKS_PER_GROUP) % BANKS_PER_GROUP
        if sub in interrupted:
            assert len(later) == rest, \
                f"subchannel {sub}: {len(later)} REFsb after the write, expected the {rest} left in its round"
        else:
            assert len(later) in (0, BANKS_PER_GROUP), \
                f"subchannel {sub}: {len(later)} REFsb after the write, not one whole round"
            assert not later or later[0] - write_clock <= ROUND_START_CLOCKS, \
                f"subchannel {sub} started a round of REFsb {later[0] - write_clock} DRAM clocks after the change"
        all_bank.append(sum(1 for clock, cmd in dimm.refresh_log if cmd == Cmd.REFAB and clock > write_clock))
    assert any(all_bank), f"no REFab after the change: {all_bank}"
    figure(dut, "refresh_same_bank_toggle", interrupted=len(interrupted),
           refab_after="/".join(map(str, all_bank)))
    await env.finish()


@cocotb.test()
async def test_host_cap_at_stalled_subchannel(dut):
    """Subchannel 0 stays uninitialized and host 0 sends reads for it on
    port 0 with HOST_CAP.READ at 3 and ARB_AGE_LIMIT at 64. Exactly three
    are granted, the host's credits hold the next ones at ingress, and no
    other request is taken, aged or not."""
    env = MchEnv(dut)
    await env.start()
    env.dimms[0].set_init_delay(10 ** 9)
    others = list(range(1, env.num_subch))
    await env.setup(refresh=False, subchannels=others)
    host, cap = 0, 3
    await env.write(REG_HOST_CAP + 4 * host, cap | 8 << 8)
    # Held requests age past the limit, and must still wait for the cap
    await env.write(REG_ARB_AGE_LIMIT, 64)
    credits = env.model.registers.reset_value(REG_HOST_CREDITS)
    lines = lines_on_sub(env, host, 0, cap + credits + 4, start=4096)
    for addr in lines:
        env.preload(addr)
    reads = [env.request(host, Op.READ, addr, port=0) for addr in lines]
    await env.wait_cycles(300)
    accepted = sum(1 for r in reads if r.accept is not None)
    pending = await env.host_pending(host)
    figure(dut, "host_cap", cap=cap, credits=credits, accepted=accepted, pending=pending)
    assert accepted == cap + credits, \
        f"{accepted} reads accepted for the stalled subchannel, expected HOST_CAP {cap} + credits {credits}"
    assert pending == credits, f"HOST_PENDING[{host}] reads {pending}, expected {credits}"

    env.dimms[0].set_init_delay(0)
    await env.run_init(start=False)
    await env.drain()
    await env.finish()


@cocotb.test()
async def test_host_cap_zero(dut):
    """HOST_CAP is written 0 for host 0 and 1 for host 1, both fields, and
    the other hosts keep the reset cap. Both writes store 2. With subchannels
    0 and 1 held uninitialized, each capped host sends reads for subchannel 0
    and writes for subchannel 1 in turn. Both capped hosts must get exactly
    two reads and two writes granted, a host at the reset cap its eight
    reads, and the hosts streaming to the other channel must be served
    meanwhile.
    Once the subchannels are up, the capped hosts stream beside the others
    and every request is answered."""
    env = MchEnv(dut)
    await env.start()
    stalled = [0, 1]
    for sub in stalled:
        env.dimms[sub].set_init_delay(10 ** 9)
    live = list(range(2, env.num_subch))
    await env.setup(refresh=False, subchannels=live)
    hosts = some_hosts(env)
    caps = {host: cap for host, cap in zip(hosts, (0, 1))}
    reset_cap = env.model.registers.reset_value(REG_HOST_CAP) & 0x3F
    full_cap = hosts[2] if len(hosts) > 2 else None
    streaming = hosts[3:] if live else []
    stored = {host: max(cap, HOST_CAP_MIN) for host, cap in caps.items()}
    for host, cap in caps.items():
        await env.write(REG_HOST_CAP + 4 * host, cap | cap << 8)
        readback = await env.read(REG_HOST_CAP + 4 * host)
        assert readback == stored[host] | stored[host] << 8, \
            f"HOST_CAP[{host}] reads 0x{readback:04x} after a write of {cap} to both fields"
    await env.write(REG_ARB_AGE_LIMIT, 64)
    credits = env.model.registers.reset_value(REG_HOST_CREDITS)

    # Held at the stalled subchannels
    held = {}
    for host in caps:
        reads = lines_on_sub(env, host, 0, credits + 4, start=4096)
        writes = lines_on_sub(env, host, 1, credits + 4, start=4096)
        for addr in reads:
            env.preload(addr)
        held[host] = []
        for read, write in zip(reads, writes):
            held[host].append(env.request(host, Op.READ, read, port=0))
            held[host].append(env.request(host, Op.WRITE, write, port=0))
    if full_cap is not None:
        lines = lines_on_sub(env, full_cap, 0, reset_cap + credits + 4, start=4096)
        for addr in lines:
            env.preload(addr)
        held[full_cap] = [env.request(full_cap, Op.READ, addr, port=0) for addr in lines]
    served = Recorder(env)
    own = {host: [a for sub in live for a in lines_on_sub(env, host, sub, 4)] for host in streaming}
    for addresses in own.values():
        for addr in addresses:
            env.preload(addr)
    feeder = Feeder(env, streaming, lambda h: random_request(env, h, own[h]), depth=4)
    start = env.cycle
    await env.wait_cycles(400)

    granted = {host: (2 * stored[host] if host in caps else reset_cap) for host in held}
    for host, requests in held.items():
        accepted = sum(1 for r in requests if r.accept is not None)
        pending = await env.host_pending(host)
        figure(dut, "host_cap_zero_held", host=host, cap=caps.get(host, reset_cap),
               accepted=accepted, pending=pending)
        assert accepted == granted[host] + credits, \
            f"host {host}: {accepted} requests accepted for the stalled subchannels, " \
            f"expected {granted[host]} granted + credits {credits}"
        assert pending == credits, f"HOST_PENDING[{host}] reads {pending}, expected {credits}"
    beside = [r for r in served.since(start) if r.host in streaming]
    for host in streaming:
        answered = sum(1 for r in beside if r.host == host)
        assert answered, f"host {host} got no response in 400 cycles beside the stall"
    feeder.stop()

    # The subchannels come up and the capped hosts stream too
    for sub in stalled:
        env.dimms[sub].set_init_delay(0)
    await env.run_init(start=False)
    await env.drain()
    mixed = {host: [a for sub in range(env.num_subch) for a in lines_on_sub(env, host, sub, 4, start=64)]
             for host in hosts}
    for addresses in mixed.values():
        for addr in addresses:
            env.preload(addr)
    start = env.cycle
    feeder = Feeder(env, hosts, lambda h: random_request(env, h, mixed[h]), depth=4)
    await env.wait_cycles(1500)
    feeder.stop()
    await env.drain()
    streamed = served.since(start)
    answered = {host: sum(1 for r in streamed if r.host == host) for host in hosts}
    for host in caps:
        assert answered[host], f"host {host} at HOST_CAP {caps[host]} got no response"

    def worst_read(requests):
        return max((r.response_cycle - r.accept for r in requests if r.opcode == Op.READ), default=0)

    worst_beside = worst_read(beside)
    worst_others = worst_read(r for r in streamed if r.host not in caps)
    worst_capped = worst_read(r for r in streamed if r.host in caps)
    # Random traffic of every host has no stated latency bound, so the worst
    # reads are printed but not judged.
    figure(dut, "host_cap_zero_streams", worst_read_beside_stall=worst_beside,
           worst_read_others=worst_others, worst_read_capped=worst_capped,
           **{f"host{host}": count for host, count in answered.items()})
    await env.finish()


@cocotb.test()
async def test_phy_unexpected_read_beats(dut):
    """Read beats with no RD behind them set STATUS.PHY_ERROR of their
    subchannel and IRQ_STATUS.PHY_ERROR. A reset clears both."""
    env = await bring_up(dut, refresh=False)
    sub = env.num_subch - 1
    await env.write(REG_IRQ_ENABLE, 1)
    env.dimms[sub].inject_unexpected_burst(env.dimms[sub].cycle + 4)
    await env.wait_cycles(40)
    status = await env.read(REG_STATUS)
    irq = await env.read(REG_IRQ_STATUS)
    figure(dut, "phy_unexpected", status=f"0x{status:08x}", irq_status=f"0x{irq:02x}")
    assert status >> 12 & 0xF == 1 << sub, f"STATUS 0x{status:08x}, expected PHY_ERROR of subchannel {sub} only"
    assert irq & 1, f"IRQ_STATUS 0x{irq:02x} without PHY_ERROR"
    assert str(dut.mc_cpu_irq_o.value) == "1", "mc_cpu_irq_o low with PHY_ERROR enabled and set"
    await env.reset()
    status = await env.read(REG_STATUS)
    assert not status >> 12 & 0xF, f"STATUS 0x{status:08x}: PHY_ERROR still set after reset"
    await env.finish()


# Address map

@cocotb.test()
async def test_reset_map_neighbours(dut):
    """Lines 2k and 2k + 1 keep their own data under the reset map, read
    from the DRAM after their writes have retired."""
    env = await bring_up(dut)
    host = some_hosts(env)[0]
    pairs = [(env.line_address(host, 2 * k), env.line_address(host, 2 * k + 1))
             for k in env.rng.sample(range(PRIVATE_LINES // 2), 16)]
    lines = [addr for pair in pairs for addr in pair]
    for addr in lines:
        env.preload(addr)
    for addr in lines:
        env.request(host, Op.READ, addr)
    await env.drain()

    written = {}
    for addr in lines:
        written[addr] = env.random_line()
        env.request(host, Op.WRITE, addr, data=written[addr])
    await env.drain()
    await wait_idle(env)
    await env.wait_cycles(REPLAY_MARGIN)
    reads = [env.request(host, Op.READ, addr) for addr in lines]
    await env.drain()
    wrong = [r for r in reads if r.status != Status.OK or r.line != written[r.addr]]
    assert not wrong, f"{len(wrong)} of {len(reads)} neighbour lines read back wrong, first 0x{wrong[0].addr:x}"
    await env.finish()


# Targets

def streaming_map(num_channels):
    return cases.address_map("streaming_two_channels" if num_channels > 1 else "streaming_one_channel")


async def enable_row_hammer(env):
    """Row-hammer tracking and the activation counts on, at their reset
    limits, so that the targets are measured with them."""
    access = await env.apb.write(REG_RH_CTRL, RH_CTRL_ENABLE)
    assert not access.slverr, "RH_CTRL write answered with an error"


async def start_scrub(env, period):
    """Patrol scrub over every row at the given period."""
    await env.write(REG_SCRUB_PERIOD, period)
    await env.write(REG_SCRUB_CTRL, 1)


async def scrub_total(env):
    return sum([await env.read(REG_SCRUB_COUNT + 4 * sub) for sub in range(env.num_subch)])


async def stop_scrub(env):
    """The scrub goes off before the end-of-test checks, because the
    specification leaves open whether a waiting scrub keeps STATUS.IDLE clear."""
    await env.write(REG_SCRUB_CTRL, 0)
    await env.wait_cycles(200)


async def utilization_run(dut, name, program_map, scrub_period=None):
    """2:1 read/write sequential streams from every host, same-bank refresh at
    debt limit 1. Host h starts its read stream at line h of its granule and
    its write stream at line h of the granule's upper half."""
    env = await bring_up(dut, refresh=True, same_bank=True, debt_limit=1)
    await enable_row_hammer(env)
    if program_map:
        await env.program_map(streaming_map(env.num_channels))
    if scrub_period is not None:
        await start_scrub(env, scrub_period)
    hosts = some_hosts(env)
    half = 1 << 21
    read_at = {host: host for host in hosts}
    write_at = {host: half + host for host in hosts}
    count = {host: 0 for host in hosts}

    def make(host):
        count[host] += 1
        if count[host] % 3 == 0:
            env.request(host, Op.WRITE, env.line_address(host, write_at[host]),
                        data=bytes([host]) * LINE_BYTES)
            write_at[host] += 1
        else:
            env.request(host, Op.READ, env.line_address(host, read_at[host]))
            read_at[host] += 1

    feeder = Feeder(env, hosts, make, depth=6)
    await env.wait_cycles(800)
    for dimm in env.dimms:
        dimm.clear_stats()
    busy_before = dict(env.link.busy_cycles)
    scrubs_before = await scrub_total(env)
    start = env.cycle
    await env.wait_cycles(4000)
    window = env.cycle - start
    per_sub = [dimm.utilization() for dimm in env.dimms]
    scrubs = await scrub_total(env) - scrubs_before
    utilization = sum(per_sub) / len(per_sub)
    response_busy = {f"{kind}{port}": f"{(env.link.busy_cycles[(kind, port)] - busy_before[(kind, port)]) / window:.2f}"
                     for kind, port in env.link.busy_cycles}
    refreshes = sum(dimm.stats["REF"] for dimm in env.dimms)
    row_opens = sum(dimm.stats["ACT"] for dimm in env.dimms)
    feeder.stop()
    await env.drain()
    if scrub_period is not None:
        await stop_scrub(env)
    figure(dut, name, data_bus=f"{utilization:.3f}",
           per_subchannel="/".join(f"{u:.3f}" for u in per_sub), refreshes=refreshes,
           activates=row_opens, window_cycles=window, scrubs=scrubs, **response_busy)
    assert refreshes > 0, "no refresh in the window"
    if scrub_period is not None:
        assert scrubs >= env.num_subch, f"{scrubs} scrubs in the window at period {scrub_period}"
    await env.finish()
    return env, utilization


@cocotb.test()
async def test_target_utilization(dut):
    """The utilization target with the streaming address map."""
    env, utilization = await utilization_run(dut, "utilization", program_map=True)
    if env.default_build:
        assert utilization >= TARGET_UTILIZATION, \
            f"data buses busy {utilization:.1%} of the cycles, target {TARGET_UTILIZATION:.0%}"


@cocotb.test()
async def test_target_utilization_reset_map(dut):
    """The same traffic under the reset address map, for comparison."""
    await utilization_run(dut, "utilization_reset_map", program_map=False)


@cocotb.test()
async def test_target_fairness(dut):
    """Host 0 offers eight times its share of reads, every other host offers
    its share. Others must get 90% of their weighted bandwidth and a worst
    read latency under 2 us. Every host streams from the start of its own
    granule, so all streams meet in the same banks and the DRAM, not the
    request ports, limits what is served."""
    await fairness_run(dut, "fairness")


async def fairness_run(dut, name, scrub_period=None):
    env = await bring_up(dut, refresh=True)
    await enable_row_hammer(env)
    if scrub_period is not None:
        await start_scrub(env, scrub_period)
    hosts = some_hosts(env)
    hog = hosts[0]
    capacity = 0.5 * env.num_subch
    share_period = len(hosts) / capacity
    position = {host: env.rng.randrange(1024) for host in hosts}
    next_time = {host: float(env.cycle) for host in hosts}
    recorder = Recorder(env)

    def offer(edge):
        for host in hosts:
            period = share_period / (8 if host == hog else 1)
            while next_time[host] <= edge:
                next_time[host] += period
                position[host] += 1
                env.request(host, Op.READ, env.line_address(host, position[host]))

    env.drive_hooks.append(offer)
    await env.wait_cycles(600)
    scrubs_before = await scrub_total(env)
    start = env.cycle
    await env.wait_cycles(4000)
    end = env.cycle
    scrubs = await scrub_total(env) - scrubs_before
    env.drive_hooks.remove(offer)
    for queue in env.link.queues:
        queue.clear()
    await env.drain()
    if scrub_period is not None:
        await stop_scrub(env)

    window = [r for r in recorder.done if start <= r.response_cycle < end]
    total = len(window)
    quanta = [4] * len(hosts)
    served = {host: sum(1 for r in window if r.host == host) for host in hosts}
    ratios = {host: served[host] / (total * quanta[host] / sum(quanta)) for host in hosts if host != hog}
    others = [r for r in recorder.done if r.host != hog]
    worst = max((r.latency for r in others), default=0)
    rate = total / (end - start)
    figure(dut, name, lines_per_cycle=f"{rate:.3f}",
           hog_share=f"{served[hog] / max(total, 1):.3f}",
           min_other_ratio=f"{min(ratios.values(), default=1.0):.3f}",
           worst_other_latency=worst, scrubs=scrubs)
    if scrub_period is not None:
        assert scrubs >= env.num_subch, f"{scrubs} scrubs in the window at period {scrub_period}"
    if env.default_build:
        assert rate < 0.95 * env.num_ports, \
            f"{rate:.2f} lines per cycle: the request ports, not the controller, were the limit"
        assert min(ratios.values()) >= TARGET_SHARE, \
            f"a host got {min(ratios.values()):.1%} of its weighted bandwidth: {served}"
        assert worst < TARGET_LATENCY, f"worst read latency {worst} cycles, target {TARGET_LATENCY}"
    await env.finish()


# Scrub at its reset period of 128 cycles, which covers the whole DRAM
SCRUB_PERIOD_TARGETS = 128


@cocotb.test()
async def test_target_utilization_scrub(dut):
    """The utilization target with the patrol scrub on at its reset period."""
    env, utilization = await utilization_run(dut, "utilization_scrub", program_map=True,
                                             scrub_period=SCRUB_PERIOD_TARGETS)
    if env.default_build:
        assert utilization >= TARGET_UTILIZATION, \
            f"data buses busy {utilization:.1%} of the cycles with the scrub on, target {TARGET_UTILIZATION:.0%}"


@cocotb.test()
async def test_target_fairness_scrub(dut):
    """The fairness target with the patrol scrub on at its reset period."""
    await fairness_run(dut, "fairness_scrub", scrub_period=SCRUB_PERIOD_TARGETS)

