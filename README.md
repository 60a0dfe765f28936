# Machala-MC

Machala-MC is a two-channel DDR5-3200 memory controller for a pooled-memory
CXL device. It serves up to 16 hosts, checks every request against a 64-extent
pool table, and protects each 64-byte line with Reed-Solomon chipkill that
corrects any one failed x4 chip. It is written in SystemVerilog and runs on one
400 MHz clock, one quarter of the DRAM clock.

```
 port 0 ─► ingress 0 ──┐                     ┌─► subchannel 0 ─► PHY 0
 (pool check, map,     ├─► arbiter ch 0 ─────┤
  32 slots, credits)   │   (DWRR, caps, age) └─► subchannel 1 ─► PHY 1
 port 1 ─► ingress 1 ──┤
                       └─► arbiter ch 1 ─────┬─► subchannel 2 ─► PHY 2
                                             └─► subchannel 3 ─► PHY 3
 response 0/1 ◄── data (reads) and no-data (completions, errors) channels
 APB ─► registers ─► configuration of every unit

 subchannel: read/write queues ─► scheduler + timing tracker ─► PHY sequencer
             refresh engine ──────┘                              │
             write buffer, merge, RS encoder ─► write data ──────┤
             read return ◄─ RS decoder ◄─ syndromes ◄─ read data ◄┘
```

## Features

- One request port per channel with per-host credits, a data response channel
  and a no-data response channel per port.
- Pool check against 64 extents (unbound host, outside all extents, write to a
  read-only extent) with error responses that never reach DRAM, and a
  per-host pending count for safe reassignment of an extent.
- Programmable address map for channel, subchannel, bank group, bank, row and
  column bits.
- Host arbiter per channel over a request list per host and subchannel, in
  two registered stages: aged list heads first in round robin, then
  deficit-weighted round robin per queue, with per-host caps on each queue
  and a derived age bound.
- 32 read and 32 write entries per subchannel, same-line ordering with
  forwarding from the write buffer, read-modify-write merging of partial
  writes, and writes held until older reads of their line have retired.
- Scheduler per subchannel: first-ready first-come with an age cap across both
  queues, bank-group interleaving, write drain with watermarks, a change of
  mode only once the rows just opened for the side being left are used, two
  commands per cycle in four DRAM-clock slots, and a tracker for every timing
  register.
- All-bank and same-bank refresh with postponement up to a debt of eight,
  payback when idle, and forced refreshes at the limit that close their banks
  even under a stream of row hits. New ACTs to those banks are held from
  shortly before a forcing tick, by a lead taken from `T_RCD`, and to the
  rest of a forced same-bank round until it is done. No tick is dropped when
  the limit is lowered, and a tick that finds the debt at eight is counted.
- An ACT and a PRE placed together in a cycle without a column command.
- RS(10,8) over GF(2^8) per chip: four codewords per cycle, single-chip
  correction with the same latency as a clean line, erasure decoding of a
  failed chip with detection of a second one, and a poison pattern that stays
  uncorrectable with any stuck chip.
- Patrol scrub per subchannel at a programmed period over a programmed row
  range, through the write queue's reserved entry: corrected lines are
  written back, clean lines are left alone, and host requests to the line
  behave as if the scrub were absent. Scrubs fall due on a fixed schedule
  and go ahead of host traffic once placed. A scrub still unplaced when the
  next one falls due holds back every host request to its subchannel and is
  placed within four cycles, and `STATUS.SCRUB_BUSY` shows a scrub in
  progress. A row that a change of `SCRUB_ROWS` leaves outside the range is
  finished, and the walk then goes on at the range's first row.
- Error log: per-chip corrected-error counters that mark a chip failed at a
  threshold, event FIFOs per subchannel, and a 32-entry record queue
  (kind, source, subchannel, DRAM address, line address, chip, syndromes,
  host) read over APB, with interrupt sources for records, a failed chip, PHY errors, lost
  refresh ticks, row-hammer events and a failed subchannel.
- Init table played by each subchannel after the PHY reports init complete.
- Timing register writes while the controller runs: the register file flags
  a timing write from its APB setup phase, and each subchannel then places
  nothing until the largest new distance has passed (124 cycles at the reset
  values), so every command keeps the new distances, also from commands
  driven before the write. Recovery steps after such a write wait for every
  new distance.
- Command parity alerts: every command stays in a 64-entry replay window
  until it retires. On an alert the subchannel stops, precharges, reopens
  the banks of the window's start, replays the unretired commands at their
  first spacing and closes again, with every timing kept. Normal traffic
  stops while more than 56 commands are in the window. A RD whose beats go
  missing or arrive out of place is replayed the same way and logged as a
  PHY data error, so no read waits for ever on its beats. A retry limit and
  a stuck-alert time-out fail the subchannel, which then answers its reads
  POISON and its writes ERROR and frees its entries, every read within
  `QUEUE_DEPTH` + 39 counted cycles of the failure or of its grant, while
  the other subchannels keep their service.
- Row-hammer tracking: a space-saving table of `RH_ENTRIES` rows per bank in
  the register-file macros, hot rows held from their next ACT until an RFM
  of their bank, a record of kind row hammer with the host, and a rolling
  activation count per bank that asks for RFMs and holds ACTs at its
  maximum. An RFM holds new ACTs to its banks at once and closes them only
  after a lead, so the row whose ACT asked for it gets its RD or WR first.

The interface is specified in `doc/interface.rst`, the inner design in
`doc/design.rst`, the tests in `doc/test_plan.rst`, and the review findings in
`doc/design_review.rst`. The software register header is `sw/mch_regs.h`.

The tests' own inputs (the timing sets, the init tables, the address maps,
the pool extents and the fault campaigns) are data files in
`dv/tests/cases/`, read by the testbench through `dv/tb/mch_tb/cases.py`. No
test input is taken from elsewhere, so there is no `dv/tests/fixtures/`.

## Release

This tree is not a release. Release 1.0 is commit fcfd531. Since then,
faults found from the ports were mended, among them two hangs in which an
RFM closed the row whose own ACT had asked for it, the layout constraints
gained port loads, input edges and a wire allowance, a timing write now
keeps every new distance, a failed subchannel takes back a forward that
still waits for a return slot, an aged RD or merge read at the head no
longer leaves the rows just opened for WRs to a forced refresh, a row opened
for a WR as the mode turns to reads is no longer left to one either, and an
aged WR at the head keeps its bound at a long `T_RTW`. Listed cases still
count rows closed unused by a forced refresh, all of them rows whose column
command other traffic kept back, which the Refresh rule excuses. The tree
misses the patrol scrub target under load with and without refresh, and the
Interface Specification sets no least `T_RTW` for a `T_CL` (see Known
issues). The release checks below ran on this tree:

| Check | Result | Make target |
| --- | --- | --- |
| Synthesis of the full default build at 400 MHz, slow corner | meets, worst slack +32.8 ps | `make synth` |
| Layout of all seven units at WC and BC | every net routed, no DRC, worst setup +90.3 ps, worst hold +9.2 ps | `make pnr` |
| Routed netlists against their RTL | every unit proved equal (exit 0) | `make equiv` |
| Synthesized small top | leaves reset from X with every control output known, and passes the stuck-chip case | `make gate` |
| Line, branch and cover-point coverage | 99.4% of lines, 98.9% of branches, 64 of 64 cover points | `make coverage` |
| CI on two cores, fresh clone, empty `HOME` | passes, 81.0 minutes | `.ci/run` under `taskset -c 0,1` |

## Build and test

| Command | What it does |
| --- | --- |
| `make test` | Unit and top-level tests, each top-level case from a random start state of its own (the CI test command) |
| `make lint` | Verilator `-Wall` and slang on the default build and the small end of every parameter |
| `make elab` | Synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make mutants` | The enabled planted faults of `dv/mutants.tsv`, each against its test |
| `make model` | The Murphi ordering models (outside CI, needs `rumur`) |
| `make formal` | The SymbiYosys proofs of `formal/`, two tasks at a time in CI, see `formal/README.rst` |
| `make synth` | Synthesis of the full default build with its timing report |
| `make coverage` | Every cocotb case of `make test` in Verilator with line, branch and cover-point coverage of `rtl/` (outside CI) |

`.ci/run` installs the Python packages and runs lint, elab, mutants, formal
and test.
The simulator, synthesis and equivalence tools are called only from
`tools/`, whose README gives their versions and which tool runs each step.

## Measured results

Figures from the default build (16 hosts, two channels, depth 32, tracker
16), each top-level case from its own random start state, with the test
that measured each. `make test` runs them all.

| Target | Requirement | Measured | Make target and test |
| --- | --- | --- | --- |
| Data-bus utilization, 2:1 sequential traffic from 16 hosts, refresh and row-hammer tracking on, one bank per stream (the test plan's map) | at least 80% | 90.6% | `make test`, `top_default.test_target_utilization` |
| The same with patrol scrub on at its reset period of 128 | at least 80% | 89.0%, 127 scrubs in 4,000 cycles | `make test`, `top_default.test_target_utilization_scrub` |
| The same traffic under the reset address map | none, for comparison | 39.3% | `make test`, `top_default.test_target_utilization_reset_map` |
| Fairness, one host offering eight times its share, row-hammer tracking on | every other host at least 90% of its weighted bandwidth, worst read under 2 us (800 cycles) | 97.1%, worst read 255 cycles (0.64 us) | `make test`, `top_default.test_target_fairness` |
| The same with patrol scrub on at its reset period | as above | 98.8%, worst read 442 cycles (1.11 us) | `make test`, `top_default.test_target_fairness_scrub` |
| Correction cost | at most 8 cycles, no stall | 0 cycles (median 33 cycles clean and corrected) | `make test`, `top_default.test_stuck_chip_correction` |
| Two-chip detection, model, 100,000 bursts | at least 99.9% uncorrectable | 100.000% | `make test`, `two_chip_campaign` |
| Two-chip detection, decoder RTL, 1,000 bursts | at least 99.9% uncorrectable | 100.0% (1,000 of 1,000) | `make test`, `rs_decoder.test_two_chip_detection` |
| Full refresh debt during a read burst from all hosts | worst read under 2 us | 577 cycles (1.44 us) | `make test`, `top_default.test_dr12_refresh_debt_read_burst` |
| One host hammering one row (limit 8) while the others stream | every other host at least 90% of its weighted bandwidth, worst read under 2 us | 101.3%, 266 cycles, at most 8 ACTs to the row between RFMs | `make test`, `rowhammer_default.test_one_host_hammers_one_row` |
| Failed subchannel (stuck alert, retry limit), forced refreshes every 400 cycles | worst read of the serving subchannels under 800 cycles | 670 (stuck alert) and 668 (retry limit) cycles, 278 and 277 at the small build | `make test`, `sub_failed_default` and `sub_failed_small`: `test_failed_by_stuck_alert`, `test_failed_by_retry_limit` |
| Read bound of a failed subchannel, queue full at F and reads still arriving | every read within `QUEUE_DEPTH` + 39 counted cycles of F or of its grant (71 at depth 32, 47 at depth 8) | 53 for reads queued at F and 54 for reads arriving after it (default build), 29 and 30 (small build) | `make test`, `sub_failed_default`, `sub_failed_small` |
| Host arbiter age bound, `ARB_AGE_LIMIT` 8, with the conditions of the Interface Specification held | grant within `ARB_AGE_LIMIT` + 4 + 2 x `NUM_HOSTS` cycles of acceptance (44 at 16 hosts, 20 at 4 hosts) | granted at most 27 cycles after acceptance at 16 hosts, 7 at 4 hosts, and proved at two hosts and four slots | `make test`, `arbiter_default.test_arb_age_bound`, `arbiter_d8.test_arb_age_bound`; `make formal`, `arbiter_age_prove` |
| Patrol scrub at a period of 64 under 16 streaming hosts, refresh off, every window of 2,500 cycles of four after the first 2,000 | at least 2,500 / 64 - 1 scrubs per subchannel in every window | missed: worst window 21 scrub RDs on the default build at the start state `scrub_period_worst`, 38 from a random start; 38 at the small build's `scrub_period_worst`, 39 from a random start | `make test`, `scrub_log_default` and `scrub_log_small`: `test_scrub_period_under_load_worst`, `test_scrub_period_under_load` |
| The same with refresh on | as above | missed, with the same counts as with refresh off at `scrub_period_worst` (21 and 38); from the three random start states 38, 35 and 35 on the default build and 38, 39 and 38 on the small build | `make test`, `scrub_log_default` and `scrub_log_small`: `test_scrub_period_every_window_with_refresh_worst`, `test_scrub_period_every_window_with_refresh`, `_g`, `_l` |
| Row hits on one subchannel | one column command every two cycles | 0.500 per cycle, data bus 100% busy | `make test`, `scheduler_d32.test_row_hit_stream_reads` |
| Timing at 400 MHz, ASAP7 slow corner, before placement | no negative slack | met: worst slack +32.8 ps, in the read queue's forward pick | `make synth` |
| Line and branch coverage of `rtl/` | 90% each | 99.4% of lines and 98.9% of branches, 64 of 64 cover points (see Coverage) | `make coverage` |
| Layout at both corners | every net routed, no DRC, no negative slack | all seven units pass at WC and BC, worst setup +90.3 ps and worst hold +9.2 ps (see Layout and sign-off) | `make pnr` |
| CI on two cores, fresh clone, empty `HOME` | under 100 minutes | 81.0 minutes | `.ci/run` under `taskset -c 0,1` |

The `make test` figures come from the CI run of this tree, each top-level
case from its own random start state. That run of `.ci/run` went under
`taskset -c 0,1` on a fresh clone with an empty `HOME`, while equivalence,
the gate-level checks, coverage and two traces of test cases ran on the
machine's other six cores. In it 686 cases passed and the 20 listed
cases failed as listed, in 437 jobs. Of its 81.0 minutes, lint, elab and
mutants took 393 s, the formal proofs 191 s and the tests 4,270 s. Commits after that run change documents, and three shared test helpers that replaced repeated code; the 80 cases of the four entries that use them were run again and printed the same figures. Each
case has a fixed start state and stimulus. The
RAM wrapper builds the ingress copies and the write buffers from the PDK's
1R1W register-file macros.

## Layout and sign-off

The default build is about 1.42 million cells, far too large to lay out in
one piece here, so we lay it out unit by unit: the six units of the channel
and subchannel logic and the refresh tick that the top feeds to every
subchannel. Every unit comes from the same `syn/config.mk` and
`syn/mch_top.sdc`, with the top module and its parameters as variables.
Every unit is laid out at the default build's parameters, including the
subchannel at `QUEUE_DEPTH` 32 and `RH_ENTRIES` 16. We chose single units
over a hand-written wrapper of the channel logic because it needs no new RTL
and survives changes to the arbiter's ports.

| Command | What it does |
| --- | --- |
| `make pnr` | Synthesis and layout of each unit on ASAP7 in the stock OpenROAD flow, two units at a time on `NUM_CORES` (3) cores each, then `scripts/pnr_report.py` |
| `make equiv` | Each routed netlist against its RTL at the parameters it was laid out at, the subchannel in two steps |
| `make equiv-synth` | The layout's synthesis of each unit alone, and that netlist against its RTL, before layout |
| `make gate` | Synthesis of the small top, made again only when the RTL or the SDC changes, then the reset-from-X test and the stuck-chip test on the netlist (`GATE_CASES` picks the cases) |

`make pnr PNR_UNITS=mch_response` lays out one unit, and
`PNR_PARAMS_<unit>` sets a unit's parameters as name and value pairs (for
example `PNR_PARAMS_mch_subchannel="QUEUE_DEPTH 8 RH_ENTRIES 4"`). None of
these runs in CI. `tools/README.rst` tells which tool runs each step.

The clock is 400 MHz, with a minimum and a maximum delay on every port. The
SDC gives the reason for each figure.

| Figure | Value | Reason |
| --- | --- | --- |
| Setup uncertainty | 100 ps | Jitter between consecutive edges, and the skew between two units' leaves at the top, which neither unit's layout sees |
| Hold uncertainty | 30 ps | The same skew between units. Hold compares an edge with itself, so jitter drops out |
| Top-level wire | at most 100 um, 17.3 fF, 30 ps | The wire between two units' pins, which the top's floorplan must keep to this length |
| Input maximum delay | 1,000 ps | The neighbour's part of a path into the unit, which includes the wire's 30 ps |
| Output maximum delay | 1,430 ps | The cycle less the setup uncertainty less the input maximum, plus the wire's 30 ps, so the unit keeps 970 ps and the two units' parts of a path with the wire add up to 2,400 ps |
| Input minimum delay | 45 ps | A unit holds each output for 45 ps after the edge, and its neighbour counts on that |
| Output minimum delay | -15 ps | The hold uncertainty less those 45 ps. The wire can only lengthen a hold path |
| Output load | 17.81 fF | The wire and the neighbour's port buffer (a BUFx2) |
| Input transition | 140 ps maximum, 45 ps minimum | The edge of a neighbour's BUFx2 at the far end of the wire, at the slow and the fast corner |
| Reset maximum delay | 1,150 ps | A release register (150 ps) and 1,000 ps for a buffer tree at the top to the units' reset pins. The unit keeps 1,250 ps for its own tree and the recovery time |
| Reset transition | 60 ps maximum, 15 ps minimum | A BUFx12 through the same wire |

With these budgets a path from a register of one unit into a register of
the next is checked in full by the two units together, for setup and for
hold, as long as the wire between them keeps to 100 um. A path from an input
straight to an output has no time left: its two port delays alone add up to
2,430 ps against 2,400 ps, so such a path would show as negative setup slack
in the unit's layout. No unit of this tree's layout has one. Port delays
count from the clock's arrival at one register of the unit, which the timer
takes per corner from the built tree, and from the ideal edge before the
tree exists. The register-file macros are left out of that choice because
their clock pins arrive earliest. The reference register is picked by name,
not by its latency, so its local skew shows in the port slacks.

The unit layouts do not cover the top itself. No top-level floorplan or
layout is made, so the 100 um wire limit is not checked, and the register
file's settings go out to every subchannel, arbiter and ingress, which
cannot all be that close without repeaters or registers at the top. The
top's reset tree has its budget but is never built. The skew between units
is assumed to fit in the uncertainties, and the chip's own pins (host, PHY,
APB) are modelled like a neighbouring unit.

Before placement only data pins are timed. The SDC cuts `rst_n`, which is
still one unbuffered net, and `syn/time_reset.tcl` (`PRE_CTS_TCL`) lifts
the cut as the clock tree stage starts, because the flow reads the SDC only
once. The reset's recovery and removal are then timed in the clock tree and
global-route repair and in the final report. This cut is the only timing
exception. Synthesis (`make synth`) does not time the reset.

The layout is the stock flow with two hooks, each for a step that the flow
has no variable for:

- `syn/time_reset.tcl`, for the reset as above.
- `syn/corner_figures.tcl` runs after the final report. It writes the worst
  setup and hold slack of each corner and the count of unrouted nets,
  because the flow's reports merge the corners.

`scripts/pnr_report.py` reads the flow's metrics (cells without fill, area,
utilization), the per-corner figures and the router's DRC report. It fails
on a missing report or section, or on a line that it cannot parse. A unit
passes when every net is routed, the router reports no DRC violation and
neither corner (WC and BC) has negative setup or hold slack.

### Results

Slacks are in ps. All seven units were laid out from this tree's RTL with
one `make pnr` (`NUM_CORES=2`, two units at a time), which took 25.2 minutes
of wall time beside a test run, and `scripts/pnr_report.py` read the seven
folders together and printed PASS.

| Unit | Cells | Area | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Synthesis and layout | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `mch_response` | 12,180 | 1,528.0 um² | 52.6% | +630.6 | +51.3 | +803.1 | +10.8 | 0 | 0 | 2 s, 146 s | passes |
| `mch_regs` | 29,123 | 4,132.1 um² | 51.5% | +345.0 | +25.9 | +733.6 | +9.4 | 0 | 0 | 4 s, 273 s | passes |
| `mch_error_log` | 32,812 | 4,340.3 um² | 48.8% | +330.6 | +17.6 | +661.7 | +9.7 | 0 | 0 | 9 s, 193 s | passes |
| `mch_ingress` | 19,209 (28 macros) | 4,988.8 um² | 50.4% | +90.3 | +15.0 | +624.1 | +10.3 | 0 | 0 | 2 s, 218 s | passes |
| `mch_host_arbiter` | 45,806 | 5,788.9 um² | 49.0% | +488.7 | +16.3 | +812.7 | +9.4 | 0 | 0 | 15 s, 366 s | passes |
| `mch_subchannel` | 385,901 (37 macros) | 52,028.8 um² | 49.9% | +266.3 | +19.6 | +622.6 | +9.2 | 0 | 0 | 133 s, 1,369 s | passes |
| `mch_refresh_tick` | 205 | 21.2 um² | 54.0% | +279.7 | +24.9 | +841.8 | +19.3 | 0 | 0 | 0 s, 85 s | passes |

The layout repairs hold to a margin of 10 ps (`HOLD_SLACK_MARGIN` in
`syn/config.mk`), because the clock tree reaches the register-file macros'
clock pins well before the registers' (up to 288 ps in the subchannel at WC
on an earlier tree) and the routed wires undercut the last repair's
estimate. Without the margin an earlier tree missed hold by 21.6 ps at WC
from a write-buffer macro's read data into the read-modify-write merge.
The macros have one timing view for both corners, so their delay stays the
same at BC, where the skew is smaller. Balancing the macros' clock pins with
the registers in the clock tree would remove the cause and was not tried.

`make equiv` proved the routed netlist of every unit of that layout
equal to this tree's RTL (exit 0 for each). The registers are left free in
the proof, so it holds for every power-up state of the netlist against some
state of the RTL (`tools/README.rst` names the mode). The run was pinned to
the six cores beside the CI run, shared with the gate-level run and
coverage, and a pass is exit 0 alone.

| Unit | Job | Exit | Wall |
| --- | --- | --- | --- |
| `mch_response` | one | 0 | 2 s |
| `mch_regs` | one | 0 | 10 s |
| `mch_error_log` | one | 0 | 5 s |
| `mch_ingress` | one | 0 | 4 s |
| `mch_host_arbiter` | one | 0 | 13 s |
| `mch_refresh_tick` | one | 0 | 1 s |
| `mch_subchannel` | synthesized netlist against RTL | 0 | 160 s |
| `mch_subchannel` | routed against synthesized netlist | 0 | 19 s |

The subchannel is proved in two steps. `make equiv` proves the netlist that
its layout started from against the RTL, with the synthesis stages as hints,
and then the routed netlist against that netlist. Both steps leave the
registers free in the same way, so together they claim what a single job
would. The long first step depends on synthesis alone, so it can run before
layout (`make equiv-synth PNR_UNITS=mch_subchannel`), and a failure shows
whether synthesis or layout is at fault. Layout keeps every register under
its own name, which makes the second step quick.

The gate-level release checks run on the small build, because the
stuck-chip case takes about 500 CPU seconds on its netlist, against a few in
RTL. The small top (one host, one channel, depth 8, tracker 4) of this tree
is 402,705 cells after synthesis, 80,514 of them registers (`make gate`).
Started from X in the simulator, it leaves reset with every control output
known in its first cycle (`test_gate.test_reset_from_x` passes in 12 s).
The top has no init or status pins, since those are read through APB. The
stuck-chip test also passes on the same netlist in four states
(`test_gate.test_stuck_chip_correction`, which runs
`test_top.test_stuck_chip_correction` unchanged), in 569 s, pinned to the
six cores beside the CI run, which the equivalence run and coverage shared.

## Coverage

`make coverage` runs the cocotb cases of `make test` in Verilator with line
and branch coverage (toggle coverage off), because the team's simulator
counts neither (see `tools/README.rst`). Each configuration is built once in
`build/coverage/`: the top level at the default, small and four-host builds,
and each unit testbench. The generated C++ is split into one file per job
and compiled at `-O0`, and nothing is written outside `build/coverage/`.
Top-level cases run one per simulator run, as in `make test`, so that a
failed assertion fails its own case only. Verilator starts every flop at
zero, so these runs do not repeat the random start state of `make test`.
The results are merged with `verilator_coverage`, and
`build/coverage/report.txt` gives the line and branch figures of `rtl/`, the
largest holes, the assertions that fired in a failed case, every cover point
with its count and the CPU seconds of each build and run.

The bound checkers, the cover modules and the macros' simulation models are
left out of the figures, and `dv/coverage_exclusions.vlt` gives every
exclusion with its reason. Lines come from the lcov output. A branch is one
side of an if or of a ternary, identified by file, line and column, and it
counts as hit when any build or instance hits it. The run fails below 90% of
lines or of branches (each on its own), on an unhit cover point that the
exclusions file does not list with a reason, on a failed case and on a
missing coverage file.

The cover points are cover properties in the modules of
`rtl/checkers/covers.f`, one for each corner case of the requirements,
recovery step, same-line rule and error-response kind, and one for each end
of each parameter. Note that in Verilator `$past` of a net declared inside a
generate block reads the net of another iteration, and `$past` of a select
by a live index does not build, so the checkers take `$past` only of
module-level nets.

`make coverage` ran in full on this tree, with four jobs pinned to the six
cores that the CI run did not use. It built ten configurations and ran 508
cases in 433 simulator runs (13,543 CPU seconds in the runs, 4,216 s of wall
time) and passed. The 20 listed cases failed as listed, and no other case
failed.

| Measure | Covered | Target |
| --- | --- | --- |
| Lines of `rtl/` | 4,355 of 4,383 (99.4%) | 90% |
| Branches of `rtl/` | 1,418 of 1,434 (98.9%) | 90% |
| Cover points | 64 of 64 | every one |

Two functions of `mch_pkg.sv` are left out of the figures by
`dv/coverage_exclusions.vlt`, each with its reason. `sched_cfg_reset` is
called only in the initialisers of the reset-value localparams of the
register file and the subchannel, so it runs at elaboration alone.
`timing_cfg` also forms the register file's timing output at run time, but
the simulator inlines that call without a line point, so its body gets a
point only in the unit testbench builds, which never call it.

Most of the generated C++
comes from the scheduler: verilated alone at depth 32 with line coverage it
gives 869,000 instructions of evaluation code, then the queues with
242,000 and the read path with 140,000, all of it logic per entry or per
bank that unrolls over 32 entries or 32 banks.

## Known issues

Failing tests stay in the suite and are listed in `dv/known_failures.yaml`,
so they are reported but do not fail `make test`. Twenty cases fail, each
under one of the items below.

- Forced refresh and rows left unused (design review, G-8, P-4, W-11 to
  W-16, X-11 to X-13, Y-1 to Y-7): the scheduler changes mode only once the
  rows just opened for the side it leaves have had a column command, and a
  WR ACT holds write mode for the two cycles before the lookup sees its row.
  While every ready read is held and a WR can go, writes go without a drain.
  An aged head WR gets its PRE and ACT in either mode and keeps write mode
  while it waits. An aged RD or merge read at the head gets its PRE and ACT
  in write mode and ends write mode once the write marks are clear, and
  meanwhile only WRs to rows just opened for WRs are placed. With every host
  streaming and refreshes forced, two of the ten
  `test_forced_refresh_no_idle_rows_*` cases of `timing_rules_default`
  (`_all_bank_f` and `_all_bank_limit_2_refi_1600`) find rows opened and
  closed unused while the subchannel placed no RD or WR after the row was
  ready. In each, a WR shortly before kept the row's column command back by
  `T_CCD_L_WR` or by the write-to-read turnaround, which the Refresh rule
  allows but these cases count (X-11). The judge of the Refresh rule, which
  excuses what the rule excuses, finds no fault in any of the ten cases, in
  the two full-queue cases of `refresh_hold_default` (14 rows closed unused
  in the all-bank case and 3 in the same-bank case, all excused or closed by
  a PRE before the force; worst reads 1,041 and 871 cycles, for which no
  bound is specified) or in the 46 such cases of the small build. Note that
  the judge excuses a RD row whenever a RD or WR went within 32 cycles of
  its ready point, because a write drain and full return slots are not seen
  at the ports, and most RD rows of the full-queue cases pass only by that
  rule. An ACT
  hold that leads the tick by the column spacing as well as by `T_RCD` was
  tried in a copy of the tree. It removed most rows of the X-11 kind but made
  both `test_refresh_accounting_widest_same_bank` cases hang, so it was not
  taken. Two weaknesses were found by reasoning and have no case: a write
  mark is cleared when an aged head's conflict starts closing its bank, so
  that WR's row can be closed unused by the head's PRE or a forced PREab, and
  a row opened for a merge read in write mode while no WR is ready is left
  when a WR becomes ready (the write-drain exception of the Refresh rule
  covers the second). WRs that are not aged still open rows during an aged
  WR's interrupt, and write mode then waits for them (W-16).
- Timing: `make synth` of this tree meets 400 MHz at the slow corner before
  placement with +32.8 ps, on a path in the read queue's forward pick.
  Synthesis's own estimate with layout wires, clock tree and port buffers
  meets the clock with 23 ps to spare, the latest path by that estimate
  running inside the scheduler's second and third stages. While that
  estimate missed the clock on earlier trees, synthesis aimed at the period
  it could reach, and the worst slack of the timing report moved by up to
  about 400 ps between trees whose changes were far from the worst path.
  The estimate is still within a few tens of ps of the clock, so the report
  can still move by tens of ps with a far change: the same scheduler change
  without the merge read's wait gave -18.5 ps in `make synth`, on a path from
  the PHY's read-valid input to the sequencer's retire flags, outside the
  scheduler. Every unit's layout meets setup and hold at both corners.
- Patrol scrub (design review, Y-8 to Y-14, X-20): at a period of 64 under
  16 streaming hosts (sequential lines from a start line in each host's own
  region, two reads to a write, reset map, default credits and caps), the
  target of 39 scrubs per subchannel in every window of 2,500 cycles is
  missed on both builds, with and without refresh, and the counts are the
  same either way, because no refresh is placed in these windows (the debt
  sits at 7 of 8). The worst window measured is 21 scrub RDs on the default
  build, at the start state `scrub_period_worst` (one stream per host, each
  host owning eight granules), and 38 on the small build
  (`scrub_log_default` and `scrub_log_small`:
  `test_scrub_period_every_window_with_refresh_worst` and
  `test_scrub_period_under_load_worst`). From random start states the
  default build's cases give 35 to 38 and the small build's 38 to 39. A
  placed scrub is aged, but aged requests are served in the order they aged,
  and under this load several host requests have aged before each scrub,
  each served as a row miss with a turnaround. A scrub can then take more
  than two periods, and a tick that finds two scrubs due skips one. Even
  with no scrub skipped, a scrub RD that needs a row miss spreads over about
  30 cycles after its due point, so a window can count 38. A scrub-first
  aged order was tried and not taken, because its review found a hang of
  host writes at a long `T_RTW`, a row closed unused by a forced refresh and
  no bound for host requests. The default build's random-state cases fell
  from 38, 37 and 36 to 38, 35 and 35, and the small build's from 39 to 38 in
  two of three, when the merge read at the head began to wait for the rows
  just opened for WRs, which the Refresh rule asks for.
- Scrub bandwidth (design review, X-20): with refresh off, the hosts' 2:1
  streams get 1.445 lines per cycle with the scrub at a period of 64 against
  1.584 and 1.522 without it before and after, 7.0% less, where
  `scrub_log_default.test_scrub_rate_period_64` allows 6.1%, so that case is
  listed. The scrub count keeps its period.
- Refresh debt at the widest spacing: with `T_RP` at 1,023 nCK and
  `T_REFI` at 1,600 nCK, a forced REFsb round takes about 1,030 cycles, so
  the debt reads 6 at a limit of 4 and rounds at limit 8 lose 2 to 5 ticks.
  That `T_REFI` is below the least the Interface Specification allows for
  this `T_RP` (8,568 nCK for REFsb), so the debt bound is not claimed there,
  and the two cases stay listed (`refresh_accounting_default` and
  `refresh_accounting_small`: `test_refresh_accounting_widest_same_bank`).
  Refreshes, debt and lost ticks add up to the ticks at every reading. In
  short runs outside the suite at exactly the least `T_REFI` (996 and 592
  nCK at the reset timing, 2,990 and 8,568 nCK at a `T_RP` of 1,023, REFab
  and REFsb, debt limits 1 and 6), the debt stayed within the limit and every
  read was answered.
- Refresh management: an RFM now waits a lead of ceil(`T_RCD`/4) plus the
  longest column spacing plus two cycles (21 cycles at the reset timing, up
  to about 530 at the largest values) after the last ACT to its banks, so
  the row whose ACT asked for it gets its column command first. A row can
  still be closed unused by an RFM when a write drain, the spacing of other
  RDs and WRs or full return slots keep its column command back for the
  whole lead, and for a request that is not aged this can repeat. In probe
  runs outside the suite 12 such rows were counted, most under settings that
  the rule excuses, and every request was answered. No case measures how
  often it happens. The wait for a row-hammer hold in Scheduling (about
  1,050 cycles) is computed at the reset timing and not measured.
- Failed subchannel: the read bound (`QUEUE_DEPTH` + 39 counted cycles) is
  checked with the queue full at F and reads still arriving. In
  `test_failed_full_queue_always_ready` the queue is full and 21 lines wait
  in the return path at F, the data channel is ready in every cycle from F,
  and the worst read took 53 counted cycles of 71 (29 of 47 at the small
  build). One host refills the queue more slowly than a failed subchannel
  empties it, so with the channel always ready the queue does not stay full
  after F. Later reads are checked from the ports for one host only. Their
  grants are dated from below by polling `HOST_PENDING`, so a count can be
  up to three cycles longer than the specification's, and the checker
  matches responses by host and tag.
- Worst read under forced refreshes: the budget in the design document
  closes at 794 of the 800 cycles with `SCHED_AGE_CAP` at its reset of 160,
  and only for a read that is its host's oldest for its subchannel. The
  specification gives no bound for the arbiter's wait behind a full queue,
  and its age bound is 1,060 cycles at the reset `ARB_AGE_LIMIT`. The
  utilization target fell to 74.5% at a cap of 128, which was not analysed
  further.
- Read-to-write turnaround: the Interface Specification gives no least
  `T_RTW` for a `T_CL` and `T_CWL`. Below `T_CL` + 8 - `T_CWL` a WR can
  drive its beats while the DIMM returns those of an earlier RD
  (`aged_bound_default.test_aged_bound_short_turnaround`, `T_CL` 265,
  `T_CWL` 23, `T_RTW` 12).
  The scheduler checker's retirement bound also fires there, on WRs that
  retire in order behind the late RDs, which the specification allows
  (design review, Y-15).
- Test preconditions that the schedule no longer meets: two cases stopped
  reaching the state they check with the scheduler's last change of mode,
  and fail with that message rather than on a check of the design.
  `replay_hold_default.test_replay_window_hold_settled` fills the replay
  window to at most 52 commands, below the hold above 56 that it checks,
  while `test_replay_window_hold` and `test_replay_window_hold_no_alerts`
  still reach and check the hold.
  `sub_failed_default.test_failed_forward_with_data_channel_held` finds no
  read at the failure that is surely a forward from a queued write (3 before
  the change). That one was traced: the new schedule holds a merge read's
  ACT at the start of a drain, as the change intends, so the state at the
  failure is another draw, and the stimulus had reached its precondition by
  chance (in runs at eight other start states it missed on two with this
  tree's RTL and on four with the RTL before the change). No rule of the
  Interface Specification is broken there. A stimulus that sends each read
  to the line of its host's last write and holds the data channel early
  reached the precondition at 16 start states in a trial, and is not in
  this tree. The replay-hold case was traced too, and breaks no rule
  either: with every alert four cycles after a resume the hold can only come
  in free traffic, where the window peaks behind a run of RDs that wait for
  their bursts, and the commands behind them were ACTs and PREs of rows
  opened for WRs during the turnaround and closed unused. The new schedule
  keeps write mode until such rows are used, so it places fewer of them
  (31 rows closed unused in 206 against 58 in 217 after the last resume),
  and the peak stays at 52. Other stimulus start states still reach the hold
  on this tree, and no stimulus tried (longer read latencies, longer
  traffic, reads only, more rows) reached it at every start state, so the
  stimulus was not changed.
- Host arbiter: the age bound is proved by induction at two hosts, one port,
  four slots and `QUEUE_DEPTH` 4 (`make formal`, `arbiter_age_prove`), and
  counted from the arbiter's new-request event, so the ingress latency is
  not covered. The bound at the smallest and largest `HOST_CAP` is tested
  only for reads, and the largest cap's grants at a stalled subchannel only
  for the read field.
- Formal: the timed refresh properties are checked in simulation only while
  no tick has overrun, as `formal/README.rst` explains. In the CI run of
  this tree `make formal` passed all 12 tasks in 191 s of wall time, two at
  a time. The debt proofs assume the debt limit's range of 1 to 8, which
  the register file's and the refresh engine's checkers assert in
  simulation, and a scheduler that can place a refresh, so the debt above
  the limit during a recovery is checked in simulation only.
- Coverage: `make coverage` is outside CI. A full run takes about 13,500
  CPU seconds in its runs, which does not fit beside the rest of CI on two
  cores.
  `c_granule_reassigned` is reached only by a one-write handover of an
  extent after the old owner's `HOST_PENDING` reads zero, which the
  specification allows but does not describe as a reassignment.
- Layout and sign-off: every unit passes `make pnr` at WC and BC only with
  the hold repair margin of 10 ps, because the register-file macros' clock
  pins are reached well before the registers'. The worst hold slack is
  +9.2 ps at BC in the subchannel, which is thin. Balancing the macros'
  clocks in the clock tree was not tried. The port delays count from a
  register picked by name. No top-level layout is made, so the wire limit
  of 100 um between units and the top's reset tree are assumptions of the
  constraints, not results. The gate-level checks run on the small build
  only, and the small top has not been laid out.
- Row hammer: with a small `RH_LIMIT` the rows of ordinary streams become
  hot, and the reads of other hosts can then wait well past 2 us (2,470
  cycles at a limit of 4). The specification gives no floor for the limit. A
  scrub's ACT that a recovery drives again gives source 3 (command), which is
  our reading of the specification.
- Tests: the PHY alert cases cannot tell from the ports which alert
  decides a failure by faulty closes, and they check `INIT_DONE` with reads
  two cycles apart. The testbench's own Python work was profiled
  and found to be about a tenth of a scrub-rate case's CPU time, so making
  it cheaper saved little.
- Mutants: the table holds 40 rows, drawn in three rounds on lines spread
  over the units, and `make mutants` runs every row but M03 and M41, which
  are waived with their reasons, the limit of two. In the CI run of this
  tree all 38 enabled rows pass and none survives. Their named tests catch
  32 of them and eqy proves the other six equal, and lint, elab and the
  mutants took 393 s together. Rows whose lines moved are found again by
  their text where it is unique, and the table's line numbers were brought
  up to date where it is not (M15). No test catches M17,
  M19, M21, M35, M38 or M57, and eqy proves each equal, M17, M38 and M57 on
  a cut that keeps only the signal their line assigns (M57's cut also
  takes the registers and candidates that feed it as inputs, since the
  arbiter's picks were rewritten). M17 is proved
  at a `QUEUE_DEPTH` of 32 only, where the extra pass can only add a zero
  index to the result. The simulator's two-state start puts an out-of-range
  write (M57's extra loop pass) onto bit 0, so a top-level case fails on
  that mutant for a reason that is not in the design.
- Constant registers: on the tree of release 1.0 (commit fcfd531),
  synthesis tied 2,818 register bits of the default build and 1,307 of the
  small top to constants (its summary note counted 145 and 105 of them, see
  `tools/README.rst`). The default build's bits come from the lists that
  `make synth` wrote and the small top's from `make gate`, both on that
  tree, and they were not grouped again for this one. We grouped every bit by register and field and
  found each one constant by the parameters or by design. The constant bits
  without a reset are data and index fields, the row-hammer order matrix and
  the scrub entry's predecessor, and each is read only together with a valid
  or select flag that has a reset. Synthesis checks its own register steps,
  and in the default build it only simulated 88 of the 121, so the 388 bits
  that its list calls constant in the states reached rest on the reasons
  below. In the small top every register step was proved, and all but one of
  the matching bits are listed as constant whatever the states reached.
  Registered outputs that are tied off from outside have no line in the
  small top's list.

| Default build | Small top | Registers | Reason |
| --- | --- | --- | --- |
| 1,318 | 659 | Error log's event registers and FIFOs, the scheduler's issued commands and their in-flight copies, the row-hammer event, the response FIFOs, the arbiter's completion, the RFM report to the tracker, the read return's event and the decoder's second stage | Fields that a record never carries at its source. Row-hammer and replay records carry no syndromes or chip, replay records no host and row-hammer records no column. Row-hammer records have one kind (2), so bits 0 and 2 of their kind are zero, and read events are only corrected or uncorrectable, so bits 1 and 2 of theirs are. Column commands carry no row or host and only codes below 8, an ACT, PRE or refresh carries no column, queue index or return slot, no command from the scheduler carries mode-register fields, and the rank bit is zero with one rank. Each FIFO's subchannel field is fixed by its place, completions are never POISON and data responses never ERROR, and the RFM report's bank group is always zero. The read return's event and the decoder's second stage store a valid bit of 1, because their outputs take it from a flag of its own |
| 0 | 150 | Queue and row-hammer entry indices, host and port numbers, subchannel bit of the error record | Index fields sized for the largest build. Queue indices carry 5 bits and row-hammer entry indices 4, so at depth 8 and 4 tracker entries their top two bits are zero. With one host, one port and one channel the host, port and upper subchannel bits are zero |
| 596 | 298 | Timing tracker counters, PHY guard distances, recovery ACT wait, in-flight start table | Arithmetic bounds. The counters and distances are 12 bits wide, two more than the timing fields, so that they can hold a sum such as tCWL + BL/2 + tWR. The ones in this row never reach bit 11, unlike the bank PRE counters that hold the write recovery, and the guard distances that load a single field never set bit 10 either. The guard's ACT gap and the recovery's ACT wait hold about a quarter of a timing field, so their bit 9 is zero. A read starts no sooner than tCWL + BL/2 after a write, so the start table's entries for a read in the cycle after a write, or less than 8 clocks after it one cycle later, are zero |
| 328 | 164 | Write data tail | A burst starts at an offset of 0, 2, 4 or 6 lanes, so it never reaches the top two lanes of the 16-lane tail |
| 544 | 20 | Row-hammer order matrix | Only the lower triangle below the diagonal is compared, so the diagonal and the upper triangle are zero (136 bits a subchannel at 16 entries, 10 at 4) |
| 32 | 16 | Write queue's scrub entry | The scrub entry is never a write's successor, so its predecessor is always itself (entry 31, or 7 in the small top) and its tail, predecessor-wait and merge flags stay zero. The predecessor has no reset and is read only while the entry is valid, so synthesis takes its power-up value as that constant |

- The read queue's lookup has its write input tied to zero and nothing reads
  its write and write-ready flags, yet the default build's register record
  keeps all 132 of them as flip-flops that hold zero. The same synthesis
  script run at the small top's parameters records its 18 such flags as
  constants, and the netlist of `make gate` has no cell for them, so only
  the large build keeps them. Synthesis writes no netlist of the
  default build, so we have not found out why. Dropping the flags from the
  read queue's instance would need a change in the RTL.
- CI took 81.0 minutes on two cores in the run of this tree, and 94.6 minutes on an older tree under another load,
  close to its 100-minute limit. The scrub cases at period 64 take about 230 CPU seconds each on the default build. The two scrub-row cases of the small build scrub a whole row each
  (about 111,000 cycles and 220 CPU seconds apiece), and the
  failed-subchannel cases keep the queue full through the failure.
- Linting the default build with Verilator takes about five minutes of one
  core. Every top-level case runs in a simulator run of its own, because the
  random start state is drawn once per run.
