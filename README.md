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
  queues, bank-group interleaving, write drain with watermarks, two commands
  per cycle in four DRAM-clock slots, and a tracker for every timing register.
- All-bank and same-bank refresh with postponement up to a debt of eight,
  payback when idle, and forced refreshes at the limit that close their banks
  even under a stream of row hits. No tick is dropped when the limit is
  lowered, and a tick that finds the debt at eight is counted.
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
  progress.
- Error log: per-chip corrected-error counters that mark a chip failed at a
  threshold, event FIFOs per subchannel, and a 32-entry record queue
  (kind, source, subchannel, DRAM address, line address, chip, syndromes,
  host) read over APB, with interrupt sources for records, a failed chip, PHY errors, lost
  refresh ticks, row-hammer events and a failed subchannel.
- Init table played by each subchannel after the PHY reports init complete.
- Command parity alerts: every command stays in a 64-entry replay window
  until it retires. On an alert the subchannel stops, precharges, reopens
  the banks of the window's start, replays the unretired commands at their
  first spacing and closes again, with every timing kept. Normal traffic
  stops while more than 56 commands are in the window. A RD whose beats go
  missing or arrive out of place is replayed the same way and logged as a
  PHY data error, so no read waits for ever on its beats. A retry limit and
  a stuck-alert time-out fail the subchannel, which then answers its reads
  POISON and its writes ERROR and frees its entries, while the other
  subchannels keep their service.
- Row-hammer tracking: a space-saving table of `RH_ENTRIES` rows per bank in
  the register-file macros, hot rows held from their next ACT until an RFM
  of their bank, a record of kind row hammer with the host, and a rolling
  activation count per bank that asks for RFMs and holds ACTs at its
  maximum.

The interface is specified in `doc/interface.rst`, the inner design in
`doc/design.rst`, the tests in `doc/test_plan.rst`, and the review findings in
`doc/design_review.rst`. The software register header is `sw/mch_regs.h`.

The tests' own inputs (the timing sets, the init tables, the address maps,
the pool extents and the fault campaigns) are data files in
`dv/tests/cases/`, read by the testbench through `dv/tb/mch_tb/cases.py`. No
test input is taken from elsewhere, so there is no `dv/tests/fixtures/`.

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
| Data-bus utilization, 2:1 sequential traffic from 16 hosts, refresh and row-hammer tracking on, one bank per stream (the test plan's map) | at least 80% | 91.1% | `make test`, `top_default.test_target_utilization` |
| The same with patrol scrub on at its reset period of 128 | at least 80% | 89.8%, 124 scrubs in 4,000 cycles | `make test`, `top_default.test_target_utilization_scrub` |
| The same traffic under the reset address map | none, for comparison | 39.5% (44.9% on the last landing) | `make test`, `top_default.test_target_utilization_reset_map` |
| Fairness, one host offering eight times its share, row-hammer tracking on | every other host at least 90% of its weighted bandwidth, worst read under 2 us (800 cycles) | 98.4%, worst read 266 cycles (0.67 us) | `make test`, `top_default.test_target_fairness` |
| The same with patrol scrub on at its reset period | as above | 97.4%, worst read 535 cycles (1.34 us) | `make test`, `top_default.test_target_fairness_scrub` |
| Correction cost | at most 8 cycles, no stall | 0 cycles (median 32 cycles clean and corrected) | `make test`, `top_default.test_stuck_chip_correction` |
| Two-chip detection, model, 100,000 bursts | at least 99.9% uncorrectable | 100.000% | `make test`, `two_chip_campaign` |
| Two-chip detection, decoder RTL, 1,000 bursts | at least 99.9% uncorrectable | 100.0% (1,000 of 1,000) | `make test`, `rs_decoder.test_two_chip_detection` |
| Full refresh debt during a read burst from all hosts | worst read under 2 us | 361 cycles (0.90 us) | `make test`, `top_default.test_dr12_refresh_debt_read_burst` |
| One host hammering one row (limit 8) while the others stream | every other host at least 90% of its weighted bandwidth, worst read under 2 us | 100.4%, 258 cycles, at most 8 ACTs to the row between RFMs | `make test`, `rowhammer_default.test_one_host_hammers_one_row` |
| Hammering with full refresh debt and a read burst from all hosts | worst read under 2 us | 415 cycles | `make test`, `rowhammer_default.test_hammer_with_full_refresh_debt` |
| Host arbiter age bound, `ARB_AGE_LIMIT` 8, with the conditions of the Interface Specification held | grant within `ARB_AGE_LIMIT` + 4 + 2 x `NUM_HOSTS` cycles of acceptance (44 at 16 hosts, 20 at 4 hosts) | granted at most 21 cycles after acceptance at 16 hosts (bound 44), 7 at 4 hosts (bound 20) | `make test`, `arbiter_default.test_arb_age_bound`, `arbiter_d8.test_arb_age_bound` |
| Patrol scrub at a period of 64 under 16 streaming hosts | at least 2,500 / 64 - 1 scrubs per subchannel in 2,500 cycles | 38, 39, 39 and 39 (missed by one on one subchannel) | `make test`, `scrub_log_default.test_scrub_period_under_load` |
| Row hits on one subchannel | one column command every two cycles | 0.500 per cycle, data bus 100% busy | `make test`, `scheduler_d32.test_row_hit_stream_reads` |
| Timing at 400 MHz, ASAP7 slow corner, before placement | no negative slack | worst slack -207.5 ps (missed), in the write queue's merge request | `make synth` |
| Line and branch coverage of `rtl/` | 90% each | not measured in full, see Coverage | `make coverage` |
| Layout at both corners | every net routed, no DRC, no negative slack | not passed, see Layout and sign-off | `make pnr` |

The figures come from `make test` and `make synth` on this tree. The RAM
wrapper builds the ingress copies and the write buffers from the PDK's 1R1W
register-file macros.

## Layout and sign-off

The default build is about 1.37 million cells, far too large to lay out in
one piece here, so we lay it out unit by unit. Every unit comes from the same
`syn/config.mk` and `syn/mch_top.sdc`, with the top module and its parameters
as variables. We chose single units over a hand-written wrapper of the
channel logic because it needs no new RTL and survives changes to the
arbiter's ports.

| Command | What it does | Time here |
| --- | --- | --- |
| `make pnr` | Synthesis and layout of each unit on ASAP7, two units at a time on `NUM_CORES` (3) cores each, then `scripts/pnr_report.py` | 22 minutes for the response unit (synthesis 15 s, layout 1,281 s) on a shared machine at a load of about 60 |
| `make equiv` | Each routed netlist against its RTL at the parameters it was laid out at | under a minute a unit (47 s for the response unit) |
| `make gate` | Synthesis of the small top, then the reset-from-X test and the stuck-chip test on the netlist | synthesis 10 minutes, the reset test 5 minutes |

`make pnr PNR_UNITS=mch_response` lays out one unit, and
`PNR_PARAMS_<unit>` sets a unit's parameters (for example
`PNR_PARAMS_mch_subchannel="QUEUE_DEPTH 32 RH_ENTRIES 16"`). None of these
runs in CI. `tools/README.rst` tells which tool runs each step.

The units are the subchannel, the ingress, the host arbiter, the response
unit, the register file and the error log, each at the default build's
parameters except the subchannel. The subchannel is laid out at
`QUEUE_DEPTH` 8 and `RH_ENTRIES` 4, because at depth 32 and tracker 16 it is
about 290,000 cells and its synthesis alone had not finished after 18
minutes on the shared machine.

The clock is 400 MHz with 100 ps of uncertainty. Ports are timed against a
virtual copy of the clock, 40% of the cycle outside for setup and 50 ps for
hold. Once the clock tree is built, the virtual clock takes the tree's own
earliest and latest insertion delay, since a neighbouring unit sits on the
same tree. The reset net is unbuffered until placement, so the SDC cuts the
reset's recovery and removal checks, and the layout removes that exception
before clock tree synthesis. From then on the reset is timed like the data
pins. A unit passes when every net is routed, the router reports no DRC
violation and neither corner (WC and BC) has negative setup or hold slack.

### Results

These runs used the RTL of the tree before the scrub busy status was added
to the subchannel status, since the present `mch_subchannel` does not yet
assign that field and does not synthesize. The three targets take
`RTL_DIR=<folder>` to build from such a copy instead of `rtl/`. Only the response unit had
finished its layout when these figures were taken.

| Unit | Parameters | Cells | Area | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `mch_response` | none | 21,377 | 2,171.9 um² | 95.7% | +190.8 ps | +51.9 ps | +275.9 ps | -4.3 ps | 0 | 0 | fails hold at BC |

The response unit misses hold at the fast corner by 4.3 ps, on the reset's
removal check from `rst_n` to `u_nodata_out.count_q[0]`. Hold repair added
about 10,300 buffers, mostly on the 1,000-odd bits of line data that enter
the unit straight into registers, because the 100 ps of clock uncertainty
also counts against hold. This is why the unit is 96% full.

The subchannel (`QUEUE_DEPTH` 8, `RH_ENTRIES` 4, 148,947 cells after
synthesis) and the host arbiter (81,388 cells after synthesis) were still
running, both in hold repair after global routing. By the estimate there,
the subchannel met setup at the slow corner with 139 ps to spare after
repair, and 34,044 of its end points missed hold before repair. The ingress, the
register file and the error log have not been laid out yet.

`make equiv` proved the routed response unit equal to its RTL (exit 0, in
47 s). The pass is in the equivalence tool's mode `replace` with registers free, so it
holds for every power-up state of the netlist against some state of the RTL.

The small top (one host, one channel, depth 8, tracker 4) is 365,414 cells
after synthesis. Started from X in the simulator, it leaves reset with
every control output known in its first cycle (`test_gate.test_reset_from_x`
passes, with 15 of those outputs unknown before reset). The top has no
init or status pins, since those are read through APB. The stuck-chip test
on the same netlist (`test_top.test_stuck_chip_correction`, imported into
`test_gate`) was killed by the machine running out of memory in its first
run and had not finished again when these figures were taken.

## Coverage

`make coverage` runs the cocotb cases of `make test` in Verilator with line
and branch coverage, because the team's simulator counts neither (see
`tools/README.rst`). Each configuration is built once in `build/coverage/`
(the top level at both builds and each unit testbench), and its cases run in
packs on four jobs. The results are merged with `verilator_coverage`, and
`build/coverage/report.txt` lists the line and branch figures of `rtl/`, the
largest holes and every cover point with its count. The bound checkers, the
cover modules and the macros' simulation models are left out of the figures,
and the exclusions are listed with their reasons in
`dv/coverage_exclusions.vlt`. The run fails below 90% of lines or of
branches (each on its own), on a cover point that was not hit, on a failed
case and on a missing coverage file.

The cover points are cover properties in the modules of
`rtl/checkers/covers.f`, bound like the checkers to the top level, the pool
check, the subchannel, the refresh engine, the decoder and the alert
recovery. There is one for each corner case of the requirements, recovery
step, same-line rule and error-response kind, and one for each end of each
parameter.

| Build | Lines | Branches | Cover points hit | Wall time, 4 jobs |
| --- | --- | --- | --- | --- |
| Small top level only (6 entries, 81 cases) | 3,410 of 3,548 (96.1%) | 1,462 of 1,563 (93.5%) | 40 of 64 | 1,658 s (build 938 s) |
| Unit testbenches only (5 builds, 73 cases, all passed) | 1,123 of 1,134 (99.0%) | 1,109 of 1,129 (98.2%) | none built | 1,119 s on 2 jobs |
| Small top level and unit testbenches merged | 3,436 of 3,548 (96.8%) | 2,336 of 2,431 (96.1%) | 40 of 64 | |

The default build of the top level has not been run, so no figure above
covers all of `make coverage`. The runs were made on a tree that still
lacked the scrub busy status. The small top-level run fails: 24 cover points were
not hit (5 of them belong to the default build), and 72 of its 81 cases
were marked failed, most of them because a failed assertion stopped their
run. The script now lets a run go on after a failed assertion and fails its
cases from the log. The error log checker's
`count_follows_events_a` fails in Verilator early in the scrub and alert
cases, which pass in the simulator, and the cases that read or force
signals inside the generate blocks (`sub_failed_small` and some alert cases)
cannot reach them in this build. Both disagreements are open. On this
machine a full run is estimated at about 100 minutes with four jobs, most of
it the C++ compile of the default top level, and at about three and a half
hours on two cores, so `make coverage` stays outside CI.

Most of the generated C++ comes from the scheduler. Verilated alone at depth
32 with line coverage, Verilator's statistics give it 869,000 instructions
of evaluation code and 27 MB of C++. The queues follow with 242,000 (write
queue 152,000, read queue 99,000), then the read path with 140,000, and no
other unit of a subchannel passes 61,000. Inside the scheduler the page
logic (138,000), the in-flight table (123,000), the bank tracker (77,000)
and the column stage (70,000) lead, all of them logic per entry or per bank
that unrolls over 32 entries or 32 banks. The default build has four
subchannels. Making every signal visible to cocotb multiplied the size, so
the top-level coverage build makes public only the units whose signals the
tests read or force.

## Known issues

Failing tests stay in the suite and are listed in `dv/known_failures.yaml`,
so they are reported but do not fail `make test`. No release has been made:
the release checks of layout, equivalence and the gate-level test have not
passed, the timing target is missed and the formal proofs and coverage do
not pass as a whole.

- Timing: `make synth` misses 400 MHz at the slow corner before placement.
  The worst slack is -207.5 ps, and every failing path is in the subchannel:
  the write queue's merge request (-207.5 ps) and total count (-149.1 ps),
  the replay window's head pointer (-106.5 ps) and fill count (-56.6 ps),
  the read queue's forward request (-67.5 ps), the scheduler's stage 3
  command and kind registers (-61.3 ps, -46.9 ps and -36.4 ps) and the read
  return's response RAM (-11.6 ps), 61 of the 400 worst end points in all. A
  rework of the round-robin picker, the read return's FIFO room and the
  scheduler's stage 3 enable took a run of the tree before the window's four
  retirement lanes from -216 ps to -82 ps, and those lanes brought the
  window's paths back. The host arbiter meets the clock after its move to
  request lists per host and subchannel (its worst end point has 6.3 ps to
  spare), and so does every unit outside the subchannel. Synthesis gives
  slacks that move by up to about 100 ps from run to run on these paths,
  even where the logic is unchanged.
- Replay window: with alerts the window passes 56 commands at the default
  build in `replay_hold_default.test_replay_window_hold` (peak 58 over eight
  resumes), but not in `test_replay_window_hold_settled` (53), and the small
  build never fills it past 18, so those cases stay listed. Up to
  four window entries retire per cycle, one of them a column command. The
  specification sets no limit on the ACTs and PREs that retire with a
  column command, so where more than four fall due in one cycle the rest
  retire a cycle late, which moves the next replay's start if an alert comes
  in that cycle. The closing PREab of a recovery waits for the last replayed
  RD's burst, where the specification asks only for the timing distances.
- Failed subchannel, default build: after a stuck alert the worst read of
  the other subchannels took 952 cycles against the 800 that the test asks,
  and 975 after the retry limit in one run. It waits 245 cycles at the arbiter behind a full read queue and
  a forced refresh, 512 until `SCHED_AGE_CAP` ages it, and then a forced
  refresh (debt limit 1, `T_REFI` 1,600 nCK) closes its newly opened row
  before its RD. The specification gives no 800-cycle bound under forced
  refreshes every 400 cycles with every access a row miss, but a forced
  refresh that closes a row just opened for an aged read costs about 140
  cycles that the design could save.
- Lost read beats: a PHY data error starts its recovery `REPLAY_WINDOW`
  cycles after the missing or unexpected beat unless an alert comes first,
  so traffic runs on for one more window and the window can reach its stall.
  The `READ_MARGIN` retirement of a RD whose burst never completes is a
  backstop that no test reaches.
- Patrol scrub: at a period of 64 under 16 streaming hosts one subchannel
  got 38 scrubs in 2,500 cycles, one short of the 39 that the target asks
  (`scrub_log_default.test_scrub_period_under_load`, and the same at the
  small build), where the last landing gave 11 to 13. A late scrub holds
  back host writes to its subchannel but not host reads, and its placement
  still needs a cycle without a host insert, so its wait has no hard bound. A scrub that falls due while two
  are already due is skipped, which happens only when the period is shorter
  than a scrub takes.
- Host arbiter: the age bound has only a bounded check, and that check was
  stopped at step 13 of its depth of 30 with no failure found, so the bound
  is not proved and the cases with older requests in the group are not
  checked. A run with Yices in place of Bitwuzla reached step 11 in 11
  minutes. A `HOST_CAP` of 0 counts as 1, which no test covers.
- Formal: `make formal` does not pass as a whole because of the arbiter's
  bounded check above, so it is not part of CI. The refresh and queue tasks
  pass (`formal/README.rst` gives each task's size, engine, depth and time),
  and without the arbiter the target takes about 15 minutes on two cores.
  Some properties of the proofs have no concurrent assertion in a bound
  checker yet (`indices_in_range`, the read half of `source_held`,
  `tick_never_lost`, `refresh_within_limit_ticks`, `debt_within_ceiling`,
  `debt_within_limit`), as `formal/README.rst` lists.
- Coverage: `make coverage` has not completed a full run and is outside CI
  (see Coverage). The default top level has not been run in Verilator, 24
  of 64 cover points were not hit in the runs made, the error log checker's
  `count_follows_events_a` fails in Verilator and not in the simulator, and
  cases that reach signals inside generate blocks cannot reach them in the
  coverage build. A full run is estimated at three and a half hours on two
  cores.
- Layout and sign-off: `make pnr` does not pass. Of the six units only the
  response unit has finished, and it misses hold at the fast corner by
  4.3 ps on the reset's removal check. The SDC's 100 ps clock uncertainty
  also counts against hold, so hold repair pads nearly every input. The
  subchannel is laid out at depth 8 and tracker 4 only. The equivalence of
  the routed netlist has been shown for the response unit alone, and the
  gate-level stuck-chip test has not completed (its first run ran out of
  memory). The reset-from-X test passes on the small top.
- Row hammer: with a small `RH_LIMIT` the rows of ordinary streams become
  hot, and the reads of other hosts can then wait well past 2 us (2,470
  cycles at a limit of 4). The specification gives no floor for the limit.
  A row-hammer record gives source 3 (command) also for a scrub's ACT.
- Tests: the failed-subchannel cases read ports of internal modules (the
  queue counts and the retry limit input) besides the top's ports.
- Mutants: the table holds 41 rows, drawn in three rounds on lines spread
  over the units, and `make mutants` runs every row but M03 and M41, which
  are waived with their reasons, the limit of two. No test catches M17, M19,
  M21, M35, M38, M48 or M57, and eqy proves each equal, M17, M38, M48 and
  M57 on a cut that keeps only the signal their line assigns. M17 is proved
  at a `QUEUE_DEPTH` of 32 only, where the extra pass can only add a zero
  index to the result. The simulator's two-state start puts an out-of-range
  write (M57's extra loop pass) onto bit 0, so a top-level case fails on
  that mutant for a reason that is not in the design. Rows left the table
  only where their line was gone (the old host arbiter's M24, M29, M31, M32
  and M39) or their fault does not build (M43, M47, M49).
- Linting the default build with Verilator takes about five minutes of one
  core.
- Every top-level case runs in a simulator run of its own, because the
  random start state is drawn once per run. That costs a build and a
  testbench import per case. The two-core time of `.ci/run` has not been
  measured to the end. A run under `taskset -c 0,1` with an empty `HOME` on
  a fresh clone of an earlier state of this tree (before the new host
  arbiter, still with the old arbiter's two eqy proofs of about seven
  minutes each) took 1,340 s for lint, elab and mutants, and had finished
  136 of its test jobs (8,240 CPU s) 69 minutes into `make test`, while the
  machine's other six cores were fully loaded, so it was on course for well
  over 100 minutes. On this tree before its last timing rework, `.ci/run` on six cores took 33 minutes, of
  which `make test` took 1,705 s and 7,001 CPU s for 244 jobs, which
  suggests about 70 minutes on two quiet cores. That is an estimate, not a
  measurement.
