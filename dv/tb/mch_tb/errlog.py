"""Reference model of the patrol scrubber, the error log and the interrupt."""

from dataclasses import dataclass, field

from . import rs
from .model import (
    MAP_BANK,
    MAP_BG,
    MAP_CHANNEL,
    MAP_COL,
    MAP_FIELDS,
    MAP_ROW,
    MAP_SUBCH,
    SUBCH_PER_CHANNEL,
)
from .phy_fields import Cmd

# Registers
REG_IRQ_STATUS = 0x000C
REG_IRQ_ENABLE = 0x0010
REG_REFRESH_LOST = 0x0030
REG_FAILED_CHIP = 0x0040
REG_RECORD_STATUS = 0x0060
REG_RECORD_INFO = 0x0064
REG_RECORD_ADDR = 0x0068
REG_RECORD_SYNDROME = 0x006C
REG_RECORD_POP = 0x0070
REG_EVENT_OVERFLOW = 0x0074
REG_ERROR_THRESHOLD = 0x0078
REG_RECORD_LINE_LO = 0x007C
REG_SCRUB_CTRL = 0x0080
REG_SCRUB_PERIOD = 0x0084
REG_SCRUB_ROWS = 0x0088
REG_SCRUB_COUNT = 0x0090
REG_RECORD_LINE_HI = 0x00A0
REG_CHIP_ERRORS = 0x0400

IRQ_PHY_ERROR = 1 << 0
IRQ_RECORD = 1 << 1
IRQ_CHIP_FAILED = 1 << 2
IRQ_SUBCH_FAILED = 1 << 3
IRQ_ROW_HAMMER = 1 << 4
IRQ_REFRESH_LOST = 1 << 5
IRQ_ALL = 0x3F

FAILED_VALID = 1 << 4
RECORD_DEPTH = 32
EVENT_FIFO_DEPTH = 4
THRESHOLD_RESET = 16
SCRUB_PERIOD_RESET = 128
SCRUB_ROWS_RESET = 0xFFFF << 16

KIND_CORRECTED = 0
KIND_UNCORRECTABLE = 1
KIND_ROW_HAMMER = 2
KIND_REPLAY_FAILURE = 3
KIND_PHY_DATA = 4
SOURCE_HOST = 0
SOURCE_MERGE = 1
SOURCE_SCRUB = 2
SOURCE_COMMAND = 3

LINE_BITS = 34
LINE_HI_BITS = 2

COLUMNS = 128
BANK_GROUPS = 8
BANKS = 4


def chip_errors_offset(sub, chip):
    return REG_CHIP_ERRORS + 64 * sub + 4 * chip


def scrub_rows_word(first, last):
    return (first & 0xFFFF) | (last & 0xFFFF) << 16


def log_registers(num_subch):
    """Offset to (reset value, writable bits, access) of the scrub, log and
    interrupt registers of a build."""
    table = {
        REG_IRQ_STATUS: (0, 0, "W1C"),
        REG_IRQ_ENABLE: (0, IRQ_ALL, "RW"),
        REG_RECORD_STATUS: (0, 0, "RO"),
        REG_RECORD_INFO: (0, 0, "RO"),
        REG_RECORD_ADDR: (0, 0, "RO"),
        REG_RECORD_SYNDROME: (0, 0, "RO"),
        REG_RECORD_LINE_LO: (0, 0, "RO"),
        REG_RECORD_LINE_HI: (0, 0, "RO"),
        REG_RECORD_POP: (0, 0, "WO"),
        REG_EVENT_OVERFLOW: (0, 0, "RO"),
        REG_ERROR_THRESHOLD: (THRESHOLD_RESET, 0xFFFF, "RW"),
        REG_SCRUB_CTRL: (0, 0x1, "RW"),
        REG_SCRUB_PERIOD: (SCRUB_PERIOD_RESET, 0xFFFFFF, "RW"),
        REG_SCRUB_ROWS: (SCRUB_ROWS_RESET, 0xFFFFFFFF, "RW"),
    }
    for sub in range(num_subch):
        table[REG_FAILED_CHIP + 4 * sub] = (0, 0x1F, "RW")
        table[REG_SCRUB_COUNT + 4 * sub] = (0, 0, "RO")
        for chip in range(rs.NUM_CHIPS):
            table[chip_errors_offset(sub, chip)] = (0, 0, "CLEAR")
    return table


def unmapped_log_offsets(num_subch):
    offsets = [REG_CHIP_ERRORS + 4 * rs.NUM_CHIPS, REG_CHIP_ERRORS + 60, 0x008C, 0x00A4]
    for sub in range(num_subch, 4):
        offsets += [REG_FAILED_CHIP + 4 * sub, REG_SCRUB_COUNT + 4 * sub, chip_errors_offset(sub, 0)]
    return offsets


# Records

@dataclass(frozen=True)
class Record:
    kind: int
    source: int
    sub: int
    chip: int
    host: int
    codeword: int
    bg: int
    bank: int
    row: int
    col: int
    s0: int
    s1: int
    line: int = 0

    @property
    def location(self):
        return (self.bg, self.bank, self.row, self.col)

    def __str__(self):
        return (f"kind {self.kind} source {self.source} subchannel {self.sub} chip {self.chip} "
                f"host {self.host} bg {self.bg} bank {self.bank} row 0x{self.row:x} col {self.col} "
                f"line 0x{self.line:x} codeword {self.codeword} S0 0x{self.s0:02x} S1 0x{self.s1:02x}")


def unpack_record(info, addr, syndrome, line_lo=0, line_hi=0):
    if not info >> 31 & 1:
        return None
    return Record(
        kind=info & 0x7,
        source=info >> 4 & 0x3,
        sub=info >> 8 & 0x3,
        chip=info >> 12 & 0xF,
        host=info >> 16 & 0xF,
        codeword=info >> 24 & 0x7,
        col=addr & 0x7F,
        row=addr >> 7 & 0xFFFF,
        bank=addr >> 23 & 0x3,
        bg=addr >> 25 & 0x7,
        s0=syndrome & 0xFF,
        s1=syndrome >> 8 & 0xFF,
        line=line_lo & 0xFFFFFFFF | (line_hi & ((1 << LINE_HI_BITS) - 1)) << 32,
    )


@dataclass(frozen=True)
class Finding:
    """What the decoder makes of one burst read from the DRAM, when it is an
    event: kind, chip and the syndromes of the first codeword that has any."""
    kind: int
    chip: int
    codeword: int
    s0: int
    s1: int


def classify(burst, failed_chip=None):
    """The event a burst gives, or None for a clean, host-poisoned or erased line."""
    decoded = rs.decode_burst(burst, failed_chip)
    if decoded.status in (rs.LineStatus.CLEAN, rs.LineStatus.POISON):
        return None
    if decoded.status == rs.LineStatus.CORRECTED:
        if failed_chip is not None:
            # Any correction in erasure mode is confined to the failed chip
            return None
        kind, chip = KIND_CORRECTED, decoded.chip
    else:
        kind, chip = KIND_UNCORRECTABLE, 0
    syndrome = rs.syndromes(rs.burst_to_symbols(burst))
    for codeword in range(rs.CODEWORDS):
        s0, s1 = int(syndrome[codeword, 0]), int(syndrome[codeword, 1])
        if s0 or s1:
            return Finding(kind, chip, codeword, s0, s1)
    raise AssertionError("an event without a nonzero syndrome")


def record_matches(record, finding):
    return (record.kind, record.chip, record.codeword, record.s0, record.s1) == (
        finding.kind, finding.chip, finding.codeword, finding.s0, finding.s1)



def match_records(records, candidates, sub_filter=None):
    """Check records against the events seen at the DIMMs. candidates is a list
    of (access, findings, sources, hosts) in the order of the RDs, where
    findings holds None when the RD may also not be an event. Records of one
    subchannel keep the order of its events, and only an RD that may not be
    an event can be skipped. Returns the problems as text."""
    problems = []
    position = {}
    for record in records:
        if sub_filter is not None and record.sub not in sub_filter:
            problems.append(f"record from subchannel {record.sub}: {record}")
            continue
        index = position.get(record.sub, 0)
        while True:
            if index >= len(candidates):
                problems.append(f"record matches no event: {record}")
                break
            access, findings, sources, hosts = candidates[index]
            index += 1
            if access.sub != record.sub:
                continue
            found = [f for f in findings if f is not None and record_matches(record, f)]
            if found and access.location == record.location and record.source in sources \
                    and (record.host == 0 if record.source == SOURCE_SCRUB else record.host in hosts):
                break
            if None in findings:
                continue
            problems.append(f"record {record} does not match the next event of its subchannel, "
                            f"RD of {access.location} in cycle {access.cycle} with {findings}, "
                            f"sources {sorted(sources)}, hosts {sorted(hosts)}")
            break
        position[record.sub] = index
    return problems


# Address map inverse and the scrub walk

def dram_to_line(selects, num_channels, sub, bg, bank, row, col):
    """Line address that the map sends to this DRAM location. Fields whose
    select reads as zero must be zero."""
    channel, subch = divmod(sub, SUBCH_PER_CHANNEL)
    fields = [(MAP_SUBCH, 1, subch), (MAP_BG, 3, bg), (MAP_BANK, 2, bank), (MAP_ROW, 16, row),
              (MAP_COL, 7, col)]
    if num_channels > 1:
        fields.append((MAP_CHANNEL, 1, channel))
    addr = 0
    for first, count, value in fields:
        for bit in range(count):
            select = selects[first + bit]
            if select < 34:
                addr |= (value >> bit & 1) << select
            elif value >> bit & 1:
                raise ValueError(f"map field {first + bit} reads as zero")
    return addr


def dram_bits(num_channels, sub, bg, bank, row, col):
    """Value of every map field's DRAM bit at this location, None for the
    channel field of a one-channel build, which selects nothing."""
    channel, subch = divmod(sub, SUBCH_PER_CHANNEL)
    values = [channel if num_channels > 1 else None, subch]
    for count, value in ((3, bg), (2, bank), (16, row), (7, col)):
        values += [value >> bit & 1 for bit in range(count)]
    assert len(values) == MAP_FIELDS
    return values


def record_line(selects, num_channels, sub, bg, bank, row, col):
    """Line address of an error record. Line bit i comes from the lowest
    field that selects i and is 0 where no field does, so on a map that is
    not one-to-one it can differ from every line that reaches the location."""
    values = dram_bits(num_channels, sub, bg, bank, row, col)
    line = 0
    for bit in range(LINE_BITS):
        for field_index, value in enumerate(values):
            if value is not None and selects[field_index] == bit:
                line |= value << bit
                break
    return line


def selected_bits(selects, num_channels):
    """Mask of the line bits that some field selects."""
    mask = 0
    for field_index, select in enumerate(selects[:MAP_FIELDS]):
        if select < LINE_BITS and (field_index != MAP_CHANNEL or num_channels > 1):
            mask |= 1 << select
    return mask


def granule_row(selects, granule, offset):
    """A row whose lines lie in granule, offset in the row bits below it."""
    row = offset
    for bit in range(16):
        select = selects[MAP_ROW + bit]
        if 22 <= select < 34:
            row = row & ~(1 << bit) | (granule >> (select - 22) & 1) << bit
    return row


def walk_position(index, first_row, last_row):
    """DRAM location (bg, bank, row, col) of the index-th scrub after reset."""
    per_row = COLUMNS * BANK_GROUPS * BANKS
    rows = last_row - first_row + 1
    row = first_row + (index // per_row) % rows
    inside = index % per_row
    return (inside // COLUMNS) % BANK_GROUPS, inside // (COLUMNS * BANK_GROUPS), row, inside % COLUMNS


# DRAM traffic as the DIMM models see it

@dataclass
class DramAccess:
    sub: int
    command: str
    clock: int
    cycle: int
    location: tuple
    burst: tuple | None = None
    findings: dict = field(default_factory=dict, repr=False)

    def finding(self, failed_chip=None):
        if failed_chip not in self.findings:
            self.findings[failed_chip] = classify(self.burst, failed_chip)
        return self.findings[failed_chip]


class DramTap:
    """Keeps every RD and WR that reaches a DIMM model, with the burst that the
    DIMM returned for a RD. It wraps the models' own methods, so their checks
    are unchanged."""

    def __init__(self, env):
        self.env = env
        self.accesses = []
        for dimm in env.dimms:
            self._attach(dimm)

    def _attach(self, dimm):
        tap = self
        column = dimm._column
        schedule_read = dimm._schedule_read
        pending = {}

        def tapped_column(clock, command, record):
            row = dimm.open_rows.get((command.bg, command.bank))
            access = DramAccess(dimm.index, "RD" if command.cmd == Cmd.RD else "WR", clock,
                                tap.env.cycle, (command.bg, command.bank, row, command.col))
            pending["access"] = access
            tap.accesses.append(access)
            column(clock, command, record)

        def tapped_read(clock, text, burst, fault=None):
            access = pending.pop("access", None)
            if access is not None:
                access.burst = tuple(burst)
            schedule_read(clock, text, burst, fault)

        dimm._column = tapped_column
        dimm._schedule_read = tapped_read

    def mark(self):
        return len(self.accesses)

    def since(self, mark=0, sub=None, command=None, location=None):
        return [a for a in self.accesses[mark:]
                if (sub is None or a.sub == sub) and (command is None or a.command == command)
                and (location is None or a.location == location)]

    def events(self, mark=0, sub=None, failed_chip=None):
        """RDs since mark that are events, with their findings."""
        found = []
        for access in self.since(mark, sub, "RD"):
            finding = access.finding(failed_chip(access) if callable(failed_chip) else failed_chip)
            if finding is not None:
                found.append((access, finding))
        return found


class LogReader:
    """Register access to the log through the environment's APB master.
    Every record read is checked for its line address against the map that
    the reader is given, by default the model's current one. Problems are
    raised at once, or kept in problems when a list is given."""

    def __init__(self, env, problems=None):
        self.env = env
        self.problems = problems

    def _problem(self, text):
        if self.problems is None:
            raise AssertionError(text)
        self.problems.append(text)

    def expected_line(self, record, selects=None):
        if selects is None:
            selects = self.env.model.map.selects
        return record_line(selects, self.env.num_channels, record.sub, record.bg, record.bank,
                           record.row, record.col)

    async def _read_line_word(self, offset, name):
        access = await self.env.apb.read(offset)
        if access.slverr:
            self._problem(f"{name} (0x{offset:04x}) answered with pslverr")
            return 0
        return access.rdata

    async def record_status(self):
        word = await self.env.read(REG_RECORD_STATUS)
        return word & 0x3F, word >> 16 & 0xFFFF

    async def head(self, selects=None):
        """The oldest record, with selects the map in force when it entered
        the queue."""
        info = await self.env.read(REG_RECORD_INFO)
        addr = await self.env.read(REG_RECORD_ADDR)
        syndrome = await self.env.read(REG_RECORD_SYNDROME)
        line_lo = await self._read_line_word(REG_RECORD_LINE_LO, "RECORD_LINE_LO")
        line_hi = await self._read_line_word(REG_RECORD_LINE_HI, "RECORD_LINE_HI")
        record = unpack_record(info, addr, syndrome, line_lo, line_hi)
        if record is None:
            if line_lo or line_hi:
                self._problem(f"RECORD_LINE_LO 0x{line_lo:08x} and RECORD_LINE_HI 0x{line_hi:08x} "
                              "with the record queue empty")
            return info, record
        if line_hi >> LINE_HI_BITS:
            self._problem(f"RECORD_LINE_HI 0x{line_hi:08x} has bits above 1 set")
        expected = self.expected_line(record, selects)
        if record.line != expected:
            self._problem(f"record {record}: line address 0x{record.line:x}, expected 0x{expected:x} "
                          "from its DRAM address")
        return info, record

    async def pop_all(self, limit=RECORD_DEPTH + 1, selects=None):
        records = []
        for _ in range(limit):
            info, record = await self.head(selects)
            if record is None:
                assert info == 0, f"RECORD_INFO 0x{info:08x} with VALID clear"
                break
            records.append(record)
            await self.env.write(REG_RECORD_POP, 1)
        return records

    async def chip_errors(self, sub):
        return [await self.env.read(chip_errors_offset(sub, chip)) for chip in range(rs.NUM_CHIPS)]

    async def failed_chip(self, sub):
        word = await self.env.read(REG_FAILED_CHIP + 4 * sub)
        return (word & 0xF) if word & FAILED_VALID else None

    async def scrub_counts(self):
        return [await self.env.read(REG_SCRUB_COUNT + 4 * sub) for sub in range(self.env.num_subch)]

    async def event_overflow(self):
        word = await self.env.read(REG_EVENT_OVERFLOW)
        return [word >> (8 * sub) & 0xFF for sub in range(self.env.num_subch)]

    async def start_scrub(self, period, first_row, last_row):
        await self.env.write(REG_SCRUB_PERIOD, period)
        await self.env.write(REG_SCRUB_ROWS, scrub_rows_word(first_row, last_row))
        await self.env.write(REG_SCRUB_CTRL, 1)

    async def stop_scrub(self):
        await self.env.write(REG_SCRUB_CTRL, 0)
