Design Review
=============

The architecture was reviewed before design work by reviewers who had no part
in it, working concrete cases through the plan. A second review of the plan
added the R-cases. Later changes were reviewed the same way before their RTL:
the pairing of an ACT and a PRE in the scheduler (S-cases), the registered
grant between the arbiter and the ingress (T-1), the alert recovery
design and its settled faults (A-cases), and row-hammer tracking with its
refresh management (H-cases). The C-cases come from the review of the host
arbiter over per-group request lists together with the replay-window stall,
lost read beats and the scrub status (C-1 to C-5), and from a second review of
the arbiter's design before its RTL, with only the Interface Specification and
the design section in hand (C-6 to C-8, which also found C-1 fixed). C-9
comes from a check of every value the registers accept against the
specification before release. The
D-cases come from a review of the planned closure fixes (the placement of a
late scrub, forced refreshes against an aged read, and the layout
constraints). The E-cases come from a reading of the landed closure work as a
reviewer of a production block would read it, and from the tests and
reasoning of the fixes that followed. The F-cases come from the review of
three changes before their RTL (a register stage on the subchannel's
configuration inputs, one read bound for a failed subchannel, and registers
on the paths that ran from a unit's input straight to its output), and from
the tests, traces and timing runs of the work beside them. The G-cases come
from the timing closure before the release, from the places where the RTL
and the Interface Specification still differed, and from the tests, layout
and equivalence runs of the release checks. The P-cases come from driving
both builds from their ports against the Interface Specification after the
release, and from a reading of the layout constraints. The V-cases come from
the review of two changes before their RTL, a write-mode policy for a held
head WR (V-1 to V-3) and the way a timing write reaches running distances
(V-4 to V-7). The first is in the design with the change below, the
second was not taken (P-10). The W-cases come from the review of three
changes before their RTL: a settle after every timing write (W-1 to W-5),
the release of a failed subchannel's write entries (W-6 to W-10), and a
change of mode that waits for the rows just opened (W-11 to W-14 on its
first form, W-15 and W-16 on the form that was built). The X-cases come
from the defect of an RFM closing the row whose own ACT called for it (X-1)
and from the review of its mend before the RTL (X-2 to X-7 on its first form,
a scheduler exemption that was not taken, and X-8 and X-9 on the RFM lead
that was built), from driving both builds from their ports against the
Interface Specification after the change of mode (X-10), from cycle
traces of the rows that forced refreshes still close unused, with trial
changes of the mode worked through against them (X-11 and X-12), and from
the review of the change for an aged RD at the head before its RTL (X-13 to
X-19), and from the runs of the suite on the tree with that change (X-20).
The Y-cases come from driving both builds from their ports after that change
(Y-1 and Y-2, a row opened for a WR as the mode turned to reads and an aged
WR past its bound at a long ``T_RTW``), from the review of their mend before
its RTL (Y-3 to Y-7), from a trace of the scrubs lost under load and the
review of a scrub-first order that was not taken (Y-8 to Y-14), and from a
probe of ``T_RTW`` against the read latency (Y-15).
Each finding below held for the plan or change, and its fix
is in the design or, for a part not built yet, in the Interface
Specification, except where the row says it is open. The last column names
the test or run that covers it, or says that none does yet.

.. list-table::
   :header-rows: 1
   :widths: 6 8 40 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - high
     - The scheduler selected on tracker state two cycles old. A RD at slot 0
       of one cycle was followed by a RD at slot 0 of the next (4 nCK, breaking
       tCCD_S), an entry could be picked twice, and an ACT could go to a bank
       opened the cycle before.
     - Three stages. The select stage masks picked entries, computes column
       and ACT spacing from the last placed commands, and masks banks with a
       command in flight.
     - Scheduler testbench: ``test_row_hit_stream_reads``, ``test_random_traffic`` and ``test_column_spacing_at_ccd``, with the scheduler checker's legal-slot and duplicate-issue assertions
   * - DR-2
     - high
     - A RD and an ACT both legal at slot 0 were both placed there.
     - The column command takes its earliest slot, the other command the
       earliest slot that does not overlap it, or the next cycle.
     - Scheduler testbench: ``test_act_and_column_in_one_cycle``
   * - DR-3
     - high
     - Full write W1, partial P2 (not merged), read R, partial P3 to one line:
       R was forwarded from W1 and missed P2, and P3 merged from W1 and lost
       P2's bytes.
     - A read or partial write matches the youngest older host write of any
       kind and waits for its merge.
     - ``test_top.test_dr3_same_line_sequence``, both Murphi models (``make model``), and the models' counterexamples ``test_top.test_superseded_write_forward`` and ``test_top.test_retired_write_still_matchable``
   * - DR-4
     - high
     - A forward held by response back-pressure outlived its source write,
       whose entry was reused, so the read returned another line as OK.
     - A count of pending forwards and merges per write entry. The entry is
       released only after its WR retired and the count is zero.
     - ``test_top.test_dr4_forward_with_data_held`` and the write queue checker (no entry reused while counted)
   * - DR-5
     - high
     - Both arbiters granted writes from one port in one cycle and needed two
       reads of a one-read-port ingress RAM.
     - One ingress RAM copy per port and channel.
     - ``test_top.test_dr5_both_channels_one_port``
   * - DR-6
     - high
     - After an RFM lowered hot row X to 0, a decoy row replaced X with count
       1 although its true count was 101.
     - After the RFM a row keeps its count and only its reference count moves
       (see R-3), so the space-saving bound holds.
     - ``rh_tracker_e4`` and ``rh_tracker_e16``:
       ``test_decoy_after_release``, whose stimulus is first shown to break
       the bound on a model that sets the count back
   * - DR-7
     - high
     - A merge RD lost to a parity error returned garbage as uncorrectable
       before the alert arrived, and the merge stored the line poisoned.
     - Read data is consumed only after its RD has retired from the replay
       window.
     - the read return checker (no slot consumed before its RD retired) and
       ``alert_default.test_alert_read_before_partial_write``
   * - DR-8
     - high
     - A second alert during a replay replayed only the replayed commands and
       lost the unreplayed tail.
     - The window is a FIFO of unretired commands, retirement stops during
       recovery, and every alert replays from the oldest unretired command.
     - ``alert_default.test_alert_during_replay`` and
       ``phy_alert_default.test_alert_during_replay``
   * - DR-9
     - medium
     - A read waited on an unmerged scrub of its line, a host write cancelled
       the scrub, and the read was never answered.
     - The scrub is invisible to forwarding and merge matching. A host write
       cancels a scrub only before its RD issued.
     - the message-level Murphi model (``make model``) and ``scrub_log_default.test_scrub_same_line_race``
   * - DR-10
     - medium
     - With both subchannels of a channel in read mode one port had to carry
       1.0 read line plus 0.27 completions per cycle.
     - A data and a no-data response channel per port, and a 32-entry
       completion pool reserved at the write grant.
     - ``test_top.test_target_utilization`` reports the busy fraction of each response channel
   * - DR-11
     - medium
     - A forced REFab blocked each host's oldest request, and in-order grants
       per host then starved the other subchannels.
     - Grant order per host and subchannel, and one refresh tick for all
       subchannels.
     - ``test_top.test_dr11_one_subchannel_stalled`` and ``test_top.test_target_utilization``
   * - DR-12
     - medium
     - Paying back a debt of eight at once blocked a subchannel for 2.36 us.
     - Pay back one refresh at a time and force exactly one at the limit.
     - ``test_top.test_dr12_refresh_debt_read_burst``
   * - DR-13
     - medium
     - A run of partial writes needed more than one write per cycle on the
       write buffer's single write port.
     - Merge write-backs have priority and the arbiter skips a write grant
       for the cycle one is due.
     - ``test_top.test_dr13_partial_writes_full_rate`` and the write path checker
   * - DR-14
     - high
     - One host port caps 2:1 traffic at 75% of the data buses.
     - One host port per channel.
     - ``top_default.test_target_utilization``, against the 80% of the
       requirement
   * - R-1
     - high
     - Host A's checked write waits at its cap, A's extent is removed and the
       addresses given to B, B writes and is completed, then A's write is
       granted and overwrites B's data. Software cannot see when A's checked
       requests have drained.
     - ``HOST_PENDING`` per host. Software waits for it to read zero before
       reassigning the addresses.
     - ``test_top.test_region_reassignment``
   * - R-2
     - high
     - A read of X, then a write of X. The write waited only until the RD
       issued, so after a parity alert the replayed RD read the new data.
     - A write waits until every older read of its line has retired.
     - the message-level Murphi model with alert replay (``make model``) and
       ``alert_default.test_alert_read_before_write``
   * - R-3
     - medium
     - With more hot rows than table entries every count reaches the limit,
       and from then on every ACT in the bank costs an RFM.
     - Each entry keeps a reference count, and a row is hot when its count
       has risen by the limit since then.
     - ``rh_tracker_e4`` and ``rh_tracker_e16``:
       ``test_saturation_no_rfm_storm``
   * - R-4
     - high
     - Row hits every tCCD_L restart tRTP, so the PRE of a forced refresh
       never becomes legal and the debt passes its limit.
     - While a refresh is forced, no new column command goes to a bank that
       it must close.
     - Scheduler testbench: ``test_forced_refresh_under_row_hits``, and the scheduler checker
   * - R-5
     - high
     - With poison as one fixed check offset, a chip stuck at a suitable value
       makes all eight codewords locate one chip, and the poisoned line leaves
       as clean data.
     - Poison is stored as zero data with a different check pair per codeword,
       chosen by exhaustive search against every stuck chip.
     - Decoder testbench ``test_poison``, and ``test_poison_stays_uncorrectable_with_a_stuck_chip`` of the DIMM model self-test
   * - R-6
     - high
     - A merge from a write buffer line has no RD to time its write-back from,
       and its reads wait behind WR data, so the write-back met a host write's
       copy on the write port and the copy was lost.
     - The merge reserves the write port when its last buffer read is granted,
       three cycles ahead, and the arbiter skips a write insert in that cycle.
     - ``test_top.test_dr13_partial_writes_full_rate`` and the write path checker (no write-back and insert on the write port in one cycle)
   * - S-1
     - medium
     - Scheduler pairing of an ACT and a PRE in a cycle without a column
       command: an ACT placed in slot 2 of one cycle leaves the oldest ACT
       candidate of the next cycle without a legal slot, and the pairing rule
       as proposed did not say where the PRE then goes.
     - An ACT is a candidate only when slot 2 is legal for it, so the first
       command of a cycle always has a slot. A PRE whose ACT finds no slot
       beside it is placed alone in lane 0, and the checker accepts a lane 0
       PRE only alone or beside an ACT.
     - Scheduler testbench ``test_act_and_pre_in_one_cycle`` and the scheduler
       checker's pair assertions
   * - S-2
     - medium
     - With pairing, lane 0 can carry a PRE. Any reader of lane 0 that took
       every command there for a RD or WR would launch a write burst with no
       WR or release a queue entry before its command retired.
     - Every reader of lane 0 decodes the command code. Two readers in the
       scheduler's flight tracking did not (the return slot and the column
       spacing) and were fixed. No assertion on the PHY sequencer side checks
       it yet.
     - Scheduler testbench (22 cases, both depths) and the top-level tests
   * - T-1
     - medium
     - Registering the grant at the ingress leaves about 0.1 ns for the wire
       to both ingress blocks, and every arbiter count is still driven from
       the late grant, so the worst path would move into the arbiter.
     - The grant flop sits at the arbiter's output. The arbiter's own counts
       then still missed 400 MHz, and its grant slot was reworked later.
     - ``make synth``
   * - A-1
     - high
     - Alert recovery as specified: two reads in cycles 100 and 102 with a
       parity error on the second both fall due during recovery and retire
       in one cycle, but the retirement output carries one, so a read is
       never answered or a write entry never released.
     - The window retires in order, up to two entries a cycle (E-12 later
       raised this to four), of which at most one is a column command. A second column command that falls due
       in the same cycle retires in the next, and everything behind it
       waits. Retiring late only holds an entry longer.
     - ``alert_default`` and ``alert_small``: ``test_alert_two_column_retirements``
   * - A-2
     - high
     - An alert stuck low keeps the sequencer settling for ever and never
       reaches the retry limit, so the subchannel's requests fill the host
       caps and slots and every host stalls.
     - An alert low for 256 cycles in a row fails the subchannel as the
       retry limit does, with the same record.
     - ``alert_default.test_alert_stuck`` and ``phy_alert_default.test_alert_stuck_low``
   * - A-3
     - medium
     - With a one-cycle alert pulse the RD of the specification's example is
       driven on a closed bank, and an ACT can reach a bank whose PRE was
       dropped.
     - The DIMM must hold the alert low for at least 3 cycles (12 nCK), and
       the controller works with any width from 3 to 255 cycles (A-15). The
       DIMM model keeps 16 by default and a test may set any width in that
       range.
     - ``alert_default.test_alert_short_pulse`` and ``test_alert_line_in_flight``
   * - A-4
     - medium
     - In the failed state a read that waits for a dropped merge is never
       answered, and reads whose RD is in the window keep their return slot.
     - The failure takes effect in cycle F, once every RD driven has had its
       beats and the read aligner is empty. The decoder drains, then every
       read that is not already forwarding is answered POISON through its
       own slot or a free one. A merge is dropped only after every read that
       counts on it has been answered.
     - ``alert_default.test_alert_failed_merge_a4``
   * - A-5
     - medium
     - In the failed state a read of a line written before the failure is
       forwarded from the write buffer with OK, where POISON is specified.
     - From F no insert is matched or becomes a tail. A read inserted then is
       answered POISON and a write ERROR without effect, and a tail is
       cleared whenever its entry is released without its WR retiring.
     - ``alert_default.test_alert_failed_forward_a5``
   * - A-6
     - low
     - The recovery bound is about 353 cycles, not 351.
     - A REFab in slot 1 to 3 needs 119 cycles of guard, not 118, and the
       bound counts two. It is recounted as 353 cycles at the reset timing
       set with ``REPLAY_WINDOW`` at 16, still within the 400 cycles allowed
       before, and the specification now states 353.
     - No test reaches the worst case. ``test_alert_replay_sequence`` checks
       its own recovery against the 353 cycles
   * - A-7
     - low
     - The entry-free bound after a failure needs a ready response channel.
     - Write entries are free within ``QUEUE_DEPTH`` + 16 cycles of F. Read
       entries are freed as their POISON responses leave, so their bound
       counts only cycles with the port's data response channel ready.
     - The write queue checker's ``failed_entry_freed_a`` and the top-level
       checker's ``failed_read_within_bound_a`` in every top-level run.
       ``sub_failed_default``: ``test_failed_by_retry_limit`` and
       ``test_failed_by_stuck_alert`` (data channel held from before F, then
       under back-pressure). ``alert_default.test_alert_retry_limit``
   * - A-8
     - low
     - The failure is dated one cycle early.
     - The sequencer sees the alert a cycle late and may drive commands in
       cycles A + 1 and A + 2. The failure is dated F, the first cycle at or
       after A + 3 with no read in flight, never A.
     - ``alert_default.test_alert_retry_limit`` and ``test_alert_stuck``
   * - A-9
     - low
     - The alert of the last init entry can arrive after ``INIT_DONE``.
     - ``STATUS.INIT_DONE`` is set ``REPLAY_WINDOW`` cycles after the last
       init entry's wait has ended, so every init alert arrives before it.
       An alert before it starts no recovery and counts in ``ALERT_COUNT``.
     - ``alert_default.test_alert_before_init`` and
       ``phy_alert_default.test_alert_before_init_done``
   * - A-10
     - low
     - Init right after a reset can fall inside tRFC of a replayed REFab.
     - After reset the init table starts no earlier than 128 cycles later,
       above the largest guard of 119 cycles at the reset timing set, and
       only while the alert is high.
     - ``alert_default.test_alert_reset_mid_replay``
   * - A-11
     - low
     - The failed flag does not reach the scrubber or the refresh engine, and
       the ACT report has no host.
     - The failed flag also stops the scrubber (a scrub in progress is
       dropped and counted) and the refresh engine (no tick, no
       ``REFRESH_LOST``, no refresh). A window entry holds the DFI slot and
       an ACT's host, the head state holds each open bank's host, and every
       ACT driven is reported with its host.
     - ``sub_failed_default``: ``test_failed_by_retry_limit`` and
       ``test_failed_by_stuck_alert`` (``SCRUB_COUNT`` and ``REFRESH_DEBT``
       of the failed subchannel unchanged, the others still scrubbing). The
       host of placed ACTs is checked by
       ``rowhammer_default.test_one_host_hammers_one_row``, that of reopen
       ACTs by no test
   * - A-12
     - medium
     - With the settled recovery, a stream that pairs an ACT with a PRE or a
       RD with a PRE in every cycle puts 52 entries in the window, and a
       parity error on the closing PREab of each of 14 recoveries in a row
       adds 14 more, past the 64 entries. Alerts that come just after each
       resume, with a retirement before each, let closing PREabs pile up
       without bound.
     - A recovery whose last replayed command is a closing PREab uses it as
       its close and pushes no new one. Normal traffic stops while more than
       56 commands are in the window, so it never holds more than 61 (see
       C-2).
     - ``phy_alert_default.test_replayed_close_is_the_close`` for the reused
       close. The stall of normal traffic above 56 entries is covered under
       C-2
   * - A-13
     - medium
     - With a parity error on every closing PREab, each round retired a few
       replayed ACTs, which restarted the retry count, and no RD or WR was
       ever driven before the next alert. The subchannel neither failed nor
       served, and every host stalled.
     - The retry count restarts only when a RD or WR retires.
     - ``phy_alert_default.test_faulty_close_fails_subchannel``
   * - A-14
     - medium
     - With ``WAIT`` 0 on the last init entry and ``REPLAY_WINDOW`` at 12,
       ``INIT_DONE`` came while that entry's alert was still low, so the DIMM
       dropped the first commands of normal traffic and no recovery replayed
       them.
     - ``INIT_DONE`` is also held until the alert is high again.
     - ``phy_alert_default.test_init_done_waits_for_alert``
   * - A-15
     - low
     - A pulse of 256 cycles or more was allowed for the DIMM but fails a
       healthy subchannel by the stuck-alert rule.
     - The controller works with pulses of 3 to 255 cycles, and longer ones
       are a stuck alert.
     - ``alert_default.test_alert_stuck``. No test runs a 255-cycle pulse
   * - A-16
     - low
     - An entry left over from an earlier recovery carries a REFab's gap into
       the next replay, so one case took 357 cycles against the bound of
       353. The bound was also stated on a resume that the ports do not show.
     - The bound holds for a window whose entries were all driven within
       ``REPLAY_WINDOW`` cycles before the alert, and is stated on the
       closing PREab (346 cycles) as well as the resume.
     - No test reaches the worst case
   * - A-17
     - low
     - In the failed state a read that matched a queued write waits for a
       return slot held by lines that wait for the data channel, and its
       count kept the write entry past ``QUEUE_DEPTH`` + 16 cycles.
     - A read that is not yet forwarding gives up its count when the queues
       take it for its POISON answer, which never reads the write buffer.
     - ``alert_default.test_alert_retry_limit``
   * - A-18
     - low
     - The 128-cycle init guard covers only the reset ``T_RFC``. A DRAM with a
       longer tRFC gets its first init command inside it.
     - Firmware begins the init table with a NOP entry whose ``WAIT`` covers
       the rest.
     - None, a rule for firmware
   * - A-19
     - low
     - Beats of a RD driven just before a reset arrive after it and set
       ``PHY_ERROR``.
     - Read beats in the 128 cycles after reset are ignored.
     - ``phy_alert_default.test_beats_after_reset_ignored`` and
       ``alert_default.test_alert_reset_mid_replay``
   * - A-20
     - low
     - Rules that a testbench needs were missing: a parity error on a command
       that is dropped anyway, an alert with no faulty command, the slot of a
       replayed command, the banks reopened with an empty window, the
       record's bank for an all-bank command or an empty window, and who
       frees the return slot of an unretired merge or scrub RD at failure.
     - Each is now stated in the Interface Specification, section Command
       parity alerts, or the Design, subsection Alert recovery.
     - ``alert_default``: ``test_alert_replay_sequence``,
       ``test_alert_spurious`` and ``test_alert_stuck``
   * - H-1
     - medium
     - Row-hammer tracking as first written: the tracker shows a hot row
       three cycles after its ACT report while the scheduler counted on four,
       and took the latest rather than the earliest placement of the next ACT
       to the bank. At ``T_RC`` of 22 nCK a hot row got one ACT past its
       limit, and at 18 nCK a placed ACT took a bank past the RAA maximum.
     - One latency (the row and ``rh_sched_hot_full_o`` in *t* + 3) in both
       halves, the earliest next ACT at *p* + ceil((``T_RC`` - 2)/4), and
       both hold guarantees stated for ``T_RC`` of at least 24 nCK.
     - ``rh_tracker_e16`` and ``rh_tracker_e4`` (cycle-exact outputs), and
       the DIMM model's RAA check in ``rowhammer_default.test_raa_rfm_random_traffic``
   * - H-2
     - medium
     - A corrected-read event and a row-hammer event of one subchannel in
       the same cycle: the error log took one event per subchannel and
       cycle, so the row-hammer record could be lost without trace.
     - A command-event input of the error log with a two-entry FIFO per
       subchannel in the round robin. Drops count in ``EVENT_OVERFLOW``,
       and ``RH_EVENTS`` and the interrupt count every row.
     - ``rowhammer_default.test_one_host_hammers_one_row`` (kind 2 record
       with the host). No test makes the two events meet.
   * - H-3
     - medium
     - A PREsb and an RFMsb of the same bank index 4 nCK apart, or two RFMsb
       of different indices, broke no rule of the Timing table, so the DIMM
       model would accept them.
     - ``T_RP``, ``T_RFCSB`` and ``T_REFSBRD`` apply with RFM as the later
       command as well.
     - ``dimm_selftest`` (``test_each_rfm_timing_breach_is_caught``) and the
       DIMM model's checks in every top-level test
   * - H-4
     - low
     - "Exactly ``RH_LIMIT`` ACTs between RFMs" was false after a clear or an
       eviction (five rows cycling in four entries never become hot).
     - The rule is stated for a row that keeps its table entry between two
       clears, and rows evicted again and again are left to the RAA count.
     - ``rh_tracker_e4.test_saturation_no_rfm_storm`` and
       ``test_clear_period``
   * - H-5
     - low
     - An RFM that already covered a waiting row, or a row made hot just
       before it, did not release it, so a second, useless RFM followed
       (a whole ``T_RFC`` with ``RFM_ALL_BANK``).
     - The RFM also releases the waiting row and rows made hot by ACT
       reports of the two cycles before it.
     - ``rh_tracker_e16.test_waiting_row_release_and_timing`` and
       ``test_release_before_entry``
   * - H-6
     - low
     - A row was said to wait "while four are held", but a place whose RFM
       was placed stays taken for two or more cycles.
     - The Interface Specification gives when a place is free again.
     - ``rh_tracker_e16.test_hot_table_full`` and
       ``test_claim_by_act_in_rfm_cycle``
   * - H-7
     - low
     - The host of a row-hammer record was undefined for ACTs that no host
       request placed (scrub, recovery reopen), and init-table ACTs counted
       in the tracker but not in the RAA.
     - Init-table ACTs are counted by neither. A reopen ACT carries the host
       kept in the head-state table, a scrub's ACT host 0. The record keeps
       source 3 for a scrub's ACT, because the ACT report has no source.
     - None for scrub and reopen ACTs. The row-hammer tests check the host
       of placed ACTs
   * - H-8
     - low
     - The Scheduling section's bound on a request's wait left out the wait
       of a request whose ACT is held for row hammer.
     - The section adds that wait, at most about 850 cycles at the reset
       timing.
     - ``rowhammer_default.test_one_host_hammers_one_row`` (worst read of the
       other hosts). No test reaches the worst case
   * - H-9
     - low
     - The specification dropped the RAA counts, RFM and the new registers
       from its list of unbuilt parts before their RTL existed.
     - The RTL and the documents landed together.
     - ``rowhammer_default`` and ``rowhammer_small``
   * - C-1
     - high
     - With counts updated from the registered grant, two grants are in
       flight that the pick does not see. At ``QUEUE_DEPTH`` 8 with one free
       read entry, groups (host 2, subchannel 0) and (host 5, subchannel 0)
       granted in consecutive cycles put nine requests into eight entries.
       The last completion place, a group head granted twice and an
       overdrawn deficit fail the same way.
     - Stage 1 takes the older grant in flight off its queue, pool and cap
       flags, and stage 2 masks a group when the newer one would use up what
       is left. A group sits out the cycle after its pick,
       and a queue the cycle after its round-robin pick, so a deficit is
       never overdrawn.
     - Bound checker assertions (no free count below zero, no slot granted
       twice, count conservation) in every top-level test, and
       ``top_default.test_target_fairness``, and
       ``arbiter_d8.test_arb_last_free_entry`` and
       ``test_arb_last_two_entries_both_subchannels`` (also at the default
       build)
   * - C-2
     - high
     - A stall of normal traffic, driven by the window's fill level and
       leaving the banks as they are, also blocked the reopening ACTs of a
       recovery. Retirement stops during a recovery, so the fill never fell
       to 56 and the subchannel hung.
     - The scheduler has a stall input of its own, which only drops the
       commands that stage 2 placed and never touches the banks. The
       recovery drives its PREab, reopening ACTs, replays and close around
       the scheduler. The threshold of 56 follows from the scheduler's last
       stage, and the window never holds more than 61.
     - The window checker's ``never_overflows``, ``no_push_when_full`` and
       ``stall_keeps_fill_bound`` in every top-level run, and
       ``test_stall_keeps_banks`` of the scheduler testbench at both queue
       depths, and
       ``replay_hold_default.test_replay_window_hold``, which fills the
       window past 56 with alerts placed inside a stall, and
       ``test_replay_window_hold_no_alerts``, at both builds (see E-1)
   * - C-3
     - high
     - Taking a RD's retirement as the sign that its line is lost poisons
       ordinary reads when the replay window (12 cycles) is shorter than the
       read return (18 cycles), and a merge read then stores a good line
       poisoned.
     - A RD retires only once its burst is whole or ``READ_MARGIN`` cycles
       after its last expected beat. Lost beats are found by the aligner in
       their own cycle and never by retirement. G-5 later dropped the
       ``READ_MARGIN`` retirement.
     - The sequencer checker's ``read_retires_whole`` in every top-level run.
       ``alert_default.test_alert_replayed_read_retires_first`` and
       ``alert_small`` (window 12, ``T_CL`` 100),
       ``lost_beats_default.test_short_window_long_read`` and
       ``seq_unit_default.test_seq_short_window_late_reads``, which run reads
       and partial writes at that setting and check every line
   * - C-4
     - high
     - Read data is aligned by time and each half burst holds whole
       codewords. A one-cycle slip of back-to-back reads of hosts 3 and 7
       gave host 7 the second half of host 3's line and the first half of its
       own, which decoded clean and left with OK.
     - A RD that misses beats keeps its place in the window until it is
       replayed, so no RD behind it retires, and an unexpected beat stops
       retirement. A replay window later the beat error starts a recovery as
       a parity alert does, unless an alert has come first. Every RD whose
       line is not whole is replayed and its first data discarded, and a PHY
       data error counts toward the retry limit. At the limit the subchannel
       fails and its RDs without a line are answered POISON.
     - ``lost_beats_default`` and ``lost_beats_small`` (first half, second
       half and whole burst lost for a host read, a merge read and a scrub
       read, ``test_slip_two_hosts`` and
       ``test_lost_beats_reach_retry_limit``), and
       ``seq_unit_default.test_seq_slip_two_hosts``,
       ``test_seq_drop_halves`` and ``test_seq_persistent_drop``
   * - C-5
     - medium
     - A scrub status bit that was set from the scrub's RD to its write-back
       decision stayed set for ever when a host write cancelled the scrub or
       the subchannel failed, and read clear while a replayed write-back WR
       was still in the replay window.
     - ``STATUS.SCRUB_BUSY`` follows the occupancy of the reserved scrub
       entry, from placement to release, which covers a retired write-back,
       no write-back, a cancel and the flush of a failed subchannel.
     - The write queue checker's scrub busy assertions in every top-level
       run, and ``scrub_status_default`` and ``scrub_status_small`` (write-back,
       clean line, cancel, failed subchannel, replayed write-back WR, and the
       disable sequence)
   * - C-6
     - high
     - The age bound's conditions covered only the request's own kind. A
       read of host 3 queued behind a write of host 3 that waits for a
       completion place (link holding the no-data channel) met every listed
       condition and still waited without limit.
     - The conditions apply to the request and to every older request of its
       group, each for its own kind, and the count restarts when one fails.
     - ``arbiter_age_prove`` of Formal proofs, a full proof by k-induction
       at four slots whose conditions follow the new text, and
       ``arbiter_age_cover``, which reaches the exact bound behind an older
       request at eight slots. No simulation test drives it
   * - C-7
     - medium
     - The checker's age assertion was one cycle stricter than the
       derivation, because it judged a group ready from the current state,
       one cycle before stage 2 can see it, and counted the cycle after the
       group's own pick.
     - Ready uses the registered stage-1 flags and leaves out the cycle after
       the group's own pick.
     - Bound checker age assertion (``age_bound_a``) in every top-level test
   * - C-8
     - low
     - A ``HOST_CAP`` of 0 left that host's accepted requests without a
       response, and a cap of 1 or 2 could never meet the bound's condition
       of ``HOST_CAP`` - 3.
     - A cap of 0 counts as 1, and the cap condition is ``HOST_CAP`` - 2,
       since only the pick of two cycles before can use the group's cap.
       C-9 later replaced the count of 0 as 1 by a stored minimum of 2.
     - As for C-9. ``arbiter_age_prove`` takes caps of 2 and 3
   * - C-9
     - medium
     - ``HOST_CAP`` accepted 0 and 1, but the age bound holds only while the
       host holds at most ``HOST_CAP`` - 2 entries of the kind in the
       subchannel, which a cap of 0 or 1 never allows. Such a host's
       requests had no stated bound, and under random traffic from every
       host the worst read of the hosts at those caps took 1,747 cycles.
     - A field written 0 or 1 stores 2 and reads back as 2, so the bound
       covers every stored cap. The arbiter no longer counts a cap of 0 as 1,
       and its checker asserts that every cap it receives is at least 2.
     - ``arbiter_default`` and ``arbiter_d8``: ``test_arb_cap_ends``,
       ``test_arb_age_bound_smallest_cap`` and
       ``test_arb_age_bound_largest_cap``. ``top_default`` and
       ``top_small``: ``test_host_cap_zero`` and ``test_registers``.
       ``arbiter_age_prove`` with the caps as the register file stores them
   * - D-1
     - high
     - A forced refresh that waits for the column command of a row opened
       for an aged read deadlocks. An aged write becomes the head and
       switches the scheduler to write mode, so the read's RD cannot go, and
       the write's own ACT or PRE is blocked by the pending refresh. With the
       link's response ready held low the RD cannot issue either, so the
       refresh waits for the link and a tick is lost.
     - A forced refresh never waits for a column command. From a few cycles
       before a tick that will force a refresh, the refresh engine holds new
       ACTs to that refresh's banks, so no row is opened only to be closed.
     - Scheduler checker's ``a_forced_refresh_placed`` (169 cycles at reset
       timing, link ready left free) and the refresh checker's hold
       assertions in every run. ``scheduler_d8`` and ``scheduler_d32``:
       ``test_forced_refresh_with_return_slots_taken``.
       ``sub_failed_default`` and ``top_default.test_dr12_refresh_debt_read_burst``
   * - D-2
     - high
     - A late scrub that blocks every host grant to its subchannel until it
       is placed hangs when software clears ``SCRUB_CTRL.ENABLE`` (the scrub
       is dropped and never placed) or the subchannel fails (scrub inserts
       are refused). The subchannel never gets a grant, its requests hold
       their hosts' credits, and every streaming host stops.
     - The block is derived in every cycle from a scrub that is late,
       unplaced and running, and is never held in a flop, so it drops on
       disable, loss of init and failure. A late scrub is placed within
       four cycles. The block is among the conditions of the arbiter's age
       bound.
     - Scrubber checker's ``late_placed_in_time_a`` and
       ``block_only_while_running_a``, arbiter checker's
       ``no_pick_while_blocked_a``, ``no_insert_after_block_a`` and
       ``age_bound_a`` in every run. ``scrub_log_default`` and
       ``scrub_log_small``: ``test_scrub_disable_while_late``,
       ``test_scrub_failed_while_late`` (both fail through the ports on a
       copy whose block is held until placement) and
       ``test_scrub_period_under_load``. ``arbiter_age_prove``
   * - D-3
     - high
     - Cutting the hold uncertainty to a skew figure with the 50 ps port
       minimum delays unchanged leaves a register-to-port-to-register path
       between two units (the 1,000-odd line bits into the response unit)
       checked by neither unit, and turns the reset's 4.3 ps removal miss
       green with no change to the reset path.
     - Setup and hold have their own uncertainty. A unit's output minimum
       delay and its neighbour's input minimum delay add up to the hold
       uncertainty, so every path between two units is checked by the pair.
       The port clock keeps the built tree's latency.
     - ``make pnr`` at both corners for every unit, with the figures and
       their reasons in the README's layout section. All six units pass at
       both corners
   * - D-4
     - medium
     - Holding the ACT ahead of a forced refresh saves only the wasted ACT's
       ``T_RAS`` (about 13 cycles). The failed-subchannel reads still took
       940 to 960 cycles, since a read waiting near 800 cycles meets two
       forced refreshes at debt limit 1, and the arbiter's stated bound
       alone (1,060 cycles at 16 hosts) is over 800.
     - The worst-read budget of those cases is written term by term in the
       design document and closes at 794 cycles with ``SCHED_AGE_CAP`` reset
       to 160 (at most 165 by the budget, and the utilization target fell
       to 74.5% at 128). The arbiter term holds only for a read that is its
       host's oldest for its subchannel; behind older requests of the same
       host the specification gives no bound under 800 cycles.
     - ``sub_failed_default`` in ``make test`` (worst reads 639 cycles with
       a stuck alert and 705 at the retry limit),
       ``top_default.test_target_utilization`` (90.8%),
       ``test_target_fairness`` and ``test_dr12_refresh_debt_read_burst``,
       and the ``rowhammer_default`` cases
   * - E-1
     - medium
     - Four replay-hold cases were listed as failing because their traffic
       never filled the window past 56 (15 to 18 commands at the small
       build, 53 at the default build), so neither the stall nor an alert
       during it was tested.
     - The cases use a longer ``T_CL`` and, at the small build, same-bank
       refresh forced at every tick, and place alerts inside a stall. The
       queue depths give no bound below 56 at the small build, because
       nothing in the queues limits the ACTs, PREs and refreshes queued
       behind a RD that waits for its burst (design document, Window stall).
     - ``replay_hold_default`` and ``replay_hold_small``, every case past 56
       in every run (57 to 60 entries)
   * - E-2
     - high
     - A late scrub held back host writes only and still needed a cycle
       without a host insert, so its wait had no bound, and at a period of
       64 under 16 streaming hosts one subchannel got 38 of the 39 scrubs
       asked.
     - As D-2, and a placed scrub counts as aged in the write queue from its
       placement, so scrubs end at similar delays after their due points.
     - As D-2 (40, 39, 40 and 39 scrubs at the default build, 40 and 39 at
       the small build, when this row was written, and 39, 39, 40 and 39,
       and 39 and 39, on the current design)
   * - E-3
     - high
     - A forced refresh closed a row just opened for an aged read before its
       RD, and the failed-subchannel cases' worst reads took 952 and 975
       cycles against 800.
     - As D-1 and D-4.
     - As D-1 and D-4
   * - E-4
     - medium
     - The error log checker's ``count_follows_events_a`` failed in
       Verilator and not in the simulator, and the PHY sequencer checker
       watched the lost flag of the previous cycle's retirement. Cases that
       read or forced signals inside generate blocks could not run in
       Verilator and tested the testbench's reach.
     - The checker takes ``$past`` of module-level nets only, and the
       sequencer checker looks at the slot that retires now. The
       failed-subchannel and PHY alert cases use only the top's ports, APB
       and the DIMM model.
     - ``error_log`` unit testbench (the log's counters on their own),
       ``sub_failed_default``, ``sub_failed_small`` and ``phy_alert_default``
   * - E-5
     - high
     - The arbiter's age bound had only a bounded check, stopped at step 13
       of 30, while the earliest deadline behind three older requests falls
       at step 25, so nothing about the bound was proved. The harness's
       arrival matrix also kept stale bits, so a slot refilled after the
       watched request counted as older and loosened the bound.
     - Invariants on the lists, ages and the remaining budget make the bound
       inductive, and the harness tracks each request's place in its list.
     - ``arbiter_age_prove`` (k-induction at depth 4, two hosts, four slots,
       ``QUEUE_DEPTH`` 4), ``arbiter_age_cover`` and
       ``arbiter_age_cover_small`` in ``make formal``, which runs in CI
   * - E-6
     - medium
     - The layout SDC applied its 100 ps clock uncertainty to hold as well
       as setup. Hold repair then added about 10,300 buffers to the response
       unit, which ended 96% full and still missed hold at the fast corner.
       Extra Tcl hooks stood in for stock flow variables.
     - As D-3, and the hooks are replaced by stock flow variables and SDC
       lines where one exists.
     - ``make pnr``
   * - E-7
     - medium
     - ``make synth`` missed by 207.5 ps in the subchannel: the write queue's
       merge request read each source write's full flag through a 32-way
       select before the round-robin pick, its total count went through the
       scrubber's line compare, and the window's retirement ran from the
       head through a 64-way read into an adder.
     - Registered eligible vectors for the merge and forward picks, checked
       again against each entry's current state at launch, a registered host
       count plus the scrub entry's state, per-lane registered window
       pointers, and a registered room flag in the read return.
     - ``make synth``. Assertions ``merge_launch_still_eligible_a``,
       ``forward_launch_still_eligible_a``, ``host_idle_when_no_host_entry_a``,
       ``lane_follows_head`` and ``room_flags_safe_a`` in every run
   * - E-8
     - low
     - The test plan's timing set, the init command tables, the address
       maps, the extent tables and the fault campaigns lived inside Python,
       the timing set twice.
     - They are data files in the test cases folder, read through one
       loader. The register reset values stay in the reference model, apart
       from the test inputs.
     - ``model_selftest``, ``dimm_selftest``, ``init_*`` and ``top_small``,
       same pass set before and after
   * - E-9
     - medium
     - A row made hot by a scrub's ACT gave a row-hammer record with source
       3 (command), where the Interface Specification asks for 2 (scrub).
     - The scheduler marks an ACT picked for the write queue's scrub entry,
       stage 3 and the sequencer carry the mark to the ACT report, and the
       tracker gives source 2 for it. A recovery's replayed or reopening ACT
       carries no mark.
     - ``scrub_log_default`` and ``scrub_log_small``:
       ``test_row_hammer_record_of_scrub``. Assertions
       ``a_scrub_act_of_scrub_entry``, ``act_scrub_from_placed`` and
       ``event_source_a`` in every run
   * - E-10
     - low
     - The interrupt of a failed subchannel rose one cycle after
       ``STATUS.SUBCH_FAILED``, while one section of the Interface
       Specification set both in cycle F and the register table set the
       bit when the status bit becomes set.
     - The specification now states that every interrupt bit is set in the
       cycle after its event, so ``IRQ_STATUS.SUBCH_FAILED`` follows in
       F + 1.
     - ``phy_alert_default``: ``test_alert_retry_limit``,
       ``test_alert_stuck_low`` and ``test_faulty_close_fails_subchannel``
   * - E-11
     - medium
     - An alert whose first low cycle fell within two cycles after a waiting
       RD's last beat found that RD still unretired, because the whole flag
       passed the aligner's register and then the sequencer's, so the
       reopening ACTs and the replay began one RD earlier than the Interface
       Specification gives.
     - The aligner reports a clean second half in the cycle it cuts it, and
       the window takes the burst as whole in that cycle.
     - ``replay_hold_default.test_replay_window_hold`` (an alert inside a
       stall). The new head-state checker (``mch_phy_head_chk``) compares
       the table with its own record of the retirements in every run
   * - E-12
     - low
     - With same-bank refresh forced at every tick, more than four entries
       fall due in one cycle, and the specification did not say how fast
       they retire, so a replay could start from an older entry than the
       rule gave.
     - The specification states four entries a cycle, one of them a column
       command, the rest in window order in the next cycles. Replaying an
       entry that is due but not yet retired is safe, because retirement
       only releases its entry, line or slot.
     - ``replay_hold_small.test_replay_window_hold``, whose window model
       follows that rate
   * - E-13
     - high
     - After a failure, the reads queued at F left until 53 ready cycles
       after F, against ``QUEUE_DEPTH`` + 16 = 48, because round-robin picks
       in the read queue and the read return let 22 younger reads go first.
     - The read queue answers POISON oldest first, and once failed the read
       return takes its oldest ready slot. Neither order can starve a read.
     - ``sub_failed_default.test_failed_by_stuck_alert`` and
       ``test_failed_by_retry_limit`` (32 ready cycles). Assertions
       ``poison_oldest_first_a`` and ``failed_pick_oldest_a`` in every run
   * - E-14
     - medium
     - A read entry is freed when its RD retires, not when its response
       leaves. At F the queue can hold ``QUEUE_DEPTH`` reads besides up to
       16 finished lines in return slots and 3 in the response FIFO, so the
       youngest reads queued at F can leave later than ``QUEUE_DEPTH`` + 16
       ready cycles, and a read inserted behind older waiting ones cannot
       meet its own 16 cycles.
     - The Interface Specification now gives one bound for every read of a
       failed subchannel, ``QUEUE_DEPTH`` + 39 counted cycles from F or from
       the cycle after its grant, derived in the design document from the
       reads that can be ahead and the cycles of the read's own path.
     - Top checker's ``failed_read_within_bound_a`` and
       ``reads_outstanding_within_limit_a`` in every run.
       ``sub_failed_default`` and ``sub_failed_small``:
       ``test_failed_by_retry_limit``, ``test_failed_by_stuck_alert``, with
       the queue full at F and reads still arriving
   * - E-15
     - low
     - An unexpected beat stops retirement from the registered flag, so a
       command popped in the cycle E of the beat can still retire in E + 1,
       where the specification stops retirement from E + 1. Found by
       reasoning. A lone RD whose unexpected beats began two cycles before
       its due point retired and was not replayed.
     - The aligner's unexpected flag, which now starts from flops because the
       aligner keeps its oldest record in a register, also stops the window
       in cycle E.
     - ``seq_unit_default``: ``test_seq_unexpected_beat_before_retirement``
       (failed before the fix), ``test_seq_unexpected_beat_at_retirement``.
       Sequencer checker's ``no_retire_after_unexpected_beat`` in every run
   * - E-16
     - high
     - The setup budgets give 40% of the cycle to the outside on each side of
       a port, so a path between two units may take 2,800 ps against 2,400
       and a path from a port to a port gets only 400 ps. With a split that
       adds up, synthesis estimates misses of 51 to 356 ps on the through
       paths of the response unit, the register file, the error log and the
       host arbiter.
     - Input maximum 1,000 ps and output maximum 1,400 ps, which add up to
       the cycle less the setup uncertainty. The through paths are
       registered: the init table entry (asked for one entry ahead), the
       register file's pulses to the error log, the failed-chip mark, the
       response unit's ready and the arbiter's write completion.
     - ``make pnr`` of those four units and the ingress (all pass).
       ``init_*``: ``test_init_done_back_to_back``. Checkers'
       ``pop_on_write_a``, ``map_write_in_access_a``, ``mark_registered_a``
       and ``one_sub_offered_a``
   * - E-17
     - high
     - The port clock takes one earliest and one latest tree latency for both
       corners, and the earliest is a macro's clock pin, so a path between
       two ports pays the whole spread (77 to 384 ps in the subchannel) both
       ways and an input into a register pays it once. In the ingress this
       needed more hold buffers than the flow adds and left -194.5 ps.
     - Port delays count from one register's clock pin per corner, with the
       macros left out (in the ingress at WC a macro's clock arrives at
       144.7 ps, a register's at 322.2 ps).
     - ``make pnr``, ``mch_ingress`` (+11.8 and +4.2 ps hold when this row
       was written, +14.9 and +9.9 ps on the current layout)
   * - E-18
     - medium
     - The scheduler's lookups decoded each entry's bank from its address
       through nets of 35 to 69 loads (-139.8 ps). A one-hot bank copy that
       loaded even one cycle after the address would let an entry in its
       first ready cycle count toward another bank's hit and conflict flags.
     - Each queue keeps a one-hot bank copy per entry, loaded from the
       insert address in every cycle the entry is free and held while it is
       valid.
     - Scheduler checker's ``a_rd_bank_sel_matches`` and
       ``a_wr_bank_sel_matches`` in every run, ``make synth``
   * - E-19
     - medium
     - A placed scrub ages at placement but sits in the write queue's last
       entry, so by insertion it is younger than host writes that came in
       before it and aged after it. Once those aged, the scheduler served
       them first, and the scheduler checker's aged-head bound fired.
     - The scheduler keeps a bit per host write entry that records that the
       scrub aged in an earlier cycle, and uses it in place of the insertion
       order between the two once both are aged. A tie keeps the insertion
       order.
     - Scheduler checker's ``a_aged_head_served`` in every run.
       ``scrub_log_default``: ``test_scrub_failed_while_late``,
       ``test_scrub_rate_period_64``; ``scheduler_d8``
   * - F-1
     - high
     - With a register stage on every configuration input of the
       subchannel, the scrubber still saw ``SCRUB_CTRL.ENABLE`` set in the
       cycle after software cleared it. A due scrub could then be placed in
       that cycle, while a ``STATUS`` read set up in it showed
       ``SCRUB_BUSY`` clear, and a late scrub's host block lasted a cycle
       longer than the specification allows.
     - The scrub configuration stays live at the subchannel's inputs. Only
       the configuration that is written while the controller is idle is
       copied. RF-3 later copied the scrub settings too, and the Interface
       Specification now states their extra cycle and the ``SCRUB_BUSY``
       read in it.
     - ``scrub_log_*``: ``test_scrub_disable_while_late``.
       ``scrub_status_*``, the disable sequence
   * - F-2
     - medium
     - With the same stage, a ``SCRUB_ROWS`` write in cycle t and the last
       line of row 300 accepted in t + 1 stepped the walk against the old
       ``LAST`` to row 301, outside the new range.
     - As F-1.
     - As F-1
   * - F-3
     - medium
     - With the same stage, a refresh tick in the cycle after
       ``REFRESH_EN`` was cleared was added to the debt, or counted in
       ``REFRESH_LOST`` with the debt at eight, because the tick unit is
       registered from the live enable.
     - The refresh configuration stays live at the subchannel's inputs.
       RF-3 later copied it too, and the Interface Specification now states
       that such a tick is still added.
     - None. The refresh cases of ``top_default`` and ``top_small`` run with
       the copy, but no case clears ``REFRESH_EN`` just before a tick
   * - F-4
     - medium
     - A read of a failed subchannel that was still counted on a write entry
       at F waited for a round-robin unlink while younger reads, also ones
       inserted after F, took the POISON answers ahead of it. Found by
       reasoning.
     - The read queue unlinks oldest first, and its POISON pick waits for
       the oldest POISON read.
     - Read queue checker's ``unlink_oldest_first_a`` and
       ``poison_oldest_first_a`` in every run. ``sub_failed_*``
   * - F-5
     - medium
     - With the response unit's data ready offered from a register, a read
       of a failed subchannel can take one more cycle to the port when the
       other subchannel's last line was just taken, so the read bound
       derived before that change no longer held in the worst case.
     - The bound counts that cycle (``QUEUE_DEPTH`` + 39).
     - ``sub_failed_default`` and ``sub_failed_small`` on the RTL with both
       changes
   * - F-6
     - medium
     - The register file's pulses to the error log (``RECORD_POP``, the
       counter clear, the map write) moved into flops loaded in the setup
       phase. Loaded only on a new access, a pulse would stay high after
       its access phase and pop a record in every cycle.
     - Each pulse flop loads in every cycle in which it is high or an access
       is set up.
     - Register checker's ``map_write_in_access_a``, ``pop_on_write_a`` and
       ``count_clear_on_write_a`` in every run. ``top_small``,
       ``scrub_log_small``
   * - F-7
     - low
     - With the failed-chip mark registered, software setting
       ``FAILED_CHIP[S].VALID`` in the cycle in which a count reaches the
       threshold dropped both the mark and ``IRQ_STATUS.CHIP_FAILED``, where
       the specification still raises the interrupt.
     - A mark sets ``CHIP_FAILED`` unless a mark of the same subchannel was
       written in the cycle before.
     - No case drives the collision. Register checker's ``mark_applied_a``
       and ``mark_kept_out_a`` in every run
   * - F-8
     - medium
     - ``SCRUB_ROWS`` changed from rows 2 to 3 to rows 5 to 6 while the walk
       was in row 2. The row step compared the finished row only with
       ``LAST``, so the walk went on through rows 3 and 4 before 5.
     - A finished row below ``FIRST``, as well as one at or above ``LAST``,
       steps to ``FIRST``.
     - ``scrub_log_small``: ``test_scrub_rows_raised_past_walk`` (failed
       before the fix), ``test_scrub_rows_lowered_past_walk``. Scrubber
       checker's ``row_step_in_range_a`` in every run
   * - F-9
     - medium
     - At a period of 64 under 16 streaming hosts a window of 2,500 cycles
       counted 38 scrubs on one subchannel. The due points keep their
       cadence and none is skipped, but a scrub ends 26 to 93 cycles after
       its due point, and a window of W cycles is only sure to count
       floor((W - spread) / period) scrubs.
     - Open. It needs a bound on a scrub's completion under load, which is a
       change of the scheduler's policy. Counting a finished scrub only at
       the next due point was rejected, because it moves what
       ``SCRUB_COUNT`` reports without making the scrub faster.
     - ``scrub_log_default.test_scrub_period_under_load``, which counts 39,
       39, 40 and 39 on the current design and meets its figure with no
       margin
   * - F-10
     - low
     - The refresh engine clamped a debt limit of 0 to 8, and the cover
       point of a zero limit watched that input, but the register file
       already delivers a written 0 as 8, so neither could be reached.
     - The clamp is gone, the limit's range is asserted in the register
       file's and the refresh engine's checkers and assumed in the debt
       proofs, and the cover point watches the register file's stored 0.
     - ``top_default`` and ``top_small``:
       ``test_refresh_debt_limit_zero``. ``make formal``, ``refresh_debt``
   * - F-11
     - medium
     - ``make synth``: the host arbiter's ``port_slot_q`` missed by 128.0 ps.
       The registered write grant fanned out to 126 loads in every head's
       room check, and the one-hot pick ran through an AND-OR chain over 32
       groups.
     - The selector chooses its room flags before the register, and the
       picks carry slot, group, kind and queue as data through balanced
       trees.
     - ``make synth``. ``arbiter_default``, ``arbiter_d8``. ``make formal``,
       ``arbiter_age_prove``. Arbiter checker's ``pick_reference_a``
   * - F-12
     - medium
     - ``make synth``: the read return's response RAM read missed by up to
       70.5 ps, because the failed subchannel's oldest-slot pick sat in front
       of the round robin that drives the RAM address.
     - The oldest pick runs beside the round robin, and the failed flag
       chooses between the two.
     - ``make synth``. ``sub_failed_*``. Read return checker's
       ``failed_pick_one_oldest_a`` and ``failed_pick_oldest_a``
   * - F-13
     - medium
     - The SDC timed the reset like a data input from the start, although
       before placement ``rst_n`` is one unbuffered net to every register.
     - The SDC cuts ``rst_n``, and a hook lifts the cut as the clock tree
       stage starts, so recovery and removal are timed in the repair after
       the tree and in the final report.
     - ``make pnr`` (reset removal +0.6 to +54.5 ps)
   * - F-14
     - high
     - In the subchannel ``regs_sub_retry_limit_i`` reached
       ``sub_arb_wr_block_o`` in the same cycle, through the recovery, the
       replay of a WR, the write buffer's read port and the merge grant
       (-298.3 ps at WC after layout).
     - The subchannel copies its static configuration at its inputs. The
       scrub and refresh settings stayed live (F-1 to F-3) until RF-3
       copied them too.
     - ``top_*``, ``alert_*``, ``sub_failed_*``, ``arbiter_*``. ``make pnr``
       (the subchannel's worst setup is +253.3 ps at WC on the current
       layout)
   * - F-15
     - medium
     - The scrub settings reach ``sub_arb_block_o`` through the scrubber in
       four gates, a path from an input to an output (-105.6 ps at WC after
       layout).
     - The subchannel copies the scrub and refresh settings at its inputs
       (RF-3).
     - ``make synth`` of the subchannel alone (RF-3). ``make pnr`` of the
       subchannel passes at both corners
   * - G-1
     - medium
     - ``make synth``: the read aligner's record FIFO missed by 39.9 ps. The
       recovery's ACT wait chose the sequencer's lanes, the lanes chose the
       RD's slot, and two additions of the assembly cycle followed before
       the FIFO's entries.
     - The aligner registers the RD's slot, return slot and address and
       makes the record a cycle later. It counts the staged record as held,
       so settle and the failure still wait for it, and the first half of a
       burst still comes at least two cycles after the record reaches the
       FIFO.
     - ``make synth``. ``lost_beats_*``, ``seq_unit_default``, ``alert_*``
   * - G-2
     - low
     - The 15-deep record FIFO of the read aligner and the 3-deep output
       FIFOs of the read return read an entry at the read pointer, whose
       codes 15 and 3 lie past the last entry. The pointers wrap before
       them, but simulation would give X there and the netlist any value.
     - The FIFO guards its read when the depth is not a power of two.
     - FIFO checker's ``write_pointer_in_range_a`` and
       ``read_pointer_in_range_a`` in every run. ``make synth`` gives no
       warning for the FIFO
   * - G-3
     - low
     - The closing PREab of a recovery waited for the last replayed RD's
       burst, because the guard counted ``T_CL`` + 8 for a RD. At the reset
       timing set a RD replayed last let the close come 34 nCK after it,
       where the Interface Specification (section Recovery, step 6) asks
       only for the Timing table's 12 nCK.
     - A RD's guard distance is the largest of ``T_RTP``, ``T_RTW``,
       ``T_CCD_S`` and ``T_CCD_L``. Settle and the failure wait for the
       read aligner to hold no record, which covers the beats.
     - Recovery checker's ``precharge_after_settle`` in every run.
       ``alert_*`` check the order of every recovery's commands and that
       its first PREab follows the last beat. No case checks the cycle of
       the close
   * - G-4
     - low
     - An unexpected beat stopped retirement in the cycle of its flag and
       the next also before init done and after the failure, where beat
       errors are ignored. It could not be seen at the ports, because the
       window is empty before init done and a failure stops retirement for
       good.
     - An unexpected beat counts only from init done until the failure.
     - Sequencer checker's ``no_retire_after_unexpected_beat`` in every
       run. ``seq_unit_default``: ``test_seq_unexpected_beat_at_retirement``,
       ``test_seq_unexpected_beat_before_retirement``
   * - G-5
     - low
     - No case could reach the retirement of a RD that was not whole once
       ``READ_MARGIN`` cycles had passed after its last expected beat. A RD
       that is not whole has a missing beat and waits until it is driven
       again, and one whose beats all came but met an unexpected beat waits
       behind the stop until the recovery replays it. The register thus
       promised firmware a setting that changed nothing.
     - The Interface Specification retires a RD only once it is due and
       whole (section Lost read beats), and ``READ_MARGIN`` is kept with no
       effect. The window has no read time-out.
     - Sequencer checker's ``read_retires_whole`` and
       ``lost_read_never_retires`` in every run. ``lost_beats_*``,
       ``seq_unit_default``, ``replay_hold_*``
   * - G-6
     - low
     - Synthesis warned that the host arbiter's reads of the header, line
       and mask at ``read_port_q`` could pass the end of their arrays. The
       index is at least one bit wide, so with one port it can name a port
       that does not exist, where the RTL gives X and the netlist any value.
     - The port inputs are padded with zeros to every value of the index, and
       the arbiter's checker asserts that the index names a real port.
     - Host arbiter checker's ``read_port_in_range_a`` in every run.
       ``make synth`` gives no warning for the arbiter
   * - G-7
     - low
     - The sequencer checker timed a retirement with the sequencer's 9-bit
       cycle count. A RD held through recoveries at a ``T_CL`` of 1,023 nCK
       stayed in the window for more than 512 cycles, so the age wrapped and
       the checker reported a retirement 23 cycles after issue against a
       window of 24, where 535 cycles had passed. The window's own age wraps
       the same way, which can only delay a held entry's retirement.
     - The checker counts cycles on a 16-bit count of its own.
     - ``replay_hold_small.test_replay_window_hold``
   * - G-8
     - medium
     - With every queue full at a ``T_RCD`` of 80 nCK, forced refreshes still
       close rows that were opened 22 to 141 cycles before the tick. Their RD
       or WR was kept back past the force, most often while the subchannel
       placed only WRs (48 of 79 rows with all-bank refresh) and in 7 to 10
       rows while it placed no column command at all for up to 56 cycles. A
       trace of the scheduler's mode in both cases puts the cause in the
       aged-write interrupt rather than the watermark drain. In the read-back
       of ``test_forced_refresh_hold_same_bank``, subchannel 3 still holds five
       writes from the traffic, below ``LOW``. The oldest one ages 30 cycles
       before the idle refresh cycle of a forced round and becomes the head,
       and ``write_mode_next`` then follows ``head_write_s2`` whatever that WR
       can do. It is a row miss, and 8 cycles later the hold takes every bank
       index of the round, so its ACT can go only after the REFsb of its bank
       index and ``T_RFCSB``. Read mode stays off for 124 cycles, the five rows
       opened for RDs wait with their RDs ready, and the REFsb close them.
       ``drain_q`` stays low throughout. In both cases every held cycle in
       which write mode kept a waiting RD row hit out had an aged WR at the
       head.

       The Interface Specification (section Scheduling) turns back to reads
       when no write is ready. The WR is ready as the design defines it (as far
       as ordering goes), but it cannot be sent before the refresh, and the
       exceptions that section Refresh allows the hold (the spacing of other
       RDs and WRs, a write drain, full return slots) do not cover a RD kept
       back by a WR that places nothing. We count it as a fault against those
       two sections.

       It cannot hang and loses no data. The stall ends once the refresh, or
       the RFM of a hot row, that holds the WR's ACT is done, and a forced
       refresh never waits for a column command. The waiting reads lose their
       rows and wait for the refresh, the WR's ACT and ``T_RCD``, and a second
       ACT of their own. In the example no RD went out for 145 cycles. The
       worst reads of the two cases were 764 cycles (all-bank) and 823
       (same-bank), but with every queue full they include the arbiter's wait,
       which the specification does not bound.
     - Open. The smallest fix we see gates the interrupt, so that a WR at the
       head keeps write mode only while it can go. It cannot go when it is not
       a row hit and its held bit (``wq_held_s2``) is set, or when its bank is
       in a forced refresh (``ref_s2.force_now`` with ``wq_in_ref_s2``), and
       ``write_mode_next`` then takes ``drain_next`` alone. All inputs are
       stage 2 registers, so the mode is still known early in the cycle. The
       change must keep an aged WR's service once it can go (``T_RTW`` and
       ``T_RCD``), aged writes below ``LOW`` served under a read stream, the
       drain and its hysteresis, no ACT to a held bank, and the forced
       refresh's bound.

       Tried in a copy of the tree, it passed ``scheduler_d32``,
       ``scheduler_d8`` and the paced cases, and ``test_target_utilization``
       and ``test_target_fairness`` gave the figures of the measured results
       unchanged. The full-queue cases then closed 25 rows unused instead of 38
       (same-bank) and 54 instead of 79 (all-bank), so they still fail, and
       their worst reads moved to 783 and 1,180 cycles. Neither the remaining
       rows nor the longer worst read were analysed, and the change was not
       synthesized.

       The drain's exit has the same blind spot, because ``wr_any_ready_s2``
       counts a held write as ready. In these runs it kept no RD row hit out
       during a hold, and a drain is among the hold's exceptions. A second,
       reviewed change was tried later and not taken either. A third is in
       the design (P-4).
     - ``refresh_hold_default``: ``test_forced_refresh_hold_all_bank`` and
       ``test_forced_refresh_hold_same_bank`` (listed as failing)
   * - G-9
     - medium
     - ``make pnr``: the subchannel missed hold by 21.6 ps at WC on
       ``u_write_path.u_rmw_merge.held_mask_q[47]``, which a write-buffer
       macro's read data reaches through one gate. The clock tree reaches
       the register-file macros' clock pins up to 288 ps before the
       registers', and the last hold repair works from global-route
       estimates, which the routed wires undercut by at least 25 ps on this
       path.
     - The layout repairs hold to a margin of 10 ps
       (``HOLD_SLACK_MARGIN`` in the layout settings), at a cost of about
       3,000 cells in the subchannel. With it every unit passes hold at both
       corners. Balancing the macros'
       clocks with the registers' would remove the cause and was not tried.
     - ``make pnr``
   * - G-10
     - medium
     - ``make equiv`` gave no answer on the routed subchannel of an earlier
       tree (exit 2 after 1,562 s, with 1,254 RTL register bits without a
       partner), and an undecided proof counts as a failure.
     - The subchannel is proved in two steps, the netlist that its layout
       starts from against the RTL with the synthesis stages as hints, then
       the routed netlist against that netlist. Synthesis's own lists give a
       reason for every register bit without a partner (constants, bits that
       nothing reads, merged bits), and none is inverted or retimed.
     - ``make equiv`` (exit 0 for all six units, see the README's Layout and
       sign-off)
   * - G-11
     - low
     - The host register checker took ``$past`` of write strobes declared in
       its generate blocks. In the coverage build Verilator reads such a net
       from another iteration, so every write to a pool extent, a quantum, a
       cap or a credit register fired the assertions of the other entries,
       and 258 top-level cases failed on a correct design.
     - The strobes are vectors declared at module level, as for every other
       checker. Run alone on the host register block, the new checker stays
       quiet in both simulators and catches a write that also lands in the
       next extent or the next host's quantum.
     - ``make coverage`` (no failed case) and ``make test``

Review of the release fixes
---------------------------

The RF-cases come from a review of the fixes planned for release 1.0: the
read queue's failed-subchannel picks, the register file's extent decode, the
late-scrub block's path from input to output and the ACT hold ahead of a
forced refresh. The review found the extent decode registered in the APB
setup phase sound, and rejected a wait state in its place, since the
Interface Specification states that every access completes without one.

.. list-table::
   :header-rows: 1
   :widths: 6 8 40 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - RF-1
     - high
     - With the oldest pick registered, the reduction in the cycle of a grant
       still saw the granted read as eligible and named it again. The POISON
       pick answered the same host and tag twice, and the unlink took the
       count of the write entry down twice, so the count wrapped and the
       entry was never freed. Masking the stale result with the current
       state instead gave one answer every two cycles and missed the read
       bound.
     - The grant made in a cycle is taken out of the requests and the reads
       ahead that feed the registered reduction, so the register holds the
       next oldest read. The grant is still masked with the current state.
     - Oldest pick checker's ``pick_one_hot_a`` and
       ``taken_not_named_again_a``, read queue checker's
       ``unlink_granted_once_a``, ``poison_granted_once_a`` and
       ``poison_pick_found_a`` in every run, which stop both failure cases
       of ``sub_failed_small`` when the stale result is only masked.
       ``make formal``,
       ``queues_conserve_prove`` (``read_poison_when_due`` and
       ``read_poison_every_cycle``)
   * - RF-2
     - medium
     - With the unlink and the POISON pick each registered, a linked oldest
       read waited three cycles from the unlink's reduction to its answer
       instead of one.
     - The POISON pick's reduction counts a read whose unlink is granted in
       the same cycle as unlinked, and reads that the settled failure moves
       to the POISON state join both reductions at once. A read queued at F
       is unlinked and answered in the same cycles as before, and the read
       bound stays ``QUEUE_DEPTH`` + 39.
     - ``make formal``, ``queues_conserve_prove``
       (``read_poison_every_cycle``) and the cover point
       ``oldest_poison_read_unlinked``. The read queue checker's
       ``poison_pick_found_a`` would catch it too, but no case of
       ``sub_failed_*`` has the oldest POISON read still linked, so no
       simulation covers it yet
   * - RF-3
     - medium
     - A register on the late-scrub block ``sub_arb_block_o`` comes on top of
       the arbiter's own input register. A late scrub is then placed five
       cycles after it is late, against the four that the specification
       states, and the block outlives a disable or a failure by a cycle,
       which three scrubber assertions catch.
     - The subchannel copies the scrub and refresh settings at its inputs,
       as it does its static configuration, and the block stays a few gates
       behind flops. The Interface Specification states that such a write
       acts in the subchannels a cycle later. ``STATUS.SCRUB_BUSY`` reads
       set in the cycle after ``SCRUB_CTRL.ENABLE`` is cleared for every
       subchannel whose scrubber still runs, since a scrub can still be
       placed then. F-1 to F-3 now follow from that cycle.
     - ``scrub_log_*``: ``test_scrub_disable_while_late``,
       ``test_scrub_failed_while_late``. ``scrub_status_*``, the disable
       sequence. Scrubber checker. ``make synth`` of the subchannel alone
       finds no path from an input to an output
   * - RF-4
     - medium
     - The ACT hold ahead of a forced refresh had a fixed lead of 6 cycles,
       sized for the reset ``T_RCD`` of 26 nCK, and covered only the bank
       index of the next ticked refresh. In same-bank mode the forced REFsb
       of the other indices follow each done without a tick, so at a
       ``T_RCD`` of 80 nCK an ACT to index 1 placed at the tick was closed
       unused by the forced REFsb 1. The checker also limited the hold to
       8 cycles, which any longer lead exceeds.
     - The lead is ceil(``T_RCD``/4) + 1 cycles, from the programmed
       register. While a round is forced or its forcing tick is near, every
       bank index still to be refreshed in it is held. The checker's limit
       is ceil(``T_RCD``/4) + 3 cycles.
     - Refresh checker's ``no_act_into_hold``, ``held_before_forcing_tick``,
       ``held_while_forced`` and ``hold_ahead_is_short`` in ``top_*`` and
       ``sub_failed_*``. ``refresh_hold_default``:
       ``test_forced_refresh_hold_paced_all_bank`` and
       ``test_forced_refresh_hold_paced_same_bank`` at a ``T_RCD`` of 80
       nCK, where no row is closed unused. Its two full-queue cases
       (listed as failing) close rows whose column command was kept back
       past the force, most often while an aged WR at the head held the
       scheduler in write mode (G-8), which a hold sized by ``T_RCD`` does
       not cover
   * - RF-5
     - medium
     - ``make synth``: the register file's pool extents missed by 66.6 ps on
       330 end points. The access phase decoded ``apb_paddr_i`` into the
       write enables of 64 extents, behind the SDC's input budget of
       1,000 ps.
     - Every writable register of the three register modules has a select
       flop loaded from the decode of the setup phase, also in an access
       phase that ``PREADY`` holds out of reset. The write still lands at the
       end of the access phase, so the ports and the ingress see no change.
     - ``make synth``. ``top_*``: ``test_registers``, ``test_reset_first_cycles``,
       the pool cases. Register file checkers, ``extent_written_a`` and
       ``extent_by_write_a``
   * - P-1
     - low
     - Any APB access to ``READ_MARGIN`` (0x00C8) stopped the simulation in
       the register checker, whose list of mapped offsets ended at 0x0C4.
     - The checker maps 0x0C0 to 0x0C8.
     - ``port_rules_*``: ``test_read_margin_register``. ``top_*``:
       ``test_registers``
   * - P-2
     - medium
     - With ``HOST_CREDITS[15]`` at 2 and the no-data channel not ready, two
       failed requests of host 15 got their slots freed as soon as the
       response unit queued their ERRORs, and a credit came back while both
       ERRORs still waited at the port. The host owned three.
     - The response unit marks an ERROR from the ingress and reports, from a
       flop, the cycle after the link takes it. Only then does the ingress
       free the slot and drop the request from ``HOST_PENDING``.
     - ``port_rules_*``: ``test_error_slot_held_until_taken``. Ingress and
       response checkers
   * - P-3
     - medium
     - A RD whose first half lost beats was reported a second time with its
       second half, and a slipped burst added unexpected-beat reports. The
       recovery reloaded its wait on every beat error, so normal commands
       went on one to three cycles past A + 2, and commands of a replay
       retired after retirement should have stopped.
     - Each half reports only its own missing beats. A start count is loaded
       by the first beat error alone, and settle still waits for the last.
       Retirement stops in cycle A of a beat error as it does for an alert.
     - ``timing_rules_*``: ``test_beat_error_stop_first_half``,
       ``test_beat_error_stop_two_beats``, ``test_beat_error_stop_slip``.
       Recovery checker, ``later_beat_error_keeps_start`` and
       ``beat_stop_in_cycle_a``
   * - P-4
     - medium
     - With every host streaming and refreshes forced, rows were opened and
       closed unused by the forced refresh while the subchannel placed no RD
       or WR at all (7 rows all-bank and 2 same-bank in the default build).
       The cause is G-8.
     - Partly mended. An aged WR takes write mode only once its column can
       go, and opens its row in read mode (V-1 to V-3). The scheduler leaves
       a mode only once the rows it opened for that mode have had a column
       command, opens no rows for a mode it wants to leave, and an aged head
       WR changes the mode as soon as its column may go (W-11 to W-16). The same-bank case and the
       small build now pass. One row of the default build's all-bank case
       was closed unused (traced in X-11), and an aged RD at the head left
       the rows just opened for WRs (X-12). With the mend of X-12, two start
       states of the all-bank case still find one row each, both of the
       kind of X-11, and the full-queue cases close 23 and 5 rows instead of
       79 and 38, most of them after other traffic, which the rule allows.
     - ``timing_rules_*``: ``test_forced_refresh_no_idle_rows_*`` (two
       start states of the default build listed as failing). Scheduler
       testbench: ``test_held_writes_leave_reads_going``,
       ``test_held_conflict_leaves_its_bank_open``,
       ``test_head_write_keeps_its_row``
   * - P-5
     - medium
     - With chip 4 stuck and ``FAILED_CHIP[0]`` written mid-stream, bursts
       whose first beat arrived in the write's access phase or just before
       were decoded as erasures, so ``CHIP_ERRORS[0][4]`` missed them. With
       another chip marked, such a read left POISON.
     - The read aligner marks a half whose first beat came a cycle before
       the cut, the syndrome stage takes ``FAILED_CHIP`` of the first beat's
       cycle, and the mark travels with the syndromes to the decoder.
     - ``rs_decoder``: ``test_failed_chip_from_first_beat``.
       ``port_rules_*``: ``test_failed_chip_counts_earlier_bursts``,
       ``test_failed_chip_other_chip_earlier_bursts``. Syndrome checker
   * - P-6
     - medium
     - The refresh engine rebuilt its RFM request every cycle from the live
       counts, so an asked RFMsb moved from bank index 0 to 1 to 3 while the
       scheduler closed banks for it, and ACTs reopened the banks it had
       closed.
     - An asked RFM keeps its kind and bank until its own done. A forced
       refresh can still go first, and the same RFM is asked again after it.
     - ``timing_rules_*``: ``test_rfm_holds_its_banks``. Refresh checker,
       ``rfm_kept_until_placed`` and ``rfm_asked_again``
   * - P-7
     - medium
     - A partial write whose merge RD was out at F waited for its merge line
       and then for its turn in the one-per-cycle release behind writes that
       arrived after F, and was still held at F + 48. On the small build six
       entries waited for their lines until F + 28. By count, one release
       per cycle cannot serve the entries queued at F and the writes that
       keep arriving after it.
     - Once the failure has settled, a merge whose RD is out is dropped
       without waiting for its line, which then lands on an entry whose data
       is never used. A write inserted after F leaves its entry in the next
       cycle, and the arbiter returns its entry and host cap itself (W-7 to
       W-10). A forward that still waits for a return slot when the failure
       settles is taken back (W-6).
     - ``port_rules_*``: ``test_failed_write_entries_free``,
       ``test_failed_write_entries_free_refilled``, their ``_stuck`` forms and
       ``test_failed_write_entries_free_after_f``. Write queue checker,
       ``failed_entry_freed_a`` and ``later_write_freed_a``
   * - P-8
     - low
     - The refresh checker allowed the debt only one above the limit, but
       twelve alerts in a row kept a subchannel in settle for about 3,000
       cycles and the debt rose to 3 at a limit of 1, as specified.
     - A checker bound to the subchannel allows the debt up to 8 while the
       scheduler is held, stalled or not initialized, and above the limit
       only down from the lowest debt seen since.
     - ``timing_rules_*``: ``test_debt_through_long_recovery``
   * - P-9
     - low
     - The aged-head checker's bound left out ``T_RC``, ``T_RRD_S``,
       ``T_RRD_L`` and the column spacings, so with ``T_RRD_S`` at 1,023 nCK
       a wait that the rule allows stopped the run at 801 of 800 cycles.
     - The bound follows a row miss step by step, taking the longest wait of
       each step.
     - ``timing_rules_*``: ``test_aged_head_wide_timing``
   * - P-10
     - high
     - A write of ``T_REFSBRD``, ``T_RFCSB`` or ``T_RFC`` while refresh runs
       left the next refresh at the old distance, because the tracker loads
       a distance when the earlier command is driven. The same held for
       every timing register, and for the reopen and replay gaps of a
       recovery.
     - The register file flags a timing write from its setup phase, so the
       subchannels drop the placement of the access phase's cycle. Each
       subchannel then places nothing until the largest new distance has
       passed, and the steps of a recovery wait for the guard until the
       window holds no command from before the write (W-1 to W-5). An
       earlier change that reloaded the tracker's counters met the rule
       only from DFI cycle t + 3 (V-4 to V-7) and was not taken.
     - ``port_rules_*``: ``test_timing_write_all_bank_refresh``,
       ``test_timing_write_same_bank_refresh``. ``timing_writes_*``, every
       case. ``phy_guard`` unit tests. Guard checker, recovery checker
   * - P-11
     - medium
     - The constraints set no load on outputs and no transition on inputs,
       so the wire between two units and its driver were in neither unit's
       budget, and the reset's budget assumed a tree that no run builds.
     - Outputs drive a 100 um wire and a port buffer, inputs take the edge
       at the end of that wire, the wire's 30 ps is taken out of the port
       split, and the reset budget leaves 1,000 ps for a tree at the top.
       The top's floorplan must keep wires between units within 100 um.
     - ``make pnr`` (every unit at WC and BC)
   * - P-12
     - medium
     - ``mch_refresh_tick`` sits in the top outside the six units, so it was
       never laid out or proved.
     - It is a unit of the layout and equivalence lists.
     - ``make pnr``, ``make equiv``
   * - P-13
     - medium
     - With the constraints of P-11, ``make synth`` missed by 173.2 ps from
       ``apb_paddr_i`` into the register file's read data register.
     - The read mux is split. The setup phase registers one word per block
       of 64 words and a select per block, and the access phase ORs them.
       The worst path then moved to the read window's fill count in the PHY
       sequencer, which misses by 112.9 ps. That part is open.
     - ``make synth``. ``top_*``: ``test_registers``, register checker's
       read-data checks
   * - V-1
     - high
     - In the write-mode change, with ``T_RCD`` above ``T_RAS`` a RD to
       another row of the head WR's bank closed the row that had just been
       opened for the WR, whose next ACT then closed the RD's row, again and
       again.
     - The head WR's row counts as a waiting hit of its bank.
     - Scheduler testbench: ``test_head_write_keeps_its_row``
   * - V-2
     - medium
     - The change took the aged class away from aged RDs whenever a WR was
       at the head, so a younger RD could pass an aged one.
     - The aged class stays with aged RDs. A head WR interrupts read mode at
       once, and RD ACTs stop from the head WR's own ACT to its column.
     - Scheduler testbench, ``test_head_write_keeps_its_row``
   * - V-3
     - medium
     - A held head WR still closed its bank for RD hits, so a forced REFab
       closed that row unused.
     - A held entry closes no bank.
     - Scheduler testbench: ``test_held_conflict_leaves_its_bank_open``
   * - V-4
     - high
     - In the timing-write change, later reopening ACTs and replayed commands
       of a recovery waited on gaps taken before the write, so a raised
       ``T_FAW`` or ``T_RP`` was broken in mid-recovery.
     - After a timing write every further step waits for the guard (change
       not taken, see P-10).
     - None, since the change was not taken
   * - V-5
     - medium
     - The change counted t + 2 at the scheduler's output, one register
       before the DFI, so a command on the DFI in t + 2 kept the old distance.
     - Not resolved. The Interface Specification keeps t + 2.
     - ``port_rules_*``: ``test_timing_write_same_bank_refresh`` (listed as
       failing)
   * - V-6
     - low
     - The guard kept a 211-bit copy of the timing fields to see a change
       that the subchannel already saw.
     - The guard takes the subchannel's flag (change not taken).
     - None, since the change was not taken
   * - V-7
     - low
     - After a lowered timing value a forced refresh waits out the old
       distance, longer than the scheduler checker's limit computed from the
       new values. The released design behaves the same.
     - Open. Timing writes are allowed only while the controller is idle.
     - None
   * - W-1
     - high
     - In the settle after a timing write, the recovery's flag cleared as
       soon as the replay window was empty, but reopening ACTs never enter
       the window, so with eight banks reopening and ``T_FAW`` raised from
       32 to 64 the later ACTs kept the old gap.
     - The flag is set from the cycle after the write through the settle
       and one cycle beyond it, and the guard is never clear during the
       settle, so the next reopen waits for the largest new distance and
       later ones take the new gap.
     - ``timing_writes_*``: ``test_timing_write_alert_recovery`` (writes
       after the recovery's PREab and after its first reopening ACT). No
       case drives a reopen with an empty window
   * - W-2
     - low
     - The window checker's ``replay_keeps_spacing`` would fire on every
       replayed step that waits for the guard after a timing write.
     - The check skips those steps, and the recovery checker asserts that
       each of them waits for the guard.
     - ``timing_writes_*``: ``test_timing_write_alert_recovery``
   * - W-3
     - low
     - Holding the guard's clear low from the access phase needed the
       register file's flag on the recovery's step decision.
     - The flag goes only to the scheduler's drop. The guard and the
       recovery take registered copies, which are in time because a step
       chosen in cycle t reaches the DFI in t + 1.
     - ``make synth``
   * - W-4
     - low
     - After a lowering write a forced refresh can wait out the old
       distance, longer than the scheduler checker's bound from the new
       values (as V-7).
     - The checker keeps the larger old bound after a timing write until a
       forced refresh has been placed.
     - None. No case forces a refresh just after a lowering write
   * - W-5
     - low
     - The settle's wording did not hold during init, left the close and
       resume bounds of a recovery unqualified, gave 530 cycles where the
       largest legal values give 276, and settled after ``T_CL`` and
       ``T_REFI``, which set no distance.
     - The Interface Specification limits the quiet cycles to after
       ``STATUS.INIT_DONE``, states the bounds without a timing write, and
       gives the settle's length. Only offsets 0x0104 to 0x0154 start it.
     - ``phy_guard`` unit tests (settle length at the reset and the largest
       legal values)
   * - W-6
     - medium
     - At F a read whose forward waited for a return slot kept its count on
       the write entry. With the port's data channel held the slots stayed
       busy, so the entry could still be held at F + 48.
     - From the settle cycle the read return starts no slot claim and drops
       a claim in progress, also one whose buffer read the write buffer
       refused in that cycle, and in the next cycle the read queue takes
       back a forward that the read return has not accepted. The read goes
       to POISON still linked and gives up its count through the unlink. A
       forward whose buffer read was accepted still leaves with its line.
     - ``sub_failed_*``: ``test_failed_forward_waiting_for_slot`` and
       ``test_failed_forward_with_data_channel_held``. Write queue checker,
       ``failed_entry_freed_a``. Read queue checker,
       ``failed_takes_forward_back_a`` and ``dropped_forward_poisoned_a``.
       Read return checker, ``failed_starts_no_forward_a``,
       ``failed_drops_claim_a`` and ``fwd_read_held_a``. The queue proof
       (``queues_conserve``). No run reaches a buffer read refused in the
       settle cycle
   * - W-7
     - low
     - A write inserted between F and the end of the settle could not ask for
       its release before the settle ended, so later writes waited about nine
       cycles, not two.
     - Writes inserted after F no longer go through the release (W-10).
     - ``port_rules_*``: ``test_failed_write_entries_free_after_f``. Write
       queue checker, ``later_write_freed_a``
   * - W-8
     - low
     - The write queue checker's flag of an owed merge line stayed set when
       the drop and the line's own done fell in one cycle, which weakened
       ``merge_done_expected_a`` for the rest of the failure.
     - The flag is set only when no DRAM merge done names the entry in the
       same cycle.
     - Write queue checker
   * - W-9
     - low
     - Assertions and text of the write queue still described one release
       per cycle and the order of entries queued before F.
     - They were rewritten for the arbiter's return of later writes.
     - Write queue and host arbiter checkers
   * - W-10
     - low
     - A second release pick for writes inserted after F costs a pick and a
       new field of the release, while such a write has no effect at all.
     - Taken. The arbiter registers a return of the entry and host cap in the
       insert cycle, and the write leaves its entry in the next cycle.
     - Host arbiter checker, ``queue_free`` and ``held_count`` checks
   * - W-11
     - high
     - In the mode change, read marks held a drain back with no limit. With
       the port's read data held and every return slot full, no RD could be
       placed, so no WR was placed either, aged ones included, and the
       aged-head checker restarted its count on the full slots.
     - Read marks hold nothing back while no return slot is free, and the
       checker restarts on full slots only for a head that reads.
     - No case of its own. Scheduler checker, ``a_aged_head_served``, in
       every run, and the scheduler testbench's
       ``test_forced_refresh_with_return_slots_taken``
   * - W-12
     - medium
     - Holding an aged head WR back for read marks let RDs that were not aged
       go ahead of it.
     - An aged head WR interrupts read mode as soon as its column may go,
       without waiting for read marks. Drains, changes for requests that are
       not aged, and an aged head RD whose row is still opening wait for the
       marks (X-12).
     - No case of its own. The scheduler testbench's aged-request cases
   * - W-13
     - medium
     - With read marks alone the listed cases still failed, because rows
       opened for WRs were left when write mode ended.
     - Write marks keep write mode until those rows have had their WR, and
       no WR rows are opened while write mode is to end.
     - ``timing_rules_*``: ``test_forced_refresh_no_idle_rows_*``
   * - W-14
     - low
     - The stop of RD ACTs put the watermark compares in front of the page
       pick.
     - The drain's part is registered, so a drain starts a cycle later, and
       the head's wait for ``T_RCD`` is registered in the lookup.
     - ``make synth``
   * - W-15
     - low
     - An aged head WR that needs an ACT gets none while write mode waits for
       the marks of other WRs. It waits for those WRs and a turn to read
       mode, about 8 cycles more at the reset timing and 24 at a ``T_RCD`` of
       80 nCK, inside the aged-head bound.
     - The head WR gets its PRE and ACT in either mode, also while the
       write ACTs are stopped, and write mode stays while it waits (Y-2).
     - ``aged_bound_default.test_aged_bound_late_read_c``
   * - W-16
     - low
     - WRs that are not aged open rows during an aged WR's interrupt, and
       write mode then waits for them, so reads resume about 9 cycles later
       per interrupt at the reset timing.
     - Open. Letting only a drain open rows for WRs stalled some subchannels
       for 200 to 600 cycles with full queues in a trial, not traced.
       Stopping only the ACTs of WRs that are not aged mended the case and
       gave 91.2% utilization against 90.6%, but left one REFab whose banks
       saw no command for 94 cycles, also not traced. The same stop in write
       mode without a drain removed the row of X-11 but, over 18 start states
       of the forced-refresh load on the default build, raised the rows that
       forced refreshes close unused from 12 to 23, so it was not taken.
     - None
   * - X-1
     - high
     - An RFM is forced as soon as it is asked for, and the force stops RD and
       WR to its banks, so the row whose own ACT called for it was closed
       unused at ``T_RAS`` and its next ACT called for the next RFM. At
       ``RH_LIMIT`` 0 or 1 an aged WR at the head in read mode, and at
       ``RAA_THRESHOLDS.INITIAL`` 1 any request, was never answered.
     - The refresh engine holds the ACTs of a chosen RFM's banks at once and
       asks for the RFM only after a lead from the last ACT to them (see
       Refresh, RFM lead), while their RD and WR go on.
     - Scheduler testbench with the refresh engine: ``test_rfm_at_every_act``
       and ``test_rfm_keeps_hot_head_write``. ``rfm_rows_*``:
       ``test_hot_row_limit_one`` and ``test_raa_initial_one``
   * - X-2
     - high
     - In the first form, a forced RFM let the first RD or WR of a row opened
       before it go, but its PRE still went at ``T_RAS``. At a ``T_RTW`` of 32
       nCK the aged head WR waited for the turnaround past ``T_RAS`` and
       item X-1 came back.
     - Not taken. The lead covers the longest column spacing, and the RFM
       closes nothing before it ends.
     - None, since the form was not taken
   * - X-3
     - high
     - In the first form, with ``T_RCD`` above ``T_RAS``, or a WR of another
       bank of the group ``T_CCD_L_WR`` ahead, the row was closed before its
       column command could go, with no other traffic.
     - The lead is counted from the ACT and holds ceil(``T_RCD``/4) plus the
       spacing, whatever ``T_RAS`` is.
     - ``rfm_after_lead`` in the refresh checker
   * - X-4
     - medium
     - The Scheduling section's wait for a row-hammer hold left out that the
       write recovery of the last WR now starts at the end of the lead, about
       25 cycles more per RFM.
     - The section gives about 1,050 cycles, at the reset timing only.
     - None. No test reaches the worst case
   * - X-5
     - medium
     - The proposed words left out the write drain and the spacing of other
       RDs and WRs, and claimed that the loss of a row cannot repeat.
     - Refresh management lists them, and says the loss can repeat until the
       request is aged, or while the return slots stay full.
     - None
   * - X-6
     - low
     - In the first form the window of a forced RFM was undefined across a
       hold or stall.
     - The lead counts clk cycles from ACT reports and lies outside the
       scheduler. A recovery's ACTs restart it.
     - None
   * - X-7
     - low
     - In the first form the window added to the forced wait of a refresh
       that displaces a waiting RFM.
     - The RFM is forced only after its lead, so the forced wait does not
       include it.
     - ``a_forced_refresh_placed`` in every run with the scheduler checker
   * - X-8
     - medium
     - An RFM chosen after a forced refresh or the pause found its index quiet
       and went out at once, closing a row opened in the few cycles before
       its hold took effect.
     - The lead is judged only from the fourth cycle after the choice, when
       every ACT placed before the hold has been reported.
     - ``rfm_after_lead`` in the refresh checker. No case of its own
   * - X-9
     - medium
     - The refresh checker's block assertion and its bind did not follow the
       new hold and timing port.
     - The checker takes the timing port and ``rfm_hold_q``, and asserts the
       hold and the lead.
     - ``rfm_rows_*``, ``rowhammer_*`` and the scheduler testbench
   * - X-10
     - low
     - The scheduler checker kept one count while the forced request turned
       from a waiting RFMsb to the REFsb round that a tick forced, which the
       Interface Specification places first (Refresh management). At
       near-zero timing
       ``a_forced_refresh_placed`` fired at 15 cycles against its bound of
       14, though the REFsb itself had waited about ten. The assertion was
       wrong, not the design.
     - The count restarts as for a new request when the request turns from
       an RFM to a refresh, and the RFM is counted again when it is asked
       for after the refresh. A delay of 16 cycles planted on the displacing
       REFsb in a copy of the scheduler still fires the assertion.
     - ``timing_rules_*``: ``test_forced_refresh_ahead_of_waiting_rfm``.
       Scheduler checker, ``a_forced_refresh_placed``
   * - X-11
     - low
     - The row left in ``timing_rules_default.test_forced_refresh_no_idle_rows_all_bank``
       (subchannel 0, bg1 bank2, ACT in cycle 3005, ready from 3012, closed
       in 3030 for the REFab of 3036). An aged head WR (bg0 bank1) had
       interrupted read mode in 3002, and during the interrupt the write side
       opened rows for the next aged WR (bg1 bank3, ACT 3003) and for a WR
       that was not aged (bg1 bank2, ACT 3005, W-16). The WR to bg1 bank3
       went in 3010, so the other WR of bank group 1 could go only from 3018
       (``T_CCD_L_WR``). The hold for the tick reached the scheduler in 3008
       and RD and WR to every bank stopped in 3016, so the row's WR never
       went. No read was a row hit and every ACT was held, so nothing at all
       was placed from 3011 to 3029.
     - The column command was kept back by the spacing of another WR, an
       exception that the Interface Specification (section Refresh) lists.
       The case counts it because it looks only for a RD or WR placed from
       the row's ready point on, and the WR that held it back went two
       cycles before that point. With the mend of X-12 the nine listed start
       states of the same load find two rows, both of this kind (a WR to the
       row's bank group two cycles before the row was ready). In a trace of
       both, the row was opened again after the refresh and its next column
       command was a WR, so neither was the row of an aged head RD. This
       state finds none. Removing them would take a hold that leads the tick by the
       column spacing as well as by ``T_RCD``. Open.
     - ``timing_rules_default``: ``test_forced_refresh_no_idle_rows_all_bank_c``
       and ``..._all_bank_e`` (listed as failing)
   * - X-12
     - medium
     - With REFab at a debt limit of 2 and ``T_REFI`` at 3,200 nCK, subchannel
       1 opened two rows for WRs in write mode (bg6 bank3 in cycle 3404, bg5
       bank2 in 3406). In 3406 an aged RD to a closed bank became the head,
       whose ACT did not fit after those two ACTs, and it ended write mode
       at once, although both rows were marked. In 3407 the hold for the
       tick held every ACT, read mode had no row hit and served no WR, and
       nothing was placed until the PREab of 3424 closed both rows unused.
       No exception of the rule covers it.
     - An aged RD at the head gets its PRE and ACT in write mode and ends
       write mode once its column may go. While its row opens, write mode
       waits for the write marks, no WR gets an ACT, and only WRs to rows
       opened for WRs that have had no column command of their own are
       placed (X-13). In ``timing_rules_default`` seven of the nine listed
       ``test_forced_refresh_no_idle_rows_*`` cases now pass, and the other
       two find one row each, both of the kind of X-11. The full-queue cases
       of ``refresh_hold_default`` close 23 and 5 rows instead of 24 and 18,
       with worst reads of 1,059 and 1,131 cycles instead of 868 and 899.
       Utilization and fairness of ``top_default`` stay at 90.6% and 97.1%.
       The worst scrub windows of the three default scrub-rate cases rose
       from 38, 35 and 33 to 38, 37 and 36, and the small build's three
       cases now meet 39 in every window.
     - ``timing_rules_*``: ``test_forced_refresh_no_idle_rows_*``,
       ``refresh_hold_default``: the two full-queue cases (listed as
       failing). Scheduler checker, ``a_aged_head_served``
   * - X-13
     - high
     - While write mode waited for the marks of an aged RD at the head, every
       ready WR hit could take the data bus, and each restarted the
       write-to-read turnaround that the RD then waited for. At the reset
       timing a WR placed in the cycle in which the RD's row became ready
       put the RD back by about 12 cycles, for WRs that were not aged and
       came after the RD became the head.
     - In that time only WRs to rows that were opened for WRs and have had
       no column command of their own are offered to the column pick
       (``write_rows_unused_q``, cleared only by a column command to its own
       bank or by the bank's close). The RD still waits for the turnaround
       of those WRs, at most one turnaround after its row is ready, which
       the aged-head bound of the scheduler checker includes. With the other
       mends of this review, the all-bank full-queue case of
       ``refresh_hold_default`` closed 30 rows unused in a trial without
       this limit, 28 with a limit to banks with a write mark (which any
       column command clears), and 23 as built. The figure moves by several
       rows with any change of the schedule.
     - Scheduler checker, ``a_aged_head_served``, in every run. No case
       measures the RD's delay.
   * - X-14
     - high
     - A merge read at the head, a placed scrub's RD among them, got no PRE
       or ACT in write mode while WRs were ready, so under the wait of X-12
       it waited for the write marks as well, against Interface
       Specification, Patrol scrub.
     - A merge read at the head ends write mode at once, as before
       (``head_merge_s2``), and gets its PRE and ACT in read mode.
     - ``scrub_log_*``: the scrub-rate window cases (rate only). No case of
       its own
   * - X-15
     - medium
     - The only synthesis of the first form of this change (X-12) missed
       400 MHz by 378.4 ps, on a path from the PHY's read-valid input to the
       recovery's retry count, outside the scheduler.
     - The change adds an OR level to the RD page candidates and a mask on
       the WR column candidates and on the bank hit flags, all from stage 2
       registers, and one register of the read head's bank. The full top
       with it, and with the register copies that keep the response ports,
       the failed flag, the recovery's step states, the read queue's aged
       flags and next entry and the APB read select off long paths, meets
       400 MHz (see the README, Timing).
     - ``make synth``
   * - X-16
     - low
     - The row that an aged head RD opened in write mode counted as no hit,
       because the read lookup sees no hits in write mode, so the PRE of a
       WR to another row of its bank could close it before its RD where
       ``T_RAS`` is close to ``T_RCD``. At the reset timing and at the long
       ``T_RCD`` of the refresh cases ``T_RAS`` is 6 or more cycles longer,
       so it does not arise there.
     - While the head RD waits in write mode, its bank counts as having a
       hit and an aged hit waiting (``head_read_bank_s2``), so only the
       head's own PRE can close it.
     - None. No case sets ``T_RAS`` near ``T_RCD``
   * - X-17
     - low
     - The read lookup's flag that the head's column may go ignored a forced
       refresh of the head's bank, so a head RD in a forced REFsb's bank
       index ended write mode at once, without the wait for the marks.
     - The read lookup holds that flag for entries in a forced refresh, as
       the write lookup does.
     - ``timing_rules_*``: ``test_forced_refresh_no_idle_rows_same_bank``
       and ``..._same_bank_limit_1``. The case itself was not traced to a
       lost row
   * - X-18
     - low
     - The proposed change read the read lookup's head column flag without
       renaming the wire that left it unused.
     - The wire is renamed and taken out of the unused list.
     - ``make lint``, ``make elab``
   * - X-19
     - low
     - The documents still said that an aged RD at the head ends write mode
       at once (Design, Scheduler and tracker, and W-12), and that the two
       cycles of the RFM lead cover a change of mode for an aged WR.
     - Design, W-12 and the RFM lead's text describe the wait, and the
       Scheduling section of the Interface Specification says that an aged
       read whose row is not open gets its PRE and ACT in write mode, that
       only WRs to rows just opened for WRs go meanwhile, and that the read
       can wait one turnaround after the last of them.
     - None
   * - X-20
     - medium
     - With the change of X-12, the hosts' 2:1 streams with refresh off get
       1.471 lines per cycle with the scrub at a period of 64 against 1.589
       without it, 7.4% less, where the case allows 6.1%. Before the change
       the figures were 1.492 and 1.543 (3.3% less). The scrub count keeps
       the period.
     - Traced to the change of X-12 by running the case on the trees
       before and after it: the load without the scrub gained from the
       change, and the scrub's merge read at the head still ended write mode
       at once. Open: with Y-1 to Y-7 (the merge read at the head now waits
       for the write marks) the loss is 7.0%, still above the 6.1% the case
       allows. A form without the wait of Y-3 gave 5.5% in a trial run.
     - ``scrub_log_default.test_scrub_rate_period_64`` (listed as failing)
   * - Y-1
     - high
     - Small build, REFab forced at every tick (``T_REFI`` 2,737 nCK, limit
       1), one host sending reads, full and partial writes to a few rows of
       a few banks. A drain's ready WR was held for two cycles because the
       lookup sees a new row only three cycles after its ACT and the ACT hold
       for the tick had begun, so the drain was suspended and read mode began
       the cycle after the ACT of a WR's row. In read mode every read was a
       held row miss but still counted as waiting, so no drain started, and
       the REFab closed the WR's row unused while the WR was free to go.
     - A WR ACT holds write mode for the two cycles before the lookup sees
       its row. While every ready read and merge read is held (an ACT hold
       for a refresh, an RFM or row hammer, or a forced refresh) and some WR
       can go, writes are wanted without starting a drain, and reads take
       the bus back as soon as one can go.
     - ``timing_rules_small``: ``test_write_rows_all_bank_refi_2737_h`` and
       ``_t`` (fail before the mend), scheduler testbench
       ``test_write_row_at_refresh_hold`` and
       ``test_writes_go_while_reads_held``
   * - Y-2
     - high
     - Default build, ``T_CL`` 265, ``T_CWL`` 23, ``T_RTW`` 252 nCK, every host
       streaming reads and writes. An aged WR at the head needing a row miss
       got its PRE but no ACT while write mode waited for the marks of other
       WRs, so its ACT came only after a turn to reads, and a RD of a request
       aged later restarted ``T_RTW`` while its row opened. The WR waited 129
       cycles at the head against the checker's 128 (W-15 made a bound
       violation by a long ``T_RTW``).
     - See W-15.
     - ``aged_bound_default.test_aged_bound_late_read_c`` (fails before the
       mend), with a bound check from the ports
   * - Y-3
     - high
     - The proposed mend kept a merge read at the head ending write mode at
       once. With refreshes forced, a WR row opened during a drain just
       before a partial write's merge read became the head was left in read
       mode, where every ACT was held, and the REFab closed it unused.
     - A merge read at the head waits for the write marks as an aged RD does,
       gets its PRE and ACT in write mode, and its bank is kept from the
       PREs of WRs. It costs the small build's every-window scrub cases one
       scrub RD in one window (38 of 39), see Y-10.
     - ``timing_rules_*`` forced-refresh cases. No case of its own
   * - Y-4
     - high
     - The aged head WR's new ACT in write mode could land in the last cycle
       of write mode, when the drain had ended and the marks of other WRs
       had cleared, so its row opened as the mode turned to reads.
     - Write mode stays while the head is a WR whose ACT is not held.
     - ``aged_bound_default``. No case of its own
   * - Y-5
     - medium
     - The proposed start of a latched drain while every read was held kept
       draining down to ``LOW`` after the refresh, with reads waiting.
     - Writes are wanted while every read is held, without setting the
       drain, so reads take the bus back as soon as one can go.
     - Scheduler testbench ``test_writes_go_while_reads_held``
   * - Y-6
     - medium
     - The read marks held the mode only while a host read was ready, so a
       merge read's row could be left when a drain started under a load of
       writes only.
     - The read marks hold the mode while a host read or a merge read is
       ready. Full return slots still release them.
     - None
   * - Y-7
     - low
     - The proposal said that an aged RD at the head ends write mode once
       its column may go and the marks are clear, where the RTL waits only
       for the marks.
     - The design description and the Interface Specification's Scheduling
       section say that write mode ends for an aged read once the rows just
       opened for WRs have had one.
     - None
   * - Y-8
     - medium
     - Patrol scrub at a period of 64 under 16 streaming hosts misses 39
       scrubs per subchannel in a window of 2,500 cycles, with refresh on and
       off alike. A placed scrub is aged, but aged requests are served in the
       order they aged, and under this load several host requests have aged
       before each scrub, each served as a row miss with a turnaround. A
       scrub can then take over two periods, and a tick that finds two scrubs
       due skips one. A scratch run of the same stream offsets with each
       host in its own granule gave a worst window of 24 on the RTL of
       release 1.0 and 20 on the tree before the mend of Y-1 to Y-7. The
       counts fell with the aged WR's change of mode and with the row marks
       of the mode change (W-11 to W-16).
     - Open. A scrub-first aged order was tried and not taken (Y-9 to
       Y-14).
     - ``scrub_log_default`` and ``scrub_log_small``:
       ``test_scrub_period_every_window_with_refresh_worst`` and
       ``test_scrub_period_under_load_worst`` (listed as failing)
   * - Y-9
     - high
     - A scrub that takes the head from an aged host WR in every period ends
       write mode each time. At ``T_RTW`` 63 cycles write mode lasted 22 to
       53 cycles per period, so no WR of the subchannel would ever go, and
       the checker restarted its count at every change of head.
     - Not taken.
     - None
   * - Y-10
     - high
     - An aged host WR's row, opened in read mode, was left when the scrub
       took the head, and a forced REFab closed it unused.
     - Not taken.
     - None
   * - Y-11
     - high
     - Before the mend of Y-3, a scrub at the head in every period would
       have left the rows just opened for WRs in a drain once per period.
     - Not taken. Y-3 mends the merge read at the head.
     - None
   * - Y-12
     - high
     - The proposed bound counted one row miss per scrub, but a scrub is the
       head twice (its RD and its write-back WR) and can close the displaced
       head's row. At a period shorter than a scrub takes, no bound holds.
     - Not taken.
     - None
   * - Y-13
     - medium
     - Clearing the drain at every scrub placement would have added about two
       turnarounds per period.
     - Not taken.
     - None
   * - Y-14
     - medium
     - The scrub-first term lay on the order-to-lookup path without a
       register.
     - Not taken.
     - None
   * - Y-15
     - medium
     - Default build, ``T_CL`` 265, ``T_CWL`` 23, ``T_RTW`` 12 nCK. A WR
       placed 44 nCK after a RD drove its beats while the DIMM returned the
       RD's, 405 times in 3,000 cycles over four subchannels. Every
       programmed distance was kept, and the Interface Specification sets no
       least ``T_RTW`` for a ``T_CL`` and ``T_CWL``. The scheduler checker's
       retirement bound also fires there, on WRs that retire in order behind
       the late RDs, which the specification allows.
     - Open. Either the Interface Specification requires ``T_RTW`` of at
       least ``T_CL`` + 8 - ``T_CWL``, or the scheduler keeps the bursts
       apart itself.
     - ``aged_bound_default.test_aged_bound_short_turnaround`` (listed as
       failing)
