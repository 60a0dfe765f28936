Test plan
=========

The top level is verified in cocotb against one transaction-level reference
model of the whole block, written from the Interface Specification. The
testbench drives the host request ports and the APB, takes the responses, and
puts a DIMM model behind every subchannel. Each response is checked by the
model as it leaves, and each DIMM model checks every command against the
programmed timing and stores the bursts. Unit testbenches (the decoder, the
scheduler, the row-hammer tracker and the error log's counters) cover volume,
while these tests cover the paths between units and the cases where requests
meet. The scheduler testbench also forces a refresh with every return slot
taken and an aged write waiting (``test_forced_refresh_with_return_slots_taken``),
which must place the REFab and REFsb within the scheduler checker's bound.
In ``test_stall_keeps_banks`` it raises the stall input, a port of its own
top, for 200 cycles under a stream of row hits to eight open banks, and
queues row misses to closed banks in the first cycle of the stall. No command
and no issue may come out in a cycle that follows a stalled one, and no bank
may be closed or opened again because of the stall. Once the stall ends, the
first RD must go at the first legal and free clock, every row of the stream
must still be open, and every read must be served exactly once at its own row
and column.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Job
   * - Host link
     - ``dv/tb/mch_tb/host.py``
     - One queue per host. A request goes out only while the link holds a
       credit for its host on that port, and the hosts that hold one take
       turns, as the egress arbiter of a switch would serve them. Both
       response channels of every port are taken with a programmable chance
       of ready.
   * - APB master
     - ``dv/tb/mch_tb/apb.py``
     - Setup and access phase, accesses back to back.
   * - Reference model
     - ``dv/tb/mch_tb/model.py``
     - Register map, address map, pool table, and the contents of every line
       the tests touch.
   * - Scoreboard
     - ``dv/tb/mch_tb/scoreboard.py``
     - Matches each response to its request and asks the model whether it is
       allowed.
   * - DIMM models
     - ``dv/tb/mch_tb/dimm.py``
     - Timing checks, storage, fault injection and bus statistics per
       subchannel.
   * - Environment
     - ``dv/tb/mch_tb/env.py``
     - Clock, reset, register setup, init table, and the cycle loop that
       steps every driver.

Everything is stepped from one loop. Outputs are sampled on the falling edge
and inputs change right after the rising edge, so a transfer that the
testbench records in cycle *n* is the one the design takes at rising edge
*n*. Accept, response and APB cycles in the model and in failure messages all
use this count.

Setup
~~~~~

After reset every test programs the same way unless it says otherwise. Host
*h* owns granule *h* and every host also owns granule 16, which holds the
lines that hosts share. The address map stays at its reset value, which is
one-to-one in both builds. The init table closes every bank
with PREab and writes five mode registers, each entry waiting one cycle more
than ``T_RP`` or ``T_MRD`` needs, and the environment then writes
``CTRL.INIT_START``, waits for ``STATUS.INIT_DONE`` of every subchannel and
sets ``CTRL.REFRESH_EN``. Lines that a test reads are first stored in the
DIMM models through their backdoor, encoded with the galois reference, and
given to the model as known contents.

Timing set
~~~~~~~~~~

The tests run with the timing registers at their reset values, which are the
DDR5-3200AN 16 Gb x4 set of the Interface Specification, section Registers.
A few tests change a refresh setting, and their entries below say so.

Test inputs
~~~~~~~~~~~

The tables that the tests are built on are data files in
``dv/tests/cases/``, one file for each kind of input, and the testbench reads
them through ``dv/tb/mch_tb/cases.py``. Each file begins with a line that
gives the fields of its rows.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``timing.yaml``
     - The timing set above, which the reference model also takes as the
       registers' reset values, the short refresh and row cycle settings
       of the DIMM model's self-test, and the long ``T_RCD`` set of the
       forced refresh tests
   * - ``init_tables.yaml``
     - The power-up init table of every test and the tables of the
       ``STATUS.INIT_DONE`` cases
   * - ``address_maps.yaml``
     - The reset maps of both builds, the streaming map of the utilization
       target and a one-channel map for the error log self-test, written as
       the line address bit of every field
   * - ``extents.yaml``
     - The pool extents that every test writes after reset, and the
       overlapping extents and the handover extent of the pool cases
   * - ``faults.yaml``
     - The size and seed of the two-chip campaign on the code reference, and
       the chips that the top-level fault cases corrupt

Every input was written for this project, so there is no folder of files
taken from elsewhere.

How a response is judged
------------------------

Every accepted request must get exactly one response, on the channel and port
given by the Interface Specification, section Responses. A response that
matches no outstanding host and tag (a duplicate, a wrong host, a response
from before a reset) fails the test at once, and so does a valid or payload
that changes before the link takes it. At the end of every test the
environment waits for all responses, then for ``STATUS.IDLE`` (up to 2,000
cycles, because completed writes may still sit in a write queue), checks that
``PHY_ERROR`` is clear and collects the errors of every DIMM model.

The end of every test also checks the refresh accounting of each subchannel.
Every tick since ``CTRL.REFRESH_EN`` was set must have become a refresh seen
at the DIMM model (a REFab or a round of four REFsb), debt in
``REFRESH_DEBT``, or a count in ``REFRESH_LOST``. The sum may be one below
the ticks that fit in the elapsed DRAM clocks, for a refresh not yet at the
DIMM, and one above, because the phase of the interval counter is free.
With refresh never enabled the sum must be zero. ``REFRESH_LOST`` must be
zero unless the test drives the debt to 8 on purpose. The check is skipped
after ``T_REFI`` changes or refresh is switched off while enabled.

The pool check is judged with the extent table that held when the request was
accepted. A request accepted in the cycle in which an extent write completes
may see either table.

For read data the model keeps, per line, the accesses whose order is not yet
settled. It knows that access A takes effect before access B when both come
from one host and A arrived first (cycle first, port second), or when A was
answered before B was accepted. Everything else between hosts is free. A read
may then return, for each byte, the value of any write that is not known to
come after it and is not known to be overwritten before it. Once a group of
answered accesses comes before everything still open, it is folded into the
line's base, so histories stay short. For example, host 1 writes X, host 2
writes Y to the same line in the same cycle, and host 3 reads it one cycle
later: the read may return X, Y or the old line, but once both writes are
answered a new read must return X or Y.

The check is per byte. When writes of different hosts overlap in time a torn
mix of two of them passes, which the rules forbid. Requests of one host, and
requests of different hosts that do not overlap, are checked exactly.

Status follows the same rules. A read may be POISON only if a poisoned write
(full, or partial with the poison bit) may be the last to reach it without a
clean full write after it, or while an uncorrectable fault is injected on its
subchannel. A read may be OK only if a clean state may be visible, and its data
must then be the stored line. A partial write accepted while an uncorrectable
fault is injected may leave its line poisoned.

When ``HOST_PENDING[h]`` reads zero, every request of host *h* accepted before
that read is known to be granted, and the model orders them before everything
accepted afterwards.

Tests
-----

All tests are in ``dv/tests/test_top.py``. Each stays under about 20,000
cycles. Unless the table says otherwise a test ends with the end-of-test
checks above, and every test fails on a check that does not hold, on a model
mismatch, on a DIMM error, and on the watchdog, which fails a test that takes
no request and answers nothing for 3,000 cycles (5,000 in the stall test)
while work is outstanding.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``test_registers``
     - Reset value of every register of the build, writable bits, ignored
       writes to read-only registers and ``IRQ_STATUS``, address bits 1:0
       ignored, ``apb_pslverr_o`` with read data zero on unmapped offsets
       (including registers of hosts and subchannels the build does not have),
       and no wait states.
   * - ``test_random_traffic``
     - 1,500 random requests of every opcode, 8% with the poison bit, from
       every host on both ports, half of them to 24 lines shared by all
       hosts, with ready high in 85% of the cycles. Every line is read once
       more at the end.
   * - ``test_sequential_traffic``
     - Each host writes 48 consecutive lines, reads them back, then writes
       half of them partially and reads those again.
   * - ``test_pool_errors``
     - Requests from a host without extents, outside every extent, writing a
       read-only extent and with opcode 3, mixed with good traffic. The number
       of ERROR responses must match, and ``HOST_PENDING`` of every host must
       read zero afterwards.
   * - ``test_backpressure``
     - Random traffic with ready high in 30% of the cycles on both channels,
       and four spells of 200 cycles with one channel not ready at all.
   * - ``test_reset_first_cycles``
     - Reset with an extent write queued, which must be set up in the first
       cycle after ``rst_n`` rises and end in the second. No credit in the
       first cycle, then one credit per host and port in each of the next
       ``HOST_CREDITS`` cycles. A read sent with the first credit is accepted
       in the third cycle, passes the new extent, waits for init and is
       answered with its preloaded line. While in reset a request and an APB
       access are driven, and no credit, response or ``apb_pready_o`` may
       appear.
   * - ``test_reset_mid_traffic``
     - The same reset during random traffic with several hundred requests in
       flight. Nothing from before the reset may come out afterwards. Init is
       run again and traffic resumes.
   * - ``test_region_removed_while_queued``
     - A host fills one subchannel with requests and its extent is removed.
       Requests accepted before the APB write completes finish normally,
       later ones get ERROR. At least eight requests must be in flight at the
       removal.
   * - ``test_region_reassignment``
     - Host A writes a granule with its write cap at 2 per subchannel, so its
       writes queue at ingress. A's extent is removed, ``HOST_PENDING[A]`` is
       polled to zero, and the granule is given to host B, which writes and
       reads every line. B must read its own data.
   * - ``test_region_reassignment_in_place``
     - The same move made in one extent, in the order that the Interface
       Specification, section Pool check, gives. ``VALID`` of A's extent is
       cleared while A writes, ``HOST_PENDING[A]`` is polled to zero and the
       extent is rewritten for B. Exactly A's four reads sent after that must
       get ERROR, and B must read its own data. Once ``HOST_PENDING[B]``
       reads zero, one write changes the extent's ``HOST`` back to A with
       ``VALID`` kept set. Exactly B's four reads sent after that write must
       get ERROR, and A must read B's data. The one-host build gives the
       granule to host 1, which it does not have.
   * - ``test_pool_overlapping_extents``
     - Host 0 owns overlapping extents from the extents table
       ``overlapping`` (read-only over writable, two read-only, two
       writable), and host 1 shares one granule. 400 random requests must
       pass or fail as any covering extent of their own host allows, with at
       least 100 of them in the overlaps. Then the writable extent is
       removed, and writes to the granule left under the read-only extent
       and reads of the granule left under none must all get ERROR.
   * - ``test_dr5_both_channels_one_port``
     - Every host writes through port 0 only, alternating between lines of
       the two channels, and port 0 must carry a write in at least 90% of the
       cycles. All lines are read back.
   * - ``test_dr3_same_line_sequence``
     - W1, P2, R, P3 to one line in four consecutive cycles on one port, and
       split over both ports in two cycles, twelve times over all
       subchannels. R must return W1 merged with P2, and a final read W1, P2
       and P3. The test fails if the requests did not go out in those cycles.
   * - ``test_superseded_write_forward``
     - W1, R0 held at the data channel, and W2 to one line, back to back and
       spaced. After W2 reaches the DRAM and leaves the replay window, R1 is
       sent, and then the channel is released. R0 must return W1's data and
       R1 W2's. This is a counterexample of the ordering model.
   * - ``test_retired_write_still_matchable``
     - A full write, and then a full and a partial write, followed by reads
       of the line as fast as credits allow until well after the line is in
       the DRAM and retired. Every read must return the written line. This is
       a counterexample of the ordering model.
   * - ``test_dr4_forward_with_data_held``
     - Reads that hit a queued write, some behind a partial write, are held
       at a data channel that is not ready, while three queue depths of other
       writes pass through the same subchannel. The held reads must return
       the forwarded lines.
   * - ``test_dr13_partial_writes_full_rate``
     - Partial writes to 40 lines of one subchannel offered on every port in
       every cycle for 800 cycles. Partial writes must be taken in at least 16
       consecutive cycles, and every line is read back.
   * - ``test_poisoned_writes``
     - Full and partial writes with the poison bit read back as POISON, also
       after a clean partial write and with a chip stuck at 0 or at 1 in every
       subchannel. A clean full write makes the line OK again.
   * - ``test_stuck_chip_correction``
     - Isolated and back-to-back reads of 24 lines, first clean and then with
       chip 5 stuck at 1 on one subchannel. All reads are OK with the stored
       line. Refresh is off, so both passes see the same bank states.
   * - ``test_two_chip_error``
     - Chips 2 and 7 corrupt every codeword of one subchannel. All 128 reads
       must be POISON. After the fault is removed the lines read OK.
   * - ``test_failed_chip_in_flight``
     - ``FAILED_CHIP`` is written while reads of a subchannel with that chip
       stuck are in flight, and all are corrected. With the chip marked, a
       single bit error in a second chip must give POISON on every read.
   * - ``test_dr11_one_subchannel_stalled``
     - Subchannel 0 is held uninitialized (its DIMM model keeps
       ``phy_mc_init_complete_i`` low) and refresh is off. Its read queue is
       filled and each host has one more read for it waiting at ingress,
       while every host keeps reading from the other subchannels for 2,000
       cycles. Every host
       must be served by subchannel 1 (same channel as the stalled one) and
       the worst latency must stay under 800 cycles. The stalled reads are
       answered once the subchannel comes up.
   * - ``test_dr12_refresh_debt_read_burst``
     - ``T_REFI`` is 1,600 nCK and the debt limit 8. Reads from every host keep
       every queue busy until ``REFRESH_DEBT`` reaches the limit (it must, and
       it must never exceed it), then after a gap of 20 cycles a burst of
       reads from all hosts meets the paying back. The worst read latency over
       the whole test must be under 800 cycles.
   * - ``test_refresh_debt_limit_zero``, ``test_refresh_debt_limit_nine``
     - ``REFRESH_DEBT_LIMIT`` is written as 0 or 9 and reads back as
       written. With ``T_REFI`` at 800 nCK, reads from every host keep the
       queues busy for ten ticks. ``REFRESH_DEBT`` must reach 8 on some
       subchannel and never read more on any. A queue that runs empty for a
       cycle lets its subchannel pay back, so not every subchannel is
       required to reach 8.
   * - ``test_refresh_limit_lowered``
     - ``T_REFI`` is 1,600 nCK. Reads raise the debt of every subchannel to
       at least 5, the block is made idle, the limit is written as 1 and the
       reads resume in the next cycle. The debt must still be above 2 just
       after the write, reach 1 or less within 2,000 cycles, and then never
       read more than 2 for two ticks.
   * - ``test_refresh_lost_ticks``
     - ``T_REFI`` is 160 nCK, shorter than ``T_RFC``, with no traffic. The
       debt of every subchannel must reach 8, ``REFRESH_LOST`` must count
       the ticks that came after, and ``IRQ_STATUS.REFRESH_LOST`` must be set
       with ``mc_cpu_irq_o`` high while the bit is enabled. With
       ``CTRL.REFRESH_EN`` clear again, writing 1 clears the bit and the
       interrupt, and ``REFRESH_LOST`` holds still.
   * - ``test_refresh_same_bank_toggle``
     - Same-bank refresh with ``T_REFI`` at 800 nCK. Reads raise every debt
       to at least 4, the block goes idle, and ``CTRL.REFRESH_SAME_BANK`` is
       cleared while a round of REFsb is under way. That round must be
       finished and the rest of the debt paid with REFab. Another subchannel
       may still show a whole round whose first REFsb follows within 128
       DRAM clocks, because its banks were already being closed, but no
       later round.
   * - ``test_host_cap_at_stalled_subchannel``
     - Subchannel 0 is held uninitialized, ``HOST_CAP[0].READ`` is 3 and
       ``ARB_AGE_LIMIT`` 64. Host 0 sends reads for subchannel 0 on port 0.
       After 300 cycles exactly 3 + ``HOST_CREDITS[0]`` must be accepted and
       ``HOST_PENDING[0]`` must equal ``HOST_CREDITS[0]``, although the held
       requests have aged. The reads are answered once the subchannel comes
       up.
   * - ``test_host_cap_zero``
     - Subchannels 0 and 1 are held uninitialized, both fields of
       ``HOST_CAP`` are written 0 for host 0 and 1 for host 1 and must read
       back as 2, and ``ARB_AGE_LIMIT`` is 64. Each of the two hosts sends
       reads for subchannel 0 and writes for subchannel 1 in turn on port 0,
       and host 2 sends reads for subchannel 0 at the reset cap. After 400
       cycles host 0 and host 1 must each have exactly 4 + ``HOST_CREDITS``
       accepted (two reads and two writes granted), host 2 8 +
       ``HOST_CREDITS``, and each ``HOST_PENDING`` must equal
       ``HOST_CREDITS``. The other hosts stream to the other channel
       meanwhile and each must get responses. Once the subchannels are up,
       every host streams random traffic for 1,500 cycles and every request
       must be answered. Random traffic from every host does not keep the
       conditions of the age bound, so the worst reads are printed only.
   * - ``test_phy_unexpected_read_beats``
     - The DIMM model of the last subchannel drives a burst of read beats
       with no RD behind it. ``STATUS.PHY_ERROR`` of that subchannel alone,
       ``IRQ_STATUS.PHY_ERROR`` and ``mc_cpu_irq_o`` must be set, and a reset
       must clear them.
   * - ``test_reset_map_neighbours``
     - Under the reset map, 16 pairs of lines 2k and 2k + 1 are preloaded
       and read, then written with new data. Once the block is idle and the
       writes have left the replay window, every line must read back its own
       data from the DRAM.
   * - ``test_target_utilization``
     - The utilization target, see Targets.
   * - ``test_target_utilization_reset_map``
     - The same traffic and refresh setting under the reset address map. Its
       figure is printed for comparison and has no target.
   * - ``test_target_fairness``
     - The fairness target, see Targets.
   * - ``test_target_utilization_scrub``, ``test_target_fairness_scrub``
     - The two targets again with the patrol scrub on over every row at
       ``SCRUB_PERIOD`` 128, its reset value, with which a subchannel's whole
       DRAM is covered. Each must still meet its target and must count at
       least one scrub per subchannel in its window. The scrub is turned off
       before the end-of-test checks.

Targets
-------

The targets are checked at the default build (16 hosts, two channels, queue
depth 32). At other builds the tests run the same traffic with every check
but the target, and print their figures. A missed target fails its test.

Each test prints its figures in one log line that starts with ``FIGURE``. The
README quotes these lines.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Target
     - Measurement
     - Pass
   * - Data-bus utilization
     - ``test_target_utilization``, with the traffic and map described
       below. After 800 cycles the DIMM statistics are cleared, and after
       4,000 more the busy DRAM clocks of every data bus are divided by the
       clocks. The busy cycles of each response channel are printed too.
     - ``data_bus`` at least 0.80 (the mean of the four buses).
   * - Fairness
     - ``test_target_fairness``. Reads only. Each host's share is one line
       per 8 cycles (the peak of half a line per cycle per subchannel, split
       16 ways). Host 0 offers eight times that, every other host exactly
       that. Every host reads consecutive lines from near the start of its
       granule, so all streams use the same bank index and the DRAM, not the
       request ports, limits what is served. Over a 4,000-cycle window after
       600 cycles of warm-up the lines each host received are counted, and
       its weighted bandwidth is the total received times its
       ``HOST_QUANTUM`` over the sum of quanta.
     - ``min_other_ratio`` at least 0.90, ``worst_other_latency`` (accept to
       response, whole test) under 800 cycles, and ``lines_per_cycle`` below
       95% of the request ports, or the window did not test the controller.
   * - Correction cost
     - ``test_stuck_chip_correction``. The median latency of 24 isolated
       reads with a stuck chip minus the median without it. A stall shows as
       a longer back-to-back burst of 72 reads.
     - ``cost_cycles`` at most 8, the slowest corrected read at most 8 cycles
       over the slowest clean one, and ``corrected_burst`` at most 8 cycles
       over ``clean_burst``.
   * - Two-chip detection
     - ``test_two_chip_error`` on the RTL. The campaign of 100,000 bursts runs
       on the model and 1,000 on the decoder testbench.
     - Every read POISON.

Utilization traffic
~~~~~~~~~~~~~~~~~~~

Each of the 16 hosts runs two streams of consecutive lines in its own
granule. The read stream starts at line *h* of granule *h* and the write
stream at line 2^21 + *h*, the same place in the upper half. Every third
request of a host is the next line of its write stream and the others are
the next lines of its read stream, with six requests queued per host at all
times. The offset *h* starts the hosts on different subchannels.

Refresh is on in same-bank mode with ``REFRESH_DEBT_LIMIT`` at 1. With limit
1 every tick is paid within its own interval, so a 4,000-cycle window pays
refresh at its long-run rate. At limit 8 a window this short would postpone
every refresh. Same-bank refresh closes one bank index at a time, so the
other three quarters of the banks keep the data bus busy.

Before the traffic starts the test programs this address map
(``MAP_SEL`` fields by line address bit):

.. list-table::
   :header-rows: 1

   * - DRAM bits
     - Line address bits, two channels
     - Line address bits, one channel
   * - channel, subchannel
     - 0, 1
     - none, 0
   * - column 0 to 6
     - 2 to 8
     - 1 to 7
   * - row 0 to 15
     - 9 to 20, then 26 to 29
     - 8 to 20, then 26 to 28
   * - bank group 0 to 2
     - 22 to 24
     - 22 to 24
   * - bank 0, bank 1
     - 25, 21
     - 25, 21

Bits 22 to 25 hold the host's granule number and bit 21 the half of the
granule, so each of the 32 streams owns one bank in every subchannel. This
is the map a user would program for 16 hosts that stream through their own
regions. Under the reset map all 16 granules differ only in row bits, so the
streams of different hosts meet in the same banks with different rows, and
nearly every access needs a precharge and an activate. With one bank per
stream a row stays open for 128 lines of its stream on each subchannel, the
streams are spread over all eight bank groups, and consecutive lines still
alternate over the channels and subchannels. For example host 5's read
stream uses bank group 5, bank 0 and its write stream bank group 5, bank 2,
while host 13 uses banks 1 and 3 of the same bank group.

``test_target_utilization_reset_map`` runs the same traffic under the reset
map and prints the figure for comparison.

Cover points
------------

The scoreboard counts the events it can see from the ports, and the
environment prints them at the end of every test in a log line that starts
with ``COVER``. The other cover points are built by a test, which checks
that it got there (requests in flight, consecutive cycles, debt at the limit)
and fails otherwise.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Seen by
     - Hit by
   * - Each opcode answered with each allowed status
     - scoreboard
     - ``test_random_traffic``, ``test_poisoned_writes``
   * - Poisoned full and partial writes
     - scoreboard
     - ``test_random_traffic``, ``test_poisoned_writes``
   * - Each pool error (unbound host, outside extents, write to read-only,
       opcode 3)
     - scoreboard
     - ``test_pool_errors``
   * - A read racing a write of another host to its line
     - scoreboard
     - ``test_random_traffic``, ``test_backpressure``
   * - A response held by the link, on each channel
     - scoreboard
     - ``test_backpressure``, ``test_dr4_forward_with_data_held``
   * - A request waiting for a credit
     - scoreboard
     - every traffic test
   * - Read of a line with a queued full write, and with a queued partial
       write
     - test
     - ``test_dr3_same_line_sequence``, ``test_dr4_forward_with_data_held``
   * - Refresh debt at the limit
     - test
     - ``test_dr12_refresh_debt_read_burst``, ``test_refresh_debt_limit_zero``
   * - Debt limit written as 0, with a debt postponed to 8 (seen in the
       register file, since the refresh engine gets 8)
     - test
     - ``test_refresh_debt_limit_zero``
   * - Limit lowered below the debt, ticks lost at a full debt, mode
       changed inside a round of REFsb
     - test
     - ``test_refresh_limit_lowered``, ``test_refresh_lost_ticks``,
       ``test_refresh_same_bank_toggle``
   * - Corrected, erased and uncorrectable lines
     - test
     - ``test_stuck_chip_correction``, ``test_failed_chip_in_flight``,
       ``test_two_chip_error``
   * - Reset with requests in flight, first cycles after reset
     - test
     - ``test_reset_mid_traffic``, ``test_reset_first_cycles``
   * - Extent removed with requests queued, granule reassigned
     - test
     - ``test_region_removed_while_queued``, ``test_region_reassignment``,
       ``test_region_reassignment_in_place``
   * - A request under two covering extents of its host
     - test
     - ``test_pool_overlapping_extents``

Scrub and error log tests
-------------------------

The patrol scrubber, the error log and the interrupt are tested in
``dv/tests/test_scrub_log.py`` with the same environment, scoreboard and
setup. The scrub is invisible to the hosts, so the reference model of the
lines is unchanged and every host response is judged as above. What the
scrub and the log do is checked against ``dv/tb/mch_tb/errlog.py``, which
holds the register fields, the scrub walk, the inverse of the address map and
a tap on the DIMM models. The tap keeps every RD and WR that reaches a DIMM
with its DRAM address, and for a RD the burst that the DIMM returned, faults
included. We decode that burst with the galois reference to get the event the
log must see (kind, chip, and the syndromes of the first codeword that has
any), with and without the failed chip.

A record is judged against the events of its subchannel in the order of their
RDs. It must match the next event in kind, chip, DRAM address, codeword and
both syndromes. Its source must be the scrub (host 0) only for a line on the
walk, and a host read only from a host that read that line. Where an RD may
decode in either mode, because a chip was marked while it was in flight, the
event may be skipped. The log's latency is not specified, so counters and
records are read at least 120 cycles after the last RD they depend on.

The log reader also reads ``RECORD_LINE_LO`` and ``RECORD_LINE_HI`` for every
record, in every test that pops records (the alert and row-hammer tests
included), and compares the line address with the one that the rule of the
Interface Specification, section Error log, gives for the record's subchannel
and DRAM address. The rule is applied under the map that was in force when
the record entered the queue, which is the current map unless the test says
otherwise. With the queue empty both registers must read 0. Where the map is
one-to-one on the lines used, the tests also compare the line address with
the line that was read, scrubbed or hammered, which does not rely on our
inverse of the map.

The walk of a test covers one row (``SCRUB_ROWS.FIRST`` equal to ``LAST``)
unless the table says otherwise, so the scrub of column *k* of bank group 0, bank 0 comes *k* periods after the
first, and a test places its lines there. Refresh is off in these tests
unless the table says otherwise, so that scrub spacing and bandwidth are not
disturbed by a refresh. Each test turns the scrub off before the end-of-test
checks, because the specification does not say whether a waiting scrub keeps
``STATUS.IDLE`` clear.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``test_log_registers``
     - Reset values, writable bits, read-only, write-one-to-clear and
       clear-on-write behaviour of the scrub, log and interrupt registers,
       unmapped offsets of subchannels the build does not have, and
       ``mc_cpu_irq_o`` low with every source enabled and none set.
   * - ``test_scrub_write_back``
     - The walk of one row meets clean lines, two single-bit errors, a chip
       error in every codeword, a two-chip error and a line stored poisoned.
       Only the three corrected lines see a WR, each then holds its encoded
       line, the uncorrectable and poisoned lines are unchanged, and exactly
       four records come out in walk order. ``CHIP_ERRORS``,
       ``IRQ_STATUS.RECORD`` (with ``mc_cpu_irq_o`` masked), the walk order,
       the spacing of the scrub RDs (at least the period less 16 cycles) and
       ``SCRUB_COUNT`` of every subchannel against the RDs seen.
   * - ``test_scrub_same_line_race``
     - Every walk line holds a stored single-bit error. The scrub period is
       48 cycles, and after the first scrub has shown its phase the hosts
       send, to each line, a partial write and a read in either order, a
       full write before them, or both in one cycle on the two ports (same
       host, and two hosts), at offsets from -36 to +36 cycles of the
       scrub's RD. Host results are judged as if the scrub were absent, and
       at the end every line in the DRAM must equal the model's line.
   * - ``test_scrub_rate_period_64``, ``test_scrub_rate_period_1024``
     - 2:1 read/write streams from every host in three windows of 2,500
       cycles: scrub off, scrub at the case's period, and off again. Per
       subchannel, the scrubs counted with the scrub on must be at most one
       per period plus two and at least span / (period + 2 x
       ``SCHED_AGE_CAP``) less one, and none in the first window. The hosts'
       lines per cycle must be at least the mean of the two windows with the
       scrub off times (1 - 2 / period - 0.03). The two periods are two
       cases, so that they can run side by side. These cases and the next
       build no DRAM tap, because they judge only counts and responses.
   * - ``test_scrub_period_under_load``
     - The same streams with the scrub at period 64 and refresh off, counted
       as ``test_scrub_period_every_window_with_refresh`` counts them (see
       Port and timing rule tests): every subchannel must count at least
       2,500 / 64 - 1 scrub RDs, rounded up to 39, in each of four windows
       of 2,500 cycles after the first 2,000.
   * - ``test_scrub_disable_while_late``
     - The same streams with the scrub at period 1, so that a late scrub
       waits for its entry after every scrub. In each of 16 rounds (40 at
       the small build) software sets ``SCRUB_CTRL.ENABLE``, clears it after
       24 to 87 cycles drawn at random, and the streams stop. Every request
       must be answered within 2,000 cycles, and every subchannel must have
       scrubbed.
   * - ``test_scrub_failed_while_late``
     - The same streams with the scrub at period 1. One command of the last
       subchannel gets a parity error on every replay until the retry limit
       fails the subchannel, and the streams run 1,000 cycles more. Every
       request must be answered, those of the failed subchannel POISON or
       ERROR as the model allows, and the other subchannels must go on
       scrubbing.
   * - ``test_scrub_rows_raised_past_walk``, ``test_scrub_rows_lowered_past_walk``
     - The subchannels are idle, the scrub runs at period 1 and
       ``SCRUB_ROWS`` is rewritten once every subchannel has placed 16
       scrub RDs of the first row. In the first case rows 2 to 3 become 5
       to 6, so the walk is left below ``FIRST``, and in the second rows 5
       to 6 become 1 to 3, so it is left above ``LAST``. Every subchannel
       must finish its row in walk order (4,096 RDs) and then read the
       first two lines of the new ``FIRST`` row (5, then 1). Each case
       scrubs a whole row, about 111,000 cycles, so the two cases sit in
       ``dv/tests/test_scrub_rows.py`` and run at the small build only.
   * - ``test_chip_threshold``
     - Chip 5 of subchannel 0 is stuck and ``ERROR_THRESHOLD`` is 6. Host
       reads, one at a time, and the scrub of one row reach it. After each
       read ``CHIP_ERRORS`` lies between the events settled and the events
       seen, and never falls. The chip must be marked once the count reaches
       the threshold, with ``IRQ_STATUS.CHIP_FAILED`` and ``mc_cpu_irq_o``.
       Later reads of every line are OK with their data and the count stays
       still. A single-bit error in chip 2 then makes every read POISON.
       Records, lost records and events must agree.
   * - ``test_chip_marked_with_reads_in_flight``
     - ``FAILED_CHIP`` written by software with hardware marking off while
       96 reads of a stuck chip are in flight, then the threshold (20)
       reached in the other subchannel of the channel with 96 reads in
       flight. Every read is OK with its data. The count of the software
       case lies between the bursts whose first beat came before the write
       and those that came within three cycles of it. Only the hardware mark
       sets ``IRQ_STATUS.CHIP_FAILED``, and a W1C write clears it and the
       interrupt. A second bad chip then gives POISON in both subchannels.
       Refresh is on in this test.
   * - ``test_record_queue``
     - 40 reads of lines with single-bit errors in every chip of one
       subchannel. ``RECORD_STATUS`` shows 32 records and 8 lost, no event
       overflows, every counter is 4. ``IRQ_STATUS.RECORD`` is set but
       masked until ``IRQ_ENABLE`` is written, a write of 0 leaves it and
       W1C clears it. The 32 records are read and popped one by one and
       checked field by field. A pop of an empty queue changes nothing. The
       old line of a partial write then gives a record with source 1 and the
       writer as host, which raises the interrupt again, and a write clears
       ``CHIP_ERRORS``.
   * - ``test_event_overflow``
     - Every subchannel has a stuck chip, and all hosts read 384 lines
       (96 with one host) back to back. Every event must end as a record, a
       lost record or an ``EVENT_OVERFLOW`` count, the counters must equal
       the events, and the records must match events. At the default build
       some event must find its FIFO full.
   * - ``test_scrub_reset_first_cycles``
     - Reset after the scrub RD of a corrected line and before its
       write-back, with host reads in flight. ``SCRUB_COUNT`` is read with
       the setup phase in the first cycle after ``rst_n`` rises, and a host
       read is sent with the first credit and accepted in the third cycle.
       The pool table is empty until the extent write that follows the
       first APB read, so that read gets ERROR, and a read after init gets
       its line. Every log register reads its reset value. After init the walk starts again
       at column 0 of row ``FIRST``, the line is corrected and gives the
       only record.
   * - ``test_record_line_map_change``
     - Eight corrected reads spread over every subchannel under the reset
       map leave their records in the queue while ``MAP_SEL`` is changed,
       with the controller idle, to the utilization map of this plan. The
       test first checks that the new map would give at least one of them
       another line. Then 12 more corrected reads and a scrub of one row
       with two corrected lines run under the new map. The waiting records
       must give the lines that were read under the reset map, and the later
       ones the lines of the new map.
   * - ``test_record_line_sparse_map``
     - The reset map changed so that row bit 0 shares the line bit of column
       bit 0, column bit 1 shares the line bit of row bit 1, and row bit 15
       reads as zero (with one channel, the channel field also names the
       line bit of column bit 2). Two line bits below the granule are then
       selected by no field. Sixteen corrected reads of lines with those bits
       set in every combination must give records whose lines have them
       clear. The scrub then walks a row with bit 1 set and bit 0 clear, and
       columns 0, 1 and 5 hold corrected errors. These locations are reached
       by no line, so the two fields of a shared bit differ there, and the
       record must take the bit from the lower field (the row). Column 5 checks that
       the line bit of column bit 2 comes from the column, also where the
       one-channel build's channel field names it.
   * - ``test_row_hammer_meets_read_events``
     - One host reads two rows of one bank of subchannel 0 in turn with
       ``RH_LIMIT`` at 4, and every line of those rows holds a single-bit
       error, so each RD is a read event and each row that becomes hot is a
       command event, close in time to the read event of the RD before it.
       The test stops at four hot rows or 18 reads, so the queue never
       fills. Nothing may be lost or counted in ``EVENT_OVERFLOW``. The read
       records must match the read events in order with their lines. The
       row-hammer records must match, in number and row order, the ACTs that
       made a row hot as counted from the DIMM model's commands, equal
       ``RH_EVENTS``, name the host, the bank, column 0 and zero syndromes,
       and give a line that maps back to the hot row. The test prints the
       distance from each hot ACT to the nearest read data. The internal latencies of
       the two paths are not specified, so whether the two events reach the
       log in the same cycle is not checked.
   * - ``test_row_hammer_record_of_scrub``
     - ``RH_LIMIT`` 1 and no host traffic, so the first ACT of the walk row
       on each subchannel, placed for a scrub, makes the row hot. Every
       subchannel must give a row-hammer record, and each must name the walk
       row with ``SOURCE`` 2 (scrub) and ``HOST`` 0.

The specification gives no tolerance for the hosts' bandwidth with the scrub
on. We allow the scrub's own share of the data bus, one RD burst of two data
cycles per period on each subchannel (3.1% at period 64), plus 3% for the
difference between two windows of the same random traffic. The test prints
that difference, as ``noise``, next to its figures. With the scrub off, four
such windows at the default build were within 3.3% of each other. The
bandwidth is compared at the default build only. At the small build the one
host, with six requests queued, varied by 12% between windows of the same
traffic with the scrub off, so there the figures are printed and the scrub
rate is checked.

The model part has a self-test of its own,
``dv/tests/test_errlog_selftest.py``, run by pytest: the walk order, the map
inverse at both builds, the record's line address under the reset and
utilization maps of both builds, with a line bit shared by two fields, with
unselected bits and with the channel field of a one-channel build, the
classification of clean, corrected, erased, poisoned and two-chip bursts, the
record fields, the reader's line check on a stub register file and the DIMM
tap.

Scrub status tests
------------------

``STATUS.SCRUB_BUSY[S]`` is set while the write entry reserved for the scrub
is occupied, from the placement of a line until the entry is released. The
tests in ``dv/tests/test_scrub_status.py`` read ``STATUS`` back to back, one
read every two or three cycles, and keep the bit with the cycle of each
access phase. Samples within 8 cycles of an edge of an expected interval are
not judged, because a read returns what the register held a cycle or two
earlier. The cycle of the release is not seen at the ports, so once the
scrub's last command has retired we allow 64 cycles on an idle subchannel
for the bit to clear. ``REPLAY_WINDOW`` is at
its reset value of 16 and refresh is off.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``test_scrub_busy_write_back``
     - A corrected line at period 400. The bit is set from the scrub's RD
       until its WR has retired (WR plus ``REPLAY_WINDOW``), then clear until
       the next scrub, and the line holds its corrected burst.
   * - ``test_scrub_busy_clean``
     - A clean line. No WR, and the bit is set from the RD until the RD has
       retired, then clear until the next scrub.
   * - ``test_scrub_busy_cancelled``
     - ``T_RCD`` is 200 nCK and, half a period before each scrub, a host
       read opens another row of the walk's bank, so every scrub RD waits
       about 60 cycles for a PRE and an ACT after its placement. Full host
       writes to 23 walk lines, one per scrub at period 320, are swept from
       88 cycles before to 88 after the scrub's due point in steps of eight.
       Each line holds a single-bit error, so a scrub that goes on writes it
       back. A line with only the host's WR, or with no RD but the bit seen
       set, was cancelled (a scrub dropped at its placement never sets the
       bit), and at least one must be. A scrub whose host write was accepted
       more than 24 cycles before its RD must not write back. Whatever the
       ending, the bit must be clear from 64 cycles after the scrub's own
       last command has retired (after the host write has completed, for a
       scrub without a RD) until 70 cycles before the next due point, when
       the next scrub is placed. The host's WR may go much later, because
       the write queue drains by its watermarks.
   * - ``test_scrub_busy_failed_subchannel``
     - ``REPLAY_RETRY_LIMIT`` 2 and a parity error on the scrub's RD and on
       its replay, so the subchannel fails with the scrub in progress. The
       bit must be seen set between the first alert and the failure and
       must be clear from ``QUEUE_DEPTH`` + 16 cycles after the first
       ``STATUS`` read that shows the failure, for four periods, while
       subchannel 0 keeps scrubbing.
   * - ``test_scrub_busy_replayed_write_back``
     - A parity error on the write-back WR of a corrected line. The WR must
       be driven again, the bit must stay set until the replayed WR has
       retired and then clear, and the line must hold its corrected burst.
   * - ``test_scrub_busy_disable_sequence``
     - Host reads run while the scrub walks one row at period 64 with
       corrected lines on it. Software clears ``SCRUB_CTRL.ENABLE`` and
       polls until the bit clears, which must take under 2,000 cycles. For
       four periods after that no RD or WR may reach the walk row and
       ``SCRUB_COUNT`` must stand still. The period is then set to 96 and the
       scrub enabled again, and its next five RDs must be 96 cycles apart on
       average, within 16.

Arbiter tests
-------------

The tests in ``dv/tests/test_arbiter.py`` run at the default build and at a
build with four hosts, one channel and ``QUEUE_DEPTH`` 8 (entry
``arbiter_d8``), where one free entry is easy to reach. A grant is seen at
the ports through ``HOST_PENDING[h]``, which counts the host's requests that
are accepted and not yet granted.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``test_arb_last_free_entry``
     - ``T_RCD`` is at its largest (1,000 nCK), so every RD waits about 250
       cycles for its row and the read entries stay taken. The read queue of
       subchannel 0 is filled to one free entry by hosts outside the
       contending groups, and ``HOST_PENDING`` must then read zero for all.
       Three hosts then send reads to subchannel 0 in consecutive cycles,
       two rounds. After 40 cycles the sum of ``HOST_PENDING`` must be
       exactly the contending reads less one, so nothing was granted past
       the last entry. Every read must then be answered once with its own
       data.
   * - ``test_arb_last_two_entries_both_subchannels``
     - The same with both read queues of channel 0 at two free entries and
       contending reads alternating between the subchannels. Exactly two
       per queue may be granted.
   * - ``test_arb_age_bound``
     - ``ARB_AGE_LIMIT`` 8. Every host but the last streams 2:1 reads and
       writes to subchannel 0 under the utilization map with
       ``HOST_QUANTUM`` 255, and their read caps add up to ``QUEUE_DEPTH`` -
       3, so the read queue always keeps the three free entries under which
       the age bound holds. Every cap is at least 2, so only as many hosts
       stream as the room allows two entries each (14 at the default build,
       two with four hosts) and the rest stay idle. The last host, with quantum 1, sends eight reads
       to subchannel 0 one at a time. Each must be granted within ``ARB_AGE_LIMIT`` + 4 + 2 x
       ``NUM_HOSTS`` cycles of its accept (44 at the default build, 20 with
       four hosts). The last ``HOST_PENDING`` read that still shows the
       request waiting is judged, less two cycles for the read's own lag,
       so polling never makes a late grant look early.
   * - ``test_arb_age_bound_smallest_cap``
     - As ``test_arb_age_bound``, with both ``HOST_CAP`` fields of the last
       host written 0, which must read back as 2. The last host sends each
       read once the previous one is answered, so it holds no entry and
       meets the cap condition of the bound, and each read must be granted
       within the same bound.
   * - ``test_arb_age_bound_largest_cap``
     - The same with both fields written 63.
   * - ``test_arb_cap_ends``
     - Writes of 0, 1, 2 and 63 to each ``HOST_CAP`` field must read back as
       2, 2, 2 and 63, with the other field unchanged. Subchannel 0 is then
       held uninitialized. The first host, with both fields written 0, sends
       reads for it on port 0, and 300 cycles later the last host, with both
       fields at 63, does the same. After another 300 cycles the first host
       must have exactly 2 + ``HOST_CREDITS`` reads accepted and the last
       host ``QUEUE_DEPTH`` - 2 + ``HOST_CREDITS``, and each
       ``HOST_PENDING`` must equal ``HOST_CREDITS``. Every read is answered
       once the subchannel comes up.
   * - ``test_arb_age_behind_heavy_traffic``
     - The same traffic with ``ARB_AGE_LIMIT`` 16 and the reset caps, so
       the queues fill and the round robin holds the last host back. Queue
       room is not seen at the ports, so the bound is not judged. At least
       one read must wait the age limit, and none may wait 20 limits.

Row-hammer tests
----------------

The tracker has a unit testbench of its own (``dv/unit/rh_tracker``), built
at 16 and at 4 entries per bank (entries ``rh_tracker_e16`` and
``rh_tracker_e4``). A Python model of the tracker follows the Design
document, section Row-hammer tracker, at its stated cycles: the table update,
the bypass, the clear by generation, the hot table with its waiting row, the
release operations, and the RFM that also releases rows made hot just before
it. The testbench drives one ACT report, RFM and tick per cycle and compares
``rh_sched_hot_o``, ``rh_sched_hot_full_o``, ``rh_ref_rfm_req_o`` (bank group
and bank included) and the event with ``rh_regs_hot_o`` against the model in
every cycle. Two checks stand apart from the cycle model. The model's own
tables must keep the bound of the Interface Specification (a tracked row's
count at least its ACTs since the last clear, and a row out of a full table
at most the smallest count). From the events alone, a row in a bank that has
seen no more rows than the table holds must be reported within 3 cycles of
its limit-th ACT since its last release, or when it leaves the waiting place.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``test_random_same_bank_rfm``
     - 40,000 cycles of ACTs over eight banks, four whose rows fit the table
       and four with two to three times as many, limit 6, RFMsb. An emulated
       refresh engine answers each request after 1 to 39 cycles and adds
       unrequested RFMs. Rows that the scheduler would hold get only
       replayed ACTs. At least 10 events, evictions, releases and bound
       checks must occur.
   * - ``test_random_all_bank_rfm_with_clear``
     - The same with RFMab, a tick every 400 cycles and a clear every three
       ticks.
   * - ``test_saturation_no_rfm_storm``
     - One more row than the table holds, cycled in one bank until every
       count is past four times the limit of 4. No event, hot row or RFM
       request may appear.
   * - ``test_decoy_after_release``
     - The decoy attack: row X hot and released, a decoy churning with
       enough other rows to fill the table, then X again. The events must
       match the model, and the stimulus is first shown to tell apart a
       tracker that sets the count back at a release.
   * - ``test_back_to_back_one_bank``
     - ACTs to one bank in every cycle and at gaps of one to five cycles,
       which the bypass must serve. The events name the host of the
       limit-th ACT.
   * - ``test_hot_table_full``
     - Limit 0 (taken as 1), four held rows, a fifth waiting with
       ``rh_sched_hot_full_o`` high and a sixth dropped. The fifth moves in
       after an RFM and the sixth is marked by its next ACT.
   * - ``test_clear_period``
     - A row one ACT short of the limit starts again after a clear, and a
       hot row stays held across the clear until its RFM.
   * - ``test_enable``
     - With ``enable`` clear nothing is counted, while a row that was hot
       keeps asking for its RFM and is released by it.
   * - ``test_release_before_entry``
     - Rows made hot by an ACT 3, 2, 1 and 0 cycles before an RFMsb of
       their bank. At 2 and 1 the row gets its event but is never held and
       never asked for. At 3 it is held in the RFM's cycle only, and at 0 it
       stays held.
   * - ``test_waiting_row_release_and_timing``
     - ``rh_sched_hot_full_o`` rises 3 cycles after the ACT of a waiting
       row. With no ACTs, an RFM in cycle *r* lets the row move in with
       ``rh_sched_hot_full_o`` high up to *r* + 3 and the row shown from
       *r* + 4. A waiting row that an RFM covers enters released.
   * - ``test_claim_by_act_in_rfm_cycle``
     - An ACT to the released row's bank in the RFM's own cycle claims the
       release, so the waiting row is shown from *r* + 3.

The top-level tests are in ``dv/tests/test_rowhammer.py`` and run at the
default and the small build (entries ``rowhammer_default`` and
``rowhammer_small``). They set ``RH_CLEAR_PERIOD`` to 0 and ``RH_CTRL.ENABLE``
after init. The DIMM model counts the ACTs of every row between two RFMs
that cover its bank, keeps its own rolling activation count per bank with the
test's thresholds, and flags an ACT to a bank whose count is at the maximum.
It also checks ``T_RP``, ``T_RFC``, ``T_RFCSB`` and ``T_REFSBRD`` before and
after every RFM.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``test_one_host_hammers_one_row``
     - The last host keeps one read outstanding to each of two rows of one
       bank, so every read is an ACT, while the other hosts stream at their
       share of 80% of the data buses for 1,200 cycles. The limit is 8,
       above the few ACTs that a streamed row gets. Each hammered row must
       get more than twice the limit in ACTs and never more than the limit
       between RFMs, RFMs of the bank must reach the DIMM, the hammered rows
       must have records of kind 2 naming the host, every record's line
       address must map back to its bank, row and column 0, ``RH_EVENTS``
       must count the records and ``IRQ_STATUS.ROW_HAMMER`` must be set. Every
       streaming host must get 90% of its weighted bandwidth and a worst
       read latency under 800 cycles.
   * - ``test_raa_rfm_random_traffic``
     - Random reads and writes from every host for 1,200 cycles with
       ``RAA_THRESHOLDS`` at 16 and 32 and the limit out of reach (RFMab at
       the small build). RFMs must occur, and no ACT may find its bank's
       count at the maximum.
   * - ``test_hammer_with_full_refresh_debt``
     - ``T_REFI`` at 1,200 nCK and a debt limit of 8. The hammer runs while
       up to three hosts read their own lines in order, each in a bank index
       of its own, until the debt of subchannel 0 is 8. Then every other
       host sends 8 reads. The hammered rows are checked as above, and every
       read but the hammering ones must be answered within 800 cycles.

Every case of these entries passes at both sizes in a full run of ``make
test`` on this tree. The measured figures are in the README's results table.

The tests in ``dv/tests/test_rfm_rows.py`` (entries ``rfm_rows_default`` and
``rfm_rows_small``) set the row limit or the RAA threshold so low that the
ACT which opens a row also asks for the RFM that closes it. Each case runs two
settings, each from reset. Every host offers a request every second cycle
while fewer than 16 of its requests (8 at the default build) are unanswered.
The DIMM model checks the timing and the test's RAA thresholds, and the model
checks every answer. A request still unanswered 4,000 cycles after its
acceptance ends the setting and fails the case. The limit is above the sum of
the Arbitration bound and the Scheduling bound at that window, with an RFM
counted for every row miss ahead of the request. No request may be answered
with ERROR.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``test_hot_row_limit_one``
     - ``RH_LIMIT`` 0 and then 1, ``RAA_THRESHOLDS`` at 1000 and 1023 and
       RFMsb, so every ACT makes its row hot. Reads (80%) and full writes
       (20%) go to two rows of one bank per host for 2,000 cycles. The small
       build uses host 0 on rows 0x3360 and 0x3361 of bank group 2, bank 1,
       subchannel 0, with refresh off. The default build adds hosts 1 to 3 on
       the same rows of subchannels 1 to 3 and hosts 4 to 7 on bank group 5,
       bank 2, with REFsb at ``T_REFI`` 1,200 nCK for limit 0 and REFab at
       2,400 nCK for limit 1. Every request must be answered.
   * - ``test_raa_initial_one``
     - ``RAA_THRESHOLDS.INITIAL`` 1, ``RAA_REF_DECREMENT`` 29 and
       ``RH_LIMIT`` 65535, first with ``MAX`` 7 and refresh off, then with
       ``MAX`` 1 and REFab at the reset interval. Reads (60%), full writes
       (30%) and partial writes go for 1,500 cycles to two rows in each of
       three banks on both subchannels of a channel (host 0, and hosts 0 to 3
       at the default build). Every request must be answered, and no ACT may
       find its bank's count at ``MAX``.

Forced refresh tests
--------------------

A forced refresh closes its banks without waiting for a column command, so
the ACTs to those banks are held ahead of it. Otherwise a row would be
opened only to be closed again by the refresh. The tests in
``dv/tests/test_refresh_hold.py`` run at the default build (entry
``refresh_hold_default``) with the timing set ``long_rcd``, where ``T_RCD`` is 80 nCK, ``T_RAS`` 106, ``T_RC`` 132 and
``T_REFI`` 1,600. The DIMM model checks the programmed ``T_RCD``. With
``REFRESH_DEBT_LIMIT`` at 1 every tick makes the debt reach the limit, so
every refresh is forced.

The hold predicts each tick from the ones before, so the DIMM model's check
is armed only after every subchannel has refreshed twice with no traffic.
From then on it flags every REFab or REFsb that closes a row whose ACT had
no RD or WR to that bank after it. For each flagged row the test prints the
cycles from its ACT to the cycle in which the tick's refresh would have
started in an idle subchannel (the idle refresh cycle). It also prints how
long its RD could have gone before the close, the RDs and WRs the
subchannel placed meanwhile, the bursts the data bus had room for, and the
first column command to the row once it was opened again. For the first
refresh of each tick it prints the cycles from the last ACT and from the
last RD or WR to its banks to the idle refresh cycle, which show where the
hold starts and where the force stops column commands.

The specification lets a column command kept back by other traffic miss the
force, but the full-queue cases flag those rows as well. We keep them
strict because such a row costs the refresh its ``T_RAS`` all the same, and
the figures tell a late hold from a RD kept back by a drain. Note that the
DIMM model flags a row at the next refresh of its bank, so a row that a
plain PRE closed with no RD or WR is counted there too.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``test_forced_refresh_hold_paced_all_bank``
     - Every host reads 48 lines at random rows of its own granule, so
       nearly every read opens a row, for four ticks. The hosts keep about
       four reads of each subchannel in flight between them, so a RD seldom
       waits for the data bus after its ACT. No row may be closed unused by a REFab,
       every read returns its line, and every line is read back at the end.
   * - ``test_forced_refresh_hold_paced_same_bank``
     - The same with ``CTRL.REFRESH_SAME_BANK`` set, where no REFsb of a
       forced round may close a row unused.
   * - ``test_forced_refresh_hold_all_bank``,
       ``test_forced_refresh_hold_same_bank``
     - The same in either mode with every host's queue kept full of 80%
       reads, 10% full and 10% partial writes, so RDs also wait behind
       other requests. Every row closed unused counts, and the judge of the
       Refresh rule (see Port and timing rule tests) gives its faults,
       excused rows and rows closed early as a figure.

Port and timing rule tests
--------------------------

These cases check single rules of the Interface Specification from the
ports, each with the input that broke it. ``dv/tests/test_port_rules.py``
runs as ``port_rules_default`` and ``port_rules_small``, and
``dv/tests/test_timing_rules.py`` as ``timing_rules_default`` and
``timing_rules_small``. ``dv/tests/test_forced_refresh_rows.py`` runs in
``timing_rules_small`` only. The DIMM model applies a timing register's new value
to every pair of commands whose later one is on the DFI from *t* + 2, where
*t* is the write's access phase.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - What it checks
   * - ``test_read_margin_register``
     - ``READ_MARGIN`` reads 4 after reset and reads back what was written,
       with no slave error.
   * - ``test_error_slot_held_until_taken``
     - With ``HOST_CREDITS`` at 2 and the no-data channel not ready, the
       credits at the link and the slots of untaken ERRORs never add up to
       more than 2, and both credits come back once the ERRORs are taken.
   * - ``test_failed_chip_counts_earlier_bursts``
     - With chip 4 stuck and ``FAILED_CHIP`` written mid-stream,
       ``CHIP_ERRORS`` equals the bursts whose first beat came by the
       access phase.
   * - ``test_failed_chip_other_chip_earlier_bursts``
     - The same with chip 6 marked. Bursts that came by the access phase
       leave OK with the right data and later ones leave POISON.
   * - ``test_failed_write_entries_free``, ``_stuck``, ``_refilled``,
       ``_refilled_stuck``
     - A subchannel fails by the retry limit or a stuck alert while partial
       writes have merge RDs out, and in the refilled cases every host keeps
       writing to it. The write queue checker holds every entry to
       ``QUEUE_DEPTH`` + 16 cycles of F, and ``STATUS.IDLE`` must read set
       once every request is answered.
   * - ``test_failed_write_entries_free_after_f``
     - Every host streams writes through a stuck-alert failure at a write cap
       of 2. Host 0's grants, dated by ``HOST_PENDING``, must meet the age
       bound counted from the release of its earlier writes, and
       ``STATUS.IDLE`` must read set 16 cycles after the last insert.
   * - ``test_timing_write_all_bank_refresh``,
       ``test_timing_write_same_bank_refresh``
     - While a refresh debt is paid back, ``T_REFSBRD``, ``T_RFCSB``,
       ``T_RFC`` and ``T_RCD`` are raised one after another, and the DIMM
       model checks every later command against the new values.
   * - ``test_beat_error_stop_first_half``, ``_two_beats``, ``_slip``
     - A RD loses its first half, two of its first eight beats, or slips by
       a cycle, and the last command of normal traffic comes by A + 2, where
       A is E + ``REPLAY_WINDOW`` + 1.
   * - ``test_forced_refresh_no_idle_rows_all_bank``, ``_same_bank``
     - With every host streaming and every refresh forced, no row is closed
       unused by the refresh while the subchannel placed no RD or WR between
       the row's ``T_RCD`` and its close.
   * - ``test_forced_refresh_no_idle_rows_all_bank_b``, ``_c``, ``_e``,
       ``_f``, ``_g``, ``_all_bank_limit_2``,
       ``_all_bank_limit_2_refi_1600``, ``_same_bank_limit_1``
     - The same rule at other start states, debt limits of 1 and 2 and
       ``T_REFI`` of 1,600 and 3,200 nCK. The log lists the subchannel's
       commands from the ACT to the refresh of every row found, and the
       failure names any RD or WR to the row's bank group placed from its
       ACT up to its ready point, whose spacing may have kept the row's own
       column command back.
   * - ``test_unused_rows_all_bank_limit_1_refi_1600_a`` to
       ``test_unused_rows_same_bank_limit_2_refi_2800``
     - The same count on the small build, at three start states (``_a``,
       ``_b``, ``_c``) for each of REFab and REFsb, debt limits 1 and 2 and
       ``T_REFI`` 1,600 and 3,200 nCK, and at one start state for each mode
       and limit at 2,000, 2,400 and 2,800 nCK, 36 cases. The hosts stream
       for 16 ticks or 7,200 cycles, whichever is shorter (9 ticks at 3,200
       nCK), to keep a case under 10,000 cycles.
   * - ``test_write_rows_all_bank_refi_2737_h``, ``_t``
     - Small build, REFab forced at every tick (``T_REFI`` 2,737 nCK, limit
       1, ``HOST_CAP`` 8), the host sending reads (1/2), full writes (1/4)
       and partial writes (1/4) to four rows in each of four banks for eight
       ticks. These cases judge the Refresh rule with its exceptions. The
       tick is not seen at the ports, so its bounds are taken from every
       forced refresh of the run (the last RD or WR to its banks, the first
       PRE or REF) and carried between refreshes by the tick spacing. A row
       closed unused by a forced refresh is a fault if a column command of
       its kind keeps every spacing rule to the placed RDs and WRs in some
       slot from its ready point to the cycle after the tick. It is excused
       if none does, or, for a RD row, if any RD or WR was placed from 32
       cycles before its ready point to the force, because a write drain and
       full return slots are not seen at the ports. The cases fail on any
       fault or on tick bounds that do not meet. The other forced-refresh
       cases print the same judge's figure beside their own count.
   * - ``test_rfm_holds_its_banks``
     - Under RFM traffic at near-zero timing, no ACT goes to a bank index
       after its PREsb until a refresh or RFM covers it.
   * - ``test_forced_refresh_ahead_of_waiting_rfm``
     - The same settings with every host sending, four requests deep, for
       8,000 cycles. At least one forced REFsb must go ahead of an RFMsb whose
       bank index a PREsb has already closed, and every such RFMsb must be
       placed afterwards. The scheduler checker bounds the forced REFsb from
       the cycle it displaces the RFM, and the RFM again once it is asked for
       after the round.
   * - ``test_debt_through_long_recovery``
     - Twelve alert pulses keep a subchannel in settle for about 3,000
       cycles. ``REFRESH_DEBT`` rises, is back within the limit within one
       ``T_REFI`` of the resume, and no tick is lost.
   * - ``test_aged_head_wide_timing``
     - With ``SCHED_AGE_CAP`` 0 and row-miss timings at 1,023 nCK, aged row
       misses behind younger ACTs and row hits are served with the right
       data and every timing kept.

``dv/tests/test_timing_writes.py`` runs as ``timing_writes_default`` and
``timing_writes_small``. Each case writes a timing register a set number of
cycles after a chosen command on the DFI, checks that the new distance from
that command still reaches past *t* + 2 and that a command it governs comes
later, and then reads back with the data checked.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - What it checks
   * - ``test_timing_write_scrub_refresh``
     - With scrub and refresh running on an idle controller, ``T_RP``,
       ``T_RC``, ``T_RRD_S`` and ``T_FAW`` are raised just after a PRE or an
       ACT.
   * - ``test_timing_write_after_mode_register_write``
     - ``T_MRD`` is raised three cycles after the last MRW of the init table.
   * - ``test_timing_write_after_rfm``
     - ``T_RFCSB`` and ``T_RFC`` are raised just after an RFMsb and an RFMab.
   * - ``test_timing_write_alert_recovery``
     - Writes land after a recovery's PREab, after its first reopening ACT
       with eight banks open, after a replayed ACT, and a few cycles before
       an alert while the window still holds the commands to replay.
   * - ``test_timing_write_back_to_back``
     - Two writes in consecutive transfers, raising and lowering values.

``dv/tests/test_refresh_accounting.py`` runs as ``refresh_accounting_default``
and ``refresh_accounting_small``. It reads ``REFRESH_DEBT`` and
``REFRESH_LOST`` all through a run of debt limits 1, 4 and 8 under reads and
idle, lines each reading up with the refreshes the DIMM model has seen, and
needs refreshes, debt and lost ticks to add up to the ticks since
``CTRL.REFRESH_EN`` at every settled reading. It also holds the debt to the
limit plus one. It runs at the reset timing and at the widest timing set, with
all-bank and same-bank refresh.

The scrub-rate case ``test_scrub_period_every_window_with_refresh`` of
``scrub_log_*`` counts scrub RDs at the PHY port in four windows of 2,500
cycles after the first 2,000, with every host streaming, refresh on and a
period of 64, and needs 39 in every window of every subchannel. It also
reads ``SCRUB_COUNT`` at the window edges and gives the scrubs ended per
window as a figure. The cases ``_g`` and ``_l`` drive the same load from
two other start states, those that gave the lowest windows on the default
build. ``test_scrub_period_every_window_with_refresh_worst`` and
``test_scrub_period_under_load_worst`` (refresh off) start the streams at
the lines of the state ``scrub_period_worst`` in
``dv/tests/cases/stream_starts.yaml``: on the default build one stream per
host, every third line written, with each host owning eight granules, and
on the small build a read and a write stream. No host line may fall in the
row that the scrub walks.

``dv/tests/test_aged_bound.py`` runs as ``aged_bound_default``. Every host
sends reads (80%) and full writes (20%) to random lines of its own granule
whenever it holds a credit, with ``HOST_CAP`` 32, refresh off, for 3,000
cycles. The cases judge the Scheduling bound from the ports: whenever a
request is surely aged and still waiting, a request of its subchannel that
was possibly aged by then must reach its RD or WR within one row miss with
a turnaround, computed from the timing registers with every term added end
to end plus 9 cycles of placement (121 cycles at ``T_CL`` 265 nCK, 70 at
the reset timing). A request's queue entry is not seen at the ports, so it
is aged ``SCHED_AGE_CAP`` cycles after its acceptance at the earliest and
after the credit that proves its grant at the latest.
``test_aged_bound_late_read`` and ``_c`` run at ``T_CL`` 265, ``T_CWL`` 23
and ``T_RTW`` 252 nCK with ``REPLAY_WINDOW`` 15,
``test_aged_bound_reset_timing`` at the reset timing, and
``test_aged_bound_short_turnaround`` at ``T_CL`` 265 with ``T_RTW`` left at
12, where it also fails if a RD's and a WR's bursts share the data bus.

Builds
------

The tests read ``NUM_HOSTS`` and ``NUM_CHANNELS`` from the widths of the top's
ports, and ``QUEUE_DEPTH`` and ``RH_ENTRIES`` from the environment variables
``MCH_QUEUE_DEPTH`` and ``MCH_RH_ENTRIES`` (the make target sets them with the
matching ``-G`` parameters). ``make test`` runs the file at the default build
and at the small build (1 host, one channel, queue depth 8, 4 tracker
entries). With one host, the tests that need two hosts use host 0 for both
roles, and ``test_pool_errors`` unbinds host 0 for a while instead of using a
second host.

The reference model and the scoreboard have a self-test of their own,
``dv/tests/test_model_selftest.py``, run by pytest. It replays hand-written
sequences and random histories of a serial memory, and plants a wrong line, a
stale line, a duplicate response and responses on the wrong port or channel.

Running the tests
-----------------

``make test`` runs every entry of ``dv/tests.yaml`` through
``scripts/run_tests.py``. Every simulator run pays about 20 CPU seconds
before its first case, because the simulator builds the design again for
each run (its build folder cannot be shared by runs that load cocotb) and
the testbench is imported again. The cases of an entry marked ``split`` are
therefore packed into runs of up to about 240 CPU seconds, by the costs
recorded in ``dv/test_costs.tsv``. A case with no recorded cost, a longer
one, and one listed under ``alone`` run by themselves. For example, the 37
cases of ``top_default`` share about ten runs, and the runs of all
entries spread over the cores, longest first.

Every case is still reported under its own name. A case that a crashed or
timed-out run did not report fails as ``ENTRY.CASE (run failed)``, and so
does the case whose simulated time holds a checker assertion or ``$error``,
or every case of the run when the error cannot be placed in one case. At the
end the runner prints the wall and CPU seconds of every run, then the known
issues, and last the line with the counts of passed and failed tests.
``--only ENTRY`` runs one entry, ``--case NAME`` runs one cocotb case alone
in its own simulator, and ``--record-costs`` stores the measured CPU seconds
of every case for the next run.

The top-level entries set ``MCH_GALOIS_COMPILE`` to ``python-calculate``,
which skips galois's compile step on first use and gives the same codewords.

The planted faults of ``dv/mutants.tsv`` each name one test case,
``entry.case``, the cheapest case found to fail with the fault in place.
``scripts/mutants.py pick`` tries a list of cases on a row, cheapest first,
and names the first that fails. ``make mutants`` applies each enabled row to
a copy of the RTL and runs its case alone.

Cases covered elsewhere
-----------------------

The case of an alert during a write drain is covered by
``alert_default.test_alert_mid_write_drain``. The case of a partial write, a read and
a scrub of one line at once is covered by
``scrub_log_default.test_scrub_same_line_race``.

Alert recovery
~~~~~~~~~~~~~~

These are the alert tests (entries ``alert_default`` and ``alert_small``). The DIMM model drops commands and
raises its alert as the Interface Specification, section Command parity
alerts, describes. A test names the command that gets the parity error by its
kind and its order after a trigger, and may set the pulse width to any number
of cycles from 3 to 255. Every test also checks that the DIMM model finds no
timing or bank-state error, that ``STATUS.PHY_ERROR`` stays clear, and that
``ALERT_COUNT`` counts the alerts.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_alert_replay_sequence``
     - The example of the specification: RD of X, ACT of Y's bank with the
       parity error, RD of Y. No command of normal traffic after cycle A + 2,
       then the PREab, the reopening ACTs in bank order, the three commands
       again in the slots they first had and at their first spacing, the
       closing PREab, and normal traffic within 353 cycles of the alert's
       rise. Both reads return their lines. The DIMM model's own self-test
       checks its drops, its latency of 10 cycles and its pulse of 16.
   * - ``test_alert_read_before_write``
     - Read R of X, full write W of X in the next cycle, parity error on the
       first command after R's RD. R returns the old line and DRAM ends with
       W. W's WR is first driven at least ``REPLAY_WINDOW`` cycles after R's
       RD was last driven (R-2). Repeated with W a partial write.
   * - ``test_alert_merge_and_scrub_reads``
     - Parity error on the merge RD of a partial write, then on the command
       after it, and the same for a scrub's RD. The merged line is correct and
       not poisoned, the scrub writes back only a corrected line, and the
       dropped RD makes no error-log record (DR-7).
   * - ``test_alert_during_replay``
     - A second parity error on the second replayed command. The next replay
       starts again at the oldest unretired command and every request is
       answered once (DR-8).
   * - ``test_alert_mid_write_drain``
     - The requirements' corner case: parity error on a WR during a write
       drain, with two writes of one line in the window. DRAM ends with the
       younger write's data.
   * - ``test_alert_replayed_read_retires_first``
     - Review case C-3. ``T_CL`` at 100 and ``REPLAY_WINDOW`` at 12, so a RD
       falls due long before its line arrives and retires only once its burst
       is whole. Parity error on the command after a RD of X, so the RD of X
       is still in the window at the alert and must be replayed with the
       dropped commands. Reads of other lines right after the resume reuse
       every return slot. Each read returns its own line. Repeated with the
       merge RD of a partial write, whose merged line must be right.
   * - ``test_alert_line_in_flight``
     - Model finding: ``T_CL`` at 100 and a pulse of 3 cycles, parity error
       on the command after a partial write's merge RD, so the alert ends
       while the first line is still on its way. The PREab comes after that
       line's last beat and the merged line is correct.
   * - ``test_alert_retry_limit``
     - ``REPLAY_RETRY_LIMIT`` at 2 and a parity error on every replay, so
       subchannel 1 fails while every host reads from the other
       subchannels. ``STATUS.SUBCH_FAILED[1]``, ``IRQ_STATUS.SUBCH_FAILED``,
       ``mc_cpu_irq_o`` and one record of kind 3 and source 3 with the bank
       group and bank of the oldest unretired command. Subchannel 1 drives
       nothing after the failure, its queued reads return their line or
       POISON, and then more reads and writes than its queues hold get
       POISON and ERROR. The other subchannels keep at least 90% of the
       lines per cycle that they served before, and every read under 2 us.
       The bounds on freed entries and on the reads of the failed
       subchannel are checked by the checkers in every run and by
       ``sub_failed_*``.
   * - ``test_alert_other_channel_unaffected``
     - Traffic on channel 0 from hosts that use only port 0, and alerts on
       channel 1 up to its failure. Subchannels 0 and 1 drive the same
       commands in the same cycles as in the run without parity errors.
   * - ``test_alert_spurious``
     - An alert pulse with nothing in the window gives the PREab, ACTs to the
       banks that were open, the closing PREab, and traffic resumes.
   * - ``test_alert_before_init``
     - Parity error on an MRW of the init table. No recovery starts,
       ``STATUS.INIT_DONE`` is set as usual and ``ALERT_COUNT`` reads 1.
   * - ``phy_alert_default.test_init_done_waits_for_alert``
     - The DIMM model holds the alert low for 40 cycles from the cycle
       after the last init command. ``STATUS``, read back to back across the
       end of the pulse, first shows ``INIT_DONE`` in the cycle after the
       first high cycle of the alert. Traffic of 120 requests then runs with
       no command dropped by the DIMM model, and every read returns its data.
   * - ``test_alert_reset_mid_replay``
     - ``rst_n`` low during the replay for one cycle right after a replayed
       RD, whose beats then arrive after the reset and are ignored, and
       again in the failed state. No response from before the reset appears,
       ``STATUS.SUBCH_FAILED`` and ``ALERT_COUNT`` read 0, and after the init
       table traffic runs normally, with an access in the first cycle after
       reset.
   * - ``phy_alert_default.test_beats_after_reset_ignored``
     - ``rst_n`` low in the cycle after a replayed REFab, and
       ``CTRL.INIT_START`` written in the first access after reset with
       ``phy_mc_init_complete_i`` high. The DIMM model is not reset, so it
       checks the init commands against that REFab. The first init command
       is driven no earlier than 128 cycles after ``rst_n`` rises. Repeated
       with the alert held low until cycle 200 after reset, where the table
       waits for it to rise.
   * - ``test_alert_two_column_retirements``
     - Review case A-1: ``REPLAY_WINDOW`` at 12, RDs of X and Y in cycles
       100 and 102 and a parity error on the second, so both have fallen due
       when normal traffic resumes. They retire in consecutive cycles, both
       reads return their lines, and every read entry is released. Repeated
       with a RD and a WR, where the write entry is released after its WR
       retires.
   * - ``test_alert_stuck``
     - After a parity error on subchannel 1 the DIMM model holds the alert
       low for good. With A0 the alert's first low cycle, subchannel 1 fails
       in cycle A0 + 259 (F) with the record of the retry limit, and its
       queued requests are answered. ``ALERT_COUNT`` reads 1. Subchannels
       0, 2 and 3 keep their traffic, and their hosts keep every read under
       2 us. A run with no traffic on subchannel 1 gives a record with bank
       group 0 and bank 0, and a run with a pulse of 255 cycles gives a
       normal recovery and no failure.
   * - ``test_alert_short_pulse``
     - A pulse of 3 cycles, with the parity error on an ACT and a RD to its
       bank driven in cycle A + 2, and again on a PRE and an ACT to its bank
       in cycle A + 2. The DIMM model finds no bank-state error and every
       read returns its line.
   * - ``test_alert_failed_merge_a4``
     - Review case A-4: ``REPLAY_RETRY_LIMIT`` at 1, a partial write P of X
       whose merge RD gets the parity error, and a read R of X that waits for
       P's merge. The subchannel fails, R returns POISON, P was completed OK,
       and every entry is released with the queue checker finding no entry
       reused while counted.
   * - ``test_alert_failed_forward_a5``
     - Review case A-5: a full write W of X completed OK and held in the
       queue (below the high watermark), then ``REPLAY_RETRY_LIMIT`` at 1 and
       a parity error on a RD of another line fail the subchannel. After
       ``STATUS.SUBCH_FAILED`` reads set, a read of X returns POISON, a write
       of X is completed ERROR, and a later read of X still returns POISON.
   * - ``replay_hold_*``: ``test_replay_window_hold`` (see Lost read beats)
     - ``REPLAY_WINDOW`` at 24 and ``REPLAY_RETRY_LIMIT`` at 15. A stream
       that alternates an ACT and a PRE with a RD and a PRE fills the window,
       then parity errors hit the last replayed command and every closing
       PREab after it. The window never holds more than 61 entries, a
       recovery whose last replayed command is a closing PREab drives no
       further one, and every request is answered once. Repeated with a
       retirement between the alerts, where normal traffic stops while more
       than 56 commands are in the window.
   * - ``phy_alert_default.test_faulty_close_fails_subchannel``
     - A read stream to subchannel 1 and a parity error on every closing
       PREab. Subchannel 1 fails at the ``REPLAY_RETRY_LIMIT``-th alert
       after the last RD or WR retired, and the other subchannels keep their
       traffic.
   * - ``sub_failed_default.test_failed_by_retry_limit``
     - Subchannel 1 holds 21 reads whose lines fill the return slots, the
       read return FIFO and the output queue, then 21 reads of stored lines,
       14 full and partial writes, 7 reads of the written lines and a chain
       of four partial writes to one line with three reads between them, all
       with the data channel of its port held. Patrol scrub runs every 32 cycles and refresh with ``T_REFI`` at
       1,600 and a debt limit of 1. The first command that follows gets a
       parity error on each of its runs, so the subchannel fails at the retry
       limit. Host 0, with half the port's credits and a read cap of
       ``QUEUE_DEPTH``, keeps sending reads to subchannel 1 from before the
       failure, so the read queue is full at F and stays full after it. F is
       found from the DIMM model's alerts and read bursts, and
       ``mc_cpu_irq_o`` must not rise before the deciding alert + 3. The data
       channel then goes on ready in 30% of the cycles while the other hosts,
       if any, read from subchannel 0. Every read of subchannel 1 must leave
       within ``QUEUE_DEPTH`` + 39 counted cycles of F or of the cycle after
       its grant, and the responses of subchannel 0 on the port do not count.
       The grants of host 0 are dated from below by polling
       ``HOST_PENDING[0]`` back to back. The write entries must be free within
       ``QUEUE_DEPTH`` + 16 cycles. Every queued read leaves, OK only with a
       line that was already held. ``STATUS.SUBCH_FAILED``,
       ``IRQ_STATUS.SUBCH_FAILED`` and the record of kind 3 must be set, and
       ``STATUS.SCRUB_BUSY[1]`` clear. Then, for 2,000 cycles, every host
       reads the other subchannels and sends a quarter of its requests to
       subchannel 1. These get POISON or ERROR, subchannel 1 drives nothing,
       its ``SCRUB_COUNT`` and ``REFRESH_DEBT`` stay as they were, the other
       subchannels keep scrubbing, and every host gets reads from them under
       2 us.
   * - ``sub_failed_default.test_failed_by_stuck_alert``
     - The same with the alert of subchannel 1 held low for good, where F
       must come at least 259 cycles after its first low cycle.
   * - ``sub_failed_default.test_failed_full_queue_always_ready``
     - Subchannel 1 first holds 21 reads whose lines fill the return path,
       with the data channel of its port held. Then its alert is held low
       for good, and host 0, with half the port's credits and a read cap of
       ``QUEUE_DEPTH``, sends it reads for the rest of the case. The read
       queue must be full at F, counted from the grants that
       ``HOST_PENDING[0]`` shows, with host 0 still waiting at the arbiter,
       and the held lines must all still be in the path. From F the data
       channel is ready in every cycle while the other hosts, if any, read
       from subchannel 0. Every read of subchannel 1 must leave exactly
       once within ``QUEUE_DEPTH`` + 39 counted cycles of F or of the cycle
       after its grant, and every read sent after the alert fell must get
       POISON. The case thus meets the full queue and the lines in the path
       at once.
   * - ``sub_failed_default.test_failed_forward_waiting_for_slot``
     - Subchannel 1 holds 21 reads whose lines fill the return path, with the
       data channel of its port held. Then, for three lines, a read goes to
       DRAM, a full write of the line waits behind it and a second read of
       the line is forwarded from the write, so one forward waits for a
       return slot that never comes. No WR may be driven before F. The alert
       is held low for good and the data channel stays held until
       F + ``QUEUE_DEPTH`` + 32, while the write queue checker holds every
       write entry to ``QUEUE_DEPTH`` + 16 cycles of F. Then the held reads
       must leave OK, the first reads of the three lines POISON and the
       forwarded reads OK or POISON, each within ``QUEUE_DEPTH`` + 39 counted
       cycles of F. Also run on ``sub_failed_small``.
   * - ``sub_failed_default.test_failed_forward_with_data_channel_held``
     - Every host sends reads (55%), full writes (35%) and partial writes to
       three hot lines of its own on subchannel 1, so reads are forwarded
       from queued writes. ``HOST_CAP`` is at the queue depth,
       ``REPLAY_RETRY_LIMIT`` at 15 and ``ARB_AGE_LIMIT`` at 32, with refresh
       and scrub off. The data channel of the port is held from 100 to 150
       cycles before the alert of subchannel 1 goes low for 300 cycles, so
       the subchannel fails, and it stays held until at least 140 cycles
       after F. A read becomes a full write while the unanswered reads would
       fill the return path and all but three read entries, so no read waits
       at the arbiter. More than 21 reads must be held at F, and at least one
       of them must surely be a forward: a write of its line was sent before
       it, and no WR to that column can have retired by its grant, which
       ``HOST_PENDING`` dates. From F + ``QUEUE_DEPTH`` + 16 every host with
       nothing waiting sends four new writes. While the data channel is
       still held, every write with only writes waiting ahead of it must be
       granted within the age bound of Arbitration, plus 16 cycles for each
       older write and 16 cycles for its completion. Every read must leave
       within ``QUEUE_DEPTH`` + 39 ready cycles of F or of its grant, a
       forward with its line and OK or with POISON, and every request is
       answered once. The write-queue checker holds every entry to
       ``QUEUE_DEPTH`` + 16 cycles of F. The seed of the traffic and the hold
       is fixed (11). Also run on ``sub_failed_small``.
   * - ``sub_failed_default.test_failed_with_both_channels_held``
     - As ``test_failed_forward_waiting_for_slot``, with the no-data channel
       of the port held as well from before the writes, and with
       ``ARB_AGE_LIMIT`` at 32. Up to four hosts each hold two write entries
       behind reads whose RD cannot go, with a forwarded read of each line,
       at a write cap of 2, and each sends two more writes that wait on the
       cap. Both channels stay held past the capped writes' deadlines,
       counted as in the case above from F + ``QUEUE_DEPTH`` + 16, and past
       the grant of one new read per host. Each grant is dated by
       ``HOST_PENDING`` and by the credit its slot returns. The writes queued
       at F must be completed OK and the capped ones ERROR, the held reads
       must leave OK, the first reads POISON, the forwards OK or POISON and
       the new reads POISON, each within ``QUEUE_DEPTH`` + 39 counted cycles
       of F or of its grant. The write queue checker holds every entry to
       ``QUEUE_DEPTH`` + 16 cycles of F. Also run on ``sub_failed_small``.
   * - ``sub_failed_default.test_failed_merge_in_flight_with_forwards``
     - Up to four hosts each send a partial write and two reads of one line
       per bank group of bank 1, 40 cycles apart, with the data channel held
       and refresh and scrub off, so the reads of the earlier lines are
       forwarded from their merged writes and held. ``REPLAY_RETRY_LIMIT`` is
       1, and the last line's merge RD meets a parity error, so the
       subchannel fails with that merge in flight. Two more writes per host
       wait on a write cap of 2, and the checks on grants, outcomes and the
       read bound are those of the case above. The last line's reads must
       leave POISON. Also run on ``sub_failed_small``.
   * - ``sub_failed_default.test_alert_count``
     - Before init the DIMM models pulse the alert of subchannel 0 three
       times and of the last subchannel 260 times, one cycle low each.
       ``ALERT_COUNT`` must read 3 and 255.
   * - ``sub_failed_default.test_retry_limit_zero_as_one``,
       ``test_retry_limit_as_written`` and ``test_retry_limit_largest``
     - ``REPLAY_RETRY_LIMIT`` written 0, 7 and 15. On one subchannel one
       parity error fewer than the limit (taken as 1 for 0) leaves it
       serving, and on another the limit fails it, with the faulty command
       driven exactly that many times.

With no parity error the window's change must cost nothing: the target tests
must give the same figures as before it.

Lost read beats
~~~~~~~~~~~~~~~

These tests (entries ``lost_beats_default``, ``lost_beats_small``,
``replay_hold_default`` and ``replay_hold_small``) use the DIMM model's read
faults. A fault is armed for chosen RDs and takes away the first half, the
second half or all 16 beats of their burst, or returns the whole burst one
cycle late. No alert is raised. A slipped beat takes the place of any beat
of the next burst that it meets. Every lost-beat case is followed by writes,
partial writes and reads of the same line and of other rows of its bank,
and the last read of the line must return the last write. These cases end
with ``STATUS.PHY_ERROR`` set, so they replace the end check of a clear
``PHY_ERROR`` by the checks below.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_lost_first_half_host_read``,
       ``test_lost_second_half_host_read``, ``test_lost_burst_host_read``
     - A host read of a stored line on subchannel 0 whose RD loses the
       first half, the second half or all of its burst. The RD must be
       driven again and the read answered OK with its line.
       ``STATUS.PHY_ERROR[0]`` alone, ``IRQ_STATUS.PHY_ERROR`` and
       ``mc_cpu_irq_o`` must be set, and the record queue must hold a record
       of kind 4 with subchannel 0 and the DRAM address of the RD.
   * - ``test_lost_first_half_merge_read``,
       ``test_lost_second_half_merge_read``, ``test_lost_burst_merge_read``
     - The same for the merge RD of a partial write.
   * - ``test_lost_first_half_scrub_read``,
       ``test_lost_second_half_scrub_read``, ``test_lost_burst_scrub_read``
     - The same for the first RD of a patrol scrub over one row of stored
       lines.
   * - ``test_slip_two_hosts``
     - Review case C-4. Lines of two hosts (3 and 7, or host 0 twice at the
       small build) in two bank groups have their rows opened, then both are
       read. Their RDs must go 8 nCK apart, and the DIMM model returns both
       bursts one cycle late. Each read must get its own line or POISON,
       never the other line, and the PHY error must be reported as above.
   * - ``test_lost_beats_reach_retry_limit``
     - Every run of the RD of one line loses its whole burst while six reads
       of other banks are queued. The RD must run exactly
       ``REPLAY_RETRY_LIMIT`` times before subchannel 0 fails, the read of
       the line gets POISON, and a record of kind 3 and one of kind 4 are
       logged. Later reads of the subchannel get POISON and writes ERROR,
       and the subchannel drives nothing.
   * - ``test_short_window_long_read``
     - Review case C-3. ``REPLAY_WINDOW`` at 12 and ``T_CL`` at 1,023 (with
       ``T_RTW`` raised to match), so every RD falls due long before its line
       arrives and retires only once its burst is whole. Sixty random reads,
       writes and partial writes, none poisoned, to four lines of each of
       eight hosts on subchannel 0, then a read of every line. No read may be
       POISON or stale, and ``PHY_ERROR`` must stay clear.
   * - ``test_replay_window_hold``
     - Review case C-2. ``REPLAY_WINDOW`` at 24, ``REPLAY_RETRY_LIMIT`` at
       15, ``T_CL`` at 120 with ``T_RTW`` at 114 to match, and short row and
       write recovery timing (``T_RCD`` and ``T_RP`` 16, ``T_RAS`` 32,
       ``T_RC`` 48, ``T_RRD_S`` and ``T_RRD_L`` 4, ``T_FAW`` 16, ``T_RTP`` 8,
       ``T_CWL`` 16, ``T_WR`` 8). A RD then stays in the window until its
       burst is whole, some 32 cycles, and the closing PREab follows the
       replay closely. Every host sends 70% reads, 20% writes and 10% partial
       writes to 64 lines in two rows of each bank of subchannel 0, four
       requests queued at all times. The DIMM model holds the alert low for
       16 cycles eight times, each four cycles after the resume of the
       recovery before. The window is rebuilt from the commands driven, their
       bursts and the alerts by the retirement rule of the Interface
       Specification, and every recovery must reopen the banks that were open
       when its oldest entry was last driven, replay the window in order and
       resume ``T_RP`` after its closing PREab. The window must pass 56
       entries and never hold more than 61. No new command may be driven in
       cycle c + 2 when the window held more than 56 in cycle c, and new
       commands must come again after each hold. Every request must complete
       with its data.
   * - ``test_replay_window_hold_settled``
     - The same, with each alert at least four cycles after the resume and
       only once the rebuilt window shows that every command that fell due
       during the recovery has retired. The recoveries then start from a
       window without a retirement backlog.
   * - ``test_replay_window_hold_no_alerts``
     - The same traffic with ``T_CL`` at 160 (``T_RTW`` 154) and no alert.
       The RDs that wait for their bursts fill the window past 56 in normal
       traffic, and the same checks of the hold apply.

Two cases of the entry ``seq_unit_default`` (review case E-15) place an
unexpected burst next to the due point of a lone RD of a stored line on
subchannel 1. The DIMM model drives 16 read beats with no RD behind them,
starting ``REPLAY_WINDOW`` - 2 cycles after the RD in
``test_seq_unexpected_beat_before_retirement`` and ``REPLAY_WINDOW`` - 1
cycles after it in ``test_seq_unexpected_beat_at_retirement``. Cycle E of the
first beat is then the cycle before the RD would retire, or the cycle in which
it retires. In the first case the RD must be driven again after the
recovery's first PREab, and in the second it must not. In both,
``STATUS.PHY_ERROR`` and ``IRQ_STATUS.PHY_ERROR`` must be set, exactly one
record of kind 4 must be logged, and the read must be answered once with its
line.

Initialization tests
~~~~~~~~~~~~~~~~~~~~

These are the tests of ``dv/tests/test_init.py`` (entries ``init_default``
and ``init_small``). They pin the cycle in which ``STATUS.INIT_DONE[S]``
becomes set, as the Interface Specification, sections Initialization and
Command parity alerts, gives it. The PHY ports and ``phy_mc_alert_n_i`` are
sampled every cycle, so the cycle of each init entry and the cycle in which a
further entry would have gone out are seen at the port. ``STATUS`` is read back
to back, one read every two cycles, and each case runs twice after a reset with
the reads moved by one cycle. One of the two runs therefore reads the cycle
before the expected one and the other the expected one, and every read in
between must agree with it. The second run also queues a read and a write to
every subchannel before ``CTRL.INIT_START``, and no command of theirs may reach
the PHY before the expected cycle.

The specification does not say which cycle's value an APB read returns. We
take it as the value of the setup phase, the cycle before the access phase,
and ``test_apb_read_matches_irq`` checks this against ``mc_cpu_irq_o``, which
can be watched every cycle.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_apb_read_matches_irq``
     - An unexpected read burst sets ``IRQ_STATUS.PHY_ERROR``. A read of
       ``IRQ_STATUS`` set up in the cycle before ``mc_cpu_irq_o`` rises sees
       the bit clear, and one set up in that cycle sees it set.
   * - ``test_init_done_few_entries``
     - Four entries (PREab and three MRWs with their bank group and bank)
       and ``REPLAY_WINDOW`` at 12. Each entry is in slot 0, ``WAIT`` + 1
       cycles after the one before, and nothing is driven before the first
       one, which comes after the ``CTRL.INIT_START`` write and at least 128
       cycles after reset. ``INIT_DONE`` is set exactly ``REPLAY_WINDOW``
       cycles after the last entry's wait has ended.
   * - ``test_init_done_full_table``
     - The same with all 32 entries, a NOP among them, and
       ``REPLAY_WINDOW`` at 24.
   * - ``test_init_done_empty_table``
     - ``INIT_LENGTH`` 0. The cycle in which entry 0 would go out cannot be
       seen, so a one-entry table started as many cycles after reset gives
       it first. ``INIT_DONE`` is set exactly ``REPLAY_WINDOW`` cycles later,
       and no command comes before it.
   * - ``test_init_done_alert_released_at_window``
     - The alert of every subchannel goes low two cycles after the last
       entry and is high again exactly in the cycle in which the window has
       passed, so ``INIT_DONE`` comes one cycle later. No recovery starts and
       ``ALERT_COUNT`` reads 1.
   * - ``test_init_done_alert_released_late``
     - The same with the alert low 37 cycles past the window, so
       ``INIT_DONE`` comes in the cycle after the alert is high again.

A second ``CTRL.INIT_START`` after ``INIT_DONE`` is not tested, because the
specification does not say whether it plays the table again, clears
``INIT_DONE`` or holds traffic meanwhile.
