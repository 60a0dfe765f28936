"""Test inputs read from dv/tests/cases."""

import copy
from functools import cache
from pathlib import Path
from typing import NamedTuple

import yaml

from .phy_fields import Cmd

FOLDER = Path(__file__).resolve().parents[2] / "tests" / "cases"

# MAP_SEL fields in order, with the number of DRAM bits each selects
MAP_LAYOUT = (("channel", 1), ("subchannel", 1), ("bank_group", 3), ("bank", 2), ("row", 16),
              ("column", 7))


class InitEntry(NamedTuple):
    command: Cmd
    bg: int
    bank: int
    mr_addr: int
    mr_op: int
    wait: int


class Extent(NamedTuple):
    index: int
    base: int
    limit: int
    host: int
    read_only: bool = False


@cache
def _load(kind):
    path = FOLDER / f"{kind}.yaml"
    with path.open() as handle:
        return yaml.safe_load(handle)


def _named(kind, name):
    inputs = _load(kind)
    if name not in inputs:
        raise KeyError(f"{kind}.yaml holds no input named {name}")
    return copy.deepcopy(inputs[name])


def timing(name):
    """Timing registers by name, in nCK."""
    return dict(_named("timing", name))


def init_table(name):
    rows = _named("init_tables", name)
    for row in rows:
        if len(row) != len(InitEntry._fields):
            raise ValueError(f"init table {name}: entry {row} needs {len(InitEntry._fields)} fields")
    return tuple(InitEntry(Cmd[row[0]], *row[1:]) for row in rows)


def address_map(name):
    """MAP_SEL selects of every field, in field order."""
    fields = _named("address_maps", name)
    if set(fields) != {field for field, _ in MAP_LAYOUT}:
        raise ValueError(f"address map {name} has fields {sorted(fields)}")
    selects = []
    for field, width in MAP_LAYOUT:
        if len(fields[field]) != width:
            raise ValueError(f"address map {name}: {field} needs {width} selects")
        selects += fields[field]
    return tuple(selects)


def extents(name, num_hosts=None):
    """The extent writes of a table, for the hosts that the build has when
    num_hosts is given."""
    rows = [Extent(*row) for row in _named("extents", name)]
    return tuple(row for row in rows if num_hosts is None or row.host < num_hosts)


def faults(name):
    return _named("faults", name)


class StreamStart(NamedTuple):
    granules: int
    lines: tuple


def stream_starts(name, build, num_hosts):
    """Start lines of each host's streams on a build: a read and a write line
    offset in the host's own granule, or one line address of a single
    stream, where each host owns granules granules (1 unless given)."""
    builds = _named("stream_starts", name)
    if build not in builds:
        raise KeyError(f"stream start state {name} has no lines for the {build} build")
    state = builds[build]
    rows = state["lines"]
    if len(rows) != num_hosts or not all(isinstance(row, int) or len(row) == 2 for row in rows):
        raise ValueError(f"stream start state {name}: the {build} build needs one line or a read and "
                         f"a write line for each of {num_hosts} hosts")
    return StreamStart(state.get("granules", 1), tuple(row if isinstance(row, int) else tuple(row) for row in rows))
