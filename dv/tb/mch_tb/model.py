"""Transaction-level reference model of the controller."""

from dataclasses import dataclass

from .host_fields import FULL_MASK, LINE_BYTES, Op, Status, granule

POOL_EXTENTS = 64
MAX_HOSTS = 16
SUBCH_PER_CHANNEL = 2
MAYBE = "maybe"

# Register map
REG_ID = 0x0000
REG_CTRL = 0x0004
REG_STATUS = 0x0008
REG_IRQ_STATUS = 0x000C
REG_IRQ_ENABLE = 0x0010
REG_INIT_LENGTH = 0x0014
REG_REPLAY_WINDOW = 0x0018
REG_REFRESH_DEBT_LIMIT = 0x001C
REG_WRITE_WATERMARK = 0x0020
REG_SCHED_AGE_CAP = 0x0024
REG_ARB_AGE_LIMIT = 0x0028
REG_REFRESH_DEBT = 0x002C
REG_REFRESH_LOST = 0x0030
REG_FAILED_CHIP = 0x0040
REG_REPLAY_RETRY_LIMIT = 0x00C0
REG_ALERT_COUNT = 0x00C4
REG_READ_MARGIN = 0x00C8
REG_TIMING = 0x0100
REG_MAP_SEL = 0x0200
REG_HOST_QUANTUM = 0x0300
REG_HOST_CAP = 0x0340
REG_HOST_CREDITS = 0x0380
REG_HOST_PENDING = 0x03C0
REG_POOL_EXTENT = 0x0800
REG_INIT_CMD = 0x1000
REG_INIT_WAIT = 0x1004

ID_VALUE = 0x4D430001
CTRL_INIT_START = 1 << 0
CTRL_REFRESH_EN = 1 << 1
CTRL_REFRESH_SAME_BANK = 1 << 2
STATUS_IDLE = 1 << 8
IRQ_REFRESH_LOST = 1 << 5
MAX_REFRESH_DEBT = 8
STATUS_PHY_ERROR_SHIFT = 12
STATUS_SUBCH_FAILED_SHIFT = 16
IRQ_SUBCH_FAILED = 1 << 3
RETRY_LIMIT_RESET = 4
READ_MARGIN_RESET = 4
# A HOST_CAP field written below this stores it
HOST_CAP_MIN = 2
ALERT_COUNT_MAX = 255

TIMING_NAMES = (
    "T_CL", "T_CWL", "T_RCD", "T_RP", "T_RAS", "T_RC", "T_RRD_S", "T_RRD_L",
    "T_FAW", "T_CCD_S", "T_CCD_L", "T_CCD_L_WR", "T_WTR_S", "T_WTR_L", "T_RTW",
    "T_RTP", "T_WR", "T_MRD", "T_MRW", "T_RFC", "T_RFCSB", "T_REFSBRD", "T_REFI",
)
# Register reset values of the Interface Specification, kept apart from the
# test inputs so that a change to a timing set cannot move them too
TIMING_RESET = dict(zip(TIMING_NAMES, (
    26, 24, 26, 26, 52, 78, 8, 8, 32, 8, 8, 32, 4, 16, 12, 12, 48, 23, 8, 472, 208, 48, 6240,
)))

MAP_FIELDS = 30
MAP_SEL_BITS = 6
MAP_CHANNEL = 0
MAP_SUBCH = 1
MAP_BG = 2
MAP_BANK = 5
MAP_ROW = 7
MAP_COL = 23
MAP_RESET = (0, 1, 2, 3, 4, 12, 13) + tuple(range(14, 30)) + tuple(range(5, 12))
MAP_RESET_ONE_CHANNEL = (63, 0, 1, 2, 3, 11, 12) + tuple(range(13, 29)) + tuple(range(4, 11))


def map_reset(num_channels):
    return MAP_RESET if num_channels > 1 else MAP_RESET_ONE_CHANNEL


def effective_debt_limit(value):
    """REFRESH_DEBT_LIMIT takes 0 and anything above 8 as 8."""
    if value is None or not 1 <= value <= MAX_REFRESH_DEBT:
        return MAX_REFRESH_DEBT
    return value


def timing_offset(name):
    return REG_TIMING + 4 * TIMING_NAMES.index(name)


def extent_word(base, limit, host, read_only=False, valid=True):
    return (base & 0xFFF) | (limit & 0xFFF) << 12 | (host & 0xF) << 24 | int(read_only) << 30 | int(valid) << 31


def map_sel_words(selects):
    words = [0] * 8
    for index, select in enumerate(selects):
        words[index // 4] |= (select & 0x3F) << (8 * (index % 4))
    return words


class RegisterModel:
    """Offsets, reset values and writable bits of every register of a build."""

    def __init__(self, num_hosts, num_channels, queue_depth=32):
        self.num_hosts = num_hosts
        self.num_channels = num_channels
        self.num_subch = SUBCH_PER_CHANNEL * num_channels
        self.queue_depth = queue_depth
        self.table = {}
        self.alert_table = {}
        self._fill()

    def _add(self, offset, reset, writable, access="RW", table=None):
        (self.table if table is None else table)[offset] = (reset, writable, access)

    def _fill(self):
        self._add(REG_ID, ID_VALUE, 0, "RO")
        self._add(REG_CTRL, 0, 0x6, "RW")
        self._add(REG_STATUS, STATUS_IDLE, 0, "RO")
        self._add(REG_IRQ_STATUS, 0, 0, "W1C")
        self._add(REG_IRQ_ENABLE, 0, 0x3F)
        self._add(REG_INIT_LENGTH, 0, 0x3F)
        self._add(REG_REPLAY_WINDOW, 16, 0xFF)
        self._add(REG_REFRESH_DEBT_LIMIT, 8, 0xF)
        high, low = self.queue_depth * 3 // 4, self.queue_depth // 4
        self._add(REG_WRITE_WATERMARK, high | low << 8, 0x3F3F)
        self._add(REG_SCHED_AGE_CAP, 160, 0xFFFF)
        self._add(REG_ARB_AGE_LIMIT, 1024, 0xFFFF)
        self._add(REG_REFRESH_DEBT, 0, 0, "RO")
        self._add(REG_REFRESH_LOST, 0, 0, "RO")
        for sub in range(self.num_subch):
            self._add(REG_FAILED_CHIP + 4 * sub, 0, 0x1F)
        for index, name in enumerate(TIMING_NAMES):
            self._add(REG_TIMING + 4 * index, TIMING_RESET[name], 0xFFFF if name == "T_REFI" else 0x3FF)
        for index, word in enumerate(map_sel_words(map_reset(self.num_channels))):
            writable = 0x3F3F3F3F if index < 7 else 0x3F3F
            self._add(REG_MAP_SEL + 4 * index, word, writable)
        for host in range(self.num_hosts):
            self._add(REG_HOST_QUANTUM + 4 * host, 4, 0xFF)
            self._add(REG_HOST_CAP + 4 * host, 8 | 8 << 8, 0x3F3F)
            self._add(REG_HOST_CREDITS + 4 * host, 32 // self.num_hosts, 0x3F)
            self._add(REG_HOST_PENDING + 4 * host, 0, 0, "RO")
        for extent in range(POOL_EXTENTS):
            self._add(REG_POOL_EXTENT + 4 * extent, 0, 0xCFFFFFFF)
        for entry in range(32):
            self._add(REG_INIT_CMD + 8 * entry, 0, 0xFFFF037F)
            self._add(REG_INIT_WAIT + 8 * entry, 0, 0xFFFF)

        # Alert registers, also listed on their own for the alert tests
        self._add(REG_REPLAY_RETRY_LIMIT, RETRY_LIMIT_RESET, 0xF)
        self._add(REG_ALERT_COUNT, 0, 0, "RO")
        for offset in (REG_REPLAY_RETRY_LIMIT, REG_ALERT_COUNT):
            self.alert_table[offset] = self.table[offset]

        self._add(REG_READ_MARGIN, READ_MARGIN_RESET, 0xFF)

    def _entry(self, offset):
        offset &= ~3
        return self.table[offset] if offset in self.table else self.alert_table[offset]

    def mapped(self, offset):
        return (offset & ~3) in self.table or (offset & ~3) in self.alert_table

    def reset_value(self, offset):
        return self._entry(offset)[0]

    def writable(self, offset):
        return self._entry(offset)[1]

    def stored(self, offset, value):
        """What a write of value leaves in the register, as read back."""
        word = value & self.writable(offset)
        if REG_HOST_CAP <= offset & ~3 < REG_HOST_CAP + 4 * self.num_hosts:
            fields = (max(word >> shift & 0x3F, HOST_CAP_MIN) << shift for shift in (0, 8))
            word = sum(fields)
        return word

    def access(self, offset):
        return self._entry(offset)[2]


def alert_count(word, sub):
    return word >> (8 * sub) & 0xFF


def subch_failed(status, sub):
    return bool(status >> (STATUS_SUBCH_FAILED_SHIFT + sub) & 1)


@dataclass(frozen=True)
class Location:
    channel: int
    subch: int
    bg: int
    bank: int
    row: int
    col: int
    sub: int


class AddressMap:
    def __init__(self, num_channels, selects=None):
        self.num_channels = num_channels
        self.selects = list(map_reset(num_channels) if selects is None else selects)

    def set_word(self, index, word):
        for j in range(4):
            field_index = 4 * index + j
            if field_index < MAP_FIELDS:
                self.selects[field_index] = word >> (8 * j) & 0x3F

    def _bits(self, addr, first, count):
        value = 0
        for bit in range(count):
            select = self.selects[first + bit]
            if select < 34:
                value |= (addr >> select & 1) << bit
        return value

    def decode(self, addr):
        channel = self._bits(addr, MAP_CHANNEL, 1) if self.num_channels > 1 else 0
        subch = self._bits(addr, MAP_SUBCH, 1)
        return Location(
            channel=channel,
            subch=subch,
            bg=self._bits(addr, MAP_BG, 3),
            bank=self._bits(addr, MAP_BANK, 2),
            row=self._bits(addr, MAP_ROW, 16),
            col=self._bits(addr, MAP_COL, 7),
            sub=SUBCH_PER_CHANNEL * channel + subch,
        )

    def channel(self, addr):
        return self._bits(addr, MAP_CHANNEL, 1) if self.num_channels > 1 else 0

    def sub(self, addr):
        return SUBCH_PER_CHANNEL * self.channel(addr) + self._bits(addr, MAP_SUBCH, 1)


class PoolTable:
    """Extents with the cycle of every change, so a request is judged by the
    table that held when it was accepted."""

    def __init__(self):
        self.extents = [0] * POOL_EXTENTS
        self.changes = []

    def write(self, index, word, cycle):
        self.changes.append((cycle, index, self.extents[index]))
        self.extents[index] = word
        if len(self.changes) > 256:
            del self.changes[:128]

    def reset(self):
        self.extents = [0] * POOL_EXTENTS
        self.changes = []

    @staticmethod
    def _passes(extents, host, addr, is_write):
        target = granule(addr)
        for word in extents:
            if not word >> 31 & 1 or (word >> 24 & 0xF) != host:
                continue
            if (word & 0xFFF) <= target <= (word >> 12 & 0xFFF):
                if not is_write or not word >> 30 & 1:
                    return True
        return False

    def reason(self, host, addr, opcode):
        """Why a request fails the current table, or None."""
        if opcode == Op.RESERVED:
            return "opcode 3"
        if self._passes(self.extents, host, addr, opcode != Op.READ):
            return None
        owned = [w for w in self.extents if w >> 31 & 1 and (w >> 24 & 0xF) == host]
        if not owned:
            return "unbound host"
        if self._passes(self.extents, host, addr, False):
            return "write to read-only"
        return "outside extents"

    def outcomes(self, host, addr, opcode, cycle):
        """Set of pool results (True passes) allowed for a request accepted in cycle."""
        if opcode == Op.RESERVED:
            return {False}
        is_write = opcode != Op.READ
        result = {self._passes(self.extents, host, addr, is_write)}
        # A change completing in the accept cycle may or may not apply
        extents = list(self.extents)
        for changed, index, old in reversed(self.changes):
            if changed < cycle:
                break
            extents[index] = old
            result.add(self._passes(extents, host, addr, is_write))
        return result


@dataclass(eq=False)
class Request:
    host: int
    tag: int | None = None
    addr: int = 0
    opcode: int = Op.READ
    poison: int = 0
    data: bytes = bytes(LINE_BYTES)
    byte_en: int = FULL_MASK
    port: int | None = None
    accept: int | None = None
    entry_port: int | None = None
    response_cycle: int | None = None
    status: int | None = None
    line: bytes | None = None
    not_before: int = 0

    @property
    def is_write(self):
        return self.opcode in (Op.WRITE, Op.WRITE_PARTIAL)

    @property
    def order(self):
        return (self.accept, self.entry_port)

    @property
    def latency(self):
        if self.accept is None or self.response_cycle is None:
            return None
        return self.response_cycle - self.accept

    def __str__(self):
        text = f"{Op(self.opcode).name} host {self.host} tag 0x{self.tag:04x} addr 0x{self.addr:x}"
        if self.opcode == Op.WRITE_PARTIAL:
            text += f" byte_en 0x{self.byte_en:016x}"
        if self.poison and self.is_write:
            text += " poison"
        if self.accept is not None:
            text += f" (port {self.entry_port}, cycle {self.accept})"
        return text


@dataclass(eq=False)
class Access:
    request: Request
    is_write: bool
    mask: int
    data: bytes
    poison: object
    partial: bool
    sub: int
    host: int
    accept: int
    order: tuple
    tentative: bool = False
    done: int | None = None


def _before(first, second):
    """first takes effect before second, known from arrival or from the time
    the first was answered."""
    if first.host == second.host and first.order < second.order:
        return True
    return first.done is not None and first.done < second.accept


class LineState:
    """Known contents of one line: a folded base (per byte a set of values or
    None for unknown) and the accesses whose order is not settled yet."""

    def __init__(self):
        self.base_bytes = [None] * LINE_BYTES
        self.base_poison = {True, False}
        self.accesses = []
        self.written = False

    def set_known(self, data, poisoned=False):
        self.base_bytes = [frozenset((value,)) for value in data]
        self.base_poison = {bool(poisoned)}
        self.accesses = []

    def forget(self):
        self.base_bytes = [None] * LINE_BYTES
        self.base_poison = {True, False}
        self.accesses = []


@dataclass
class Expectation:
    request: Request
    error_possible: bool
    normal_possible: bool
    normal_port: int
    error_port: int
    access: Access | None
    reason: str | None = None
    sub: int | None = None


class RefreshModel:
    """Refresh ticks of the subchannels. Every tick ends up as a refresh, as
    debt or in REFRESH_LOST, so their sum follows the time since
    CTRL.REFRESH_EN was set."""

    def __init__(self, num_subch):
        self.num_subch = num_subch
        self.reset(None)

    def reset(self, done):
        self.enabled_cycle = None
        self.refi = TIMING_RESET["T_REFI"]
        self.limit = MAX_REFRESH_DEBT
        self.same_bank = False
        self.countable = True
        self.base = list(done) if done is not None else [0] * self.num_subch
        self.stopped = set()

    def ctrl_write(self, value, cycle, done):
        enable = bool(value & CTRL_REFRESH_EN)
        self.same_bank = bool(value & CTRL_REFRESH_SAME_BANK)
        if enable and self.enabled_cycle is None:
            self.enabled_cycle = cycle
            self.base = list(done)
        elif not enable and self.enabled_cycle is not None:
            # Where the interval counter stands after a pause is not specified
            self.countable = False

    def refi_write(self, value):
        if self.enabled_cycle is not None and value != self.refi:
            self.countable = False
        self.refi = value

    def limit_write(self, value):
        self.limit = effective_debt_limit(value & 0xF)

    def ticks(self, cycle):
        """Lowest and highest tick count since the enable. The interval
        counter's phase at the enable is free, so one more tick may have come."""
        if self.enabled_cycle is None:
            return 0, 0
        clocks = 4 * (cycle - self.enabled_cycle)
        return clocks // self.refi, clocks // self.refi + 1

    def account(self, sub, cycle, debt, lost, done):
        """Compare ticks with refreshes seen at the DIMM plus debt and lost
        ticks. A refresh whose debt is already taken may not have reached the
        DIMM yet, so one refresh of slack is allowed below."""
        if not self.countable or sub in self.stopped:
            return None
        refreshed = done - self.base[sub]
        low, high = self.ticks(cycle)
        total = refreshed + debt + lost
        if self.enabled_cycle is None:
            if total:
                return (f"subchannel {sub}: {refreshed} refreshes, debt {debt} and {lost} lost "
                        "ticks with CTRL.REFRESH_EN never set")
            return None
        if not low - 1 <= total <= high:
            return (f"subchannel {sub}: {refreshed} refreshes + debt {debt} + {lost} lost ticks "
                    f"= {total}, but {low} to {high} ticks of T_REFI {self.refi} came in the "
                    f"{cycle - self.enabled_cycle} cycles since CTRL.REFRESH_EN was set")
        return None


class ReferenceModel:
    def __init__(self, num_hosts=16, num_channels=2, queue_depth=32):
        self.num_hosts = num_hosts
        self.num_channels = num_channels
        self.num_subch = SUBCH_PER_CHANNEL * num_channels
        self.registers = RegisterModel(num_hosts, num_channels, queue_depth)
        self.map = AddressMap(num_channels)
        self.pool = PoolTable()
        self.lines = {}
        self.faults = [[] for _ in range(self.num_subch)]
        self.pending = {}
        self.merge_slack = 4096
        self.concurrent_reads = 0
        self.refresh = RefreshModel(self.num_subch)
        self.failure_from = [None] * self.num_subch
        self.failure_seen = [None] * self.num_subch

    # Configuration

    def register_write(self, offset, value, cycle):
        offset &= ~3
        if REG_POOL_EXTENT <= offset < REG_POOL_EXTENT + 4 * POOL_EXTENTS:
            self.pool.write((offset - REG_POOL_EXTENT) // 4, value & 0xCFFFFFFF, cycle)
        elif offset == timing_offset("T_REFI"):
            self.refresh.refi_write(value & 0xFFFF)
        elif offset == REG_REFRESH_DEBT_LIMIT:
            self.refresh.limit_write(value)
        elif REG_MAP_SEL <= offset < REG_MAP_SEL + 32:
            # Every line moves to another DRAM location
            self.map.set_word((offset - REG_MAP_SEL) // 4, value)
            for state in self.lines.values():
                state.forget()

    def line(self, addr):
        state = self.lines.get(addr)
        if state is None:
            state = self.lines[addr] = LineState()
        return state

    def preload(self, addr, data, poisoned=False):
        self.line(addr).set_known(data, poisoned)

    def fault_start(self, sub, cycle):
        self.faults[sub].append([cycle, None])

    def fault_end(self, sub, cycle):
        for window in self.faults[sub]:
            if window[1] is None:
                window[1] = cycle

    def sub_failed(self, sub, cycle):
        """The failure flag of subchannel sub was forced in cycle, so from then
        on its answers may be those of a failed subchannel."""
        self.may_fail(sub, cycle)
        self.refresh.stopped.add(sub)

    def may_fail(self, sub, cycle):
        """Subchannel sub may reach its failed state from cycle on."""
        if self.failure_from[sub] is None or cycle < self.failure_from[sub]:
            self.failure_from[sub] = cycle

    def failure_read(self, sub, cycle):
        """STATUS.SUBCH_FAILED[sub] read set in an access that ended in cycle."""
        if self.failure_from[sub] is None:
            self.failure_from[sub] = cycle
        if self.failure_seen[sub] is None:
            self.failure_seen[sub] = cycle
        # A failed subchannel adds no refresh ticks
        self.refresh.stopped.add(sub)

    def _failed_outcome(self, expectation, cycle):
        """(allowed, required) for the failed-state answer of a request."""
        sub = expectation.sub
        request = expectation.request
        if sub is None or not expectation.normal_possible or self.failure_from[sub] is None:
            return False, False
        allowed = cycle >= self.failure_from[sub]
        seen = self.failure_seen[sub]
        return allowed, seen is not None and request.accept > seen

    def reset(self, cycle):
        """Queued requests are dropped, so any line with a write may hold any
        prefix of its writes."""
        self.pending.clear()
        self.failure_from = [None] * self.num_subch
        self.failure_seen = [None] * self.num_subch
        self.pool.reset()
        self.map = AddressMap(self.num_channels)
        for state in self.lines.values():
            if state.written or state.accesses:
                state.forget()

    # Requests

    def accept(self, request, port, cycle):
        request.accept = cycle
        request.entry_port = port
        outcomes = self.pool.outcomes(request.host, request.addr, request.opcode, cycle)
        normal_possible = True in outcomes
        error_possible = False in outcomes
        access = None
        if normal_possible:
            access = self._record(request, tentative=error_possible)
        expectation = Expectation(
            request=request,
            error_possible=error_possible,
            normal_possible=normal_possible,
            normal_port=self.map.channel(request.addr),
            error_port=port,
            access=access,
            reason=self.pool.reason(request.host, request.addr, request.opcode) if error_possible else None,
            sub=self.map.sub(request.addr),
        )
        self.pending[(request.host, request.tag)] = expectation
        return expectation

    def _record(self, request, tentative):
        state = self.line(request.addr)
        is_write = request.is_write
        partial = request.opcode == Op.WRITE_PARTIAL
        if is_write:
            state.written = True
        access = Access(
            request=request,
            is_write=is_write,
            mask=(request.byte_en & FULL_MASK) if partial else FULL_MASK,
            data=bytes(request.data),
            poison=bool(request.poison) if is_write else False,
            partial=partial,
            sub=self.map.sub(request.addr),
            host=request.host,
            accept=request.accept,
            order=request.order,
            tentative=tentative,
        )
        state.accesses.append(access)
        return access

    def mark_granted(self, host, accepted_before, cycle):
        """Every request of host accepted before accepted_before is known to be
        granted by cycle (HOST_PENDING read zero)."""
        for state in self.lines.values():
            for access in state.accesses:
                if access.host == host and access.accept < accepted_before:
                    if access.done is None or access.done > cycle:
                        access.done = cycle

    def respond(self, expectation, port, kind, status, line, cycle):
        """Check one response against its expectation. Returns problems as text."""
        request = expectation.request
        request.response_cycle = cycle
        request.status = status
        request.line = line
        self.pending.pop((request.host, request.tag), None)
        problems = []
        access = expectation.access
        failed_allowed, failed_required = self._failed_outcome(expectation, cycle)

        # A write to a failed subchannel is answered ERROR on the port of its
        # channel, where a pool error goes back to the port it came in on.
        if status == Status.ERROR and request.is_write and failed_allowed and \
                not (expectation.error_possible and port == expectation.error_port):
            if kind != "nodata" or port != expectation.normal_port:
                problems.append(f"ERROR from a failed subchannel on the {kind} channel of port {port}, "
                                f"expected the no-data channel of port {expectation.normal_port}")
            if access is not None:
                self.line(request.addr).accesses.remove(access)
            return problems

        if status == Status.ERROR:
            if not expectation.error_possible:
                problems.append("ERROR for a request that passes the pool check")
            if kind != "nodata" or port != expectation.error_port:
                problems.append(f"ERROR on the {kind} channel of port {port}, "
                                f"expected the no-data channel of port {expectation.error_port}")
            if access is not None:
                self.line(request.addr).accesses.remove(access)
            return problems

        if failed_required:
            wanted = "ERROR" if request.is_write else "POISON"
            if status != (Status.ERROR if request.is_write else Status.POISON):
                problems.append(f"{self._status_text(status)} from subchannel {expectation.sub} after "
                                f"STATUS.SUBCH_FAILED read set in cycle {self.failure_seen[expectation.sub]}, "
                                f"expected {wanted}")

        if not expectation.normal_possible:
            problems.append(f"{Status(status).name if status in (0, 1) else status} "
                            "for a request that fails the pool check")
            return problems
        if access is not None:
            access.tentative = False
            if access.done is None or access.done > cycle:
                access.done = cycle

        wanted_kind = "nodata" if request.is_write else "data"
        if kind != wanted_kind or port != expectation.normal_port:
            problems.append(f"response on the {kind} channel of port {port}, "
                            f"expected the {wanted_kind} channel of port {expectation.normal_port}")
        if request.is_write:
            if status != Status.OK:
                problems.append(f"write completed with status {status}")
        elif status not in (Status.OK, Status.POISON):
            problems.append(f"read answered with status {status}")
        elif status == Status.POISON and failed_allowed:
            pass
        else:
            problems += self._check_read(access, status, line, cycle)
        self._fold(self.line(request.addr))
        return problems

    @staticmethod
    def _status_text(status):
        try:
            return Status(status).name
        except ValueError:
            return str(status)

    # Read checks

    def _uncorrectable_overlap(self, sub, start, end):
        for window_start, window_end in self.faults[sub]:
            if window_start <= end and (window_end is None or window_end >= start):
                return True
        return False

    def _write_poison(self, access):
        if access.poison:
            return True
        if access.partial:
            for window_start, window_end in self.faults[access.sub]:
                if window_start <= access.accept + self.merge_slack and (
                    window_end is None or window_end >= access.accept
                ):
                    return MAYBE
        return False

    @staticmethod
    def _closure(accesses, ordered=True):
        """Bit i of ancestors[j] is set when access i takes effect before j.
        Accesses are kept in accept order, which is a topological order, so
        one pass is enough unless the list was extended out of order."""
        count = len(accesses)
        ancestors = [0] * count
        for j in range(count):
            second = accesses[j]
            bits = 0
            for i in range(count):
                if i != j and _before(accesses[i], second):
                    bits |= (1 << i) | ancestors[i]
            ancestors[j] = bits
        changed = not ordered
        while changed:
            changed = False
            for j in range(count):
                bits = ancestors[j]
                extra = 0
                rest = bits
                while rest:
                    low = rest & -rest
                    extra |= ancestors[low.bit_length() - 1]
                    rest ^= low
                if extra & ~bits:
                    ancestors[j] = bits | extra
                    changed = True
        return ancestors

    def candidates(self, state, target=None):
        """What a read sees. With target None, a read after every access."""
        nodes = [a for a in state.accesses if not a.tentative]
        loose = [a for a in state.accesses if a.tentative and a.is_write]
        ordered = True
        if target is not None and target not in nodes:
            nodes.append(target)
            ordered = False
        ancestors = self._closure(nodes, ordered)
        if target is None:
            before_read = (1 << len(nodes)) - 1
            after_read = 0
            read_index = None
        else:
            read_index = nodes.index(target)
            before_read = ancestors[read_index]
            after_read = 0
            for i in range(len(nodes)):
                if ancestors[i] >> read_index & 1:
                    after_read |= 1 << i

        writes = []
        for i, access in enumerate(nodes):
            if access.is_write and i != read_index and not after_read >> i & 1:
                writes.append((i, access, self._write_poison(access)))
        definite = [(i, a, p) for i, a, p in writes if before_read >> i & 1]

        byte_sources = []
        for i, access, poison in writes:
            covered = 0
            for k, later, _ in definite:
                if ancestors[k] >> i & 1:
                    covered |= later.mask
            byte_sources.append((access, access.mask & ~covered, poison))
        for access in loose:
            if target is not None and access.host == target.host and access.order > target.order:
                continue
            byte_sources.append((access, access.mask, self._write_poison(access)))
        init_mask = FULL_MASK
        for _, access, _ in definite:
            init_mask &= ~access.mask

        # Poison: a source stays unless a clean full write follows it for sure
        def cleaned(i):
            for k, later, poison in definite:
                if not later.partial and poison is False and (i is None or ancestors[k] >> i & 1):
                    return True
            return False

        def poisoned_after(i):
            for k, later, poison in definite:
                if poison is True and (i is None or ancestors[k] >> i & 1):
                    return True
            return False

        can_poison = False
        can_clean = False
        if True in state.base_poison and not cleaned(None):
            can_poison = True
        if False in state.base_poison and not poisoned_after(None):
            can_clean = True
        for i, access, poison in writes:
            if poison in (True, MAYBE) and not cleaned(i):
                can_poison = True
            if not access.partial and poison is False and not poisoned_after(i):
                can_clean = True
        for access in loose:
            poison = self._write_poison(access)
            if poison in (True, MAYBE):
                can_poison = True
            if not access.partial and poison is False:
                can_clean = True
        return byte_sources, init_mask, can_poison, can_clean

    def _check_read(self, access, status, line, cycle):
        state = self.line(access.request.addr)
        byte_sources, init_mask, can_poison, can_clean = self.candidates(state, access)
        request = access.request
        faulty = self._uncorrectable_overlap(access.sub, request.accept, cycle)
        if status == Status.POISON:
            if can_poison or faulty:
                return []
            return ["POISON for a line that is not poisoned"]
        if not can_clean:
            return ["OK for a line that is poisoned"]
        if line is None:
            return ["OK with a line that holds X or Z"]
        wrong = []
        choices = False
        allowed_of, unknown = self._byte_values(state, init_mask, byte_sources)
        for b in range(LINE_BYTES):
            allowed = allowed_of[b]
            if not unknown >> b & 1 and line[b] not in allowed:
                wrong.append((b, line[b], allowed))
            choices = choices or len(allowed) > 1
        self.concurrent_reads += choices
        if not wrong:
            return []
        first = ", ".join(
            f"byte {b} 0x{v:02x} not in {{{', '.join(f'0x{x:02x}' for x in sorted(a))}}}"
            for b, v, a in wrong[:3]
        )
        return [f"stale or wrong data in {len(wrong)} bytes: {first}"]

    @staticmethod
    def _byte_values(state, init_mask, byte_sources):
        """The values each byte may hold, and a mask of the bytes whose base
        is unknown. Poisoned sources add nothing."""
        empty = frozenset()
        values = []
        unknown = 0
        for b, base in enumerate(state.base_bytes):
            if not init_mask >> b & 1:
                values.append(empty)
            elif base is None:
                values.append(empty)
                unknown |= 1 << b
            else:
                values.append(base)
        for source, mask, poison in byte_sources:
            if poison is True:
                continue
            data = source.data
            while mask:
                low = mask & -mask
                b = low.bit_length() - 1
                mask ^= low
                values[b] = values[b] | {data[b]}
        return values, unknown

    def expected_line(self, addr):
        """The single line a read after every known access must return, or
        None when several are allowed."""
        state = self.line(addr)
        byte_sources, init_mask, can_poison, can_clean = self.candidates(state)
        if can_poison:
            return None
        line = bytearray(LINE_BYTES)
        for b in range(LINE_BYTES):
            allowed = set()
            if init_mask >> b & 1:
                if state.base_bytes[b] is None:
                    return None
                allowed |= state.base_bytes[b]
            for source, mask, poison in byte_sources:
                if mask >> b & 1:
                    allowed.add(source.data[b])
            if len(allowed) != 1:
                return None
            line[b] = allowed.pop()
        return bytes(line)

    # History folding

    def _fold(self, state):
        """Fold answered accesses that come before every other access into the
        base, so the history of a busy line stays short."""
        accesses = state.accesses
        # Fold what was answered before the earliest accept of the rest
        bound = None
        for access in accesses:
            if access.done is None or access.tentative:
                if bound is None or access.accept < bound:
                    bound = access.accept
        while True:
            group = []
            lowest = bound
            for access in accesses:
                if access.done is None or access.tentative:
                    continue
                if bound is None or access.done < bound:
                    group.append(access)
                elif lowest is None or access.accept < lowest:
                    lowest = access.accept
            if lowest == bound:
                break
            bound = lowest
        if not group:
            return
        folded = set(map(id, group))
        state.accesses = group
        byte_sources, init_mask, can_poison, can_clean = self.candidates(state)
        values, unknown = self._byte_values(state, init_mask, byte_sources)
        state.base_bytes = [None if unknown >> b & 1 else values[b] for b in range(LINE_BYTES)]
        state.base_poison = ({True} if can_poison else set()) | ({False} if can_clean else set())
        state.accesses = [a for a in accesses if id(a) not in folded]

    def describe_line(self, addr, limit=8):
        state = self.line(addr)
        known = sum(1 for value in state.base_bytes if value is not None)
        lines = [f"line 0x{addr:x}: base {known}/64 bytes known, poison {sorted(state.base_poison)}"]
        for access in state.accesses[-limit:]:
            done = "open" if access.done is None else f"answered {access.done}"
            lines.append(f"  {access.request} {done}")
        return "\n".join(lines)
